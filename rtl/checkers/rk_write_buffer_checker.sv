// Write data buffer queue bounds, bound into rk_write_buffer
module rk_write_buffer_checker (
    input logic clk,
    input logic rst_n,
    input logic order_valid,
    input logic order_ready,
    input logic image_push,
    input logic image_ready,
    input logic load,
    input logic image_valid,
    input logic order_head_valid
);

  order_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) order_valid |-> order_ready)
  else $error("write MSHR order queue overflows");

  image_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) image_push |-> image_ready)
  else $error("finished line pushed into a full queue");

  send_has_line_and_mshr :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> image_valid && order_head_valid)
  else $error("WriteSectors beat without a line and an MSHR");

endmodule
