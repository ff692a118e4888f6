+incdir+rtl/include
dv/unit/link/rk_link_tb_lane.sv
dv/unit/handler/rk_handler_tb.sv
