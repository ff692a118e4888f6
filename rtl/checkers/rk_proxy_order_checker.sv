// Per-line order and recall waits of the device-range proxy, bound into rk_proxy
//
// Requests of one followed line must leave on each link channel in the home's
// order, and none may leave behind a MemWrite of the line that waits for its
// MemWriteDone. Answers reach the home in the order they were kept, and a
// RecallLine leaves only once every answer counted in before its Recall has
// been delivered or dropped. Each assertion is one expression, so the formal
// job proves the same rules.
`include "rk_defs.vh"

module rk_proxy_order_checker #(
    parameter RECALLS = `RK_HOST_RECALLS,
    parameter DEPTH   = 4
) (
    input logic clk,
    input logic rst_n,
    input logic link_down,
    input logic proxy_idle,

    // Home requests
    input logic                       home_valid,
    input logic [   `RK_FAB_OP_W-1:0] home_op,
    input logic [`RK_LINE_ADDR_W-1:0] home_line,
    input logic [     `RK_MASK_W-1:0] home_mask,

    // Link sends
    input logic                       req_valid,
    input logic                       req_ready,
    input logic [   `RK_OPCODE_W-1:0] req_opcode,
    input logic [`RK_LINE_ADDR_W-1:0] req_line,
    input logic [     `RK_MASK_W-1:0] req_mask,
    input logic                       wrt_valid,
    input logic                       wrt_ready,
    input logic [   `RK_OPCODE_W-1:0] wrt_opcode,
    input logic [      `RK_TAG_W-1:0] wrt_tag,
    input logic [`RK_LINE_ADDR_W-1:0] wrt_line,
    input logic [     `RK_MASK_W-1:0] wrt_mask,
    input logic                       wrt_last,

    // Answers kept from the link, with what the home must see of them
    input logic                       rsp_taken,
    input logic                       rsp_kept,
    input logic [`RK_PROXY_TAG_W-1:0] rsp_tag,
    input logic [`RK_LINE_ADDR_W-1:0] rsp_line,
    input logic [   `RK_FAB_OP_W-1:0] rsp_op,
    input logic [      `RK_ERR_W-1:0] rsp_err,
    input logic                       dat_taken,
    input logic                       dat_kept,
    input logic [`RK_LINE_ADDR_W-1:0] dat_line,
    input logic [               15:0] dat_data,

    // Answers delivered to the home
    input logic                       rsp_delivered,
    input logic [`RK_LINE_ADDR_W-1:0] prsp_line,
    input logic [   `RK_FAB_OP_W-1:0] prsp_op,
    input logic [      `RK_ERR_W-1:0] prsp_err,
    input logic                       dat_delivered,
    input logic [`RK_LINE_ADDR_W-1:0] pdat_line,
    input logic [               15:0] pdat_data,

    // Recalls and their RecallLines
    input logic [`RK_SLOT_COUNT_W-1:0] rx_rsp_headers,
    input logic [`RK_SLOT_COUNT_W-1:0] rx_dat_headers,
    input logic                        snp_valid,
    input logic                        snp_ready,
    input logic [    `RK_OPCODE_W-1:0] snp_opcode,
    input logic [       `RK_TAG_W-1:0] snp_tag,
    input logic                        recall_valid,
    input logic [`RK_RECALL_TAG_W-1:0] recall_tag
);

  localparam LINE_W = `RK_LINE_ADDR_W;
  localparam ENTRY_W = $clog2(RECALLS);
  localparam COUNT_W = 16;

  // Link sends. A MemWrite leaves with its first beat, and its second beat
  // follows even across link_down.
  logic wrt_second_reg;

  wire req_send = req_valid && req_ready &&
      (req_opcode == `RK_OP_MEM_READ || req_opcode == `RK_OP_MEM_CLAIM);
  wire wrt_send = wrt_valid && wrt_ready && !wrt_second_reg && (wrt_opcode == `RK_OP_MEM_WRITE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wrt_second_reg <= 1'b0;
    end else if (wrt_valid && wrt_ready) begin
      wrt_second_reg <= !wrt_last;
    end
  end

  // Followed line: its home requests in order. A MemRead or MemClaim leaves
  // the queue when it is sent, a MemWrite once its MemWriteDone is kept. We
  // follow a line only from a moment the proxy holds no request, so no
  // earlier request of it can still be sent, and drop it at link_down, since
  // unanswered requests are sent again after bring-up.
  wire home_known = home_valid &&
      (home_op == `RK_FAB_MEM_RD || home_op == `RK_FAB_MEM_CLAIM || home_op == `RK_FAB_MEM_WR);
  wire home_write = (home_op == `RK_FAB_MEM_WR);
  wire write_done = rsp_kept && (rsp_op == `RK_FAB_MEM_WR_RETIRED);

  logic following_reg;
  logic blocked_reg;
  logic [LINE_W-1:0] line_reg;
  logic [DEPTH-1:0] queued_reg;
  logic [DEPTH-1:0] queued_write_reg;
  logic [DEPTH-1:0] queued_sent_reg;
  logic [`RK_MASK_W-1:0] queued_mask_reg[DEPTH];
  logic [`RK_TAG_W-1:0] queued_tag_reg[DEPTH];

  logic [DEPTH-1:0] queued_next;
  logic [DEPTH-1:0] queued_write_next;
  logic [DEPTH-1:0] queued_sent_next;
  logic [`RK_MASK_W-1:0] queued_mask_next[DEPTH];
  logic [`RK_TAG_W-1:0] queued_tag_next[DEPTH];
  logic req_found;
  logic req_match;
  logic wrt_found;
  logic wrt_match;
  logic overflow;

  wire req_of_line = following_reg && req_send && (req_line == line_reg);
  wire wrt_of_line = following_reg && wrt_send && (wrt_line == line_reg);
  wire home_of_line = home_known && (following_reg ? (home_line == line_reg) :
      (!blocked_reg && proxy_idle));

  // A send takes the oldest request of its channel not yet sent, and no
  // MemWrite that is not done may stand ahead of it
  always_comb begin
    logic [DEPTH-1:0] keep;
    logic [DEPTH-1:0] sent;
    logic [`RK_TAG_W-1:0] tags[DEPTH];
    logic write_ahead;
    integer slot;
    integer fill;

    keep = queued_reg;
    sent = queued_sent_reg;
    req_found = 1'b0;
    req_match = 1'b0;
    wrt_found = 1'b0;
    wrt_match = 1'b0;
    write_ahead = 1'b0;
    for (slot = 0; slot < DEPTH; slot++) begin
      tags[slot] = queued_tag_reg[slot];
      if (queued_reg[slot] && !queued_write_reg[slot] && req_of_line && !req_found) begin
        req_found  = 1'b1;
        req_match  = (queued_mask_reg[slot] == req_mask) && !write_ahead;
        keep[slot] = 1'b0;
      end
      if (queued_reg[slot] && queued_write_reg[slot] && !queued_sent_reg[slot] && wrt_of_line &&
          !wrt_found) begin
        wrt_found  = 1'b1;
        wrt_match  = (queued_mask_reg[slot] == wrt_mask) && !write_ahead;
        sent[slot] = 1'b1;
        tags[slot] = wrt_tag;
      end
      if (queued_reg[slot] && queued_write_reg[slot] && queued_sent_reg[slot] && write_done &&
          queued_tag_reg[slot] == `RK_TAG_W'(rsp_tag)) begin
        keep[slot] = 1'b0;
      end
      if (queued_reg[slot] && queued_write_reg[slot]) begin
        write_ahead = 1'b1;
      end
    end

    queued_next = '0;
    queued_write_next = '0;
    queued_sent_next = '0;
    for (slot = 0; slot < DEPTH; slot++) begin
      queued_mask_next[slot] = '0;
      queued_tag_next[slot]  = '0;
    end
    fill = 0;
    for (slot = 0; slot < DEPTH; slot++) begin
      if (keep[slot]) begin
        queued_next[fill] = 1'b1;
        queued_write_next[fill] = queued_write_reg[slot];
        queued_sent_next[fill] = sent[slot];
        queued_mask_next[fill] = queued_mask_reg[slot];
        queued_tag_next[fill] = tags[slot];
        fill = fill + 1;
      end
    end
    overflow = home_of_line && (fill == DEPTH);
    if (home_of_line && fill < DEPTH) begin
      queued_next[fill] = 1'b1;
      queued_write_next[fill] = home_write;
      queued_mask_next[fill] = home_mask;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      following_reg <= 1'b0;
      blocked_reg   <= 1'b0;
      queued_reg    <= '0;
    end else if (link_down || overflow) begin
      following_reg <= 1'b0;
      blocked_reg   <= 1'b1;
      queued_reg    <= '0;
    end else begin
      following_reg <= |queued_next;
      blocked_reg   <= blocked_reg && !proxy_idle;
      queued_reg    <= queued_next;
    end
  end

  always_ff @(posedge clk) begin
    if (home_of_line && !following_reg) begin
      line_reg <= home_line;
    end
    queued_write_reg <= queued_write_next;
    queued_sent_reg  <= queued_sent_next;
    queued_mask_reg  <= queued_mask_next;
    queued_tag_reg   <= queued_tag_next;
  end

  // Answers on each home channel in the order kept: one followed answer each
  logic [     COUNT_W-1:0] held_rsp_reg;
  logic [     COUNT_W-1:0] held_dat_reg;
  logic                    rsp_token_reg;
  logic [     COUNT_W-1:0] rsp_ahead_reg;
  logic [      LINE_W-1:0] rsp_token_line_reg;
  logic [`RK_FAB_OP_W-1:0] rsp_token_op_reg;
  logic [   `RK_ERR_W-1:0] rsp_token_err_reg;
  logic                    dat_token_reg;
  logic [     COUNT_W-1:0] dat_ahead_reg;
  logic [      LINE_W-1:0] dat_token_line_reg;
  logic [            15:0] dat_token_data_reg;

  wire                     rsp_token_due = rsp_token_reg && rsp_delivered && (rsp_ahead_reg == '0);
  wire                     dat_token_due = dat_token_reg && dat_delivered && (dat_ahead_reg == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_rsp_reg  <= '0;
      held_dat_reg  <= '0;
      rsp_token_reg <= 1'b0;
      dat_token_reg <= 1'b0;
    end else begin
      held_rsp_reg <= held_rsp_reg + COUNT_W'(rsp_kept) - COUNT_W'(rsp_delivered);
      held_dat_reg <= held_dat_reg + COUNT_W'(dat_kept) - COUNT_W'(dat_delivered);

      if (!rsp_token_reg && rsp_kept) begin
        rsp_token_reg <= 1'b1;
        rsp_ahead_reg <= held_rsp_reg - COUNT_W'(rsp_delivered);
      end else if (rsp_token_due) begin
        rsp_token_reg <= 1'b0;
      end else if (rsp_token_reg && rsp_delivered) begin
        rsp_ahead_reg <= rsp_ahead_reg - 1'b1;
      end

      if (!dat_token_reg && dat_kept) begin
        dat_token_reg <= 1'b1;
        dat_ahead_reg <= held_dat_reg - COUNT_W'(dat_delivered);
      end else if (dat_token_due) begin
        dat_token_reg <= 1'b0;
      end else if (dat_token_reg && dat_delivered) begin
        dat_ahead_reg <= dat_ahead_reg - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rsp_token_reg && rsp_kept) begin
      rsp_token_line_reg <= rsp_line;
      rsp_token_op_reg   <= rsp_op;
      rsp_token_err_reg  <= rsp_err;
    end
    if (!dat_token_reg && dat_kept) begin
      dat_token_line_reg <= dat_line;
      dat_token_data_reg <= dat_data;
    end
  end

  // Answers counted in, and delivered or dropped, on each channel. Headers
  // still in the link's receive buffers are lost at link_down, so the count
  // in falls back to the count taken in that cycle and the next.
  logic [COUNT_W-1:0] in_rsp_reg;
  logic [COUNT_W-1:0] in_dat_reg;
  logic [COUNT_W-1:0] taken_rsp_reg;
  logic [COUNT_W-1:0] taken_dat_reg;
  logic [COUNT_W-1:0] out_rsp_reg;
  logic [COUNT_W-1:0] out_dat_reg;
  logic link_down_last_reg;
  logic [COUNT_W-1:0] wait_rsp_reg[RECALLS];
  logic [COUNT_W-1:0] wait_dat_reg[RECALLS];

  wire link_clear = link_down || link_down_last_reg;
  wire [COUNT_W-1:0] taken_rsp_next = taken_rsp_reg + COUNT_W'(rsp_taken);
  wire [COUNT_W-1:0] taken_dat_next = taken_dat_reg + COUNT_W'(dat_taken);
  wire [COUNT_W-1:0] in_rsp_next = link_clear ? taken_rsp_next : in_rsp_reg + COUNT_W'(rx_rsp_headers);
  wire [COUNT_W-1:0] in_dat_next = link_clear ? taken_dat_next : in_dat_reg + COUNT_W'(rx_dat_headers);
  wire recall_taken = snp_valid && snp_ready && (snp_opcode == `RK_OP_RECALL) &&
      (snp_tag[`RK_TAG_W-1:ENTRY_W] == '0);
  wire [ENTRY_W-1:0] snp_entry = snp_tag[ENTRY_W-1:0];
  wire [ENTRY_W-1:0] recall_entry = recall_tag[ENTRY_W-1:0];
  wire [COUNT_W-1:0] rsp_short = wait_rsp_reg[recall_entry] - out_rsp_reg;
  wire [COUNT_W-1:0] dat_short = wait_dat_reg[recall_entry] - out_dat_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_rsp_reg         <= '0;
      in_dat_reg         <= '0;
      taken_rsp_reg      <= '0;
      taken_dat_reg      <= '0;
      out_rsp_reg        <= '0;
      out_dat_reg        <= '0;
      link_down_last_reg <= 1'b0;
      for (int entry = 0; entry < RECALLS; entry++) begin
        wait_rsp_reg[entry] <= '0;
        wait_dat_reg[entry] <= '0;
      end
    end else begin
      in_rsp_reg <= in_rsp_next;
      in_dat_reg <= in_dat_next;
      taken_rsp_reg <= taken_rsp_next;
      taken_dat_reg <= taken_dat_next;
      out_rsp_reg <= out_rsp_reg + COUNT_W'(rsp_delivered) + COUNT_W'(rsp_taken && !rsp_kept);
      out_dat_reg <= out_dat_reg + COUNT_W'(dat_delivered) + COUNT_W'(dat_taken && !dat_kept);
      link_down_last_reg <= link_down;
      if (recall_taken) begin
        wait_rsp_reg[snp_entry] <= in_rsp_next;
        wait_dat_reg[snp_entry] <= in_dat_next;
      end
    end
  end

  // Requests of the followed line on each channel in the home's order, and
  // none behind a MemWrite that is not done
  req_in_line_order :
  assert property (@(posedge clk) !rst_n || !req_of_line || (req_found && req_match))
  else $error("MemRead or MemClaim of line %h out of the home's order", $sampled(line_reg));

  wrt_in_line_order :
  assert property (@(posedge clk) !rst_n || !wrt_of_line || (wrt_found && wrt_match))
  else $error("MemWrite of line %h out of the home's order", $sampled(line_reg));

  // Answers to the home in the order they were kept
  rsp_in_arrival_order :
  assert property (@(posedge clk) !rst_n || !rsp_token_due ||
      (prsp_line == rsp_token_line_reg && prsp_op == rsp_token_op_reg &&
       prsp_err == rsp_token_err_reg))
  else $error("answer to the home out of arrival order");

  dat_in_arrival_order :
  assert property (@(posedge clk) !rst_n || !dat_token_due ||
      (pdat_line == dat_token_line_reg && pdat_data == dat_token_data_reg))
  else $error("MEM_READ data to the home out of arrival order");

  // A RecallLine only after the answers that came in before its Recall
  recall_after_answers :
  assert property (@(posedge clk) !rst_n || !recall_valid ||
      ((rsp_short == '0 || rsp_short[COUNT_W-1]) && (dat_short == '0 || dat_short[COUNT_W-1])))
  else $error("RecallLine for recall %0d before the answers ahead of it", $sampled(recall_tag));

endmodule
