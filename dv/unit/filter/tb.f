+incdir+rtl/include
rtl/device/rk_filter.v
dv/unit/filter/rk_filter_tb.sv
