// Coalescer handshakes and intake enable, bound into rk_coalescer
`include "rk_defs.vh"

module rk_coalescer_checker (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  arvalid,
    input logic                  arready,
    input logic [          79:0] ar_payload,
    input logic                  awvalid,
    input logic                  awready,
    input logic [          79:0] aw_payload,
    input logic                  wvalid,
    input logic                  wready,
    input logic [         576:0] w_payload,
    input logic                  req_valid,
    input logic                  req_ready,
    input logic [`RK_SLOT_W-1:0] req_header,
    input logic                  wrt_valid,
    input logic                  wrt_ready,
    input logic [         643:0] wrt_payload,
    input logic                  enable
);

  rk_valid_ready_checker #(
      .WIDTH(80)
  ) u_ar (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(arvalid),
      .ready(arready),
      .data (ar_payload)
  );

  rk_valid_ready_checker #(
      .WIDTH(80)
  ) u_aw (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(awvalid),
      .ready(awready),
      .data (aw_payload)
  );

  rk_valid_ready_checker #(
      .WIDTH(577)
  ) u_w (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(wvalid),
      .ready(wready),
      .data (w_payload)
  );

  rk_valid_ready_checker #(
      .WIDTH(`RK_SLOT_W)
  ) u_req (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(req_valid),
      .ready(req_ready),
      .data (req_header)
  );

  rk_valid_ready_checker #(
      .WIDTH(644)
  ) u_wrt (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(wrt_valid),
      .ready(wrt_ready),
      .data (wrt_payload)
  );

  no_intake_in_reset_exit :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> !arready && !awready && !wready)
  else $error("intake ready while leaving reset");

  req_well_formed :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> req_header[`RK_HDR_OPCODE] == `RK_OP_READ_SECTORS &&
      req_header[`RK_HDR_MASK] != 8'd0)
  else $error("malformed ReadSectors");

endmodule
