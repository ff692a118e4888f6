+define+RK_TB_FILTER_ENTRIES=64
+incdir+rtl/include
dv/top/rk_tb_phy.sv
dv/top/rk_tb_link_meter.sv
dv/top/tb_loopback.sv
