[options]
mode prove
depth 4
timeout 1500

[engines]
smtbmc yices

[script]
read_slang --top rk_client_pipe_formal -U SYNTHESIS -I . rk_ram_sp.v rk_ram_1r1w.v rk_fifo.v rk_client_issue.v rk_client_lookup.v rk_client_data.v rk_client_push.v rk_client_pipe.v rk_client_pipe_formal.sv
prep -top rk_client_pipe_formal

[files]
../../rtl/include/rk_defs.vh
../../rtl/common/rk_ram_sp.v
../../rtl/common/rk_ram_1r1w.v
../../rtl/common/rk_fifo.v
../../rtl/host/rk_client_issue.v
../../rtl/host/rk_client_lookup.v
../../rtl/host/rk_client_data.v
../../rtl/host/rk_client_push.v
../../rtl/host/rk_client_pipe.v
rk_client_pipe_formal.sv
