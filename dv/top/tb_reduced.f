+define+RK_TB_FILTER_ENTRIES=1024
+define+RK_TB_MSHRS=64
+define+RK_TB_WAITERS=256
+define+RK_TB_HOST_TRACKERS=32
+define+RK_TB_CACHE_BYTES=65536
+define+RK_TB_CLIENT_MSHRS=64
+define+RK_TB_WRITEBACK_ENTRIES=16
+incdir+rtl/include
dv/top/rk_tb_phy.sv
dv/top/rk_tb_link_meter.sv
dv/top/tb_loopback.sv
