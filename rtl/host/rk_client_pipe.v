// Client cache lookup pipeline
//
// One operation a cycle is chosen in stage 0 (completion, snoop, retried or
// parked read, write or read) and loaded into the issue register, from which
// it reads the tag and state banks of its set (stage i). Stage 1
// compares tags and picks the way, stage 2 decides and reads the data banks,
// stage 3 writes the state banks and takes the data to the answer, snoop or
// writeback queues, and stage 4 writes merged write data back.
// Reads and writes may sit in stages 1 and 2 beside a read or write of their
// set. Stage 2 then forwards a write hit's entry to a write of its line, and
// sends anything else that the operation ahead changed round again.
`include "rk_defs.vh"

module rk_client_pipe #(
    parameter SETS = 512,
    parameter WR_PTR_W = 4,
    parameter MSHRS = `RK_CLIENT_MSHRS
) (
    input wire clk,
    input wire rst_n,
    input wire link_down,
    output wire [`RK_LINK_EPOCH_W-1:0] epoch,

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
    output wire                         mshr_alloc_park,
    output wire                         mshr_alloc_wake,
    output wire                         mshr_park_progress,
    input  wire                         mshr_park_valid,
    output wire                         mshr_park_take,
    input  wire [  `RK_LINE_ADDR_W-1:0] mshr_park_line,
    input  wire [        `RK_TAG_W-1:0] mshr_park_tag,
    input  wire [       `RK_MASK_W-1:0] mshr_park_mask,
    input  wire [                  3:0] mshr_park_epoch,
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
  localparam MSHR_ADDR_W = $clog2(MSHRS);
  localparam TAG_W = `RK_LINE_ADDR_W - SET_W;
  localparam WAYS = `RK_CLIENT_WAYS;
  localparam ENTRY_W = 20;
  localparam RETRY_DEPTH = 4;
  localparam RETRY_W = `RK_LINE_ADDR_W + `RK_TAG_W + `RK_MASK_W + 4;

  // Operations
  localparam [2:0] OP_NONE = 3'd0;
  localparam [2:0] OP_READ = 3'd1;
  localparam [2:0] OP_WRITE = 3'd2;
  localparam [2:0] OP_SNOOP = 3'd3;
  localparam [2:0] OP_COMPLETE = 3'd4;

  // State entry fields
  localparam BUSY_BIT = 19;
  localparam STATE_HI = 18;
  localparam STATE_LO = 16;
  localparam VALID_HI = 15;
  localparam VALID_LO = 8;
  localparam DIRTY_HI = 7;
  localparam DIRTY_LO = 0;

  // Pipeline registers. The issue register (i) holds the operation chosen in
  // the cycle before, so that the banks' address and everything stage 1 loads
  // come from a register rather than from the choice itself.
  reg i_valid_reg;
  reg [2:0] i_op_reg;
  reg [`RK_LINE_ADDR_W-1:0] i_line_reg;
  reg [`RK_MASK_W-1:0] i_mask_reg;
  reg [`RK_TAG_W-1:0] i_tag_reg;
  reg [`RK_LINK_EPOCH_W-1:0] i_epoch_reg;
  reg i_snoop_invalid_reg;
  reg i_behind_snoop_reg;
  reg [`RK_CLIENT_MSHR_W-1:0] i_mshr_reg;
  reg [`RK_CLIENT_WAY_W-1:0] i_way_reg;
  reg i_write_reg;
  reg i_merge_reg;
  reg i_present_reg;
  reg i_error_reg;
  reg [`RK_MOESI_W-1:0] i_state_reg;
  reg [WR_PTR_W-1:0] i_wr_pointer_reg;
  reg [`RK_MASK_W-1:0] i_partial_reg;
  reg [1:0] i_generation_reg;
  reg i_progress_reg;

  reg s1_valid_reg;
  reg [2:0] s1_op_reg;
  reg [`RK_LINE_ADDR_W-1:0] s1_line_reg;
  reg [`RK_MASK_W-1:0] s1_mask_reg;
  reg [`RK_TAG_W-1:0] s1_tag_reg;
  reg [`RK_LINK_EPOCH_W-1:0] s1_epoch_reg;
  reg s1_snoop_invalid_reg;
  reg s1_behind_snoop_reg;
  reg [`RK_CLIENT_MSHR_W-1:0] s1_mshr_reg;
  reg [`RK_CLIENT_WAY_W-1:0] s1_way_reg;
  reg s1_write_reg;
  reg s1_merge_reg;
  reg s1_present_reg;
  reg s1_error_reg;
  reg [`RK_MOESI_W-1:0] s1_state_reg;
  reg [WR_PTR_W-1:0] s1_wr_pointer_reg;
  reg [`RK_MASK_W-1:0] s1_partial_reg;
  reg [1:0] s1_generation_reg;
  reg s1_progress_reg;
  reg [4*`RK_TAG_W-1:0] s1_waiter_tags_reg;
  reg [4*`RK_MASK_W-1:0] s1_waiter_masks_reg;
  reg [15:0] s1_waiter_epochs_reg;
  reg [3:0] s1_waiter_valid_reg;

  reg s2_valid_reg;
  reg [2:0] s2_op_reg;
  reg [`RK_LINE_ADDR_W-1:0] s2_line_reg;
  reg [`RK_MASK_W-1:0] s2_mask_reg;
  reg [`RK_TAG_W-1:0] s2_tag_reg;
  reg [`RK_LINK_EPOCH_W-1:0] s2_epoch_reg;
  reg s2_snoop_invalid_reg;
  reg s2_behind_snoop_reg;
  reg [`RK_CLIENT_MSHR_W-1:0] s2_mshr_reg;
  reg [`RK_CLIENT_MSHR_W-1:0] s2_retire_index_reg;
  reg s2_write_reg;
  reg s2_merge_reg;
  reg s2_present_reg;
  reg s2_error_reg;
  reg [`RK_MOESI_W-1:0] s2_state_reg;
  reg [WR_PTR_W-1:0] s2_wr_pointer_reg;
  reg [`RK_MASK_W-1:0] s2_partial_reg;
  reg [1:0] s2_generation_reg;
  reg s2_progress_reg;
  reg [`RK_CLIENT_WAY_W-1:0] s2_way_reg;
  reg s2_way_found_reg;
  reg s2_hit_reg;
  reg [ENTRY_W-1:0] s2_entry_reg;
  reg [TAG_W-1:0] s2_old_tag_reg;
  reg [4*`RK_TAG_W-1:0] s2_waiter_tags_reg;
  reg [4*`RK_MASK_W-1:0] s2_waiter_masks_reg;
  reg [15:0] s2_waiter_epochs_reg;
  reg [3:0] s2_waiter_valid_reg;

  // Write misses whose completion merges bytes in stages 3 and 4, one bit per
  // miss entry. A write miss of whole sectors has its completion write them
  // in stage 2, so that no stage 4 write meets the bank reads behind it.
  reg [MSHRS-1:0] slot_merge_reg;

  wire [SET_W-1:0] i_set = i_line_reg[SET_W-1:0];
  // A copy of the set for stage 0's interlock, loaded every cycle so that it
  // stays a register of its own: the banks' address pins stay off the path
  // of the choice
  reg  [SET_W-1:0] i_compare_set_reg;
  wire [SET_W-1:0] s1_set = s1_line_reg[SET_W-1:0];
  wire [SET_W-1:0] s2_set = s2_line_reg[SET_W-1:0];

  // Stage 0: retry queue of reads that must wait
  wire retry_valid;
  wire retry_ready_unused;
  wire [RETRY_W-1:0] retry_head;
  wire [2:0] retry_count;
  wire retry_push;
  wire [RETRY_W-1:0] retry_push_data;
  wire retry_pop;
  wire [`RK_LINE_ADDR_W-1:0] retry_line;
  wire [`RK_TAG_W-1:0] retry_tag;
  wire [`RK_MASK_W-1:0] retry_mask;
  wire [`RK_LINK_EPOCH_W-1:0] retry_epoch;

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

  // Stage 0: operation choice
  wire init_active;
  wire write_wait;
  wire write_sleep;
  wire [1:0] write_generation;
  wire progress_event;
  wire snoop_retry;
  wire take_complete;
  wire take_snoop;
  wire take_write;
  wire take_read;
  wire [2:0] s0_op;
  wire [`RK_LINE_ADDR_W-1:0] s0_line;
  wire [`RK_MASK_W-1:0] s0_mask;
  wire [`RK_TAG_W-1:0] s0_tag;
  wire [`RK_LINK_EPOCH_W-1:0] s0_epoch;
  wire s0_behind_snoop;

  rk_client_issue #(
      .SETS(SETS)
  ) u_issue (
      .clk                (clk),
      .rst_n              (rst_n),
      .link_down          (link_down),
      .epoch              (epoch),
      .init_active        (init_active),
      .s_req_valid        (s_req_valid),
      .s_req_header       (s_req_header),
      .wr_valid           (wr_valid),
      .wr_tag             (wr_tag),
      .wr_line            (wr_line),
      .wr_mask            (wr_mask),
      .wr_partial         (wr_partial),
      .wr_epoch           (wr_epoch),
      .s_csnp_valid       (s_csnp_valid),
      .s_csnp_txn         (s_csnp_txn),
      .s_csnp_line        (s_csnp_line),
      .mshr_complete_valid(mshr_complete_valid),
      .mshr_complete_line (mshr_complete_line),
      .ans_count          (ans_count),
      .crsp_count         (crsp_count),
      .sdat_count         (sdat_count),
      .p1_valid           (i_valid_reg),
      .p1_op              (i_op_reg),
      .p1_set             (i_compare_set_reg),
      .p1_merge           (i_merge_reg),
      .p2_valid           (s1_valid_reg),
      .p2_op              (s1_op_reg),
      .p2_set             (s1_set),
      .p2_mask            (s1_mask_reg),
      .p2_merge           (s1_merge_reg),
      .p3_valid           (s2_valid_reg),
      .p3_set             (s2_set),
      .retry_valid        (retry_valid),
      .retry_pop          (retry_pop),
      .retry_line         (retry_line),
      .retry_tag          (retry_tag),
      .retry_mask         (retry_mask),
      .retry_epoch        (retry_epoch),
      .retry_count        (retry_count),
      .park_valid         (mshr_park_valid),
      .park_take          (mshr_park_take),
      .park_line          (mshr_park_line),
      .park_tag           (mshr_park_tag),
      .park_mask          (mshr_park_mask),
      .park_epoch         (mshr_park_epoch),
      .write_wait         (write_wait),
      .write_sleep        (write_sleep),
      .write_generation   (write_generation),
      .fill_write_valid   (fill_write_valid),
      .fill_write_grant   (fill_write_grant),
      .mshr_retire_event  (mshr_retire_event),
      .wb_free_event      (wb_free_event),
      .snoop_retry        (snoop_retry),
      .progress_event     (progress_event),
      .take_complete      (take_complete),
      .take_snoop         (take_snoop),
      .take_write         (take_write),
      .take_read          (take_read),
      .s0_op              (s0_op),
      .s0_line            (s0_line),
      .s0_mask            (s0_mask),
      .s0_tag             (s0_tag),
      .s0_epoch           (s0_epoch),
      .s0_behind_snoop    (s0_behind_snoop)
  );

  assign mshr_complete_take = take_complete;
  assign s_csnp_ready = take_snoop;
  assign s_req_ready = take_read;

  wire             s0_valid = (s0_op != OP_NONE);
  wire [TAG_W-1:0] i_line_tag = i_line_reg[`RK_LINE_ADDR_W-1:SET_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      i_valid_reg  <= 1'b0;
      i_op_reg     <= OP_NONE;
      s1_valid_reg <= 1'b0;
      s1_op_reg    <= OP_NONE;
    end else begin
      i_valid_reg  <= s0_valid;
      i_op_reg     <= s0_op;
      s1_valid_reg <= i_valid_reg;
      s1_op_reg    <= i_op_reg;
    end
  end

  always @(posedge clk) begin
    if (s0_valid) begin
      i_line_reg <= s0_line;
      i_mask_reg <= s0_mask;
      i_tag_reg <= s0_tag;
      i_epoch_reg <= s0_epoch;
      i_snoop_invalid_reg <= (s_csnp_op == `RK_FAB_SNP_INVALID);
      i_behind_snoop_reg <= s0_behind_snoop;
      i_mshr_reg <= mshr_complete_index;
      i_way_reg <= mshr_complete_way;
      i_write_reg <= take_complete ? mshr_complete_write : take_write;
      i_merge_reg <= take_complete ?
          (mshr_complete_write && slot_merge_reg[mshr_complete_index[MSHR_ADDR_W-1:0]]) : take_write;
      i_present_reg <= mshr_complete_present;
      // Only a completion may carry the error of the entry on offer
      i_error_reg <= take_complete && mshr_complete_error;
      i_state_reg <= mshr_complete_state;
      i_wr_pointer_reg <= wr_pointer;
      i_partial_reg <= wr_partial;
      i_generation_reg <= write_generation;
      i_progress_reg <= progress_event;
    end
  end

  always @(posedge clk) begin
    i_compare_set_reg <= s0_line[SET_W-1:0];
  end

  // A completion's waiter slots are read as it is chosen, so they are
  // caught here, before a later read of the slots replaces them
  always @(posedge clk) begin
    if (i_valid_reg) begin
      s1_line_reg <= i_line_reg;
      s1_mask_reg <= i_mask_reg;
      s1_tag_reg <= i_tag_reg;
      s1_epoch_reg <= i_epoch_reg;
      s1_snoop_invalid_reg <= i_snoop_invalid_reg;
      s1_behind_snoop_reg <= i_behind_snoop_reg;
      s1_mshr_reg <= i_mshr_reg;
      s1_way_reg <= i_way_reg;
      s1_write_reg <= i_write_reg;
      s1_merge_reg <= i_merge_reg;
      s1_present_reg <= i_present_reg;
      s1_error_reg <= i_error_reg;
      s1_state_reg <= i_state_reg;
      s1_wr_pointer_reg <= i_wr_pointer_reg;
      s1_partial_reg <= i_partial_reg;
      s1_generation_reg <= i_generation_reg;
      s1_progress_reg <= progress_event || i_progress_reg;
      s1_waiter_tags_reg <= mshr_complete_waiter_tags;
      s1_waiter_masks_reg <= mshr_complete_waiter_masks;
      s1_waiter_epochs_reg <= mshr_complete_waiter_epochs;
      s1_waiter_valid_reg <= mshr_complete_waiter_valid;
    end
  end

  // Tag and state banks, stage 1 way choice
  wire fresh_alloc;
  reg state_write;
  reg [ENTRY_W-1:0] state_write_entry;
  wire [WAYS-1:0] hit_vector;
  wire [`RK_CLIENT_WAY_W-1:0] chosen_way;
  wire victim_found;
  wire [ENTRY_W-1:0] chosen_entry;
  wire [TAG_W-1:0] chosen_tag;

  rk_client_lookup #(
      .SETS   (SETS),
      .TAG_W  (TAG_W),
      .ENTRY_W(ENTRY_W)
  ) u_lookup (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_active       (init_active),
      .lookup_valid      (i_valid_reg),
      .lookup_set        (i_set),
      .lookup_compare_set(i_compare_set_reg),
      .lookup_tag        (i_line_tag),
      .tag_write         (i_valid_reg && (i_op_reg == OP_COMPLETE) && !i_error_reg),
      .tag_write_way     (i_way_reg),
      .compare_tag       (s1_line_reg[`RK_LINE_ADDR_W-1:SET_W]),
      .compare_complete  (s1_op_reg == OP_COMPLETE),
      .complete_way      (s1_way_reg),
      .victim_advance    (fresh_alloc),
      .hit_vector        (hit_vector),
      .chosen_way        (chosen_way),
      .victim_found      (victim_found),
      .chosen_entry      (chosen_entry),
      .chosen_tag        (chosen_tag),
      .state_write       (state_write),
      .state_write_way   (s2_way_reg),
      .state_write_set   (s2_set),
      .state_write_entry (state_write_entry)
  );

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
      s2_retire_index_reg <= s1_mshr_reg;
      s2_write_reg <= s1_write_reg;
      s2_merge_reg <= s1_merge_reg;
      s2_present_reg <= s1_present_reg;
      s2_error_reg <= s1_error_reg;
      s2_state_reg <= s1_state_reg;
      s2_wr_pointer_reg <= s1_wr_pointer_reg;
      s2_partial_reg <= s1_partial_reg;
      s2_generation_reg <= s1_generation_reg;
      s2_progress_reg <= progress_event || s1_progress_reg;
      s2_way_reg <= chosen_way;
      s2_way_found_reg     <= (s1_op_reg == OP_COMPLETE) || (hit_vector != {WAYS{1'b0}}) ||
          victim_found;
      s2_hit_reg <= (hit_vector != {WAYS{1'b0}});
      s2_entry_reg <= chosen_entry;
      s2_old_tag_reg <= chosen_tag;
      s2_waiter_tags_reg <= s1_waiter_tags_reg;
      s2_waiter_masks_reg <= s1_waiter_masks_reg;
      s2_waiter_epochs_reg <= s1_waiter_epochs_reg;
      s2_waiter_valid_reg <= s1_waiter_valid_reg;
    end
  end

  // Operation one ahead. A read or write one cycle behind a read or write of
  // its set read the banks and the miss and writeback tables before that one
  // changed them. The compares are made while the two sit in stages 2 and 1.
  wire ahead_touch;
  wire ahead_table;
  reg ahead_set_reg;
  reg ahead_line_reg;
  reg ahead_touch_reg;
  reg ahead_table_reg;
  reg ahead_forward_reg;
  reg [`RK_CLIENT_WAY_W-1:0] ahead_way_reg;
  reg [ENTRY_W-1:0] ahead_entry_reg;
  reg [`RK_MASK_W-1:0] ahead_mask_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ahead_set_reg <= 1'b0;
    end else begin
      ahead_set_reg <= s1_valid_reg && s2_valid_reg && (s1_set == s2_set);
    end
  end

  // A write hit's entry goes on to a write of its line, which then merges
  // into it. Any other entry the one ahead wrote, or a miss of the line it
  // opened or joined, sends a read to park awake and a write round again. A
  // read hit stands unless its own way was written.
  wire ahead_forward = ahead_set_reg && ahead_forward_reg;
  wire ahead_way_changed = ahead_set_reg && !ahead_forward && ahead_touch_reg &&
      (ahead_way_reg == s2_way_reg);
  wire ahead_changed = ahead_way_changed ||
      (ahead_set_reg && !ahead_forward && ahead_table_reg && ahead_line_reg);
  wire [ENTRY_W-1:0] s2_entry = ahead_forward ? ahead_entry_reg : s2_entry_reg;
  // Partial sectors of a write that the merge ahead writes come from stage 4
  wire [`RK_MASK_W-1:0] merge_forward = ahead_forward ? (s2_partial_reg & ahead_mask_reg) :
      {`RK_MASK_W{1'b0}};

  // Stage 2: decision
  wire [`RK_MASK_W-1:0] data_write_banks;
  wire [`RK_MOESI_W-1:0] entry_state = s2_entry[STATE_HI:STATE_LO];
  wire [`RK_MASK_W-1:0] entry_valid = s2_entry[VALID_HI:VALID_LO];
  wire [`RK_MASK_W-1:0] entry_dirty = s2_entry[DIRTY_HI:DIRTY_LO];
  wire entry_busy = s2_entry[BUSY_BIT];
  wire [`RK_MASK_W-1:0] entry_dirty_valid = entry_valid & entry_dirty;
  wire                   victim_dirty = !s2_hit_reg && (entry_state != `RK_MOESI_I) &&
      (entry_dirty_valid != {`RK_MASK_W{1'b0}});
  wire owned = (entry_state == `RK_MOESI_M) || (entry_state == `RK_MOESI_E);
  wire is_read = s2_valid_reg && (s2_op_reg == OP_READ);
  wire is_write = s2_valid_reg && (s2_op_reg == OP_WRITE) &&
      (s2_generation_reg == write_generation);
  wire is_snoop = s2_valid_reg && (s2_op_reg == OP_SNOOP);
  wire is_complete = s2_valid_reg && (s2_op_reg == OP_COMPLETE);

  // Write data of a write miss waits beside its miss entry
  wire [`RK_CLIENT_MSHR_W-1:0] slot_free = mshr_free_index;

  // Room for a new miss: an entry, a way, and a buffer slot for a dirty victim
  wire miss_room = mshr_free_any && s2_way_found_reg && (!victim_dirty || wb_free_any);

  wire read_behind = s2_behind_snoop_reg || ahead_changed;
  wire read_hit = is_read && !ahead_way_changed && s2_hit_reg &&
      ((s2_mask_reg & ~entry_valid) == {`RK_MASK_W{1'b0}});
  wire read_attach = is_read && !read_hit && !read_behind && mshr_match_any &&
      !mshr_match_write &&
      !mshr_match_full &&
      (!mshr_match_issued || ((s2_mask_reg & ~mshr_match_fetch) == {`RK_MASK_W{1'b0}}));
  wire read_alloc = is_read && !read_hit && !read_behind && !mshr_match_any &&
      !wb_match_any && miss_room;
  // A read that cannot join the line's last entry opens a follow-up entry
  // chained behind it. The home serializes the two requests, and the new
  // entry keeps the way of the one ahead.
  wire read_follow = is_read && !read_hit && !read_behind && mshr_match_any &&
      !mshr_match_write && !wb_match_any && mshr_free_any &&
      (mshr_match_full ||
       (mshr_match_issued && ((s2_mask_reg & ~mshr_match_fetch) != {`RK_MASK_W{1'b0}})));
  wire read_retry = is_read && !read_hit && !read_attach && !read_alloc && !read_follow;
  // A read that must wait parks in a free miss entry of its own, out of the
  // way of the reads behind it. Only with every entry in use does it go to the
  // retry queue, whose room every read needs before stage 0 takes it. A read
  // parks awake if it followed a snoop of its set or a read that changed what
  // it decided on, or if a miss retired or a writeback entry freed since stage
  // 0 read the state it decided on.
  wire read_park = read_retry && mshr_free_any;
  assign snoop_retry = is_read && !read_hit && read_behind;

  // A write with no byte to write is done at once
  wire write_empty = is_write && (s2_mask_reg == {`RK_MASK_W{1'b0}});
  wire write_blocked = mshr_match_any || wb_match_any || write_empty;
  // A write reads the sectors it writes in part, or a dirty victim. Where that
  // meets the stage 4 write of the merge two ahead, it goes round again.
  wire [`RK_MASK_W-1:0] write_read_banks = s2_partial_reg |
      (victim_dirty ? entry_dirty_valid : {`RK_MASK_W{1'b0}});
  wire write_conflict = ((write_read_banks & data_write_banks) != {`RK_MASK_W{1'b0}}) ||
      ahead_changed;
  wire write_merge = is_write && !write_blocked && !write_conflict && s2_hit_reg && owned &&
      ((s2_partial_reg & ~entry_valid) == {`RK_MASK_W{1'b0}});
  wire write_alloc = is_write && !write_blocked && !write_conflict && !write_merge && miss_room;
  assign write_wait  = is_write && !write_empty && !write_merge && !write_alloc;
  // Progress since the write was taken may already have cleared its way
  assign write_sleep = write_wait && !write_conflict && !s2_progress_reg && !progress_event;

  assign fresh_alloc = read_alloc || write_alloc;
  wire alloc = fresh_alloc || read_follow || read_park;
  wire wb_alloc = fresh_alloc && victim_dirty;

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
  wire [`RK_MASK_W-1:0] slot_mask;
  wire complete_ok_fill = is_complete && !s2_error_reg;
  // The way stays busy while an entry chained behind the completing one is open
  wire complete_busy = is_complete && mshr_match_any;
  // The home grants E to a read from a line it thinks we hold in E, since it
  // never sees our silent E to M upgrade. Keep M while dirty sectors remain,
  // or a later SnpShared would hand them over and leave no owner.
  wire [`RK_MOESI_W-1:0] filled_state =
      ((s2_state_reg == `RK_MOESI_E) && (filled_dirty != {`RK_MASK_W{1'b0}})) ?
      `RK_MOESI_M : s2_state_reg;
  // After an error Comp the line keeps the state it had
  wire [`RK_MOESI_W-1:0] complete_line_state = !s2_error_reg ? s2_state_reg :
      (s2_present_reg ? entry_state : `RK_MOESI_I);

  assign ahead_touch = read_alloc || write_alloc || write_merge;
  assign ahead_table = read_alloc || read_follow || read_attach || write_alloc;

  always @(posedge clk) begin
    ahead_line_reg    <= (s1_line_reg == s2_line_reg);
    ahead_touch_reg   <= ahead_touch;
    ahead_table_reg   <= ahead_table;
    ahead_forward_reg <= write_merge && (s1_op_reg == OP_WRITE) && (s1_line_reg == s2_line_reg);
    ahead_way_reg     <= s2_way_reg;
    ahead_entry_reg   <= state_write_entry;
    ahead_mask_reg    <= s2_mask_reg;
  end

  always @(*) begin
    state_write = 1'b0;
    state_write_entry = s2_entry;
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
          state_write_entry[BUSY_BIT] = complete_busy;
        end else begin
          state_write_entry = {complete_busy, `RK_MOESI_I, {`RK_MASK_W{1'b0}}, {`RK_MASK_W{1'b0}}};
        end
      end else if (s2_write_reg) begin
        state_write_entry = {1'b0, `RK_MOESI_M, filled_valid | slot_mask, filled_dirty | slot_mask};
      end else begin
        state_write_entry = {complete_busy, filled_state, filled_valid, filled_dirty};
      end
    end
  end

  always @(posedge clk) begin
    if (write_alloc) begin
      slot_merge_reg[slot_free] <= (s2_partial_reg != {`RK_MASK_W{1'b0}});
    end
  end

  // Miss table updates
  assign mshr_alloc_valid = alloc;
  assign mshr_alloc_park = read_park;
  assign mshr_alloc_wake = read_behind || s2_progress_reg || progress_event;
  assign mshr_park_progress = mshr_retire_event || wb_free_event;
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
  // The miss table selects among all its entries by this index, so it has a
  // register copy of its own
  assign mshr_retire_index = s2_retire_index_reg;

  // Writeback buffer updates
  assign wb_alloc_valid = wb_alloc;
  assign wb_alloc_line = {s2_old_tag_reg, s2_set};
  assign wb_alloc_dirty = entry_dirty_valid;
  assign wb_snoop_read_valid = snoop_from_buffer;
  assign wb_snoop_read_index = wb_match_index;

  // Retry queue
  assign retry_push = read_retry && !mshr_free_any;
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
      if (!s2_write_reg) begin
        bank_read = {`RK_MASK_W{1'b1}};
      end else if (s2_merge_reg) begin
        bank_read = slot_mask;
      end
    end
  end

  // Stages 3 and 4
  rk_client_push #(
      .SETS (SETS),
      .SLOTS(MSHRS)
  ) u_push (
      .clk                (clk),
      .rst_n              (rst_n),
      .s1_slot_read       (s1_valid_reg && (s1_op_reg == OP_COMPLETE) && s1_write_reg),
      .s1_mshr            (s1_mshr_reg),
      .s2_valid           (s2_valid_reg),
      .s2_line            (s2_line_reg),
      .s2_way             (s2_way_reg),
      .s2_mshr            (s2_mshr_reg),
      .s2_tag             (s2_tag_reg),
      .s2_mask            (s2_mask_reg),
      .s2_epoch           (s2_epoch_reg),
      .s2_write           (s2_write_reg),
      .s2_error           (s2_error_reg),
      .s2_state           (s2_state_reg),
      .s2_waiter_tags     (s2_waiter_tags_reg),
      .s2_waiter_masks    (s2_waiter_masks_reg),
      .s2_waiter_epochs   (s2_waiter_epochs_reg),
      .s2_waiter_valid    (s2_waiter_valid_reg),
      .is_write           (is_write),
      .is_snoop           (is_snoop),
      .is_complete        (is_complete),
      .read_hit           (read_hit),
      .write_merge        (write_merge),
      .write_empty        (write_empty),
      .write_alloc        (write_alloc),
      .complete_ok_fill   (complete_ok_fill),
      .complete_merge     (s2_merge_reg),
      .complete_store     (complete_ok_fill && s2_write_reg && !s2_merge_reg),
      .wb_alloc           (wb_alloc),
      .snoop_from_buffer  (snoop_from_buffer),
      .snoop_data_mask    (snoop_data_mask),
      .snoop_state        (snoop_state),
      .complete_line_state(complete_line_state),
      .slot_free          (slot_free),
      .wb_free_index      (wb_free_index),
      .bank_read          (bank_read),
      .merge_forward      (merge_forward),
      .slot_mask          (slot_mask),
      .data_write_banks   (data_write_banks),
      .wr_enables         (wr_enables),
      .wr_data            (wr_data),
      .wr_release         (wr_release),
      .fill_write_valid   (fill_write_valid),
      .fill_write_grant   (fill_write_grant),
      .fill_write_set     (fill_write_set),
      .fill_write_way     (fill_write_way),
      .fill_write_banks   (fill_write_banks),
      .fill_write_data    (fill_write_data),
      .ans_push_valid     (ans_push_valid),
      .ans_push_kind      (ans_push_kind),
      .ans_push_err       (ans_push_err),
      .ans_push_line      (ans_push_line),
      .ans_push_data      (ans_push_data),
      .ans_push_tags      (ans_push_tags),
      .ans_push_masks     (ans_push_masks),
      .ans_push_epochs    (ans_push_epochs),
      .ans_push_waiters   (ans_push_waiters),
      .crsp_push_valid    (crsp_push_valid),
      .crsp_push_op       (crsp_push_op),
      .crsp_push_txn      (crsp_push_txn),
      .crsp_push_line     (crsp_push_line),
      .crsp_push_state    (crsp_push_state),
      .crsp_push_data     (crsp_push_data),
      .sdat_push_valid    (sdat_push_valid),
      .sdat_push_txn      (sdat_push_txn),
      .sdat_push_line     (sdat_push_line),
      .sdat_push_mask     (sdat_push_mask),
      .sdat_push_data     (sdat_push_data),
      .wb_data_write_valid(wb_data_write_valid),
      .wb_data_write_index(wb_data_write_index),
      .wb_data_write      (wb_data_write),
      .wb_snoop_read_data (wb_snoop_read_data)
  );

  // Write intake
  assign wr_take = take_write;
  assign wr_rewind_valid = write_wait;
  assign wr_rewind_pointer = s2_wr_pointer_reg;
  assign wr_read_valid = is_write;
  assign wr_read_pointer = s2_wr_pointer_reg;

  // Statistics
  assign stat_hit = read_hit || write_merge;
  assign stat_miss = fresh_alloc || read_follow;
  assign stat_snoop = is_snoop;
  assign stat_writeback = wb_alloc;

endmodule
