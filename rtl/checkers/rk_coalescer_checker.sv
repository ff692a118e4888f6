// Coalescer handshakes, intake enable and link-down walk, bound into rk_coalescer
`include "rk_defs.vh"

module rk_coalescer_checker #(
    parameter logic [3:0] DRAIN_CYCLES = 4'd15,
    parameter MSHRS = `RK_MSHRS,
    localparam INDEX_W = $clog2(MSHRS),
    localparam int AX_PAYLOAD_W = `RK_AXI_ID_W + `RK_AXI_ADDR_W + `RK_AXI_LEN_W + `RK_AXI_SIZE_W +
        `RK_AXI_BURST_W,
    localparam int W_PAYLOAD_W = `RK_AXI_DATA_W + `RK_AXI_STRB_W + 1,
    localparam int WRT_PAYLOAD_W = `RK_SLOT_W + `RK_PAYLOAD_W + `RK_SLOT_COUNT_W + 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     arvalid,
    input logic                     arready,
    input logic [ AX_PAYLOAD_W-1:0] ar_payload,
    input logic                     awvalid,
    input logic                     awready,
    input logic [ AX_PAYLOAD_W-1:0] aw_payload,
    input logic                     wvalid,
    input logic                     wready,
    input logic [  W_PAYLOAD_W-1:0] w_payload,
    input logic                     req_valid,
    input logic                     req_ready,
    input logic [   `RK_SLOT_W-1:0] req_header,
    input logic                     wrt_valid,
    input logic                     wrt_ready,
    input logic [WRT_PAYLOAD_W-1:0] wrt_payload,
    input logic                     enable,
    input logic                     link_down,
    input logic                     walk_pending,
    input logic                     walk_active,
    input logic [   INDEX_W-1:0] walk_index,
    input logic                     req_before_down,
    input logic                     wrt_before_down
);

  localparam integer LAST_MSHR_VALUE = MSHRS - 1;
  localparam logic [INDEX_W-1:0] LAST_MSHR = LAST_MSHR_VALUE[INDEX_W-1:0];
  localparam integer WAIT_W = 8;
  localparam logic [WAIT_W-1:0] WALK_START_BOUND = {4'd0, DRAIN_CYCLES} + 8'd1;

  // Walk progress
  logic [    WAIT_W-1:0] walk_wait_reg;
  logic                  link_down_reg;
  logic                  req_before_down_reg;
  logic                  wrt_before_down_reg;
  logic [INDEX_W-1:0] walk_next_index;
  logic                  old_packet_added;

  always_ff @(posedge clk) begin
    link_down_reg       <= link_down;
    req_before_down_reg <= req_before_down;
    wrt_before_down_reg <= wrt_before_down;
    walk_next_index     <= walk_index + 1'b1;
  end

  assign old_packet_added = (req_before_down && !req_before_down_reg) ||
      (wrt_before_down && !wrt_before_down_reg);

  always_ff @(posedge clk) begin
    if (!rst_n || link_down || !walk_pending) begin
      walk_wait_reg <= '0;
    end else if (!req_before_down && !wrt_before_down && walk_wait_reg != '1) begin
      walk_wait_reg <= walk_wait_reg + 1'b1;
    end
  end

  rk_valid_ready_checker #(
      .WIDTH(AX_PAYLOAD_W)
  ) u_ar (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(arvalid),
      .ready(arready),
      .data (ar_payload)
  );

  rk_valid_ready_checker #(
      .WIDTH(AX_PAYLOAD_W)
  ) u_aw (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(awvalid),
      .ready(awready),
      .data (aw_payload)
  );

  rk_valid_ready_checker #(
      .WIDTH(W_PAYLOAD_W)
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
      .WIDTH(WRT_PAYLOAD_W)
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

  // Link-down walk progress. A walk may be cut by a reset of one edge, so the
  // step properties also test rst_n.
  walk_starts_in_bound :
  assert property (@(posedge clk) disable iff (!rst_n) walk_wait_reg <= WALK_START_BOUND)
  else $error("link-down walk still waiting %0d cycles after the old packets left", walk_wait_reg);

  walk_waits_only_for_old_packets :
  assert property (@(posedge clk) disable iff (!rst_n) old_packet_added |-> link_down_reg)
  else $error("a packet loaded after link down holds the link-down walk");

  walk_one_mshr_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && walk_active && !link_down |=> walk_index == walk_next_index)
  else $error("link-down walk stalled before MSHR %0d", walk_next_index);

  walk_ends_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && walk_active && walk_index == LAST_MSHR && !link_down |=> !walk_active && !walk_pending)
  else $error("link-down walk runs past the last MSHR");

endmodule
