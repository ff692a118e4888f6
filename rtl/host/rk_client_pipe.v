// Client cache lookup pipeline
//
// One operation a cycle enters stage 0 (completion, snoop, retried read,
// write or read) and reads the tag and state banks of its set. Stage 1
// compares tags and picks the way, stage 2 decides and writes the state
// banks and reads the data banks, stage 3 takes the data to the answer,
// snoop or writeback queues, and stage 4 writes merged write data back.
// Apart from a read right behind a snoop, two operations on one set never sit
// in stages 1 and 2 together, so every decision sees the state and miss table
// left by the one before it.
`include "rk_defs.vh"

module rk_client_pipe #(
    parameter SETS = 512,
    parameter WR_PTR_W = 4
) (
    input wire clk,
    input wire rst_n,
    input wire link_down,
    output wire [3:0] epoch,

    // ReadSectors
    input  wire                  s_req_valid,
    output wire                  s_req_ready,
    input  wire [`RK_SLOT_W-1:0] s_req_header,

    // Gathered writes
    input  wire                       wr_valid,
    output wire                       wr_take,
    input  wire [       WR_PTR_W-1:0] wr_pointer,
    input  wire [      `RK_TAG_W-1:0] wr_tag,
    input  wire [`RK_LINE_ADDR_W-1:0] wr_line,
    input  wire [     `RK_MASK_W-1:0] wr_mask,
    input  wire [     `RK_MASK_W-1:0] wr_partial,
    input  wire [                3:0] wr_epoch,
    output wire                       wr_rewind_valid,
    output wire [       WR_PTR_W-1:0] wr_rewind_pointer,
    output wire                       wr_release,
    output wire                       wr_read_valid,
    output wire [       WR_PTR_W-1:0] wr_read_pointer,
    input  wire [ `RK_LINE_BYTES-1:0] wr_enables,
    input  wire [     `RK_LINE_W-1:0] wr_data,

    // Snoops
    input  wire                       s_csnp_valid,
    output wire                       s_csnp_ready,
    input  wire [   `RK_FAB_OP_W-1:0] s_csnp_op,
    input  wire [  `RK_FAB_TXN_W-1:0] s_csnp_txn,
    input  wire [`RK_LINE_ADDR_W-1:0] s_csnp_line,

    // Miss table
    output wire                         mshr_cam_valid,
    output wire [  `RK_LINE_ADDR_W-1:0] mshr_cam_line,
    input  wire                         mshr_match_any,
    input  wire                         mshr_match_write,
    input  wire                         mshr_match_issued,
    input  wire                         mshr_match_full,
    input  wire [       `RK_MASK_W-1:0] mshr_match_fetch,
    input  wire                         mshr_free_any,
    input  wire [`RK_CLIENT_MSHR_W-1:0] mshr_free_index,
    output wire                         mshr_alloc_valid,
    output wire                         mshr_alloc_write,
    output wire [  `RK_LINE_ADDR_W-1:0] mshr_alloc_line,
    output wire [                  2:0] mshr_alloc_way,
    output wire                         mshr_alloc_present,
    output wire [       `RK_MASK_W-1:0] mshr_alloc_fetch,
    output wire [       `RK_MASK_W-1:0] mshr_alloc_held_valid,
    output wire [       `RK_MASK_W-1:0] mshr_alloc_held_dirty,
    output wire                         mshr_attach_valid,
    output wire [       `RK_MASK_W-1:0] mshr_attach_fetch,
    output wire [        `RK_TAG_W-1:0] mshr_waiter_tag,
    output wire [       `RK_MASK_W-1:0] mshr_waiter_mask,
    output wire [                  3:0] mshr_waiter_epoch,
    output wire                         mshr_snoop_update_valid,
    output wire                         mshr_snoop_update_invalid,
    input  wire                         mshr_complete_valid,
    output wire                         mshr_complete_take,
    input  wire [`RK_CLIENT_MSHR_W-1:0] mshr_complete_index,
    input  wire [  `RK_LINE_ADDR_W-1:0] mshr_complete_line,
    input  wire [                  2:0] mshr_complete_way,
    input  wire                         mshr_complete_write,
    input  wire                         mshr_complete_present,
    input  wire                         mshr_complete_error,
    input  wire [      `RK_MOESI_W-1:0] mshr_complete_state,
    input  wire [      4*`RK_TAG_W-1:0] mshr_complete_waiter_tags,
    input  wire [     4*`RK_MASK_W-1:0] mshr_complete_waiter_masks,
    input  wire [                 15:0] mshr_complete_waiter_epochs,
    input  wire [                  3:0] mshr_complete_waiter_valid,
    output wire [`RK_CLIENT_MSHR_W-1:0] mshr_retire_index,
    input  wire [       `RK_MASK_W-1:0] mshr_retire_held_valid,
    input  wire [       `RK_MASK_W-1:0] mshr_retire_held_dirty,
    input  wire [       `RK_MASK_W-1:0] mshr_retire_fill_written,
    input  wire [       `RK_MASK_W-1:0] mshr_retire_fill_dirty,
    output wire                         mshr_retire_valid,
    output wire                         mshr_retire_ack,
    input  wire                         mshr_retire_event,

    // Fill writes into the data banks
    input  wire [               1:0] fill_write_valid,
    output wire [               1:0] fill_write_grant,
    input  wire [2*$clog2(SETS)-1:0] fill_write_set,
    input  wire [               5:0] fill_write_way,
    input  wire [    `RK_MASK_W-1:0] fill_write_banks,
    input  wire [    `RK_LINE_W-1:0] fill_write_data,

    // Writeback buffer
    output wire                       wb_cam_valid,
    output wire [`RK_LINE_ADDR_W-1:0] wb_cam_line,
    input  wire                       wb_match_any,
    input  wire [                4:0] wb_match_index,
    input  wire [     `RK_MASK_W-1:0] wb_match_dirty,
    input  wire                       wb_free_any,
    input  wire [                4:0] wb_free_index,
    output wire                       wb_alloc_valid,
    output wire [`RK_LINE_ADDR_W-1:0] wb_alloc_line,
    output wire [     `RK_MASK_W-1:0] wb_alloc_dirty,
    output wire                       wb_data_write_valid,
    output wire [                4:0] wb_data_write_index,
    output wire [     `RK_LINE_W-1:0] wb_data_write,
    output wire                       wb_snoop_read_valid,
    output wire [                4:0] wb_snoop_read_index,
    input  wire [     `RK_LINE_W-1:0] wb_snoop_read_data,
    input  wire                       wb_free_event,

    // Answer queue
    output wire                       ans_push_valid,
    output wire [                1:0] ans_push_kind,
    output wire [      `RK_ERR_W-1:0] ans_push_err,
    output wire [`RK_LINE_ADDR_W-1:0] ans_push_line,
    output wire [     `RK_LINE_W-1:0] ans_push_data,
    output wire [    4*`RK_TAG_W-1:0] ans_push_tags,
    output wire [   4*`RK_MASK_W-1:0] ans_push_masks,
    output wire [               15:0] ans_push_epochs,
    output wire [                3:0] ans_push_waiters,
    input  wire [                3:0] ans_count,

    // Fabric responses (SnpResp, CompAck) and snoop data
    output wire                       crsp_push_valid,
    output wire [   `RK_FAB_OP_W-1:0] crsp_push_op,
    output wire [  `RK_FAB_TXN_W-1:0] crsp_push_txn,
    output wire [`RK_LINE_ADDR_W-1:0] crsp_push_line,
    output wire [    `RK_MOESI_W-1:0] crsp_push_state,
    output wire                       crsp_push_data,
    input  wire [                2:0] crsp_count,
    output wire                       sdat_push_valid,
    output wire [  `RK_FAB_TXN_W-1:0] sdat_push_txn,
    output wire [`RK_LINE_ADDR_W-1:0] sdat_push_line,
    output wire [     `RK_MASK_W-1:0] sdat_push_mask,
    output wire [     `RK_LINE_W-1:0] sdat_push_data,
    input  wire [                1:0] sdat_count,

    output wire stat_hit,
    output wire stat_miss,
    output wire stat_snoop,
    output wire stat_writeback
);

  localparam SET_W = $clog2(SETS);
  localparam TAG_W = `RK_LINE_ADDR_W - SET_W;
  localparam WAYS = `RK_CLIENT_WAYS;
  localparam ENTRY_W = 20;
  localparam SLOTS = `RK_CLIENT_MSHRS;
  localparam SLOT_DATA_W = `RK_TAG_W + 4 + `RK_LINE_BYTES + `RK_LINE_W;
  localparam ANS_DEPTH = 8;
  localparam CRSP_DEPTH = 4;
  localparam SDAT_DEPTH = 2;
  localparam RETRY_DEPTH = 4;
  localparam RETRY_W = `RK_LINE_ADDR_W + `RK_TAG_W + `RK_MASK_W + 4;
  localparam [3:0] RETRY_WAKE_BUDGET = 4'd6;
  localparam integer LAST_SET_VALUE = SETS - 1;
  localparam [SET_W-1:0] LAST_SET = LAST_SET_VALUE[SET_W-1:0];

  // Operations
  localparam [2:0] OP_NONE = 3'd0;
  localparam [2:0] OP_READ = 3'd1;
  localparam [2:0] OP_WRITE = 3'd2;
  localparam [2:0] OP_SNOOP = 3'd3;
  localparam [2:0] OP_COMPLETE = 3'd4;

  // Answer kinds
  localparam [1:0] KIND_DATA = 2'd0;
  localparam [1:0] KIND_READ_ERROR = 2'd1;
  localparam [1:0] KIND_WRITE_DONE = 2'd2;

  // State entry fields
  localparam BUSY_BIT = 19;
  localparam STATE_HI = 18;
  localparam STATE_LO = 16;
  localparam VALID_HI = 15;
  localparam VALID_LO = 8;
  localparam DIRTY_HI = 7;
  localparam DIRTY_LO = 0;

  integer way;

  // Link epoch: answers to requests from before a link down are dropped
  reg [3:0] epoch_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_reg <= 4'd0;
    end else if (link_down) begin
      epoch_reg <= epoch_reg + 4'd1;
    end
  end

  assign epoch = epoch_reg;

  // State bank initialization after reset
  reg             init_active_reg;
  reg [SET_W-1:0] init_set_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_active_reg <= 1'b1;
      init_set_reg    <= {SET_W{1'b0}};
    end else if (init_active_reg) begin
      init_set_reg <= init_set_reg + 1'b1;
      if (init_set_reg == LAST_SET) begin
        init_active_reg <= 1'b0;
      end
    end
  end

  // Pipeline registers
  reg s1_valid_reg;
  reg [2:0] s1_op_reg;
  reg [`RK_LINE_ADDR_W-1:0] s1_line_reg;
  reg [`RK_MASK_W-1:0] s1_mask_reg;
  reg [`RK_TAG_W-1:0] s1_tag_reg;
  reg [3:0] s1_epoch_reg;
  reg s1_snoop_invalid_reg;
  reg s1_behind_snoop_reg;
  reg [`RK_CLIENT_MSHR_W-1:0] s1_mshr_reg;
  reg [2:0] s1_way_reg;
  reg s1_write_reg;
  reg s1_present_reg;
  reg s1_error_reg;
  reg [`RK_MOESI_W-1:0] s1_state_reg;
  reg [WR_PTR_W-1:0] s1_wr_pointer_reg;
  reg [`RK_MASK_W-1:0] s1_partial_reg;
  reg [1:0] s1_generation_reg;

  reg s2_valid_reg;
  reg [2:0] s2_op_reg;
  reg [`RK_LINE_ADDR_W-1:0] s2_line_reg;
  reg [`RK_MASK_W-1:0] s2_mask_reg;
  reg [`RK_TAG_W-1:0] s2_tag_reg;
  reg [3:0] s2_epoch_reg;
  reg s2_snoop_invalid_reg;
  reg s2_behind_snoop_reg;
  reg [`RK_CLIENT_MSHR_W-1:0] s2_mshr_reg;
  reg s2_write_reg;
  reg s2_present_reg;
  reg s2_error_reg;
  reg [`RK_MOESI_W-1:0] s2_state_reg;
  reg [WR_PTR_W-1:0] s2_wr_pointer_reg;
  reg [`RK_MASK_W-1:0] s2_partial_reg;
  reg [1:0] s2_generation_reg;
  reg s2_progress_reg;
  reg [2:0] s2_way_reg;
  reg s2_way_found_reg;
  reg s2_hit_reg;
  reg [ENTRY_W-1:0] s2_entry_reg;
  reg [TAG_W-1:0] s2_old_tag_reg;
  reg [4*`RK_TAG_W-1:0] s2_waiter_tags_reg;
  reg [4*`RK_MASK_W-1:0] s2_waiter_masks_reg;
  reg [15:0] s2_waiter_epochs_reg;
  reg [3:0] s2_waiter_valid_reg;

  wire [SET_W-1:0] s1_set = s1_line_reg[SET_W-1:0];
  wire [SET_W-1:0] s2_set = s2_line_reg[SET_W-1:0];
  wire s2_merge_op = s2_valid_reg &&
      ((s2_op_reg == OP_WRITE) || ((s2_op_reg == OP_COMPLETE) && s2_write_reg));

  // Stage 0: retry queue of reads that must wait
  wire retry_valid;
  wire retry_ready_unused;
  wire [RETRY_W-1:0] retry_head;
  wire [2:0] retry_count;
  wire retry_push;
  wire [RETRY_W-1:0] retry_push_data;
  wire retry_pop;
  reg [3:0] retry_budget_reg;
  wire [`RK_LINE_ADDR_W-1:0] retry_line;
  wire [`RK_TAG_W-1:0] retry_tag;
  wire [`RK_MASK_W-1:0] retry_mask;
  wire [3:0] retry_epoch;

  rk_fifo #(
      .WIDTH(RETRY_W),
      .DEPTH(RETRY_DEPTH)
  ) u_retry_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(retry_push),
      .s_ready(retry_ready_unused),
      .s_data (retry_push_data),
      .m_valid(retry_valid),
      .m_ready(retry_pop),
      .m_data (retry_head),
      .count  (retry_count)
  );

  assign {retry_line, retry_tag, retry_mask, retry_epoch} = retry_head;

  // Progress elsewhere lets the waiting reads try again
  wire progress_event = mshr_retire_event || wb_free_event;

  always @(posedge clk) begin
    if (!rst_n) begin
      retry_budget_reg <= 4'd0;
    end else if (progress_event) begin
      retry_budget_reg <= RETRY_WAKE_BUDGET;
    end else if (retry_pop && (retry_budget_reg != 4'd0)) begin
      retry_budget_reg <= retry_budget_reg - 4'd1;
    end
  end

  // Writes in flight. A write that must wait sends itself and every younger
  // write back to the intake; the generation count marks the younger ones dead.
  reg [1:0] write_generation_reg;
  reg       write_wait_reg;

  // Stage 0: room in the queues for what the operations in flight may push
  wire s1_ans = s1_valid_reg && (s1_op_reg != OP_SNOOP);
  wire s2_ans = s2_valid_reg && (s2_op_reg != OP_SNOOP);
  reg s3_ans_reg;
  wire [3:0] ans_in_flight = {3'd0, s1_ans} + {3'd0, s2_ans} + {3'd0, s3_ans_reg};
  wire ans_room = (ans_count + ans_in_flight) < ANS_DEPTH;

  wire s1_crsp = s1_valid_reg && ((s1_op_reg == OP_SNOOP) || (s1_op_reg == OP_COMPLETE));
  wire s2_crsp = s2_valid_reg && ((s2_op_reg == OP_SNOOP) || (s2_op_reg == OP_COMPLETE));
  reg s3_crsp_reg;
  wire [2:0] crsp_in_flight = {2'd0, s1_crsp} + {2'd0, s2_crsp} + {2'd0, s3_crsp_reg};
  wire crsp_room = ({1'b0, crsp_count} + {1'b0, crsp_in_flight}) < CRSP_DEPTH;

  wire s1_snoop = s1_valid_reg && (s1_op_reg == OP_SNOOP);
  wire s2_snoop = s2_valid_reg && (s2_op_reg == OP_SNOOP);
  reg s3_snoop_reg;
  wire [2:0] sdat_in_flight = {2'd0, s1_snoop} + {2'd0, s2_snoop} + {2'd0, s3_snoop_reg};
  wire sdat_room = ({1'b0, sdat_count} + sdat_in_flight) < SDAT_DEPTH;

  wire s1_read = s1_valid_reg && (s1_op_reg == OP_READ);
  wire s2_read = s2_valid_reg && (s2_op_reg == OP_READ);
  wire retry_room = (retry_count + {2'd0, s1_read} + {2'd0, s2_read}) < RETRY_DEPTH;

  // Stage 0: set interlock
  wire [`RK_LINE_ADDR_W-1:0] req_line = s_req_header[`RK_HDR_LINE];
  wire set_busy_complete = (s1_valid_reg && (s1_set == mshr_complete_line[SET_W-1:0])) ||
      (s2_valid_reg && (s2_set == mshr_complete_line[SET_W-1:0]));
  wire set_busy_snoop = (s1_valid_reg && (s1_set == s_csnp_line[SET_W-1:0])) ||
      (s2_valid_reg && (s2_set == s_csnp_line[SET_W-1:0]));
  // A read may follow a snoop of its set closely. It then decides on the
  // state from before the snoop, which is right for a hit, and any other
  // outcome goes to the retry queue. This keeps snoops from stalling hits.
  wire s1_not_snoop = s1_valid_reg && (s1_op_reg != OP_SNOOP);
  wire s2_not_snoop = s2_valid_reg && (s2_op_reg != OP_SNOOP);
  wire set_busy_retry = (s1_not_snoop && (s1_set == retry_line[SET_W-1:0])) ||
      (s2_not_snoop && (s2_set == retry_line[SET_W-1:0]));
  wire behind_snoop_retry = (s1_snoop && (s1_set == retry_line[SET_W-1:0])) ||
      (s2_snoop && (s2_set == retry_line[SET_W-1:0]));
  wire set_busy_write = (s1_valid_reg && (s1_set == wr_line[SET_W-1:0])) ||
      (s2_valid_reg && (s2_set == wr_line[SET_W-1:0]));
  wire set_busy_read = (s1_not_snoop && (s1_set == req_line[SET_W-1:0])) ||
      (s2_not_snoop && (s2_set == req_line[SET_W-1:0]));
  wire behind_snoop_read = (s1_snoop && (s1_set == req_line[SET_W-1:0])) ||
      (s2_snoop && (s2_set == req_line[SET_W-1:0]));

  wire unused_req_fields = &{1'b0, s_req_header[`RK_SLOT_W-1:`RK_HDR_PARTIAL], s_req_header[31:28],
                             s_req_header[`RK_HDR_ERR], s_req_header[`RK_HDR_OPCODE]};
  wire open_slot = !init_active_reg && !s2_merge_op;
  // A write may enter behind a merge; it checks its own bank reads in stage 2
  wire write_slot = !init_active_reg;

  wire complete_ok = open_slot && mshr_complete_valid && ans_room && crsp_room && !set_busy_complete;
  wire snoop_ok = open_slot && s_csnp_valid && crsp_room && sdat_room && !set_busy_snoop;
  // A retried read frees its own entry, so it needs one place less
  wire retry_ok = open_slot && retry_valid && (retry_budget_reg != 4'd0) && ans_room &&
      ((retry_count + {2'd0, s1_read} + {2'd0, s2_read}) <= RETRY_DEPTH) &&
      !set_busy_retry;
  // A write whose partial sectors the merge in stage 2 will write back waits
  // a cycle here rather than go round again from stage 2
  wire s2_write_op = s2_valid_reg && (s2_op_reg == OP_WRITE);
  wire s2_complete_merge = s2_valid_reg && (s2_op_reg == OP_COMPLETE) && s2_write_reg;
  wire write_bank_busy = (s2_write_op && ((wr_partial & s2_mask_reg) != {`RK_MASK_W{1'b0}})) ||
      (s2_complete_merge && (wr_partial != {`RK_MASK_W{1'b0}}));
  wire write_ok = write_slot && wr_valid && !write_wait_reg && ans_room && !set_busy_write &&
      !write_bank_busy;
  wire read_ok = open_slot && s_req_valid && ans_room && retry_room && !set_busy_read;

  // Writes and reads take turns when both can go
  reg write_turn_reg;
  wire take_complete = complete_ok;
  wire take_snoop = !take_complete && snoop_ok;
  wire take_retry = !take_complete && !take_snoop && retry_ok;
  wire fresh_slot = !take_complete && !take_snoop && !take_retry;
  wire take_write = fresh_slot && write_ok && (write_turn_reg || !read_ok);
  wire take_read = fresh_slot && read_ok && !take_write;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_turn_reg <= 1'b0;
    end else if (take_write) begin
      write_turn_reg <= 1'b0;
    end else if (take_read) begin
      write_turn_reg <= 1'b1;
    end
  end

  assign mshr_complete_take = take_complete;
  assign s_csnp_ready = take_snoop;
  assign retry_pop = take_retry;
  assign s_req_ready = take_read;

  // Stage 0 operation
  reg [                2:0] s0_op;
  reg [`RK_LINE_ADDR_W-1:0] s0_line;
  reg [     `RK_MASK_W-1:0] s0_mask;
  reg [      `RK_TAG_W-1:0] s0_tag;
  reg [                3:0] s0_epoch;

  always @(*) begin
    s0_op = OP_NONE;
    s0_line = req_line;
    s0_mask = s_req_header[`RK_HDR_MASK];
    s0_tag = s_req_header[`RK_HDR_TAG];
    s0_epoch = epoch_reg;
    if (take_complete) begin
      s0_op   = OP_COMPLETE;
      s0_line = mshr_complete_line;
    end else if (take_snoop) begin
      s0_op   = OP_SNOOP;
      s0_line = s_csnp_line;
      s0_tag  = {{(`RK_TAG_W - `RK_FAB_TXN_W) {1'b0}}, s_csnp_txn};
    end else if (take_retry) begin
      s0_op = OP_READ;
      s0_line = retry_line;
      s0_mask = retry_mask;
      s0_tag = retry_tag;
      s0_epoch = retry_epoch;
    end else if (take_write) begin
      s0_op = OP_WRITE;
      s0_line = wr_line;
      s0_mask = wr_mask;
      s0_tag = wr_tag;
      s0_epoch = wr_epoch;
    end else if (take_read) begin
      s0_op = OP_READ;
    end
  end

  wire             s0_valid = (s0_op != OP_NONE);
  wire [SET_W-1:0] s0_set = s0_line[SET_W-1:0];
  wire [TAG_W-1:0] s0_line_tag = s0_line[`RK_LINE_ADDR_W-1:SET_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s1_op_reg    <= OP_NONE;
    end else begin
      s1_valid_reg <= s0_valid;
      s1_op_reg    <= s0_op;
    end
  end

  always @(posedge clk) begin
    if (s0_valid) begin
      s1_line_reg <= s0_line;
      s1_mask_reg <= s0_mask;
      s1_tag_reg <= s0_tag;
      s1_epoch_reg <= s0_epoch;
      s1_snoop_invalid_reg <= (s_csnp_op == `RK_FAB_SNP_INVALID);
      s1_behind_snoop_reg <= (take_read && behind_snoop_read) || (take_retry && behind_snoop_retry);
      s1_mshr_reg <= mshr_complete_index;
      s1_way_reg <= mshr_complete_way;
      s1_write_reg <= take_complete ? mshr_complete_write : take_write;
      s1_present_reg <= mshr_complete_present;
      // Only a completion may carry the error of the entry on offer
      s1_error_reg <= take_complete && mshr_complete_error;
      s1_state_reg <= mshr_complete_state;
      s1_wr_pointer_reg <= wr_pointer;
      s1_partial_reg <= wr_partial;
      s1_generation_reg <= write_generation_reg;
    end
  end

  // Tag banks: read by every lookup, written by a completion in its own slot
  wire [TAG_W-1:0] tag_read[0:WAYS-1];
  wire tag_write = take_complete && !mshr_complete_error;

  genvar bank;
  generate
    for (bank = 0; bank < WAYS; bank = bank + 1) begin : g_tag
      rk_ram_sp #(
          .WIDTH(TAG_W),
          .DEPTH(SETS)
      ) u_tag_ram (
          .clk  (clk),
          .en   (s0_valid && (!tag_write || (mshr_complete_way == bank))),
          .we   (tag_write),
          .addr (s0_set),
          .wdata(s0_line_tag),
          .rdata(tag_read[bank])
      );
    end
  endgenerate

  // State banks: read in stage 0, written in stage 2 beside the next lookup
  wire [ENTRY_W-1:0] state_read        [0:WAYS-1];
  reg                state_write;
  reg  [ENTRY_W-1:0] state_write_entry;

  generate
    for (bank = 0; bank < WAYS; bank = bank + 1) begin : g_state
      rk_ram_1r1w #(
          .WIDTH(ENTRY_W),
          .DEPTH(SETS)
      ) u_state_ram (
          .clk    (clk),
          .wr_en  (init_active_reg || (state_write && (s2_way_reg == bank))),
          .wr_addr(init_active_reg ? init_set_reg : s2_set),
          .wr_data(init_active_reg ? {ENTRY_W{1'b0}} : state_write_entry),
          .rd_en  (s0_valid),
          .rd_addr(s0_set),
          .rd_data(state_read[bank])
      );
    end
  endgenerate

  // Stage 1: tag compare and way choice
  reg [WAYS-1:0] hit_vector;
  reg [WAYS-1:0] free_vector;
  reg [WAYS-1:0] open_vector;
  reg [     2:0] hit_way;
  reg [     2:0] victim_way;
  reg            victim_found;
  reg [     2:0] victim_pointer_reg;
  reg [     2:0] candidate;
  reg [     2:0] chosen_way;

  always @(*) begin
    for (way = 0; way < WAYS; way = way + 1) begin
      hit_vector[way] = (tag_read[way] == s1_line_reg[`RK_LINE_ADDR_W-1:SET_W]) &&
          (state_read[way][STATE_HI:STATE_LO] != `RK_MOESI_I);
      free_vector[way] = (state_read[way][STATE_HI:STATE_LO] == `RK_MOESI_I) &&
          !state_read[way][BUSY_BIT];
      open_vector[way] = !state_read[way][BUSY_BIT];
    end
    hit_way = 3'd0;
    for (way = 0; way < WAYS; way = way + 1) begin
      if (hit_vector[way]) begin
        hit_way = hit_way | way[2:0];
      end
    end

    // First free way, else the first open way from the rotating pointer
    victim_way   = 3'd0;
    victim_found = 1'b0;
    for (way = WAYS - 1; way >= 0; way = way - 1) begin
      candidate = victim_pointer_reg + way[2:0];
      if (open_vector[candidate]) begin
        victim_way   = candidate;
        victim_found = 1'b1;
      end
    end
    for (way = WAYS - 1; way >= 0; way = way - 1) begin
      if (free_vector[way]) begin
        victim_way = way[2:0];
      end
    end

    if (s1_op_reg == OP_COMPLETE) begin
      chosen_way = s1_way_reg;
    end else if (hit_vector != {WAYS{1'b0}}) begin
      chosen_way = hit_way;
    end else begin
      chosen_way = victim_way;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      victim_pointer_reg <= 3'd0;
    end else if (mshr_alloc_valid) begin
      victim_pointer_reg <= victim_pointer_reg + 3'd1;
    end
  end

  assign mshr_cam_valid = s1_valid_reg;
  assign mshr_cam_line = s1_line_reg;
  assign wb_cam_valid = s1_valid_reg;
  assign wb_cam_line = s1_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
      s2_op_reg    <= OP_NONE;
    end else begin
      s2_valid_reg <= s1_valid_reg;
      s2_op_reg    <= s1_op_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_line_reg <= s1_line_reg;
      s2_mask_reg <= s1_mask_reg;
      s2_tag_reg <= s1_tag_reg;
      s2_epoch_reg <= s1_epoch_reg;
      s2_snoop_invalid_reg <= s1_snoop_invalid_reg;
      s2_behind_snoop_reg <= s1_behind_snoop_reg;
      s2_mshr_reg <= s1_mshr_reg;
      s2_write_reg <= s1_write_reg;
      s2_present_reg <= s1_present_reg;
      s2_error_reg <= s1_error_reg;
      s2_state_reg <= s1_state_reg;
      s2_wr_pointer_reg <= s1_wr_pointer_reg;
      s2_partial_reg <= s1_partial_reg;
      s2_generation_reg <= s1_generation_reg;
      s2_progress_reg <= progress_event;
      s2_way_reg <= chosen_way;
      s2_way_found_reg     <= (s1_op_reg == OP_COMPLETE) || (hit_vector != {WAYS{1'b0}}) ||
          victim_found;
      s2_hit_reg <= (hit_vector != {WAYS{1'b0}});
      s2_entry_reg <= state_read[chosen_way];
      s2_old_tag_reg <= tag_read[chosen_way];
      s2_waiter_tags_reg <= mshr_complete_waiter_tags;
      s2_waiter_masks_reg <= mshr_complete_waiter_masks;
      s2_waiter_epochs_reg <= mshr_complete_waiter_epochs;
      s2_waiter_valid_reg <= mshr_complete_waiter_valid;
    end
  end

  // Stage 2: decision
  wire [`RK_MASK_W-1:0] data_write_banks;
  wire [`RK_MOESI_W-1:0] entry_state = s2_entry_reg[STATE_HI:STATE_LO];
  wire [`RK_MASK_W-1:0] entry_valid = s2_entry_reg[VALID_HI:VALID_LO];
  wire [`RK_MASK_W-1:0] entry_dirty = s2_entry_reg[DIRTY_HI:DIRTY_LO];
  wire entry_busy = s2_entry_reg[BUSY_BIT];
  wire [`RK_MASK_W-1:0] entry_dirty_valid = entry_valid & entry_dirty;
  wire                   victim_dirty = !s2_hit_reg && (entry_state != `RK_MOESI_I) &&
      (entry_dirty_valid != {`RK_MASK_W{1'b0}});
  wire owned = (entry_state == `RK_MOESI_M) || (entry_state == `RK_MOESI_E);
  wire is_read = s2_valid_reg && (s2_op_reg == OP_READ);
  wire is_write = s2_valid_reg && (s2_op_reg == OP_WRITE) &&
      (s2_generation_reg == write_generation_reg);
  wire is_snoop = s2_valid_reg && (s2_op_reg == OP_SNOOP);
  wire is_complete = s2_valid_reg && (s2_op_reg == OP_COMPLETE);

  // Write data of a write miss waits beside its miss entry
  reg [`RK_MASK_W-1:0] slot_mask_reg[0:SLOTS-1];
  wire [`RK_CLIENT_MSHR_W-1:0] slot_free = mshr_free_index;

  // Room for a new miss: an entry, a way, and a buffer slot for a dirty victim
  wire miss_room = mshr_free_any && s2_way_found_reg && (!victim_dirty || wb_free_any);

  wire read_hit = is_read && s2_hit_reg && ((s2_mask_reg & ~entry_valid) == {`RK_MASK_W{1'b0}});
  wire read_attach = is_read && !read_hit && !s2_behind_snoop_reg && mshr_match_any &&
      !mshr_match_write &&
      !mshr_match_full &&
      (!mshr_match_issued || ((s2_mask_reg & ~mshr_match_fetch) == {`RK_MASK_W{1'b0}}));
  wire read_alloc = is_read && !read_hit && !s2_behind_snoop_reg && !mshr_match_any &&
      !wb_match_any && miss_room;
  wire read_retry = is_read && !read_hit && !read_attach && !read_alloc;

  // A write with no byte to write is done at once
  wire write_empty = is_write && (s2_mask_reg == {`RK_MASK_W{1'b0}});
  wire write_blocked = mshr_match_any || wb_match_any || write_empty;
  // A write reads the sectors it writes in part, or a dirty victim. Where that
  // meets the stage 4 write of the merge two ahead, it goes round again.
  wire [`RK_MASK_W-1:0] write_read_banks = s2_partial_reg |
      (victim_dirty ? entry_dirty_valid : {`RK_MASK_W{1'b0}});
  wire write_conflict = (write_read_banks & data_write_banks) != {`RK_MASK_W{1'b0}};
  wire write_merge = is_write && !write_blocked && !write_conflict && s2_hit_reg && owned &&
      ((s2_partial_reg & ~entry_valid) == {`RK_MASK_W{1'b0}});
  wire write_alloc = is_write && !write_blocked && !write_conflict && !write_merge && miss_room;
  wire write_wait = is_write && !write_empty && !write_merge && !write_alloc;
  // Progress since the write was taken may already have cleared its way
  wire write_sleep = write_wait && !write_conflict && !s2_progress_reg && !progress_event;

  wire alloc = read_alloc || write_alloc;
  wire wb_alloc = alloc && victim_dirty;

  wire snoop_hit = is_snoop && s2_hit_reg;
  wire snoop_from_buffer = is_snoop && !s2_hit_reg && wb_match_any;
  reg [`RK_MOESI_W-1:0] snoop_state;
  reg [`RK_MOESI_W-1:0] entry_state_after_snoop;

  always @(*) begin
    entry_state_after_snoop = entry_state;
    if (s2_snoop_invalid_reg) begin
      entry_state_after_snoop = `RK_MOESI_I;
    end else if (entry_state == `RK_MOESI_M) begin
      entry_state_after_snoop = `RK_MOESI_O;
    end else if (entry_state == `RK_MOESI_E) begin
      entry_state_after_snoop = `RK_MOESI_S;
    end
    snoop_state = snoop_hit ? entry_state_after_snoop : `RK_MOESI_I;
  end

  wire [`RK_MASK_W-1:0] snoop_data_mask = snoop_hit ? entry_dirty_valid :
      (snoop_from_buffer ? wb_match_dirty : {`RK_MASK_W{1'b0}});

  // Completion: the fill lands under the state the home gave
  wire [`RK_MASK_W-1:0] filled_valid = mshr_retire_held_valid | mshr_retire_fill_written;
  wire [`RK_MASK_W-1:0] filled_dirty = (mshr_retire_held_dirty & mshr_retire_held_valid) |
      mshr_retire_fill_dirty;
  wire [`RK_MASK_W-1:0] slot_mask = slot_mask_reg[s2_mshr_reg];
  wire complete_ok_fill = is_complete && !s2_error_reg;
  // After an error Comp the line keeps the state it had
  wire [`RK_MOESI_W-1:0] complete_line_state = !s2_error_reg ? s2_state_reg :
      (s2_present_reg ? entry_state : `RK_MOESI_I);

  always @(*) begin
    state_write = 1'b0;
    state_write_entry = s2_entry_reg;
    if (read_alloc || write_alloc) begin
      state_write = 1'b1;
      if (s2_hit_reg) begin
        state_write_entry[BUSY_BIT] = 1'b1;
      end else begin
        state_write_entry = {1'b1, `RK_MOESI_I, {`RK_MASK_W{1'b0}}, {`RK_MASK_W{1'b0}}};
      end
    end else if (write_merge) begin
      state_write = 1'b1;
      state_write_entry = {
        entry_busy, `RK_MOESI_M, entry_valid | s2_mask_reg, entry_dirty | s2_mask_reg
      };
    end else if (snoop_hit) begin
      state_write = 1'b1;
      if (s2_snoop_invalid_reg) begin
        state_write_entry = {entry_busy, `RK_MOESI_I, {`RK_MASK_W{1'b0}}, {`RK_MASK_W{1'b0}}};
      end else begin
        state_write_entry[STATE_HI:STATE_LO] = entry_state_after_snoop;
      end
    end else if (is_complete) begin
      state_write = 1'b1;
      if (s2_error_reg) begin
        if (s2_present_reg) begin
          state_write_entry[BUSY_BIT] = 1'b0;
        end else begin
          state_write_entry = {1'b0, `RK_MOESI_I, {`RK_MASK_W{1'b0}}, {`RK_MASK_W{1'b0}}};
        end
      end else if (s2_write_reg) begin
        state_write_entry = {1'b0, `RK_MOESI_M, filled_valid | slot_mask, filled_dirty | slot_mask};
      end else begin
        state_write_entry = {1'b0, s2_state_reg, filled_valid, filled_dirty};
      end
    end
  end

  // Miss table updates
  assign mshr_alloc_valid = alloc;
  assign mshr_alloc_write = is_write;
  assign mshr_alloc_line = s2_line_reg;
  assign mshr_alloc_way = s2_way_reg;
  assign mshr_alloc_present = s2_hit_reg;
  assign mshr_alloc_fetch = is_write ? s2_partial_reg : s2_mask_reg;
  assign mshr_alloc_held_valid = s2_hit_reg ? entry_valid : {`RK_MASK_W{1'b0}};
  assign mshr_alloc_held_dirty = s2_hit_reg ? entry_dirty : {`RK_MASK_W{1'b0}};
  assign mshr_attach_valid = read_attach;
  assign mshr_attach_fetch = mshr_match_issued ? {`RK_MASK_W{1'b0}} : s2_mask_reg;
  assign mshr_waiter_tag = s2_tag_reg;
  assign mshr_waiter_mask = s2_mask_reg;
  assign mshr_waiter_epoch = s2_epoch_reg;
  assign mshr_snoop_update_valid = is_snoop && mshr_match_any;
  assign mshr_snoop_update_invalid = s2_snoop_invalid_reg;
  assign mshr_retire_valid = is_complete;
  assign mshr_retire_ack = is_complete;
  assign mshr_retire_index = s2_mshr_reg;

  // Writeback buffer updates
  assign wb_alloc_valid = wb_alloc;
  assign wb_alloc_line = {s2_old_tag_reg, s2_set};
  assign wb_alloc_dirty = entry_dirty_valid;
  assign wb_snoop_read_valid = snoop_from_buffer;
  assign wb_snoop_read_index = wb_match_index;

  // Retry queue
  assign retry_push = read_retry;
  assign retry_push_data = {s2_line_reg, s2_tag_reg, s2_mask_reg, s2_epoch_reg};

  // Data bank reads in stage 2
  reg [`RK_MASK_W-1:0] bank_read;

  always @(*) begin
    bank_read = {`RK_MASK_W{1'b0}};
    if (read_hit) begin
      bank_read = s2_mask_reg;
    end else if (write_merge) begin
      bank_read = s2_partial_reg;
    end else if (wb_alloc) begin
      bank_read = entry_dirty_valid;
    end else if (snoop_hit) begin
      bank_read = entry_dirty_valid;
    end else if (complete_ok_fill) begin
      bank_read = s2_write_reg ? slot_mask : {`RK_MASK_W{1'b1}};
    end
  end

  // Stage 3 registers
  reg                         s3_ans_push_reg;
  reg [                  1:0] s3_ans_kind_reg;
  reg [        `RK_ERR_W-1:0] s3_ans_err_reg;
  reg [  `RK_LINE_ADDR_W-1:0] s3_line_reg;
  reg [      4*`RK_TAG_W-1:0] s3_tags_reg;
  reg [     4*`RK_MASK_W-1:0] s3_masks_reg;
  reg [                 15:0] s3_epochs_reg;
  reg [                  3:0] s3_waiters_reg;
  reg                         s3_crsp_push_reg;
  reg [     `RK_FAB_OP_W-1:0] s3_crsp_op_reg;
  reg [    `RK_FAB_TXN_W-1:0] s3_txn_reg;
  reg [      `RK_MOESI_W-1:0] s3_crsp_state_reg;
  reg                         s3_sdat_push_reg;
  reg                         s3_sdat_from_buffer_reg;
  reg [       `RK_MASK_W-1:0] s3_sdat_mask_reg;
  reg                         s3_wb_write_reg;
  reg [                  4:0] s3_wb_index_reg;
  reg                         s3_merge_reg;
  reg                         s3_merge_from_slot_reg;
  reg [       `RK_MASK_W-1:0] s3_merge_mask_reg;
  reg [            SET_W-1:0] s3_set_reg;
  reg [                  2:0] s3_way_reg;
  reg                         s3_slot_write_reg;
  reg                         s3_write_pop_reg;
  reg [`RK_CLIENT_MSHR_W-1:0] s3_slot_reg;
  reg                         s3_slot_answer_reg;


  always @(posedge clk) begin
    if (!rst_n) begin
      s3_ans_reg        <= 1'b0;
      s3_crsp_reg       <= 1'b0;
      s3_snoop_reg      <= 1'b0;
      s3_ans_push_reg   <= 1'b0;
      s3_crsp_push_reg  <= 1'b0;
      s3_sdat_push_reg  <= 1'b0;
      s3_wb_write_reg   <= 1'b0;
      s3_merge_reg      <= 1'b0;
      s3_slot_write_reg <= 1'b0;
      s3_write_pop_reg  <= 1'b0;
    end else begin
      s3_ans_reg        <= s2_ans;
      s3_crsp_reg       <= s2_crsp;
      s3_snoop_reg      <= s2_snoop;
      s3_ans_push_reg   <= read_hit || write_merge || write_empty || is_complete;
      s3_crsp_push_reg  <= is_snoop || is_complete;
      s3_sdat_push_reg  <= is_snoop && (snoop_data_mask != {`RK_MASK_W{1'b0}});
      s3_wb_write_reg   <= wb_alloc;
      s3_merge_reg      <= write_merge || (complete_ok_fill && s2_write_reg);
      s3_slot_write_reg <= write_alloc;
      s3_write_pop_reg  <= write_merge || write_alloc || write_empty;
    end
  end

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      s3_line_reg             <= s2_line_reg;
      s3_set_reg              <= s2_set;
      s3_way_reg              <= s2_way_reg;
      s3_txn_reg              <= is_complete ? {1'b0, s2_mshr_reg} : s2_tag_reg[`RK_FAB_TXN_W-1:0];
      s3_crsp_op_reg          <= is_snoop ? `RK_FAB_SNP_RESP : `RK_FAB_COMP_ACK;
      s3_crsp_state_reg       <= is_snoop ? snoop_state : complete_line_state;
      s3_sdat_from_buffer_reg <= snoop_from_buffer;
      s3_sdat_mask_reg        <= snoop_data_mask;
      s3_wb_index_reg         <= wb_free_index;
      s3_merge_from_slot_reg  <= is_complete;
      s3_merge_mask_reg       <= is_complete ? slot_mask : s2_mask_reg;
      s3_slot_reg             <= is_complete ? s2_mshr_reg : slot_free;
      s3_slot_answer_reg      <= is_complete && s2_write_reg;
      s3_ans_err_reg          <= s2_error_reg ? s2_state_reg : `RK_ERR_OK;
      if (is_complete) begin
        if (s2_write_reg) begin
          s3_ans_kind_reg <= KIND_WRITE_DONE;
          s3_tags_reg     <= {(4 * `RK_TAG_W) {1'b0}};
          s3_masks_reg    <= {{(3 * `RK_MASK_W) {1'b0}}, slot_mask};
          s3_epochs_reg   <= 16'd0;
          s3_waiters_reg  <= 4'b0001;
        end else begin
          s3_ans_kind_reg <= s2_error_reg ? KIND_READ_ERROR : KIND_DATA;
          s3_tags_reg     <= s2_waiter_tags_reg;
          s3_masks_reg    <= s2_waiter_masks_reg;
          s3_epochs_reg   <= s2_waiter_epochs_reg;
          s3_waiters_reg  <= s2_waiter_valid_reg;
        end
      end else begin
        s3_ans_kind_reg <= is_write ? KIND_WRITE_DONE : KIND_DATA;
        s3_tags_reg     <= {{(3 * `RK_TAG_W) {1'b0}}, s2_tag_reg};
        s3_masks_reg    <= {{(3 * `RK_MASK_W) {1'b0}}, s2_mask_reg};
        s3_epochs_reg   <= {12'd0, s2_epoch_reg};
        s3_waiters_reg  <= 4'b0001;
      end
    end
  end

  // Write slot of a write miss: its mask in flops, the rest in RAM
  integer slot;

  always @(posedge clk) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (write_alloc && (slot_free == slot[`RK_CLIENT_MSHR_W-1:0])) begin
        slot_mask_reg[slot] <= s2_mask_reg;
      end
    end
  end

  wire [   SLOT_DATA_W-1:0] slot_read_data;
  wire [     `RK_TAG_W-1:0] slot_tag;
  wire [               3:0] slot_epoch;
  wire [`RK_LINE_BYTES-1:0] slot_enables;
  wire [    `RK_LINE_W-1:0] slot_data;

  rk_ram_1r1w #(
      .WIDTH(SLOT_DATA_W),
      .DEPTH(SLOTS)
  ) u_slot_ram (
      .clk    (clk),
      .wr_en  (s3_slot_write_reg),
      .wr_addr(s3_slot_reg),
      .wr_data({s3_tags_reg[`RK_TAG_W-1:0], s3_epochs_reg[3:0], wr_enables, wr_data}),
      .rd_en  (is_complete && s2_write_reg),
      .rd_addr(s2_mshr_reg),
      .rd_data(slot_read_data)
  );

  assign {slot_tag, slot_epoch, slot_enables, slot_data} = slot_read_data;

  // Write intake bookkeeping
  always @(posedge clk) begin
    if (!rst_n) begin
      write_generation_reg <= 2'd0;
      write_wait_reg <= 1'b0;
    end else begin
      if (write_wait) begin
        write_generation_reg <= write_generation_reg + 2'd1;
      end
      if (write_sleep) begin
        write_wait_reg <= 1'b1;
      end else if (progress_event) begin
        write_wait_reg <= 1'b0;
      end
    end
  end

  assign wr_take = take_write;
  assign wr_rewind_valid = write_wait;
  assign wr_rewind_pointer = s2_wr_pointer_reg;
  assign wr_release = s3_write_pop_reg;
  assign wr_read_valid = is_write;
  assign wr_read_pointer = s2_wr_pointer_reg;

  // Data banks: stage 2 reads, stage 3 merges, stage 4 writes back
  wire [`RK_LINE_W-1:0] line_read_data;

  rk_client_data #(
      .SETS(SETS)
  ) u_data (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_banks   (bank_read),
      .read_set     (s2_set),
      .read_way     (s2_way_reg),
      .read_data    (line_read_data),
      .merge_valid  (s3_merge_reg),
      .merge_banks  (s3_merge_mask_reg),
      .merge_set    (s3_set_reg),
      .merge_way    (s3_way_reg),
      .merge_enables(s3_merge_from_slot_reg ? slot_enables : wr_enables),
      .merge_data   (s3_merge_from_slot_reg ? slot_data : wr_data),
      .write_banks  (data_write_banks),
      .fill_valid   (fill_write_valid),
      .fill_grant   (fill_write_grant),
      .fill_set     (fill_write_set),
      .fill_way     (fill_write_way),
      .fill_banks   (fill_write_banks),
      .fill_data    (fill_write_data)
  );

  // Stage 3 pushes
  assign ans_push_valid = s3_ans_push_reg;
  assign ans_push_kind = s3_ans_kind_reg;
  assign ans_push_err = s3_ans_err_reg;
  assign ans_push_line = s3_line_reg;
  assign ans_push_data = line_read_data;
  assign ans_push_tags = s3_slot_answer_reg ? {{(3 * `RK_TAG_W) {1'b0}}, slot_tag} : s3_tags_reg;
  assign ans_push_masks = s3_masks_reg;
  assign ans_push_epochs = s3_slot_answer_reg ? {12'd0, slot_epoch} : s3_epochs_reg;
  assign ans_push_waiters = s3_waiters_reg;

  assign crsp_push_valid = s3_crsp_push_reg;
  assign crsp_push_op = s3_crsp_op_reg;
  assign crsp_push_txn = s3_txn_reg;
  assign crsp_push_line = s3_line_reg;
  assign crsp_push_state = s3_crsp_state_reg;
  assign crsp_push_data = (s3_crsp_op_reg == `RK_FAB_SNP_RESP) &&
      (s3_sdat_mask_reg != {`RK_MASK_W{1'b0}});

  assign sdat_push_valid = s3_sdat_push_reg;
  assign sdat_push_txn = s3_txn_reg;
  assign sdat_push_line = s3_line_reg;
  assign sdat_push_mask = s3_sdat_mask_reg;
  assign sdat_push_data = s3_sdat_from_buffer_reg ? wb_snoop_read_data : line_read_data;

  assign wb_data_write_valid = s3_wb_write_reg;
  assign wb_data_write_index = s3_wb_index_reg;
  assign wb_data_write = line_read_data;

  // Statistics
  assign stat_hit = read_hit;
  assign stat_miss = alloc;
  assign stat_snoop = is_snoop;
  assign stat_writeback = wb_alloc;

endmodule
