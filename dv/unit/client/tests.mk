CLIENT_FILES := rtl/common.f dv/unit/client/tb.f

TEST_GROUPS += client client_large client_perf

client_TOP    := rk_client_tb
client_FILES  := $(CLIENT_FILES)
client_MODULE := test_client
client_DIR    := dv/unit/client
client_SEED   := 31

client_large_TOP    := rk_client_tb
client_large_FILES  := dv/unit/client/large.f $(CLIENT_FILES)
client_large_MODULE := test_client_large
client_large_DIR    := dv/unit/client
client_large_SEED   := 32

client_perf_TOP    := rk_client_tb
client_perf_FILES  := $(CLIENT_FILES)
client_perf_MODULE := test_client_perf
client_perf_DIR    := dv/unit/client
client_perf_SEED   := 33

# Target (c), the client's share: hit latency and the cost of snoops to hit throughput
.PHONY: figures-client
figures-client: run-client_perf
	@grep -h '^FIGURE ' $(BUILD)/test/client_perf/figures.txt 2>/dev/null || \
		{ echo "FAIL client_perf: no figures written"; exit 1; }
	@$(PYTHON) dv/scripts/results.py $(BUILD)/test/client_perf

TEST_GROUPS += client_faults

client_faults_TOP    := rk_client_tb
client_faults_FILES  := $(CLIENT_FILES)
client_faults_MODULE := test_client_faults
client_faults_DIR    := dv/unit/client
client_faults_SEED   := 34
