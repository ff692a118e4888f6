PROXY_FILES := rtl/host_agent.f dv/macros/macros.f dv/unit/proxy/tb.f

TEST_GROUPS += proxy

proxy_TOP    := rk_proxy_tb
proxy_FILES  := $(PROXY_FILES)
proxy_MODULE := test_proxy
proxy_DIR    := dv/unit/proxy
proxy_SEED   := 61

TEST_GROUPS += proxy_faults

proxy_faults_TOP    := rk_proxy_tb
proxy_faults_FILES  := $(PROXY_FILES)
proxy_faults_MODULE := test_proxy_faults
proxy_faults_DIR    := dv/unit/proxy
proxy_faults_SEED   := 62
