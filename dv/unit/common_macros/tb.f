+define+SYNTHESIS
-GDATA_WIDTH=40
-GFIFO_RAM_DEPTH=128
-GRAM_WIDTH=70
-GRAM_DEPTH=512
-GRAM_COPIES=3
-f dv/macros/macros.f
dv/unit/common/rk_common_tb.sv
