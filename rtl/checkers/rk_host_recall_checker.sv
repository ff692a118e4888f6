// Recall path rules, bound into rk_host_recall
module rk_host_recall_checker #(
    parameter COUNT_W = 10,
    parameter LINES   = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic               issue,
    input logic [  LINES-1:0] issue_outstanding,
    input logic [  LINES-1:0] issue_line_bit,
    input logic [COUNT_W-1:0] issue_dat_wait,
    input logic [COUNT_W-1:0] issue_rsp_wait,
    input logic               done,
    input logic [  LINES-1:0] done_outstanding,
    input logic [  LINES-1:0] done_line_bit,
    input logic               ack,
    input logic [  LINES-1:0] ack_outstanding,
    input logic [  LINES-1:0] ack_issue,
    input logic               dat_delivered,
    input logic               dat_kept,
    input logic [COUNT_W-1:0] held_dat,
    input logic               rsp_delivered,
    input logic               rsp_kept,
    input logic [COUNT_W-1:0] held_rsp,
    input logic               flush_sent,
    input logic               flush_answered,
    input logic [        1:0] flush_owed
);

  // RecallLine only after the answers that came before the Recall went out
  issue_after_answers :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> issue_dat_wait == '0 && issue_rsp_wait == '0)
  else $error("RecallLine sent ahead of an earlier proxy answer");

  issue_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> (issue_outstanding & issue_line_bit) == '0)
  else $error("RecallLine of a line already outstanding");

  done_outstanding_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> (done_outstanding & done_line_bit) != '0)
  else $error("RecallDone for a line not asked for");

  ack_after_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack |-> ack_outstanding == '0 && ack_issue == '0)
  else $error("RecallAck before every line is done");

  // Delivered answers were received first
  dat_count_floor :
  assert property (@(posedge clk) disable iff (!rst_n) dat_delivered |-> held_dat != '0 || dat_kept)
  else $error("MEM_READ delivered with no answer held");

  rsp_count_floor :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_delivered |-> held_rsp != '0 || rsp_kept)
  else $error("answer delivered with no answer held");

  // DevFlushReq count
  flush_owed_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_sent && !flush_answered |-> flush_owed != 2'd3)
  else $error("DevFlushReq sent with three unanswered");

  flush_answer_owed :
  assert property (@(posedge clk) disable iff (!rst_n) flush_answered |-> flush_owed != 2'd0)
  else $error("DevFlushDone with no DevFlushReq unanswered");

endmodule
