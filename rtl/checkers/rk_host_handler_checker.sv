// Tracker rules of the host-request handler, bound into rk_host_handler
module rk_host_handler_checker #(
    parameter TRACKERS = 128,
    parameter WRITE_TRACKERS = 16,
    parameter COUNT_W = 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic [TRACKERS-1:0] free_vector,
    input logic [ COUNT_W-1:0] free_count,
    input logic                alloc,
    input logic                alloc_write,
    input logic                alloc_free,
    input logic                inval_ack,
    input logic                ack_expected,
    input logic                hop_result,
    input logic                result_in_filter,
    input logic                result_parked,
    input logic                result_write,
    input logic                rbeat,
    input logic                rbeat_expected,
    input logic                bresp,
    input logic                bresp_expected
);

  free_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) free_count == $countones(free_vector))
  else $error("free tracker count differs from the free trackers");

  alloc_takes_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> alloc_free)
  else $error("a request took a tracker that is not free");

  reads_leave_write_reserve :
  assert property (@(posedge clk) disable iff (!rst_n) alloc && !alloc_write |-> free_count > WRITE_TRACKERS)
  else $error("a MemRead or MemClaim took a tracker kept for MemWrite");

  ack_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) inval_ack |-> ack_expected)
  else $error("invalidation acknowledged with none outstanding");

  result_has_operation :
  assert property (@(posedge clk) disable iff (!rst_n) hop_result |-> result_in_filter)
  else $error("filter result for a tracker without an operation");

  write_never_parks :
  assert property (@(posedge clk) disable iff (!rst_n) hop_result && result_parked |-> !result_write)
  else $error("filter parked a MemWrite");

  read_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rbeat |-> rbeat_expected)
  else $error("R beat for a tracker with no read outstanding");

  write_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) bresp |-> bresp_expected)
  else $error("B for a tracker with no write outstanding");

endmodule
