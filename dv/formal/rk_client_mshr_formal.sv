// Client miss table at two entries, proved to keep the sectors a line holds
// valid apart from those its fill writes, with the pipeline and the home free
// within the rules assumed below
`include "rk_defs.vh"

module rk_client_mshr_formal #(
    parameter ENTRIES = 2
) (
    input logic clk,
    input logic rst_n,

    input logic                         cam_valid,
    input logic [  `RK_LINE_ADDR_W-1:0] cam_line,
    input logic                         alloc_valid,
    input logic                         alloc_write,
    input logic [  `RK_LINE_ADDR_W-1:0] alloc_line,
    input logic [                  2:0] alloc_way,
    input logic                         alloc_present,
    input logic [       `RK_MASK_W-1:0] alloc_fetch,
    input logic [       `RK_MASK_W-1:0] alloc_held_valid,
    input logic [       `RK_MASK_W-1:0] alloc_held_dirty,
    input logic                         alloc_park,
    input logic                         alloc_wake,
    input logic                         park_progress,
    input logic                         park_take,
    input logic                         attach_valid,
    input logic [       `RK_MASK_W-1:0] attach_fetch,
    input logic                         snoop_update_valid,
    input logic                         snoop_update_invalid,
    input logic                         complete_take,
    input logic [`RK_CLIENT_MSHR_W-1:0] retire_index,
    input logic                         retire_valid,
    input logic                         ack_sent_valid,
    input logic [`RK_CLIENT_MSHR_W-1:0] ack_sent_index,
    input logic                         issue_ready,
    input logic                         comp_valid,
    input logic [`RK_CLIENT_MSHR_W-1:0] comp_index,
    input logic                         comp_error,
    input logic [      `RK_MOESI_W-1:0] comp_state,
    input logic [       `RK_MASK_W-1:0] comp_mask,
    input logic                         fill_in_valid,
    input logic [`RK_CLIENT_MSHR_W-1:0] fill_in_index,
    input logic                         fill_in_half,
    input logic [                  3:0] fill_in_sectors,
    input logic [                  3:0] fill_in_dirty,
    input logic [                  1:0] fill_write_grant
);

  localparam HALF = `RK_FAB_HALF_SECTORS;
  localparam ADDR_W = $clog2(ENTRIES);

  logic                         match_any;
  logic [`RK_CLIENT_MSHR_W-1:0] match_index;
  logic                         match_write;
  logic                         match_issued;
  logic                         match_full;
  logic [       `RK_MASK_W-1:0] match_fetch;
  logic                         free_any;
  logic [`RK_CLIENT_MSHR_W-1:0] free_index;
  logic                         park_valid;
  logic [  `RK_LINE_ADDR_W-1:0] park_line;
  logic [        `RK_TAG_W-1:0] park_tag;
  logic [       `RK_MASK_W-1:0] park_mask;
  logic [                  3:0] park_epoch;
  logic                         complete_valid;
  logic [`RK_CLIENT_MSHR_W-1:0] complete_index;
  logic [  `RK_LINE_ADDR_W-1:0] complete_line;
  logic [                  2:0] complete_way;
  logic                         complete_write;
  logic                         complete_present;
  logic                         complete_error;
  logic [      `RK_MOESI_W-1:0] complete_state;
  logic [      4*`RK_TAG_W-1:0] complete_waiter_tags;
  logic [     4*`RK_MASK_W-1:0] complete_waiter_masks;
  logic [                 15:0] complete_waiter_epochs;
  logic [                  3:0] complete_waiter_valid;
  logic [       `RK_MASK_W-1:0] retire_held_valid;
  logic [       `RK_MASK_W-1:0] retire_held_dirty;
  logic [       `RK_MASK_W-1:0] retire_fill_written;
  logic [       `RK_MASK_W-1:0] retire_fill_dirty;
  logic                         issue_valid;
  logic [     `RK_FAB_OP_W-1:0] issue_op;
  logic [`RK_CLIENT_MSHR_W-1:0] issue_index;
  logic [  `RK_LINE_ADDR_W-1:0] issue_line;
  logic [       `RK_MASK_W-1:0] issue_mask;
  logic [  `RK_LINE_ADDR_W-1:0] error_line;
  logic                         fill_in_ready;
  logic [                  1:0] fill_write_valid;
  logic [                  1:0] fill_write_set;
  logic [                  5:0] fill_write_way;
  logic [       `RK_MASK_W-1:0] fill_write_banks;
  logic [       `RK_LINE_W-1:0] fill_write_data;
  logic                         retire_event;

  rk_client_mshr #(
      .SET_W  (1),
      .ENTRIES(ENTRIES)
  ) u_mshr (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cam_valid             (cam_valid),
      .cam_line              (cam_line),
      .match_any             (match_any),
      .match_index           (match_index),
      .match_write           (match_write),
      .match_issued          (match_issued),
      .match_full            (match_full),
      .match_fetch           (match_fetch),
      .free_any              (free_any),
      .free_index            (free_index),
      .alloc_valid           (alloc_valid),
      .alloc_write           (alloc_write),
      .alloc_line            (alloc_line),
      .alloc_way             (alloc_way),
      .alloc_present         (alloc_present),
      .alloc_fetch           (alloc_fetch),
      .alloc_held_valid      (alloc_held_valid),
      .alloc_held_dirty      (alloc_held_dirty),
      .alloc_park            (alloc_park),
      .alloc_wake            (alloc_wake),
      .park_progress         (park_progress),
      .park_valid            (park_valid),
      .park_take             (park_take),
      .park_line             (park_line),
      .park_tag              (park_tag),
      .park_mask             (park_mask),
      .park_epoch            (park_epoch),
      .attach_valid          (attach_valid),
      .attach_fetch          (attach_fetch),
      .waiter_tag            ('0),
      .waiter_mask           ('0),
      .waiter_epoch          ('0),
      .snoop_update_valid    (snoop_update_valid),
      .snoop_update_invalid  (snoop_update_invalid),
      .complete_valid        (complete_valid),
      .complete_take         (complete_take),
      .complete_index        (complete_index),
      .complete_line         (complete_line),
      .complete_way          (complete_way),
      .complete_write        (complete_write),
      .complete_present      (complete_present),
      .complete_error        (complete_error),
      .complete_state        (complete_state),
      .complete_waiter_tags  (complete_waiter_tags),
      .complete_waiter_masks (complete_waiter_masks),
      .complete_waiter_epochs(complete_waiter_epochs),
      .complete_waiter_valid (complete_waiter_valid),
      .retire_index          (retire_index),
      .retire_held_valid     (retire_held_valid),
      .retire_held_dirty     (retire_held_dirty),
      .retire_fill_written   (retire_fill_written),
      .retire_fill_dirty     (retire_fill_dirty),
      .retire_valid          (retire_valid),
      .retire_ack            (retire_valid),
      .ack_sent_valid        (ack_sent_valid),
      .ack_sent_index        (ack_sent_index),
      .issue_valid           (issue_valid),
      .issue_ready           (issue_ready),
      .issue_op              (issue_op),
      .issue_index           (issue_index),
      .issue_line            (issue_line),
      .issue_mask            (issue_mask),
      .comp_valid            (comp_valid),
      .comp_index            (comp_index),
      .comp_error            (comp_error),
      .comp_state            (comp_state),
      .comp_mask             (comp_mask),
      .error_line            (error_line),
      .fill_in_valid         (fill_in_valid),
      .fill_in_ready         (fill_in_ready),
      .fill_in_index         (fill_in_index),
      .fill_in_half          (fill_in_half),
      .fill_in_sectors       (fill_in_sectors),
      .fill_in_dirty         (fill_in_dirty),
      .fill_in_data          ('0),
      .fill_write_valid      (fill_write_valid),
      .fill_write_grant      (fill_write_grant),
      .fill_write_set        (fill_write_set),
      .fill_write_way        (fill_write_way),
      .fill_write_banks      (fill_write_banks),
      .fill_write_data       (fill_write_data),
      .retire_event          (retire_event)
  );

  // Reset in the first cycle only
  logic started_reg = 1'b0;

  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  // The pipeline allocates only a free entry, takes only what is offered and
  // retires only an entry whose completion it has taken. Stage 2 holds one
  // operation, so allocation, attach, snoop update and retirement never meet,
  // and each acts on the line compared in the cycle before.
  // The set interlock
  // keeps an operation that matched an entry from acting on it once its
  // completion has been taken.
  wire [1:0] lane_valid = u_mshr.lane_valid_reg;
  logic cam_valid_reg;
  logic [`RK_LINE_ADDR_W-1:0] cam_line_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cam_valid_reg <= 1'b0;
    end else begin
      cam_valid_reg <= cam_valid;
    end
    cam_line_reg <= cam_line;
  end

  logic [ENTRIES-1:0] matched_offered;

  assign matched_offered = u_mshr.match_reg & u_mshr.offered_reg;

  always_comb begin
    assume (rst_n == started_reg);
    assume (!alloc_valid || free_any);
    assume (!complete_take || complete_valid);
    assume (!park_take || park_valid);
    assume (!retire_valid ||
            ((retire_index < ENTRIES) && u_mshr.valid_reg[retire_index[ADDR_W-1:0]] &&
             u_mshr.offered_reg[retire_index[ADDR_W-1:0]]));
    assume (!(alloc_valid || attach_valid || snoop_update_valid) || (matched_offered == '0));
    assume ($countones({alloc_valid, attach_valid, snoop_update_valid, retire_valid}) <= 1);
    assume (!(alloc_valid || attach_valid || snoop_update_valid) || cam_valid_reg);
    assume (!alloc_valid || (alloc_line == cam_line_reg));
  end

  // The home sends Comp and fill beats only for a request it has received,
  // one beat for each half of the Comp's mask, and none with an error Comp
  wire [`RK_CLIENT_MSHR_W-1:0] lane_index_0 = u_mshr.lane_index_reg[0];
  wire [`RK_CLIENT_MSHR_W-1:0] lane_index_1 = u_mshr.lane_index_reg[1];
  wire [ADDR_W-1:0] fill_entry = fill_in_index[ADDR_W-1:0];
  wire [ADDR_W-1:0] comp_entry = comp_index[ADDR_W-1:0];
  wire [`RK_MASK_W-1:0] fill_comp_mask = u_mshr.comp_mask_reg[fill_entry];
  wire fill_lane_busy = fill_in_half ? (lane_valid[1] && (lane_index_1 == fill_in_index)) :
      (lane_valid[0] && (lane_index_0 == fill_in_index));
  wire comp_half_0 = u_mshr.half_got_reg[0][comp_entry] ||
      (lane_valid[0] && (lane_index_0 == comp_index));
  wire comp_half_1 = u_mshr.half_got_reg[1][comp_entry] ||
      (lane_valid[1] && (lane_index_1 == comp_index));

  always_comb begin
    assume (!ack_sent_valid || (ack_sent_index < ENTRIES));
    if (comp_valid) begin
      assume ((comp_index < ENTRIES) && u_mshr.valid_reg[comp_entry] &&
              u_mshr.issued_reg[comp_entry] && !u_mshr.comp_reg[comp_entry]);
      assume (!comp_error || (!comp_half_0 && !comp_half_1));
      assume (!comp_half_0 || (comp_mask[HALF-1:0] != '0));
      assume (!comp_half_1 || (comp_mask[2*HALF-1:HALF] != '0));
    end
    if (fill_in_valid) begin
      assume ((fill_in_index < ENTRIES) && u_mshr.valid_reg[fill_entry] &&
              u_mshr.issued_reg[fill_entry] && !u_mshr.half_got_reg[fill_in_half][fill_entry] &&
              !fill_lane_busy);
      assume (!comp_valid || (comp_index != fill_in_index));
      assume (!u_mshr.comp_reg[fill_entry] ||
              (!u_mshr.error_reg[fill_entry] &&
               ((fill_in_half ? fill_comp_mask[2*HALF-1:HALF] : fill_comp_mask[HALF-1:0]) != '0)));
    end
  end

  // No sector of a line both held valid and written by its fill
  logic [ENTRIES-1:0] valid_and_written;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      valid_and_written[entry] = u_mshr.valid_reg[entry] && !u_mshr.parked_reg[entry] &&
          ((u_mshr.held_valid_reg[entry] & u_mshr.written_reg[entry]) != '0);
    end
  end

  always_comb begin
    if (rst_n) begin
      held_not_filled : assert (valid_and_written == '0);
    end
  end

  // What the bounded depth reaches
  wire handover_of_fill = retire_valid && u_mshr.followed_reg[retire_index[ADDR_W-1:0]] &&
      (u_mshr.written_reg[retire_index[ADDR_W-1:0]] != '0);
  logic handed_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handed_reg <= 1'b0;
    end else if (handover_of_fill) begin
      handed_reg <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      chain_of_three : cover ($countones(u_mshr.behind_reg & u_mshr.valid_reg) == 2);
      filled_line_handed : cover (handover_of_fill);
      middle_handed :
      cover (handover_of_fill &&
             u_mshr.followed_reg[u_mshr.next_reg[retire_index[ADDR_W-1:0]][ADDR_W-1:0]]);
      fill_after_hand_over : cover (handed_reg && (fill_write_grant & fill_write_valid) != '0);
    end
  end

endmodule
