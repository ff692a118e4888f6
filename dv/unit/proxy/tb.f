+incdir+rtl/include
dv/unit/link/rk_link_tb_lane.sv
dv/unit/proxy/rk_proxy_tb.sv
