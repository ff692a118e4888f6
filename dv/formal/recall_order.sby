[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top rk_recall_table_formal -D ORDER -I . rk_arb_rr.v rk_recall_table.v rk_recall_table_formal.sv
prep -top rk_recall_table_formal

[files]
../../rtl/include/rk_defs.vh
../../rtl/common/rk_arb_rr.v
../../rtl/device/rk_recall_table.v
rk_recall_table_formal.sv
