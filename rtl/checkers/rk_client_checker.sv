// Client channel handshakes, bound into rk_client
`include "rk_defs.vh"

module rk_client_checker #(
    parameter BEAT_W = `RK_SLOT_W + `RK_PAYLOAD_W + `RK_SLOT_COUNT_W + 1,
    parameter CREQ_W = `RK_FAB_OP_W + `RK_FAB_TXN_W + `RK_LINE_ADDR_W + `RK_MASK_W,
    parameter CRSP_W = `RK_FAB_OP_W + `RK_FAB_TXN_W + `RK_LINE_ADDR_W + `RK_MOESI_W + 1 + `RK_ERR_W,
    parameter CDAT_W = `RK_FAB_OP_W + `RK_FAB_TXN_W + `RK_LINE_ADDR_W + 1 +
        2 * `RK_FAB_HALF_SECTORS + `RK_FAB_DATA_W,
    parameter CSNP_W = `RK_FAB_OP_W + `RK_FAB_TXN_W + `RK_LINE_ADDR_W
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        req_valid,
    input logic                        req_ready,
    input logic [      `RK_SLOT_W-1:0] req_header,
    input logic                        wrt_valid,
    input logic                        wrt_ready,
    input logic [          BEAT_W-1:0] wrt_payload,
    input logic                        dat_valid,
    input logic                        dat_ready,
    input logic [          BEAT_W-1:0] dat_payload,
    input logic [`RK_SLOT_COUNT_W-1:0] dat_count,
    input logic                        dat_last,
    input logic                        rsp_valid,
    input logic                        rsp_ready,
    input logic [      `RK_SLOT_W-1:0] rsp_header,
    input logic                        creq_valid,
    input logic                        creq_ready,
    input logic [          CREQ_W-1:0] creq_payload,
    input logic                        crsp_valid,
    input logic                        crsp_ready,
    input logic [          CRSP_W-1:0] crsp_payload,
    input logic                        cdat_valid,
    input logic                        cdat_ready,
    input logic [          CDAT_W-1:0] cdat_payload,
    input logic                        csnp_valid,
    input logic                        csnp_ready,
    input logic [          CSNP_W-1:0] csnp_payload,
    input logic                        link_down
);

  // Receive channels may drop an offered packet at link down. Valid may then
  // be low in the link_down cycle itself or in the cycle after it, where the
  // link port lets it fall. A payload still offered must not change.
  req_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(req_valid))
  else $error("s_req valid is unknown out of reset");

  req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && req_valid && !req_ready && !link_down |=>
      (req_valid ? $stable(
      req_header
  ) : link_down))
  else $error("s_req valid dropped or header changed before ready");

  wrt_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(wrt_valid))
  else $error("s_wrt valid is unknown out of reset");

  wrt_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && wrt_valid && !wrt_ready && !link_down |=>
      (wrt_valid ? $stable(
      wrt_payload
  ) : link_down))
  else $error("s_wrt valid dropped or beat changed before ready");

  rk_valid_ready_checker #(
      .WIDTH(BEAT_W)
  ) u_dat (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(dat_valid),
      .ready(dat_ready),
      .data (dat_payload)
  );

  rk_valid_ready_checker #(
      .WIDTH(`RK_SLOT_W)
  ) u_rsp (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rsp_valid),
      .ready(rsp_ready),
      .data (rsp_header)
  );

  rk_valid_ready_checker #(
      .WIDTH(CREQ_W)
  ) u_creq (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(creq_valid),
      .ready(creq_ready),
      .data (creq_payload)
  );

  rk_valid_ready_checker #(
      .WIDTH(CRSP_W)
  ) u_crsp (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(crsp_valid),
      .ready(crsp_ready),
      .data (crsp_payload)
  );

  rk_valid_ready_checker #(
      .WIDTH(CDAT_W)
  ) u_cdat (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cdat_valid),
      .ready(cdat_ready),
      .data (cdat_payload)
  );

  rk_valid_ready_checker #(
      .WIDTH(CSNP_W)
  ) u_csnp (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(csnp_valid),
      .ready(csnp_ready),
      .data (csnp_payload)
  );

  // A ReadData beat is one to four slots, and a packet at most two beats
  logic dat_second_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dat_second_beat <= 1'b0;
    end else if (dat_valid && dat_ready) begin
      dat_second_beat <= !dat_last;
    end
  end

  dat_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_valid |-> dat_count != 0 && dat_count <= `RK_SLOTS)
  else $error("ReadData beat with %0d slots", dat_count);

  dat_two_beats :
  assert property (@(posedge clk) disable iff (!rst_n) dat_valid && dat_second_beat |-> dat_last)
  else $error("ReadData packet longer than two beats");

endmodule
