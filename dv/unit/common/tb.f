dv/unit/common/rk_common_tb.sv
