// Line order and invalidation of host requests, bound into rk_host_handler
`include "rk_defs.vh"

module rk_host_handler_order_checker #(
    parameter TRACKERS = 128
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          hop_result,
    input logic [`RK_HOST_TRACKER_W-1:0] hop_tracker,
    input logic                          hop_parked,
    input logic [   `RK_LINE_ADDR_W-1:0] hop_line,
    input logic                          hop_write,
    input logic                          hop_claim,
    input logic                          inval_taken,
    input logic [   `RK_LINE_ADDR_W-1:0] inval_line,
    input logic                          inval_ack,
    input logic                          ar_taken,
    input logic [`RK_HOST_TRACKER_W-1:0] ar_tracker,
    input logic                          aw_taken,
    input logic [`RK_HOST_TRACKER_W-1:0] aw_tracker,
    input logic                          rsp_taken,
    input logic [`RK_HOST_TRACKER_W-1:0] rsp_tracker,
    input logic                          dat_taken,
    input logic [`RK_HOST_TRACKER_W-1:0] dat_tracker,
    input logic                          orphan_released,
    input logic [`RK_HOST_TRACKER_W-1:0] orphan_tracker
);

  localparam INDEX_W = `RK_HOST_TRACKER_W;

  // Per tracker: its granted operation, when it was granted, whether its
  // GPU memory access was made, and the first invalidation of its line after
  // the grant
  logic [       TRACKERS-1:0] granted_reg;
  logic [       TRACKERS-1:0] accessed_reg;
  logic [`RK_LINE_ADDR_W-1:0] line_reg        [TRACKERS];
  logic [       TRACKERS-1:0] write_reg;
  logic [       TRACKERS-1:0] claim_reg;
  logic [               31:0] stamp_reg       [TRACKERS];
  logic [       TRACKERS-1:0] inval_seen_reg;
  logic [               31:0] inval_seq_reg   [TRACKERS];
  logic [               31:0] grant_count_reg;
  logic [               31:0] inval_count_reg;
  logic [               31:0] ack_count_reg;
  logic                       granted;
  logic                       claim_answered;

  assign granted = hop_result && !hop_parked;
  assign claim_answered = rsp_taken && claim_reg[rsp_tracker];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted_reg     <= '0;
      accessed_reg    <= '0;
      inval_seen_reg  <= '0;
      grant_count_reg <= '0;
      inval_count_reg <= '0;
      ack_count_reg   <= '0;
    end else begin
      grant_count_reg <= grant_count_reg + granted;
      inval_count_reg <= inval_count_reg + inval_taken;
      ack_count_reg   <= ack_count_reg + inval_ack;
      for (int tracker = 0; tracker < TRACKERS; tracker++) begin
        if (inval_taken && granted_reg[tracker] && !inval_seen_reg[tracker] &&
            inval_line == line_reg[tracker]) begin
          inval_seen_reg[tracker] <= 1'b1;
          inval_seq_reg[tracker]  <= inval_count_reg;
        end
      end
      if (ar_taken) begin
        granted_reg[ar_tracker]  <= 1'b0;
        accessed_reg[ar_tracker] <= 1'b1;
      end
      if (aw_taken) begin
        granted_reg[aw_tracker]  <= 1'b0;
        accessed_reg[aw_tracker] <= 1'b1;
      end

      // An orphan is released without an answer
      if (rsp_taken) begin
        granted_reg[rsp_tracker]  <= 1'b0;
        accessed_reg[rsp_tracker] <= 1'b0;
      end
      if (dat_taken) begin
        granted_reg[dat_tracker]  <= 1'b0;
        accessed_reg[dat_tracker] <= 1'b0;
      end
      if (orphan_released) begin
        granted_reg[orphan_tracker]  <= 1'b0;
        accessed_reg[orphan_tracker] <= 1'b0;
      end
      if (granted) begin
        granted_reg[hop_tracker]    <= 1'b1;
        line_reg[hop_tracker]       <= hop_line;
        write_reg[hop_tracker]      <= hop_write;
        claim_reg[hop_tracker]      <= hop_claim;
        stamp_reg[hop_tracker]      <= grant_count_reg;
        inval_seen_reg[hop_tracker] <= 1'b0;
      end
    end
  end

  // An access is out of order when an access of its line granted earlier has
  // not been made yet
  function automatic logic passes_earlier(input logic [`RK_HOST_TRACKER_W-1:0] accessing);
    passes_earlier = 1'b0;
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      if (granted_reg[tracker] && !claim_reg[tracker] && INDEX_W'(tracker) != accessing &&
          line_reg[tracker] == line_reg[accessing] &&
          stamp_reg[tracker] < stamp_reg[accessing]) begin
        passes_earlier = 1'b1;
      end
    end
  endfunction

  function automatic logic invalidated(input logic [`RK_HOST_TRACKER_W-1:0] tracker);
    invalidated = inval_seen_reg[tracker] && ack_count_reg > inval_seq_reg[tracker];
  endfunction

  read_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_taken |-> granted_reg[ar_tracker] && !write_reg[ar_tracker] && !claim_reg[ar_tracker])
  else $error("GPU memory read for handler tracker %0d, which has no granted MemRead", ar_tracker);

  write_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_taken |-> granted_reg[aw_tracker] && write_reg[aw_tracker])
  else
    $error("GPU memory write for handler tracker %0d, which has no granted MemWrite", aw_tracker);

  grant_to_idle_tracker :
  assert property (@(posedge clk) disable iff (!rst_n)
      granted |-> !granted_reg[hop_tracker] && !accessed_reg[hop_tracker])
  else
    $error("Filter grant for handler tracker %0d, whose last grant is not answered", hop_tracker);

  answer_after_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_taken |-> accessed_reg[rsp_tracker] || (granted_reg[rsp_tracker] && claim_reg[rsp_tracker]))
  else $error("RSP answer of handler tracker %0d before its GPU memory access", rsp_tracker);

  data_after_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_taken |-> accessed_reg[dat_tracker] && !write_reg[dat_tracker])
  else $error("MemReadData of handler tracker %0d before its GPU memory read", dat_tracker);

  read_in_grant_order :
  assert property (@(posedge clk) disable iff (!rst_n) ar_taken |-> !passes_earlier(ar_tracker))
  else $error("GPU memory read of tracker %0d passes an earlier grant of its line", ar_tracker);

  write_in_grant_order :
  assert property (@(posedge clk) disable iff (!rst_n) aw_taken |-> !passes_earlier(aw_tracker))
  else $error("GPU memory write of tracker %0d passes an earlier grant of its line", aw_tracker);

  read_invalidated_first :
  assert property (@(posedge clk) disable iff (!rst_n) ar_taken |-> invalidated(ar_tracker))
  else
    $error(
        "GPU memory read of tracker %0d before the L1s acknowledged an invalidation of its line",
        ar_tracker
    );

  claim_invalidated_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      claim_answered && granted_reg[rsp_tracker] |-> invalidated(
      rsp_tracker
  ))
  else
    $error(
        "MemClaimDone of tracker %0d before the L1s acknowledged an invalidation of its line",
        rsp_tracker
    );

endmodule
