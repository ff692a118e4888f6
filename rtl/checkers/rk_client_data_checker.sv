// Client data bank port rule, bound into rk_client_data
module rk_client_data_checker (
    input logic       clk,
    input logic       rst_n,
    input logic [7:0] read_banks,
    input logic [7:0] store_banks,
    input logic [7:0] s4_banks
);

  // A merge write in stage 4 never meets a stage 2 read of the same bank
  bank_port_single :
  assert property (@(posedge clk) disable iff (!rst_n) (read_banks & s4_banks) == 8'd0)
  else $error("data bank read and written in one cycle");

  // A stage 2 write of whole sectors never meets a stage 4 merge write
  bank_store_single :
  assert property (@(posedge clk) disable iff (!rst_n) (store_banks & s4_banks) == 8'd0)
  else $error("data bank written by stages 2 and 4 in one cycle");

endmodule
