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

# The same top with the remote filter cut to 64 entries
TOP_FILTER64_FILES := rtl/device_agent.f rtl/host_agent.f dv/macros/macros.f dv/top/tb_filter64.f

TEST_GROUPS += top_gpu_memory top_ring top_corners top_agent_reset perf_proxy perf_filter

top_gpu_memory_TOP    := tb_loopback
top_gpu_memory_FILES  := $(TOP_FILTER64_FILES)
top_gpu_memory_MODULE := test_gpu_memory
top_gpu_memory_DIR    := dv/top
top_gpu_memory_SEED   := 21

top_ring_TOP    := tb_loopback
top_ring_FILES  := $(TOP_FILTER64_FILES)
top_ring_MODULE := test_ring
top_ring_DIR    := dv/top
top_ring_SEED   := 22

top_corners_TOP    := tb_loopback
top_corners_FILES  := $(TOP_FILTER64_FILES)
top_corners_MODULE := test_corners
top_corners_DIR    := dv/top
top_corners_SEED   := 23

top_agent_reset_TOP    := tb_loopback
top_agent_reset_FILES  := $(TOP_FILTER64_FILES)
top_agent_reset_MODULE := test_agent_reset
top_agent_reset_DIR    := dv/top
top_agent_reset_SEED   := 24

perf_proxy_TOP    := tb_loopback
perf_proxy_FILES  := $(TOP_FILES)
perf_proxy_MODULE := test_perf_proxy
perf_proxy_DIR    := dv/top
perf_proxy_SEED   := 25

perf_filter_TOP    := tb_loopback
perf_filter_FILES  := $(TOP_FILTER64_FILES)
perf_filter_MODULE := test_perf_filter
perf_filter_DIR    := dv/top
perf_filter_SEED   := 26

# The 64-entry filter with four recall trackers, so full sets queue for a tracker
TEST_GROUPS += top_victim_queue

top_victim_queue_TOP    := tb_loopback
top_victim_queue_FILES  := rtl/device_agent.f rtl/host_agent.f dv/macros/macros.f dv/top/tb_victim_queue.f
top_victim_queue_MODULE := test_victim_queue
top_victim_queue_DIR    := dv/top
top_victim_queue_SEED   := 27

# Use cases 1 to 5 at the reduced sizes of the layout builds (syn/*/config.mk).
# Use case 2 and the ring keep their 64-entry filter, with the other tables cut the same way.
TOP_REDUCED_FILES := rtl/device_agent.f rtl/host_agent.f dv/macros/macros.f dv/top/tb_reduced.f
TOP_REDUCED_FILTER64_FILES := rtl/device_agent.f rtl/host_agent.f dv/macros/macros.f dv/top/tb_reduced_filter64.f

TEST_GROUPS += reduced_reads reduced_gpu_memory reduced_writes reduced_ring reduced_errors

reduced_reads_TOP    := tb_loopback
reduced_reads_FILES  := $(TOP_REDUCED_FILES)
reduced_reads_MODULE := test_reads
reduced_reads_DIR    := dv/top
reduced_reads_SEED   := 41

reduced_gpu_memory_TOP    := tb_loopback
reduced_gpu_memory_FILES  := $(TOP_REDUCED_FILTER64_FILES)
reduced_gpu_memory_MODULE := test_gpu_memory
reduced_gpu_memory_DIR    := dv/top
reduced_gpu_memory_SEED   := 42

reduced_writes_TOP    := tb_loopback
reduced_writes_FILES  := $(TOP_REDUCED_FILES)
reduced_writes_MODULE := test_writes
reduced_writes_DIR    := dv/top
reduced_writes_SEED   := 43

reduced_ring_TOP    := tb_loopback
reduced_ring_FILES  := $(TOP_REDUCED_FILTER64_FILES)
reduced_ring_MODULE := test_ring
reduced_ring_DIR    := dv/top
reduced_ring_SEED   := 44

reduced_errors_TOP    := tb_loopback
reduced_errors_FILES  := $(TOP_REDUCED_FILES)
reduced_errors_MODULE := test_errors
reduced_errors_DIR    := dv/top
reduced_errors_SEED   := 45
# Target (a) again at a short PHY delay, the DDR latency making up the round trip
TEST_GROUPS += perf_short_phy

perf_short_phy_TOP    := tb_loopback
perf_short_phy_FILES  := $(TOP_FILES)
perf_short_phy_MODULE := test_perf_short_phy
perf_short_phy_DIR    := dv/top
perf_short_phy_SEED   := 15

# Directed checks of specification rules that the other groups leave unchecked
TEST_GROUPS += top_spec_rules

top_spec_rules_TOP    := tb_loopback
top_spec_rules_FILES  := $(TOP_FILES)
top_spec_rules_MODULE := test_spec_rules
top_spec_rules_DIR    := dv/top
top_spec_rules_SEED   := 28

# One agent reset while the other offers packets at transmit channels with no credit left
TEST_GROUPS += top_reset_full_queues

top_reset_full_queues_TOP    := tb_loopback
top_reset_full_queues_FILES  := $(TOP_FILTER64_FILES)
top_reset_full_queues_MODULE := test_reset_full_queues
top_reset_full_queues_DIR    := dv/top
top_reset_full_queues_SEED   := 29
