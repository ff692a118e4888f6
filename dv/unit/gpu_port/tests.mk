GPU_PORT_FILES := rtl/common.f dv/macros/macros.f dv/unit/gpu_port/tb.f

TEST_GROUPS += gpu_port

gpu_port_TOP    := rk_gpu_port
gpu_port_FILES  := $(GPU_PORT_FILES)
gpu_port_MODULE := test_gpu_port
gpu_port_DIR    := dv/unit/gpu_port
gpu_port_SEED   := 31

TEST_GROUPS += gpu_port_limits gpu_port_errors gpu_port_perf

gpu_port_limits_TOP    := rk_gpu_port
gpu_port_limits_FILES  := $(GPU_PORT_FILES)
gpu_port_limits_MODULE := test_gpu_port_limits
gpu_port_limits_DIR    := dv/unit/gpu_port
gpu_port_limits_SEED   := 32

gpu_port_errors_TOP    := rk_gpu_port
gpu_port_errors_FILES  := $(GPU_PORT_FILES)
gpu_port_errors_MODULE := test_gpu_port_errors
gpu_port_errors_DIR    := dv/unit/gpu_port
gpu_port_errors_SEED   := 33

gpu_port_perf_TOP    := rk_gpu_port
gpu_port_perf_FILES  := $(GPU_PORT_FILES)
gpu_port_perf_MODULE := test_gpu_port_perf
gpu_port_perf_DIR    := dv/unit/gpu_port
gpu_port_perf_SEED   := 34

TEST_GROUPS += gpu_port_flush

gpu_port_flush_TOP    := rk_gpu_port
gpu_port_flush_FILES  := $(GPU_PORT_FILES)
gpu_port_flush_MODULE := test_gpu_port_flush
gpu_port_flush_DIR    := dv/unit/gpu_port
gpu_port_flush_SEED   := 35

TEST_GROUPS += gpu_port_order

gpu_port_order_TOP    := rk_gpu_port
gpu_port_order_FILES  := $(GPU_PORT_FILES)
gpu_port_order_MODULE := test_gpu_port_order
gpu_port_order_DIR    := dv/unit/gpu_port
gpu_port_order_SEED   := 36
