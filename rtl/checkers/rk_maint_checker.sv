// Maintenance engine: ring pointers, command sequence and its ports
`include "rk_defs.vh"

module rk_maint_checker #(
    parameter STATE_W = 4
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic [                         STATE_W-1:0] state,
    input logic                                        idle,
    input logic [                `RK_RING_INDEX_W-1:0] head,
    input logic [                `RK_RING_INDEX_W-1:0] done,
    input logic [                `RK_RING_INDEX_W-1:0] index_mask,
    input logic                                        executing,
    input logic                                        ring_clear,
    input logic                                        stopped,
    input logic                                        error,
    input logic                                        arvalid,
    input logic                                        arready,
    input logic [                  `RK_AXI_ADDR_W-1:0] araddr,
    input logic                                        rvalid,
    input logic                                        fetch_wait,
    input logic                                        drain_valid,
    input logic                                        drain_ready,
    input logic [                 `RK_REGION_ADDR_W:0] drain_limit,
    input logic [               `RK_REGION_ADDR_W-1:0] drain_first,
    input logic                                        drain_done,
    input logic                                        filter_trusted,
    input logic                                        flush_valid,
    input logic                                        flush_ready,
    input logic [                   `RK_LINE_ADDR_W:0] flush_payload,
    input logic                                        flush_drained,
    input logic                                        flush_release,
    input logic                                        inval_valid,
    input logic                                        inval_ready,
    input logic [`RK_LINE_ADDR_W+`RK_INVAL_SIZE_W-1:0] inval_payload,
    input logic                                        inval_ack
);

  rk_valid_ready_checker #(
      .WIDTH(`RK_AXI_ADDR_W)
  ) u_ar (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(arvalid),
      .ready(arready),
      .data (araddr)
  );

  rk_valid_ready_checker #(
      .WIDTH(2 * `RK_REGION_ADDR_W + 1)
  ) u_drain (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(drain_valid),
      .ready(drain_ready),
      .data ({drain_first, drain_limit})
  );

  rk_valid_ready_checker #(
      .WIDTH(`RK_LINE_ADDR_W + 1)
  ) u_flush (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(flush_valid),
      .ready(flush_ready),
      .data (flush_payload)
  );

  rk_valid_ready_checker #(
      .WIDTH(`RK_LINE_ADDR_W + `RK_INVAL_SIZE_W)
  ) u_inval (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(inval_valid),
      .ready(inval_ready),
      .data (inval_payload)
  );

  // A fetch follows a drain of its region, which follows a trusted filter
  logic recalled_reg;
  logic trusted_reg;
  logic cleared_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recalled_reg <= 1'b0;
      trusted_reg  <= 1'b0;
      cleared_reg  <= 1'b0;
    end else begin
      cleared_reg <= !idle && (cleared_reg || ring_clear);
      if (drain_valid && drain_ready) begin
        trusted_reg <= filter_trusted;
      end
      if (drain_done && trusted_reg) begin
        recalled_reg <= 1'b1;
      end else if (arvalid && arready) begin
        recalled_reg <= 1'b0;
      end
    end
  end

  legal_state :
  assert property (@(posedge clk) disable iff (!rst_n) state <= STATE_W'(13))
  else $error("maintenance engine in state %0d", state);

  pointers_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((head & ~index_mask) == '0) && ((done & ~index_mask) == '0))
  else $error("ring pointers head %0d done %0d outside the ring", head, done);

  head_tracks_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      (executing && !cleared_reg) ? (head == ((done + 1'b1) & index_mask)) : (head == done))
  else $error("ring head %0d and done %0d out of step", head, done);

  fetch_after_recall :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> recalled_reg)
  else $error("ring line fetched without a drain of its region");

  drain_range_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid |-> drain_limit > {1'b0, drain_first})
  else $error("drain of an empty range");

  r_only_when_fetching :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> fetch_wait)
  else $error("R beat with no ring fetch outstanding");

  ack_only_when_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) inval_ack |-> !idle)
  else $error("invalidation acknowledged while the engine is idle");

  release_after_drained :
  assert property (@(posedge clk) disable iff (!rst_n) flush_release |-> flush_drained)
  else $error("flush released before the GPU port drained");

  error_stops :
  assert property (@(posedge clk) disable iff (!rst_n) error |-> stopped)
  else $error("ring error without the ring stopped");

  one_operation :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {arvalid, drain_valid, flush_valid, inval_valid}
  ))
  else $error("maintenance engine offers two operations at once");

endmodule
