// Client pipeline, proved for the answer to a snoop that meets a miss in
// flight or the writeback buffer and for the hand-over of a dirty victim, with
// every input free but for the two rules assumed below
`include "rk_defs.vh"

module rk_client_pipe_formal #(
    parameter SETS     = 8,
    parameter SET_W    = $clog2(SETS),
    parameter WR_PTR_W = 4
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         link_down,
    input logic                         s_req_valid,
    input logic [       `RK_SLOT_W-1:0] s_req_header,
    input logic                         wr_valid,
    input logic [         WR_PTR_W-1:0] wr_pointer,
    input logic [        `RK_TAG_W-1:0] wr_tag,
    input logic [  `RK_LINE_ADDR_W-1:0] wr_line,
    input logic [       `RK_MASK_W-1:0] wr_mask,
    input logic [       `RK_MASK_W-1:0] wr_partial,
    input logic [                  3:0] wr_epoch,
    input logic [   `RK_LINE_BYTES-1:0] wr_enables,
    input logic [       `RK_LINE_W-1:0] wr_data,
    input logic                         s_csnp_valid,
    input logic [     `RK_FAB_OP_W-1:0] s_csnp_op,
    input logic [    `RK_FAB_TXN_W-1:0] s_csnp_txn,
    input logic [  `RK_LINE_ADDR_W-1:0] s_csnp_line,
    input logic                         mshr_match_any,
    input logic                         mshr_match_write,
    input logic                         mshr_match_issued,
    input logic                         mshr_match_full,
    input logic [       `RK_MASK_W-1:0] mshr_match_fetch,
    input logic                         mshr_free_any,
    input logic [`RK_CLIENT_MSHR_W-1:0] mshr_free_index,
    input logic                         mshr_park_valid,
    input logic [  `RK_LINE_ADDR_W-1:0] mshr_park_line,
    input logic [        `RK_TAG_W-1:0] mshr_park_tag,
    input logic [       `RK_MASK_W-1:0] mshr_park_mask,
    input logic [                  3:0] mshr_park_epoch,
    input logic                         mshr_complete_valid,
    input logic [`RK_CLIENT_MSHR_W-1:0] mshr_complete_index,
    input logic [  `RK_LINE_ADDR_W-1:0] mshr_complete_line,
    input logic [                  2:0] mshr_complete_way,
    input logic                         mshr_complete_write,
    input logic                         mshr_complete_present,
    input logic                         mshr_complete_error,
    input logic [      `RK_MOESI_W-1:0] mshr_complete_state,
    input logic [      4*`RK_TAG_W-1:0] mshr_complete_waiter_tags,
    input logic [     4*`RK_MASK_W-1:0] mshr_complete_waiter_masks,
    input logic [                 15:0] mshr_complete_waiter_epochs,
    input logic [                  3:0] mshr_complete_waiter_valid,
    input logic [       `RK_MASK_W-1:0] mshr_retire_held_valid,
    input logic [       `RK_MASK_W-1:0] mshr_retire_held_dirty,
    input logic [       `RK_MASK_W-1:0] mshr_retire_fill_written,
    input logic [       `RK_MASK_W-1:0] mshr_retire_fill_dirty,
    input logic                         mshr_retire_event,
    input logic [                  1:0] fill_write_valid,
    input logic [          2*SET_W-1:0] fill_write_set,
    input logic [                  5:0] fill_write_way,
    input logic [       `RK_MASK_W-1:0] fill_write_banks,
    input logic [       `RK_LINE_W-1:0] fill_write_data,
    input logic                         wb_match_any,
    input logic [                  4:0] wb_match_index,
    input logic [       `RK_MASK_W-1:0] wb_match_dirty,
    input logic                         wb_free_any,
    input logic [                  4:0] wb_free_index,
    input logic [       `RK_LINE_W-1:0] wb_snoop_read_data,
    input logic                         wb_free_event,
    input logic [                  3:0] ans_count,
    input logic [                  2:0] crsp_count,
    input logic [                  1:0] sdat_count
);

  logic [ `RK_LINK_EPOCH_W-1:0] epoch;
  logic                         s_req_ready;
  logic                         wr_take;
  logic                         wr_rewind_valid;
  logic [         WR_PTR_W-1:0] wr_rewind_pointer;
  logic                         wr_release;
  logic                         wr_read_valid;
  logic [         WR_PTR_W-1:0] wr_read_pointer;
  logic                         s_csnp_ready;
  logic                         mshr_cam_valid;
  logic [  `RK_LINE_ADDR_W-1:0] mshr_cam_line;
  logic                         mshr_alloc_valid;
  logic                         mshr_alloc_write;
  logic [  `RK_LINE_ADDR_W-1:0] mshr_alloc_line;
  logic [                  2:0] mshr_alloc_way;
  logic                         mshr_alloc_present;
  logic [       `RK_MASK_W-1:0] mshr_alloc_fetch;
  logic [       `RK_MASK_W-1:0] mshr_alloc_held_valid;
  logic [       `RK_MASK_W-1:0] mshr_alloc_held_dirty;
  logic                         mshr_alloc_park;
  logic                         mshr_alloc_wake;
  logic                         mshr_park_progress;
  logic                         mshr_park_take;
  logic                         mshr_attach_valid;
  logic [       `RK_MASK_W-1:0] mshr_attach_fetch;
  logic [        `RK_TAG_W-1:0] mshr_waiter_tag;
  logic [       `RK_MASK_W-1:0] mshr_waiter_mask;
  logic [                  3:0] mshr_waiter_epoch;
  logic                         mshr_snoop_update_valid;
  logic                         mshr_snoop_update_invalid;
  logic                         mshr_complete_take;
  logic [`RK_CLIENT_MSHR_W-1:0] mshr_retire_index;
  logic                         mshr_retire_valid;
  logic                         mshr_retire_ack;
  logic [                  1:0] fill_write_grant;
  logic                         wb_cam_valid;
  logic [  `RK_LINE_ADDR_W-1:0] wb_cam_line;
  logic                         wb_alloc_valid;
  logic [  `RK_LINE_ADDR_W-1:0] wb_alloc_line;
  logic [       `RK_MASK_W-1:0] wb_alloc_dirty;
  logic                         wb_data_write_valid;
  logic [                  4:0] wb_data_write_index;
  logic [       `RK_LINE_W-1:0] wb_data_write;
  logic                         wb_snoop_read_valid;
  logic [                  4:0] wb_snoop_read_index;
  logic                         ans_push_valid;
  logic [                  1:0] ans_push_kind;
  logic [        `RK_ERR_W-1:0] ans_push_err;
  logic [  `RK_LINE_ADDR_W-1:0] ans_push_line;
  logic [       `RK_LINE_W-1:0] ans_push_data;
  logic [      4*`RK_TAG_W-1:0] ans_push_tags;
  logic [     4*`RK_MASK_W-1:0] ans_push_masks;
  logic [                 15:0] ans_push_epochs;
  logic [                  3:0] ans_push_waiters;
  logic                         crsp_push_valid;
  logic [     `RK_FAB_OP_W-1:0] crsp_push_op;
  logic [    `RK_FAB_TXN_W-1:0] crsp_push_txn;
  logic [  `RK_LINE_ADDR_W-1:0] crsp_push_line;
  logic [      `RK_MOESI_W-1:0] crsp_push_state;
  logic                         crsp_push_data;
  logic                         sdat_push_valid;
  logic [    `RK_FAB_TXN_W-1:0] sdat_push_txn;
  logic [  `RK_LINE_ADDR_W-1:0] sdat_push_line;
  logic [       `RK_MASK_W-1:0] sdat_push_mask;
  logic [       `RK_LINE_W-1:0] sdat_push_data;
  logic                         stat_hit;
  logic                         stat_miss;
  logic                         stat_snoop;
  logic                         stat_writeback;

  rk_client_pipe #(
      .SETS    (SETS),
      .WR_PTR_W(WR_PTR_W),
      .MSHRS   (4)
  ) u_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .link_down(link_down),
      .epoch(epoch),
      .s_req_valid(s_req_valid),
      .s_req_ready(s_req_ready),
      .s_req_header(s_req_header),
      .wr_valid(wr_valid),
      .wr_take(wr_take),
      .wr_pointer(wr_pointer),
      .wr_tag(wr_tag),
      .wr_line(wr_line),
      .wr_mask(wr_mask),
      .wr_partial(wr_partial),
      .wr_epoch(wr_epoch),
      .wr_rewind_valid(wr_rewind_valid),
      .wr_rewind_pointer(wr_rewind_pointer),
      .wr_release(wr_release),
      .wr_read_valid(wr_read_valid),
      .wr_read_pointer(wr_read_pointer),
      .wr_enables(wr_enables),
      .wr_data(wr_data),
      .s_csnp_valid(s_csnp_valid),
      .s_csnp_ready(s_csnp_ready),
      .s_csnp_op(s_csnp_op),
      .s_csnp_txn(s_csnp_txn),
      .s_csnp_line(s_csnp_line),
      .mshr_cam_valid(mshr_cam_valid),
      .mshr_cam_line(mshr_cam_line),
      .mshr_match_any(mshr_match_any),
      .mshr_match_write(mshr_match_write),
      .mshr_match_issued(mshr_match_issued),
      .mshr_match_full(mshr_match_full),
      .mshr_match_fetch(mshr_match_fetch),
      .mshr_free_any(mshr_free_any),
      .mshr_free_index(mshr_free_index),
      .mshr_alloc_valid(mshr_alloc_valid),
      .mshr_alloc_write(mshr_alloc_write),
      .mshr_alloc_line(mshr_alloc_line),
      .mshr_alloc_way(mshr_alloc_way),
      .mshr_alloc_present(mshr_alloc_present),
      .mshr_alloc_fetch(mshr_alloc_fetch),
      .mshr_alloc_held_valid(mshr_alloc_held_valid),
      .mshr_alloc_held_dirty(mshr_alloc_held_dirty),
      .mshr_alloc_park(mshr_alloc_park),
      .mshr_alloc_wake(mshr_alloc_wake),
      .mshr_park_progress(mshr_park_progress),
      .mshr_park_valid(mshr_park_valid),
      .mshr_park_take(mshr_park_take),
      .mshr_park_line(mshr_park_line),
      .mshr_park_tag(mshr_park_tag),
      .mshr_park_mask(mshr_park_mask),
      .mshr_park_epoch(mshr_park_epoch),
      .mshr_attach_valid(mshr_attach_valid),
      .mshr_attach_fetch(mshr_attach_fetch),
      .mshr_waiter_tag(mshr_waiter_tag),
      .mshr_waiter_mask(mshr_waiter_mask),
      .mshr_waiter_epoch(mshr_waiter_epoch),
      .mshr_snoop_update_valid(mshr_snoop_update_valid),
      .mshr_snoop_update_invalid(mshr_snoop_update_invalid),
      .mshr_complete_valid(mshr_complete_valid),
      .mshr_complete_take(mshr_complete_take),
      .mshr_complete_index(mshr_complete_index),
      .mshr_complete_line(mshr_complete_line),
      .mshr_complete_way(mshr_complete_way),
      .mshr_complete_write(mshr_complete_write),
      .mshr_complete_present(mshr_complete_present),
      .mshr_complete_error(mshr_complete_error),
      .mshr_complete_state(mshr_complete_state),
      .mshr_complete_waiter_tags(mshr_complete_waiter_tags),
      .mshr_complete_waiter_masks(mshr_complete_waiter_masks),
      .mshr_complete_waiter_epochs(mshr_complete_waiter_epochs),
      .mshr_complete_waiter_valid(mshr_complete_waiter_valid),
      .mshr_retire_index(mshr_retire_index),
      .mshr_retire_held_valid(mshr_retire_held_valid),
      .mshr_retire_held_dirty(mshr_retire_held_dirty),
      .mshr_retire_fill_written(mshr_retire_fill_written),
      .mshr_retire_fill_dirty(mshr_retire_fill_dirty),
      .mshr_retire_valid(mshr_retire_valid),
      .mshr_retire_ack(mshr_retire_ack),
      .mshr_retire_event(mshr_retire_event),
      .fill_write_valid(fill_write_valid),
      .fill_write_grant(fill_write_grant),
      .fill_write_set(fill_write_set),
      .fill_write_way(fill_write_way),
      .fill_write_banks(fill_write_banks),
      .fill_write_data(fill_write_data),
      .wb_cam_valid(wb_cam_valid),
      .wb_cam_line(wb_cam_line),
      .wb_match_any(wb_match_any),
      .wb_match_index(wb_match_index),
      .wb_match_dirty(wb_match_dirty),
      .wb_free_any(wb_free_any),
      .wb_free_index(wb_free_index),
      .wb_alloc_valid(wb_alloc_valid),
      .wb_alloc_line(wb_alloc_line),
      .wb_alloc_dirty(wb_alloc_dirty),
      .wb_data_write_valid(wb_data_write_valid),
      .wb_data_write_index(wb_data_write_index),
      .wb_data_write(wb_data_write),
      .wb_snoop_read_valid(wb_snoop_read_valid),
      .wb_snoop_read_index(wb_snoop_read_index),
      .wb_snoop_read_data(wb_snoop_read_data),
      .wb_free_event(wb_free_event),
      .ans_push_valid(ans_push_valid),
      .ans_push_kind(ans_push_kind),
      .ans_push_err(ans_push_err),
      .ans_push_line(ans_push_line),
      .ans_push_data(ans_push_data),
      .ans_push_tags(ans_push_tags),
      .ans_push_masks(ans_push_masks),
      .ans_push_epochs(ans_push_epochs),
      .ans_push_waiters(ans_push_waiters),
      .ans_count(ans_count),
      .crsp_push_valid(crsp_push_valid),
      .crsp_push_op(crsp_push_op),
      .crsp_push_txn(crsp_push_txn),
      .crsp_push_line(crsp_push_line),
      .crsp_push_state(crsp_push_state),
      .crsp_push_data(crsp_push_data),
      .crsp_count(crsp_count),
      .sdat_push_valid(sdat_push_valid),
      .sdat_push_txn(sdat_push_txn),
      .sdat_push_line(sdat_push_line),
      .sdat_push_mask(sdat_push_mask),
      .sdat_push_data(sdat_push_data),
      .sdat_count(sdat_count),
      .stat_hit(stat_hit),
      .stat_miss(stat_miss),
      .stat_snoop(stat_snoop),
      .stat_writeback(stat_writeback)
  );

  localparam [2:0] OP_COMPLETE = 3'd4;

  // Reset in the first cycle only
  logic started_reg = 1'b0;

  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  // The miss table and the writeback buffer never hold one line together,
  // and no line is valid in two ways of its set. Simulation asserts both, in
  // the ownership and pipeline checkers.
  logic [`RK_CLIENT_WAYS-1:0] hits;
  logic                       s1_lookup;

  assign hits = u_pipe.hit_vector;
  assign s1_lookup = u_pipe.s1_valid_reg && (u_pipe.s1_op_reg != OP_COMPLETE);

  always_comb begin
    assume (rst_n == started_reg);
    assume (!(mshr_match_any && wb_match_any));
    assume (!s1_lookup || ((hits & (hits - 1'b1)) == '0));
  end

  // Answer that the snoop table gives
  logic [`RK_MOESI_W-1:0] state;
  logic [ `RK_MASK_W-1:0] dirty;
  logic                   present;
  logic                   snoop_on_miss;
  logic [`RK_MOESI_W-1:0] state_after;
  logic                   expect_reg;
  logic [`RK_MOESI_W-1:0] expect_state_reg;
  logic                   expect_data_reg;

  assign state = u_pipe.s2_entry[18:16];
  assign dirty = u_pipe.s2_entry[15:8] & u_pipe.s2_entry[7:0];
  assign present = u_pipe.s2_hit_reg && (state != `RK_MOESI_I);
  assign snoop_on_miss = u_pipe.is_snoop && mshr_match_any;

  always_comb begin
    if (!present || u_pipe.s2_snoop_invalid_reg) begin
      state_after = `RK_MOESI_I;
    end else if (state == `RK_MOESI_M) begin
      state_after = `RK_MOESI_O;
    end else if (state == `RK_MOESI_E) begin
      state_after = `RK_MOESI_S;
    end else begin
      state_after = state;
    end
  end

  wire snoop_on_buffer = u_pipe.is_snoop && !present && wb_match_any;
  logic buffer_expect_reg;
  logic [`RK_MASK_W-1:0] buffer_dirty_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_reg        <= 1'b0;
      buffer_expect_reg <= 1'b0;
    end else begin
      expect_reg        <= snoop_on_miss;
      buffer_expect_reg <= snoop_on_buffer;
    end
    expect_state_reg <= state_after;
    expect_data_reg  <= present && (dirty != '0);
    buffer_dirty_reg <= wb_match_dirty;
  end

  // A dirty victim leaves its way in I, still busy for the miss that took it
  wire [19:0] victim_entry = {1'b1, `RK_MOESI_I, {`RK_MASK_W{1'b0}}, {`RK_MASK_W{1'b0}}};

  always_comb begin
    if (rst_n) begin
      snoop_on_miss_clears :
      assert (!snoop_on_miss ||
              (mshr_snoop_update_valid &&
               (mshr_snoop_update_invalid == u_pipe.s2_snoop_invalid_reg)));
      snoop_on_miss_answer :
      assert (!expect_reg ||
              (crsp_push_valid && (crsp_push_op == `RK_FAB_SNP_RESP) &&
               (crsp_push_state == expect_state_reg) && (crsp_push_data == expect_data_reg)));

      // One owner for a dirty victim and for a line in the writeback buffer
      victim_leaves_cache :
      assert (!wb_alloc_valid ||
              (u_pipe.state_write && (u_pipe.state_write_entry == victim_entry) &&
               (wb_alloc_dirty == dirty) && (state != `RK_MOESI_I)));
      miss_not_in_buffer : assert (!(mshr_alloc_valid && !mshr_alloc_park) || !wb_match_any);
      snoop_on_buffer_answer :
      assert (!buffer_expect_reg ||
              (crsp_push_valid && (crsp_push_op == `RK_FAB_SNP_RESP) &&
               (crsp_push_state == `RK_MOESI_I) && (crsp_push_data == (buffer_dirty_reg != '0)) &&
               sdat_push_valid == (buffer_dirty_reg != '0) &&
               (!sdat_push_valid || (sdat_push_mask == buffer_dirty_reg))));
    end
  end

endmodule
