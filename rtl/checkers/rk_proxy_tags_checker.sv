// Proxy tag table invariants, bound into rk_proxy_tags
module rk_proxy_tags_checker #(
    parameter TAGS       = 128,
    parameter WRITE_TAGS = 16,
    parameter TAG_W      = 7
) (
    input logic             clk,
    input logic             rst_n,
    input logic             allocate,
    input logic [TAG_W-1:0] intake_tag,
    input logic [ TAGS-1:0] busy,
    input logic [ TAGS-1:0] sent,
    input logic [ TAGS-1:0] answered,
    input logic [ TAGS-1:0] waiting,
    input logic [ TAGS-1:0] write,
    input logic [ TAGS-1:0] data_ready,
    input logic [ TAGS-1:0] accepted,
    input logic [  TAG_W:0] read_count,
    input logic             free_rsp,
    input logic [TAG_W-1:0] free_rsp_tag,
    input logic             free_dat,
    input logic [TAG_W-1:0] free_dat_tag,
    input logic             req_pick,
    input logic [TAG_W-1:0] req_tag,
    input logic             wrt_pick,
    input logic [TAG_W-1:0] wrt_tag
);

  allocate_free_tag :
  assert property (@(posedge clk) disable iff (!rst_n) allocate |-> !busy[intake_tag])
  else $error("tag allocated while busy");

  read_limit :
  assert property (@(posedge clk) disable iff (!rst_n) read_count <= TAGS - WRITE_TAGS)
  else $error("reads and claims hold the tags kept for writes");

  read_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) read_count == $countones(busy & ~write))
  else $error("read tag count differs from the table");

  free_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      (free_rsp |-> busy[free_rsp_tag] && answered[free_rsp_tag]) and
      (free_dat |-> busy[free_dat_tag] && answered[free_dat_tag]))
  else $error("tag freed before its answer");

  two_frees_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_rsp && free_dat |-> free_rsp_tag != free_dat_tag)
  else $error("one tag freed twice in a cycle");

  // An answered request was sent, and a waiting one was not
  answered_after_send :
  assert property (@(posedge clk) disable iff (!rst_n) (busy & answered & ~sent) == '0)
  else $error("answer for a request not sent");

  waiting_not_sent :
  assert property (@(posedge clk) disable iff (!rst_n) (busy & waiting & sent) == '0)
  else $error("request sent ahead of an earlier write of its line");

  write_sent_with_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrt_pick |-> write[wrt_tag] && data_ready[wrt_tag] && accepted[wrt_tag])
  else $error("MemWrite sent before its data or its MemWrAccept");

  request_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_pick |-> busy[req_tag] && !write[req_tag] && !sent[req_tag])
  else $error("MemRead or MemClaim picked twice or for a write");

endmodule
