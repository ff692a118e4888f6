TOP_FILES := rtl/device_agent.f rtl/host_agent.f dv/macros/macros.f dv/top/tb.f

TEST_GROUPS += top_reads top_writes top_errors top_reset perf_stream perf_pack perf_hit

top_reads_TOP    := tb_loopback
top_reads_FILES  := $(TOP_FILES)
top_reads_MODULE := test_reads
top_reads_DIR    := dv/top
top_reads_SEED   := 11

top_writes_TOP    := tb_loopback
top_writes_FILES  := $(TOP_FILES)
top_writes_MODULE := test_writes
top_writes_DIR    := dv/top
top_writes_SEED   := 12

top_errors_TOP    := tb_loopback
top_errors_FILES  := $(TOP_FILES)
top_errors_MODULE := test_errors
top_errors_DIR    := dv/top
top_errors_SEED   := 13

top_reset_TOP    := tb_loopback
top_reset_FILES  := $(TOP_FILES)
top_reset_MODULE := test_reset
top_reset_DIR    := dv/top
top_reset_SEED   := 14

perf_stream_TOP    := tb_loopback
perf_stream_FILES  := $(TOP_FILES)
perf_stream_MODULE := test_perf_stream
perf_stream_DIR    := dv/top
perf_stream_SEED   := 15

perf_pack_TOP    := tb_loopback
perf_pack_FILES  := $(TOP_FILES)
perf_pack_MODULE := test_perf_pack
perf_pack_DIR    := dv/top
perf_pack_SEED   := 16

perf_hit_TOP    := tb_loopback
perf_hit_FILES  := $(TOP_FILES)
perf_hit_MODULE := test_perf_hit
perf_hit_DIR    := dv/top
perf_hit_SEED   := 17

# Full-line GPU writes to CPU memory, each evicting a dirty line from the client cache
TEST_GROUPS += perf_writeback

perf_writeback_TOP    := tb_loopback
perf_writeback_FILES  := $(TOP_FILES)
perf_writeback_MODULE := test_perf_writeback
perf_writeback_DIR    := dv/top
perf_writeback_SEED   := 18
