GPU_PORT_FILES := rtl/common.f dv/macros/macros.f dv/unit/gpu_port/tb.f

TEST_GROUPS += gpu_port

gpu_port_TOP    := rk_gpu_port
gpu_port_FILES  := $(GPU_PORT_FILES)
gpu_port_MODULE := test_gpu_port
gpu_port_DIR    := dv/unit/gpu_port
gpu_port_SEED   := 31
