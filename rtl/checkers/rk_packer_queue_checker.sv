// Packer input queue bounds
module rk_packer_queue_checker #(
    parameter DEPTH   = 8,
    parameter COUNT_W = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic               advance,
    input logic [COUNT_W-1:0] held_count,
    input logic [COUNT_W-1:0] pending_count,
    input logic [COUNT_W-1:0] issued_count,
    input logic [COUNT_W-1:0] removed
);

  held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held_count <= DEPTH)
  else $error("queue holds %0d of %0d entries", held_count, DEPTH);

  held_split :
  assert property (@(posedge clk) disable iff (!rst_n) pending_count + issued_count == held_count)
  else $error("pending and issued entries do not add up to the held ones");

  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> held_count < DEPTH)
  else $error("push into a full queue");

  no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance |-> removed <= pending_count + COUNT_W'(push))
  else $error("more entries taken than pending");

endmodule
