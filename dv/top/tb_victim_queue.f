+define+RK_TB_FILTER_ENTRIES=64
+define+RK_TB_RECALL_TRACKERS=4
+incdir+rtl/include
dv/top/rk_tb_phy.sv
dv/top/rk_tb_link_meter.sv
dv/top/tb_loopback.sv
