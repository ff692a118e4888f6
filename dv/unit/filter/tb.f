+incdir+rtl/include
rtl/device/rk_filter_pipe.v
rtl/device/rk_recall_table.v
rtl/device/rk_filter_walk.v
rtl/device/rk_filter.v
dv/unit/filter/rk_filter_tb.sv
