+incdir+rtl/include
rtl/host/rk_fabric_credit_return.v
rtl/host/rk_fabric_port.v
rtl/host/rk_client_write_intake.v
rtl/host/rk_client_mshr.v
rtl/host/rk_client_wbuf.v
rtl/host/rk_client_answer.v
rtl/host/rk_client_data.v
rtl/host/rk_client_issue.v
rtl/host/rk_client_lookup.v
rtl/host/rk_client_push.v
rtl/host/rk_client_pipe.v
rtl/host/rk_client.v
dv/unit/client/rk_client_tb.sv
