// Client miss table
//
// Each of the 128 entries follows one line from its miss to its completion:
// the fabric read it issues, the Comp and fill beats that come back, and the
// waiting requests it serves. The line CAM is compared in the pipeline's
// second stage and its result registered for the third. Fill beats are
// written into the data banks here, skipping every sector the line holds
// valid, and an entry whose Comp and fill beats are all in is offered to the
// pipeline as a completion. A read that finds the line's request already sent
// opens a follow-up entry on the same way, chained behind the open one. Its
// request waits until the one ahead retires and hands over the sectors it
// filled, so later reads of the line can still merge into it. A read that
// can do none of these yet parks in a free entry of its own, out of the CAM,
// and is offered back to the pipeline after the next retired miss or freed
// writeback entry.
`include "rk_defs.vh"

module rk_client_mshr #(
    parameter SET_W   = 9,
    // At most 2 ** RK_CLIENT_MSHR_W, the fabric txn numbers below the writeback entries
    parameter ENTRIES = `RK_CLIENT_MSHRS
) (
    input wire clk,
    input wire rst_n,

    // Line CAM, compared in stage 1 and read in stage 2
    input  wire                         cam_valid,
    input  wire [  `RK_LINE_ADDR_W-1:0] cam_line,
    output wire                         match_any,
    output reg  [`RK_CLIENT_MSHR_W-1:0] match_index,
    output wire                         match_write,
    output wire                         match_issued,
    output wire                         match_full,
    output wire [       `RK_MASK_W-1:0] match_fetch,

    // Allocation and attach from stage 2
    output wire                         free_any,
    output wire [`RK_CLIENT_MSHR_W-1:0] free_index,
    input  wire                         alloc_valid,
    input  wire                         alloc_write,
    input  wire [  `RK_LINE_ADDR_W-1:0] alloc_line,
    input  wire [                  2:0] alloc_way,
    input  wire                         alloc_present,
    input  wire [       `RK_MASK_W-1:0] alloc_fetch,
    input  wire [       `RK_MASK_W-1:0] alloc_held_valid,
    input  wire [       `RK_MASK_W-1:0] alloc_held_dirty,
    input  wire                         alloc_park,
    input  wire                         alloc_wake,
    input  wire                         attach_valid,
    input  wire [       `RK_MASK_W-1:0] attach_fetch,
    input  wire [        `RK_TAG_W-1:0] waiter_tag,
    input  wire [       `RK_MASK_W-1:0] waiter_mask,
    input  wire [                  3:0] waiter_epoch,

    // Parked reads: woken by progress, offered to stage 0, freed when taken
    input  wire                         park_progress,
    output wire                         park_valid,
    input  wire                         park_take,
    output wire [  `RK_LINE_ADDR_W-1:0] park_line,
    output wire [        `RK_TAG_W-1:0] park_tag,
    output wire [       `RK_MASK_W-1:0] park_mask,
    output wire [                  3:0] park_epoch,

    // Snoop changes to the held sectors, from stage 2
    input wire snoop_update_valid,
    input wire snoop_update_invalid,

    // Completion offered to stage 0, and the entry's fields for the op
    output wire                         complete_valid,
    input  wire                         complete_take,
    output wire [`RK_CLIENT_MSHR_W-1:0] complete_index,
    output wire [  `RK_LINE_ADDR_W-1:0] complete_line,
    output wire [                  2:0] complete_way,
    output wire                         complete_write,
    output wire                         complete_present,
    output wire                         complete_error,
    output wire [      `RK_MOESI_W-1:0] complete_state,
    output wire [      4*`RK_TAG_W-1:0] complete_waiter_tags,
    output wire [     4*`RK_MASK_W-1:0] complete_waiter_masks,
    output wire [                 15:0] complete_waiter_epochs,
    output wire [                  3:0] complete_waiter_valid,

    // Held and filled sectors of the completing entry, read in stage 2
    input  wire [`RK_CLIENT_MSHR_W-1:0] retire_index,
    output wire [       `RK_MASK_W-1:0] retire_held_valid,
    output wire [       `RK_MASK_W-1:0] retire_held_dirty,
    output wire [       `RK_MASK_W-1:0] retire_fill_written,
    output wire [       `RK_MASK_W-1:0] retire_fill_dirty,
    input  wire                         retire_valid,
    input  wire                         retire_ack,

    // CompAck taken towards the fabric; the entry is free again after it
    input wire                         ack_sent_valid,
    input wire [`RK_CLIENT_MSHR_W-1:0] ack_sent_index,

    // Fabric requests
    output wire                         issue_valid,
    input  wire                         issue_ready,
    output wire [     `RK_FAB_OP_W-1:0] issue_op,
    output wire [`RK_CLIENT_MSHR_W-1:0] issue_index,
    output wire [  `RK_LINE_ADDR_W-1:0] issue_line,
    output wire [       `RK_MASK_W-1:0] issue_mask,

    // Comp and errors from the home
    input wire                         comp_valid,
    input wire [`RK_CLIENT_MSHR_W-1:0] comp_index,
    input wire                         comp_error,
    input wire [      `RK_MOESI_W-1:0] comp_state,
    input wire [       `RK_MASK_W-1:0] comp_mask,

    // Line of the last error Comp, from the cycle after it
    output wire [`RK_LINE_ADDR_W-1:0] error_line,

    // Fill beats from the home
    input  wire                            fill_in_valid,
    output wire                            fill_in_ready,
    input  wire [   `RK_CLIENT_MSHR_W-1:0] fill_in_index,
    input  wire                            fill_in_half,
    input  wire [`RK_FAB_HALF_SECTORS-1:0] fill_in_sectors,
    input  wire [`RK_FAB_HALF_SECTORS-1:0] fill_in_dirty,
    input  wire [      `RK_FAB_DATA_W-1:0] fill_in_data,

    // Fill writes into the data banks, one lane per half
    output wire [           1:0] fill_write_valid,
    input  wire [           1:0] fill_write_grant,
    output wire [   2*SET_W-1:0] fill_write_set,
    output wire [           5:0] fill_write_way,
    output wire [`RK_MASK_W-1:0] fill_write_banks,
    output wire [`RK_LINE_W-1:0] fill_write_data,

    output wire retire_event
);

  localparam INDEX_W = `RK_CLIENT_MSHR_W;
  localparam ADDR_W = $clog2(ENTRIES);
  localparam WAITERS = 4;
  localparam WAITER_W = `RK_TAG_W + `RK_MASK_W + 4;
  localparam HALF = `RK_FAB_HALF_SECTORS;

  // Entry flags
  reg     [        ENTRIES-1:0] valid_reg;
  reg     [        ENTRIES-1:0] acking_reg;
  reg     [        ENTRIES-1:0] write_reg;
  reg     [        ENTRIES-1:0] present_reg;
  reg     [        ENTRIES-1:0] issued_reg;
  reg     [        ENTRIES-1:0] comp_reg;
  reg     [        ENTRIES-1:0] error_reg;
  reg     [        ENTRIES-1:0] offered_reg;
  reg     [        ENTRIES-1:0] half_got_reg    [        0:1];
  reg     [        ENTRIES-1:0] followed_reg;
  reg     [        ENTRIES-1:0] behind_reg;
  reg     [        ENTRIES-1:0] parked_reg;
  reg     [        ENTRIES-1:0] wake_reg;
  reg     [        ENTRIES-1:0] park_offered_reg;

  // Entry fields
  reg     [`RK_LINE_ADDR_W-1:0] line_reg        [0:ENTRIES-1];
  reg     [                2:0] way_reg         [0:ENTRIES-1];
  reg     [     `RK_MASK_W-1:0] fetch_reg       [0:ENTRIES-1];
  reg     [     `RK_MASK_W-1:0] held_valid_reg  [0:ENTRIES-1];
  reg     [     `RK_MASK_W-1:0] held_dirty_reg  [0:ENTRIES-1];
  reg     [     `RK_MASK_W-1:0] written_reg     [0:ENTRIES-1];
  reg     [     `RK_MASK_W-1:0] fill_dirty_reg  [0:ENTRIES-1];
  reg     [     `RK_MASK_W-1:0] comp_mask_reg   [0:ENTRIES-1];
  reg     [    `RK_MOESI_W-1:0] comp_state_reg  [0:ENTRIES-1];
  reg     [                2:0] waiter_count_reg[0:ENTRIES-1];
  reg     [        INDEX_W-1:0] next_reg        [0:ENTRIES-1];

  integer                       entry;

  // CAM, one stage. An entry offered for completion is left out, so for the
  // completion itself a match means an entry is chained behind it. The last
  // entry of a chain is the one reads attach to.
  reg     [        ENTRIES-1:0] match_reg;
  reg     [        ENTRIES-1:0] last_match_reg;
  wire    [        ENTRIES-1:0] line_equal;

  genvar cam_entry;
  generate
    for (cam_entry = 0; cam_entry < ENTRIES; cam_entry = cam_entry + 1) begin : g_cam
      assign line_equal[cam_entry] = valid_reg[cam_entry] && !offered_reg[cam_entry] &&
          !parked_reg[cam_entry] && (line_reg[cam_entry] == cam_line);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      match_reg      <= {ENTRIES{1'b0}};
      last_match_reg <= {ENTRIES{1'b0}};
    end else begin
      match_reg      <= cam_valid ? line_equal : {ENTRIES{1'b0}};
      last_match_reg <= cam_valid ? (line_equal & ~followed_reg) : {ENTRIES{1'b0}};
    end
  end

  // Issue queue
  wire                         issue_push;
  wire                         issue_fire;
  wire                         issue_queue_ready_unused;
  wire [          INDEX_W-1:0] issue_head;
  // Entry numbers read the table by the bits it needs, because with fewer
  // than 128 entries a wider number reads past the end, which is x.
  wire [           ADDR_W-1:0] issue_entry = issue_head[ADDR_W-1:0];
  wire [$clog2(ENTRIES+1)-1:0] issue_count_unused;

  // Matched entry fields
  reg  [       `RK_MASK_W-1:0] match_fetch_or;
  reg                          match_write_or;
  reg                          match_issued_or;
  reg                          match_full_or;
  reg  [                  2:0] match_way;

  always @(*) begin
    match_index     = {INDEX_W{1'b0}};
    match_fetch_or  = {`RK_MASK_W{1'b0}};
    match_write_or  = 1'b0;
    match_issued_or = 1'b0;
    match_full_or   = 1'b0;
    match_way       = 3'd0;
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (last_match_reg[entry]) begin
        match_index     = match_index | entry[INDEX_W-1:0];
        match_way       = match_way | way_reg[entry];
        match_fetch_or  = match_fetch_or | fetch_reg[entry];
        match_write_or  = match_write_or | write_reg[entry];
        match_issued_or = match_issued_or | issued_reg[entry] | offered_reg[entry];
        match_full_or   = match_full_or | (waiter_count_reg[entry] == WAITERS[2:0]);
      end
    end
  end

  // An entry offered on the fabric counts as issued, so a merge never widens a
  // mask that is already on its way.
  assign match_any    = |match_reg;
  assign match_fetch  = match_fetch_or;
  assign match_write  = match_write_or;
  assign match_issued = match_issued_or || (issue_valid && last_match_reg[issue_entry]);
  assign match_full   = match_full_or;

  // Both kinds of allocation need the line missing from the table, so one
  // that matches is a follow-up
  wire               alloc_miss = alloc_valid && !alloc_park;
  wire               alloc_follow = alloc_miss && match_any;
  wire [ ADDR_W-1:0] retire_entry = retire_index[ADDR_W-1:0];
  wire               retire_followed = retire_valid && followed_reg[retire_entry];
  wire [INDEX_W-1:0] retire_next = next_reg[retire_entry];

  // Free entries, picked in two steps to keep the pick short. Each group of
  // GROUP_SIZE entries registers its first two free entries, leaving out the
  // one allocated in that cycle. From these the next cycle registers the
  // lowest, skipping the entry it allocates itself. A freed entry can
  // therefore be allocated two cycles after it is seen free, one later than
  // with a flat pick.
  localparam GROUP_SIZE = 16;
  localparam GROUPS = (ENTRIES + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam OFFSET_W = $clog2(GROUP_SIZE);

  reg [GROUPS*GROUP_SIZE-1:0] free_vector;
  reg [GROUPS*GROUP_SIZE-1:0] free_left_vector;
  reg [         OFFSET_W-1:0] group_first_reg        [0:GROUPS-1];
  reg [           GROUPS-1:0] group_first_found_reg;
  reg [         OFFSET_W-1:0] group_second_reg       [0:GROUPS-1];
  reg [           GROUPS-1:0] group_second_found_reg;
  reg [          INDEX_W-1:0] free_index_reg;
  reg                         free_any_reg;

  always @(*) begin
    free_vector      = {GROUPS * GROUP_SIZE{1'b0}};
    free_left_vector = {GROUPS * GROUP_SIZE{1'b0}};
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      free_vector[entry] = !valid_reg[entry] && !acking_reg[entry];
      free_left_vector[entry] = free_vector[entry] && (free_index_reg != entry[INDEX_W-1:0]);
    end
  end

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_free_group
      reg     [OFFSET_W-1:0] first;
      reg                    first_found;
      reg     [OFFSET_W-1:0] second;
      reg                    second_found;
      reg     [OFFSET_W-1:0] left_first;
      reg                    left_first_found;
      reg     [OFFSET_W-1:0] left_second;
      reg                    left_second_found;
      integer                offset;

      always @(*) begin
        first             = {OFFSET_W{1'b0}};
        first_found       = 1'b0;
        second            = {OFFSET_W{1'b0}};
        second_found      = 1'b0;
        left_first        = {OFFSET_W{1'b0}};
        left_first_found  = 1'b0;
        left_second       = {OFFSET_W{1'b0}};
        left_second_found = 1'b0;
        for (offset = GROUP_SIZE - 1; offset >= 0; offset = offset - 1) begin
          if (free_vector[group*GROUP_SIZE+offset]) begin
            second       = first;
            second_found = first_found;
            first        = offset[OFFSET_W-1:0];
            first_found  = 1'b1;
          end
          if (free_left_vector[group*GROUP_SIZE+offset]) begin
            left_second       = left_first;
            left_second_found = left_first_found;
            left_first        = offset[OFFSET_W-1:0];
            left_first_found  = 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          group_first_found_reg[group]  <= 1'b0;
          group_second_found_reg[group] <= 1'b0;
        end else if (alloc_valid) begin
          group_first_found_reg[group]  <= left_first_found;
          group_second_found_reg[group] <= left_second_found;
        end else begin
          group_first_found_reg[group]  <= first_found;
          group_second_found_reg[group] <= second_found;
        end
      end

      always @(posedge clk) begin
        group_first_reg[group]  <= alloc_valid ? left_first : first;
        group_second_reg[group] <= alloc_valid ? left_second : second;
      end
    end
  endgenerate

  // Both picks are ready before alloc_valid chooses between them
  reg     [INDEX_W-1:0] plain_pick;
  reg                   plain_found;
  reg     [INDEX_W-1:0] skip_pick;
  reg                   skip_found;
  reg     [INDEX_W-1:0] group_first_index;
  reg     [INDEX_W-1:0] group_second_index;
  reg                   group_skip;
  integer               group_index;

  always @(*) begin
    plain_pick  = {INDEX_W{1'b0}};
    plain_found = 1'b0;
    skip_pick   = {INDEX_W{1'b0}};
    skip_found  = 1'b0;
    for (group_index = GROUPS - 1; group_index >= 0; group_index = group_index - 1) begin
      group_first_index = {group_index[INDEX_W-OFFSET_W-1:0], group_first_reg[group_index]};
      group_second_index = {group_index[INDEX_W-OFFSET_W-1:0], group_second_reg[group_index]};
      group_skip = group_first_index == free_index_reg;
      if (group_first_found_reg[group_index]) begin
        plain_pick  = group_first_index;
        plain_found = 1'b1;
      end
      if (group_skip ? group_second_found_reg[group_index] : group_first_found_reg[group_index]) begin
        skip_pick  = group_skip ? group_second_index : group_first_index;
        skip_found = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      free_index_reg <= {INDEX_W{1'b0}};
      free_any_reg   <= 1'b0;
    end else if (alloc_valid) begin
      free_index_reg <= skip_pick;
      free_any_reg   <= skip_found;
    end else begin
      free_index_reg <= plain_pick;
      free_any_reg   <= plain_found;
    end
  end

  assign free_any   = free_any_reg;
  assign free_index = free_index_reg;

  // Parked read offer. The picked entry's line is captured with the read of
  // its waiter slot, and the slot's tag, mask and epoch in the next cycle. A
  // completion's read of the slots comes first.
  reg  [ENTRIES-1:0] park_ready_vector;
  reg  [INDEX_W-1:0] park_pick;
  reg                park_found;
  wire               park_read;
  reg                park_read_reg;
  reg                park_valid_reg;
  reg  [INDEX_W-1:0] park_index_reg;
  reg  [`RK_LINE_ADDR_W-1:0] park_line_reg;
  reg  [WAITER_W-1:0] park_fields_reg;

  // Waiter slots, one RAM per slot position
  wire [WAITER_W-1:0] waiter_read_data   [0:WAITERS-1];
  wire [ INDEX_W-1:0] waiter_write_index;
  wire [ INDEX_W-1:0] waiter_read_index;
  wire [         2:0] waiter_write_slot;
  wire                waiter_write;

  assign waiter_write       = (alloc_valid && !alloc_write) || attach_valid;
  assign waiter_write_index = alloc_valid ? free_index_reg : match_index;
  assign waiter_write_slot  = alloc_valid ? 3'd0 : waiter_count_reg[match_index];

  genvar waiter;
  generate
    for (waiter = 0; waiter < WAITERS; waiter = waiter + 1) begin : g_waiter
      rk_ram_1r1w #(
          .WIDTH(WAITER_W),
          .DEPTH(ENTRIES)
      ) u_waiter_ram (
          .clk    (clk),
          .wr_en  (waiter_write && (waiter_write_slot == waiter)),
          .wr_addr(waiter_write_index[ADDR_W-1:0]),
          .wr_data({waiter_tag, waiter_mask, waiter_epoch}),
          .rd_en  (complete_take || park_read),
          .rd_addr(waiter_read_index[ADDR_W-1:0]),
          .rd_data(waiter_read_data[waiter])
      );
    end
  endgenerate

  always @(*) begin
    park_ready_vector = parked_reg & wake_reg & ~park_offered_reg;
    park_pick = {INDEX_W{1'b0}};
    park_found = 1'b0;
    for (entry = ENTRIES - 1; entry >= 0; entry = entry - 1) begin
      if (park_ready_vector[entry]) begin
        park_pick = entry[INDEX_W-1:0];
        park_found = 1'b1;
      end
    end
  end

  assign park_read = park_found && !complete_take && !park_read_reg &&
      (!park_valid_reg || park_take);
  assign waiter_read_index = complete_take ? complete_index : park_pick;

  always @(posedge clk) begin
    if (!rst_n) begin
      park_read_reg  <= 1'b0;
      park_valid_reg <= 1'b0;
    end else begin
      park_read_reg <= park_read;
      if (park_read_reg) begin
        park_valid_reg <= 1'b1;
      end else if (park_take) begin
        park_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (park_read) begin
      park_index_reg <= park_pick;
      park_line_reg  <= line_reg[park_pick];
    end
    if (park_read_reg) begin
      park_fields_reg <= waiter_read_data[0];
    end
  end

  assign park_valid = park_valid_reg;
  assign park_line  = park_line_reg;
  assign {park_tag, park_mask, park_epoch} = park_fields_reg;

  // Completion picker
  reg  [ENTRIES-1:0] ready_vector;
  reg  [INDEX_W-1:0] pick;
  reg                pick_found;
  reg                complete_valid_reg;
  reg  [INDEX_W-1:0] complete_index_reg;
  wire [ ADDR_W-1:0] complete_entry = complete_index_reg[ADDR_W-1:0];
  reg  [        2:0] complete_count_reg;
  wire [ENTRIES-1:0] needed_half_0;
  wire [ENTRIES-1:0] needed_half_1;

  genvar ready_entry;
  generate
    for (ready_entry = 0; ready_entry < ENTRIES; ready_entry = ready_entry + 1) begin : g_ready
      assign needed_half_0[ready_entry] = |comp_mask_reg[ready_entry][HALF-1:0];
      assign needed_half_1[ready_entry] = |comp_mask_reg[ready_entry][2*HALF-1:HALF];
    end
  endgenerate

  always @(*) begin
    ready_vector = valid_reg & comp_reg & ~offered_reg & ~behind_reg &
        (error_reg | ((half_got_reg[0] | ~needed_half_0) & (half_got_reg[1] | ~needed_half_1)));
    if (complete_valid_reg) begin
      ready_vector[complete_index_reg] = 1'b0;
    end
    pick = {INDEX_W{1'b0}};
    pick_found = 1'b0;
    for (entry = ENTRIES - 1; entry >= 0; entry = entry - 1) begin
      if (ready_vector[entry]) begin
        pick = entry[INDEX_W-1:0];
        pick_found = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      complete_valid_reg <= 1'b0;
      complete_index_reg <= {INDEX_W{1'b0}};
    end else if (!complete_valid_reg || complete_take) begin
      complete_valid_reg <= pick_found;
      complete_index_reg <= pick;
    end
  end

  // Waiter count of the taken entry, for the slots read in stage 1
  always @(posedge clk) begin
    if (!rst_n) begin
      complete_count_reg <= 3'd0;
    end else if (complete_take) begin
      complete_count_reg <= waiter_count_reg[complete_entry];
    end
  end

  assign complete_valid   = complete_valid_reg;
  assign complete_index   = complete_index_reg;
  assign complete_line    = line_reg[complete_entry];
  assign complete_way     = way_reg[complete_entry];
  assign complete_write   = write_reg[complete_entry];
  assign complete_present = present_reg[complete_entry];
  assign complete_error   = error_reg[complete_entry];
  assign complete_state   = comp_state_reg[complete_entry];

  genvar out_waiter;
  generate
    for (out_waiter = 0; out_waiter < WAITERS; out_waiter = out_waiter + 1) begin : g_out_waiter
      assign {complete_waiter_tags[out_waiter*`RK_TAG_W+:`RK_TAG_W],
              complete_waiter_masks[out_waiter*`RK_MASK_W+:`RK_MASK_W],
              complete_waiter_epochs[out_waiter*4+:4]} = waiter_read_data[out_waiter];
      assign complete_waiter_valid[out_waiter] = (complete_count_reg > out_waiter);
    end
  endgenerate

  // Error Comp line
  reg [INDEX_W-1:0] error_index_reg;

  always @(posedge clk) begin
    if (comp_valid && comp_error) begin
      error_index_reg <= comp_index;
    end
  end

  assign error_line = line_reg[error_index_reg[ADDR_W-1:0]];

  assign retire_held_valid   = held_valid_reg[retire_entry];
  assign retire_held_dirty   = held_dirty_reg[retire_entry];
  assign retire_fill_written = written_reg[retire_entry];
  assign retire_fill_dirty   = fill_dirty_reg[retire_entry];
  assign retire_event        = retire_valid;

  // A retired entry keeps its tracker number until its CompAck has left, so
  // the home never sees the number reused before the CompAck.
  always @(posedge clk) begin
    if (!rst_n) begin
      acking_reg <= {ENTRIES{1'b0}};
    end else begin
      if (retire_valid && retire_ack) begin
        acking_reg[retire_index] <= 1'b1;
      end
      if (ack_sent_valid) begin
        acking_reg[ack_sent_index] <= 1'b0;
      end
    end
  end

  // Issue queue of allocated entries, and of follow-up entries once the entry
  // ahead retires. Both come from stage 2, so they never meet.
  assign issue_push = (alloc_miss && !alloc_follow) || retire_followed;

  rk_fifo_ram #(
      .WIDTH(INDEX_W),
      .DEPTH(ENTRIES)
  ) u_issue_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(issue_push),
      .s_ready(issue_queue_ready_unused),
      .s_data (retire_followed ? retire_next : free_index_reg),
      .m_valid(issue_valid),
      .m_ready(issue_ready),
      .m_data (issue_head),
      .count  (issue_count_unused)
  );

  assign issue_fire  = issue_valid && issue_ready;
  assign issue_index = issue_head;
  assign issue_op    = write_reg[issue_entry] ? `RK_FAB_RD_UNIQUE : `RK_FAB_RD_SHARED;
  assign issue_line  = line_reg[issue_entry];
  assign issue_mask  = fetch_reg[issue_entry];

  // Fill lanes, one per half, so both halves of a line can land in one cycle
  reg  [               1:0] lane_valid_reg;
  reg  [       INDEX_W-1:0] lane_index_reg  [0:1];
  reg  [          HALF-1:0] lane_sectors_reg[0:1];
  reg  [          HALF-1:0] lane_dirty_reg  [0:1];
  reg  [`RK_FAB_DATA_W-1:0] lane_data_reg   [0:1];
  wire [          HALF-1:0] lane_banks      [0:1];
  wire [               1:0] lane_done;
  wire [               1:0] lane_free;

  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      // Sectors the line already holds valid are never overwritten
      assign lane_banks[lane] = lane_sectors_reg[lane] &
          ~held_valid_reg[lane_index_reg[lane][ADDR_W-1:0]][lane*HALF+:HALF];
      assign lane_done[lane] = lane_valid_reg[lane] && fill_write_grant[lane];
      assign lane_free[lane] = !lane_valid_reg[lane] || lane_done[lane];
      assign fill_write_valid[lane] = lane_valid_reg[lane];
      assign fill_write_set[lane*SET_W+:SET_W] = line_reg[lane_index_reg[lane][ADDR_W-1:0]][SET_W-1:0];
      assign fill_write_way[lane*3+:3] = way_reg[lane_index_reg[lane][ADDR_W-1:0]];
      assign fill_write_banks[lane*HALF+:HALF] = lane_banks[lane];
      assign fill_write_data[lane*`RK_FAB_DATA_W+:`RK_FAB_DATA_W] = lane_data_reg[lane];

      always @(posedge clk) begin
        if (!rst_n) begin
          lane_valid_reg[lane] <= 1'b0;
        end else if (fill_in_valid && fill_in_ready && (fill_in_half == lane)) begin
          lane_valid_reg[lane] <= 1'b1;
        end else if (lane_done[lane]) begin
          lane_valid_reg[lane] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (fill_in_valid && fill_in_ready && (fill_in_half == lane)) begin
          lane_index_reg[lane]   <= fill_in_index;
          lane_sectors_reg[lane] <= fill_in_sectors;
          lane_dirty_reg[lane]   <= fill_in_dirty;
          lane_data_reg[lane]    <= fill_in_data;
        end
      end
    end
  endgenerate

  assign fill_in_ready = fill_in_half ? lane_free[1] : lane_free[0];

  // Flags
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg       <= {ENTRIES{1'b0}};
      issued_reg      <= {ENTRIES{1'b0}};
      comp_reg        <= {ENTRIES{1'b0}};
      error_reg       <= {ENTRIES{1'b0}};
      offered_reg     <= {ENTRIES{1'b0}};
      write_reg       <= {ENTRIES{1'b0}};
      present_reg     <= {ENTRIES{1'b0}};
      half_got_reg[0] <= {ENTRIES{1'b0}};
      half_got_reg[1] <= {ENTRIES{1'b0}};
      followed_reg    <= {ENTRIES{1'b0}};
      behind_reg      <= {ENTRIES{1'b0}};
      parked_reg      <= {ENTRIES{1'b0}};
      wake_reg        <= {ENTRIES{1'b0}};
      park_offered_reg <= {ENTRIES{1'b0}};
    end else begin
      // Progress wakes every parked read, each to be offered once
      if (park_progress) begin
        wake_reg <= parked_reg;
      end
      if (park_read) begin
        wake_reg[park_pick]         <= 1'b0;
        park_offered_reg[park_pick] <= 1'b1;
      end
      if (alloc_valid) begin
        valid_reg[free_index_reg]       <= 1'b1;
        write_reg[free_index_reg]       <= alloc_write;
        present_reg[free_index_reg]     <= alloc_present;
        issued_reg[free_index_reg]      <= 1'b0;
        comp_reg[free_index_reg]        <= 1'b0;
        error_reg[free_index_reg]       <= 1'b0;
        offered_reg[free_index_reg]     <= 1'b0;
        half_got_reg[0][free_index_reg] <= 1'b0;
        half_got_reg[1][free_index_reg] <= 1'b0;
        followed_reg[free_index_reg]    <= 1'b0;
        behind_reg[free_index_reg]      <= alloc_follow;
        parked_reg[free_index_reg]      <= alloc_park;
        wake_reg[free_index_reg]        <= alloc_park && alloc_wake;
        park_offered_reg[free_index_reg] <= 1'b0;
      end
      // A parked read leaves its entry when stage 0 takes it
      if (park_take) begin
        valid_reg[park_index_reg]        <= 1'b0;
        parked_reg[park_index_reg]       <= 1'b0;
        wake_reg[park_index_reg]         <= 1'b0;
        park_offered_reg[park_index_reg] <= 1'b0;
      end
      if (alloc_follow) begin
        followed_reg[match_index] <= 1'b1;
      end
      if (issue_fire) begin
        issued_reg[issue_head] <= 1'b1;
      end
      if (comp_valid) begin
        comp_reg[comp_index]  <= 1'b1;
        error_reg[comp_index] <= comp_error;
      end
      if (lane_done[0]) begin
        half_got_reg[0][lane_index_reg[0]] <= 1'b1;
      end
      if (lane_done[1]) begin
        half_got_reg[1][lane_index_reg[1]] <= 1'b1;
      end
      if (complete_take) begin
        offered_reg[complete_index_reg] <= 1'b1;
      end
      if (retire_valid) begin
        valid_reg[retire_index] <= 1'b0;
      end
      if (retire_followed) begin
        behind_reg[retire_next]  <= 1'b0;
        present_reg[retire_next] <= present_reg[retire_entry] || !error_reg[retire_entry];
      end
    end
  end

  // Fields, written entry by entry so that the table stays in flops. A sector
  // that comes dirty stays dirty even where we kept our own valid copy, because
  // the previous owner's dirty data now has no other home.
  reg [`RK_MASK_W-1:0] lane_written[0:1];
  reg [`RK_MASK_W-1:0] lane_dirty_written[0:1];

  always @(*) begin
    lane_written[0] = {{HALF{1'b0}}, lane_banks[0]};
    lane_written[1] = {lane_banks[1], {HALF{1'b0}}};
    lane_dirty_written[0] = {{HALF{1'b0}}, lane_sectors_reg[0] & lane_dirty_reg[0]};
    lane_dirty_written[1] = {lane_sectors_reg[1] & lane_dirty_reg[1], {HALF{1'b0}}};
  end

  // Sectors the line holds once the retiring entry's fill has landed, handed
  // to the entry chained behind it. An entry whose Comp carried an error hands
  // over the line as it was, since the follower's own view may predate an
  // earlier fill.
  wire [`RK_MASK_W-1:0] handed_valid = held_valid_reg[retire_entry] | written_reg[retire_entry];
  wire [`RK_MASK_W-1:0] handed_dirty = (held_dirty_reg[retire_entry] & held_valid_reg[retire_entry]) |
      fill_dirty_reg[retire_entry];
  wire hand_over = retire_followed;

  always @(posedge clk) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (alloc_valid && (free_index_reg == entry[INDEX_W-1:0])) begin
        line_reg[entry]       <= alloc_line;
        way_reg[entry]        <= alloc_follow ? match_way : alloc_way;
        fetch_reg[entry]      <= alloc_fetch;
        held_valid_reg[entry] <= alloc_held_valid;
        held_dirty_reg[entry] <= alloc_held_dirty;
        written_reg[entry]    <= {`RK_MASK_W{1'b0}};
        fill_dirty_reg[entry] <= {`RK_MASK_W{1'b0}};
      end else begin
        if (attach_valid && last_match_reg[entry]) begin
          fetch_reg[entry] <= fetch_reg[entry] | attach_fetch;
        end
        if (snoop_update_valid && snoop_update_invalid && match_reg[entry]) begin
          held_valid_reg[entry] <= {`RK_MASK_W{1'b0}};
          held_dirty_reg[entry] <= {`RK_MASK_W{1'b0}};
        end else if (hand_over && (retire_next == entry[INDEX_W-1:0])) begin
          held_valid_reg[entry] <= handed_valid;
          held_dirty_reg[entry] <= handed_dirty;
        end
        // Both lanes may finish on one entry in the same cycle
        written_reg[entry] <= written_reg[entry] |
            ((lane_done[0] && (lane_index_reg[0] == entry[INDEX_W-1:0])) ? lane_written[0] : {`RK_MASK_W{1'b0}}) |
            ((lane_done[1] && (lane_index_reg[1] == entry[INDEX_W-1:0])) ? lane_written[1] : {`RK_MASK_W{1'b0}});
        fill_dirty_reg[entry] <= fill_dirty_reg[entry] |
            ((lane_done[0] && (lane_index_reg[0] == entry[INDEX_W-1:0])) ? lane_dirty_written[0] :
             {`RK_MASK_W{1'b0}}) |
            ((lane_done[1] && (lane_index_reg[1] == entry[INDEX_W-1:0])) ? lane_dirty_written[1] :
             {`RK_MASK_W{1'b0}});
      end
      if (alloc_follow && last_match_reg[entry]) begin
        next_reg[entry] <= free_index_reg;
      end
      if (comp_valid && (comp_index == entry[INDEX_W-1:0])) begin
        comp_mask_reg[entry]  <= comp_error ? {`RK_MASK_W{1'b0}} : comp_mask;
        comp_state_reg[entry] <= comp_state;
      end
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (!rst_n) begin
        waiter_count_reg[entry] <= 3'd0;
      end else if (alloc_valid && (free_index_reg == entry[INDEX_W-1:0])) begin
        waiter_count_reg[entry] <= alloc_write ? 3'd0 : 3'd1;
      end else if (attach_valid && last_match_reg[entry]) begin
        waiter_count_reg[entry] <= waiter_count_reg[entry] + 3'd1;
      end
    end
  end

endmodule
