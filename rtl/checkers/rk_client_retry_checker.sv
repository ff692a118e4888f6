// Client retry queue progress, bound into rk_client
module rk_client_retry_checker #(
    parameter WAIT_LIMIT = 8
) (
    input logic       clk,
    input logic       rst_n,
    input logic       retry_valid,
    input logic       retry_pop,
    input logic [3:0] retry_budget,
    input logic       slot_open,
    input logic       miss_busy,
    input logic       writeback_busy
);

  // Cycles the head has waited with no miss or writeback in flight to wait
  // for, and with the slot not taken by a snoop, a write merge or a full
  // answer queue
  int unsigned waited;

  always_ff @(posedge clk) begin
    if (!rst_n || !retry_valid || retry_pop) begin
      waited <= 0;
    end else if (slot_open && !miss_busy && !writeback_busy) begin
      waited <= waited + 1;
    end
  end

  // Only a retiring miss or a freed writeback entry refills the budget, so a
  // parked read with none to come would wait for ever
  retry_wake_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      retry_valid && (retry_budget == 4'd0) |-> miss_busy || writeback_busy)
  else $error("read parked with no budget and no miss or writeback in flight");

  retry_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) waited <= WAIT_LIMIT)
  else $error("parked read waited %0d cycles with nothing in flight", waited);

endmodule
