[options]
mode cover
depth 34
timeout 1500
vcd off

[engines]
btor btormc

[script]
read_slang --top rk_coalescer_formal -U SYNTHESIS -D COVER -G LINK=1 -G TRAFFIC=4 -G DOWN_BY=11 -G RETURN=1 -I . rk_ram_1r1w.v rk_fifo.v rk_fifo_ram.v rk_fifo_ram_pair.v rk_arb_rr.v rk_popcount8.v rk_axi_burst_decode.v rk_coalescer_intake.v rk_coalescer_pipeline.v rk_coalescer_slots.v rk_mshr_table.v rk_req_issue.v rk_write_buffer.v rk_coalescer.v rk_coalescer_formal.sv
prep -top rk_coalescer_formal

[files]
../../rtl/include/rk_defs.vh
../../rtl/common/rk_ram_1r1w.v
../../rtl/common/rk_fifo.v
../../rtl/common/rk_fifo_ram.v
../../rtl/common/rk_fifo_ram_pair.v
../../rtl/common/rk_arb_rr.v
../../rtl/common/rk_popcount8.v
../../rtl/device/rk_axi_burst_decode.v
../../rtl/device/rk_coalescer_intake.v
../../rtl/device/rk_coalescer_pipeline.v
../../rtl/device/rk_coalescer_slots.v
../../rtl/device/rk_mshr_table.v
../../rtl/device/rk_req_issue.v
../../rtl/device/rk_write_buffer.v
../../rtl/device/rk_coalescer.v
rk_coalescer_formal.sv
