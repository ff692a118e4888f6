// Remote filter set pipeline
//
// An operation is picked into the issue stage, reads its set from the
// single-port set RAM in the next cycle, decides two cycles after the read
// and, if it changed the row, writes it back two cycles after deciding. The
// RAM port is driven only by registers, in copies that each drive a share of
// the macros. At decide the row comes from the newest write-back of the set
// that its read missed (decided, writing, just written), else from the RAM.
// Pseudo-LRU bits and the victim-queue flags of each set are flops, read and
// written only at decide.
`include "rk_defs.vh"

module rk_filter_pipe #(
    parameter ENTRIES = `RK_FILTER_ENTRIES,
    parameter SET_W = $clog2(ENTRIES / `RK_FILTER_WAYS),
    parameter TAG_W = `RK_REGION_ADDR_W - SET_W,
    parameter TRACKER_W = `RK_RECALL_TAG_W
) (
    input wire clk,
    input wire rst_n,
    input wire trusted,

    // Lookups
    input  wire                       s_lookup_valid,
    output wire                       s_lookup_ready,
    input  wire [`RK_LINE_ADDR_W-1:0] s_lookup_line,
    input  wire [`RK_LOOKUP_ID_W-1:0] s_lookup_id,
    output wire                       m_lookup_valid,
    output wire [`RK_LOOKUP_ID_W-1:0] m_lookup_id,
    output wire                       m_lookup_host_held,

    // Host operations
    input  wire                          s_hop_valid,
    output wire                          s_hop_ready,
    input  wire [`RK_HOST_TRACKER_W-1:0] s_hop_tracker,
    input  wire [   `RK_LINE_ADDR_W-1:0] s_hop_line,
    input  wire                          s_hop_write,
    output wire                          m_hop_valid,
    output wire [`RK_HOST_TRACKER_W-1:0] m_hop_tracker,
    output wire [  `RK_HOP_RESULT_W-1:0] m_hop_result,
    output wire                          m_wake_valid,
    output wire [             SET_W-1:0] m_wake_set,

    // Recall completions
    input  wire                 s_done_valid,
    output wire                 s_done_ready,
    input  wire [TRACKER_W-1:0] s_done_tracker,
    input  wire [    SET_W-1:0] s_done_set,
    input  wire [          2:0] s_done_way,
    input  wire                 done_pending,

    // Recall tracker allocation
    input  wire                         tracker_free,
    input  wire [        TRACKER_W-1:0] tracker_free_index,
    output wire                         claim_valid,
    output wire [        TRACKER_W-1:0] claim_tracker,
    output wire                         release_valid,
    output wire [        TRACKER_W-1:0] release_tracker,
    output wire                         start_valid,
    output wire [        TRACKER_W-1:0] start_tracker,
    output wire [            SET_W-1:0] start_set,
    output wire [                  2:0] start_way,
    output wire [`RK_REGION_ADDR_W-1:0] start_region,
    output wire [       `RK_MASK_W-1:0] start_mask,

    // Drain walk
    input  wire                       s_walk_valid,
    output wire                       s_walk_ready,
    input  wire [          SET_W-1:0] s_walk_set,
    input  wire [            TAG_W:0] s_walk_low,
    input  wire [          TAG_W+1:0] s_walk_high,
    input  wire [`RK_FILTER_WAYS-1:0] s_walk_ways,
    output wire                       walk_result_valid,
    output wire [`RK_FILTER_WAYS-1:0] walk_result_ways,

    // Statistics and status
    output wire inserted,
    output wire freed,
    output wire stat_victim_wait,
    output wire stat_parked,
    output wire init_busy
);

  localparam WAYS = `RK_FILTER_WAYS;
  localparam SETS = ENTRIES / WAYS;
  localparam ENTRY_W = `RK_FILTER_STATE_W + TAG_W + `RK_MASK_W;
  localparam ROW_W = WAYS * ENTRY_W;
  localparam PLRU_W = WAYS - 1;

  // Entry fields
  localparam PRESENT_LSB = 0;
  localparam TAG_LSB = `RK_MASK_W;
  localparam STATE_LSB = `RK_MASK_W + TAG_W;

  // Operation kinds
  localparam KIND_W = 3;
  localparam [KIND_W-1:0] KIND_DONE = 3'd0;
  localparam [KIND_W-1:0] KIND_HOST = 3'd1;
  localparam [KIND_W-1:0] KIND_PICK = 3'd2;
  localparam [KIND_W-1:0] KIND_WALK = 3'd3;
  localparam [KIND_W-1:0] KIND_LOOKUP = 3'd4;

  // Cycles between a bypassed walk step's result and its repeat, which cover
  // the three write-backs that a decide can take its row from
  localparam [1:0] HOLD_CYCLES = 2'd3;

  localparam integer LAST_SET_INDEX = SETS - 1;
  localparam [SET_W-1:0] LAST_SET = LAST_SET_INDEX[SET_W-1:0];

  // Copies of the RAM port registers, one for about every 128 sets
  localparam PORT_COPIES = (SETS + 127) / 128;

  // Stage registers: s0 RAM read, s1 data, s2 decide, s3 decided row
  reg s0_valid_reg;
  reg [KIND_W-1:0] s0_kind_reg;
  reg [SET_W-1:0] s0_set_reg;
  reg [TAG_W-1:0] s0_tag_reg;
  reg [2:0] s0_line_reg;
  reg [`RK_HOST_TRACKER_W-1:0] s0_tracker_reg;
  reg s0_write_reg;
  reg [2:0] s0_way_reg;
  reg [`RK_LOOKUP_ID_W-1:0] s0_id_reg;
  reg s0_held_reg;
  reg s0_untrusted_reg;
  reg [TAG_W:0] s0_low_reg;
  reg [TAG_W+1:0] s0_high_reg;

  reg s1_valid_reg;
  reg [KIND_W-1:0] s1_kind_reg;
  reg [SET_W-1:0] s1_set_reg;
  reg [TAG_W-1:0] s1_tag_reg;
  reg [2:0] s1_line_reg;
  reg [`RK_HOST_TRACKER_W-1:0] s1_tracker_reg;
  reg s1_write_reg;
  reg [2:0] s1_way_reg;
  reg [`RK_LOOKUP_ID_W-1:0] s1_id_reg;
  reg s1_held_reg;
  reg s1_untrusted_reg;
  reg [TAG_W:0] s1_low_reg;
  reg [TAG_W+1:0] s1_high_reg;

  reg s2_valid_reg;
  reg [KIND_W-1:0] s2_kind_reg;
  reg [SET_W-1:0] s2_set_reg;
  reg [TAG_W-1:0] s2_tag_reg;
  reg [2:0] s2_line_reg;
  reg [`RK_HOST_TRACKER_W-1:0] s2_tracker_reg;
  reg s2_write_reg;
  reg [2:0] s2_way_reg;
  reg [`RK_LOOKUP_ID_W-1:0] s2_id_reg;
  reg s2_held_reg;
  reg s2_untrusted_reg;
  reg [ROW_W-1:0] s2_row_reg;
  reg [WAYS-1:0] s2_in_range_reg;
  reg s2_same_s3_reg;
  reg s2_same_port_reg;
  reg s2_same_written_reg;

  reg s3_modifies_reg;
  reg [SET_W-1:0] s3_set_reg;
  reg [ROW_W-1:0] s3_row_reg;

  // Write-back on the port, and the one written in the previous cycle
  reg port_write_reg;
  reg [SET_W-1:0] port_set_reg;
  reg [ROW_W-1:0] port_row_reg;
  reg written_valid_reg;
  reg [ROW_W-1:0] written_row_reg;

  // Per-set state in flops
  reg [PLRU_W-1:0] plru_reg[0:SETS-1];
  reg [SETS-1:0] queued_reg;
  reg [SETS-1:0] starved_reg;

  // Out of reset, and the set RAM clear after it
  reg active_reg;
  reg init_reg;
  reg [SET_W-1:0] init_set_reg;

  // Registered outputs
  reg lookup_valid_reg;
  reg [`RK_LOOKUP_ID_W-1:0] lookup_id_reg;
  reg lookup_held_reg;
  reg hop_valid_reg;
  reg [`RK_HOST_TRACKER_W-1:0] hop_tracker_reg;
  reg [`RK_HOP_RESULT_W-1:0] hop_result_reg;
  reg wake_valid_reg;
  reg [SET_W-1:0] wake_set_reg;
  reg start_valid_reg;
  reg [TRACKER_W-1:0] start_tracker_reg;
  reg [SET_W-1:0] start_set_reg;
  reg [2:0] start_way_reg;
  reg [TAG_W-1:0] start_tag_reg;
  reg [`RK_MASK_W-1:0] start_mask_reg;
  reg push_valid_reg;
  reg [SET_W-1:0] push_set_reg;
  reg walk_result_valid_reg;
  reg [WAYS-1:0] walk_result_ways_reg;
  reg inserted_reg;
  reg freed_reg;
  reg victim_wait_reg;
  reg parked_reg;
  reg pick_busy_reg;
  reg walk_hold_reg;
  reg [1:0] walk_hold_age_reg;

  // Victim queue
  wire queue_valid;
  wire [SET_W-1:0] queue_set;
  wire queue_ready;

  // Issue for the RAM port of the next cycle, which a decided write-back takes.
  // The walk goes first, so that host operations and completions at full rate
  // cannot hold its step back. A walk step that decided on a bypassed row is
  // repeated. Until the repeat is picked, at least HOLD_CYCLES after the
  // result, only lookups may enter, so the repeat meets no write-back.
  wire port_busy = s3_modifies_reg;
  wire issue_open = !port_busy && !init_reg;
  wire walk_wanted = s_walk_valid && (!walk_hold_reg || walk_hold_age_reg == HOLD_CYCLES);
  wire others_held = s_walk_valid || walk_hold_reg;
  wire issue_walk = issue_open && walk_wanted;
  wire issue_done = issue_open && !others_held && s_done_valid;
  wire issue_host = issue_open && !others_held && !s_done_valid && s_hop_valid;
  wire pick_wanted = queue_valid && tracker_free && !pick_busy_reg;
  wire issue_pick = issue_open && !others_held && !s_done_valid && !s_hop_valid && pick_wanted;

  // A lookup also waits while a RecallAck has not reached the pipeline, so
  // that every lookup taken after the RecallAck sees the entry freed. Lookups
  // never write, so they may enter during the hold, ahead of the host
  // operations and picks that it keeps back. None of those has touched its set
  // yet, so the lookup answers as if it had come first.
  wire lookup_open = init_reg || (!port_busy && !s_done_valid && !done_pending && !walk_wanted &&
      (others_held || (!s_hop_valid && !pick_wanted)));
  wire issue_lookup = active_reg && lookup_open && s_lookup_valid;
  wire issue_read = issue_done || issue_host || issue_pick || issue_walk ||
      (issue_lookup && !init_reg);

  reg [KIND_W-1:0] issue_kind;
  reg [SET_W-1:0] issue_set;
  reg [TAG_W-1:0] issue_tag;
  reg [2:0] issue_line;
  reg [TAG_W:0] issue_low;
  reg [TAG_W+1:0] issue_high;

  always @(*) begin
    issue_kind = KIND_LOOKUP;
    issue_set  = s_lookup_line[3+:SET_W];
    issue_tag  = s_lookup_line[3+SET_W+:TAG_W];
    issue_line = s_lookup_line[2:0];
    issue_low  = s_walk_low;
    issue_high = s_walk_high;
    if (issue_done) begin
      issue_kind = KIND_DONE;
      issue_set  = s_done_set;
    end else if (issue_host) begin
      issue_kind = KIND_HOST;
      issue_set  = s_hop_line[3+:SET_W];
      issue_tag  = s_hop_line[3+SET_W+:TAG_W];
      issue_line = s_hop_line[2:0];
    end else if (issue_pick) begin
      issue_kind = KIND_PICK;
      issue_set  = queue_set;
    end else if (issue_walk) begin
      issue_kind = KIND_WALK;
      issue_set  = s_walk_set;
    end
  end

  wire [`RK_HOST_TRACKER_W-1:0] issue_tracker =
      issue_done ? {{(`RK_HOST_TRACKER_W - TRACKER_W) {1'b0}}, s_done_tracker} : s_hop_tracker;

  // Set RAM port of the next cycle: write-back first, then the clear after
  // reset, then reads
  wire [SET_W-1:0] port_addr_next = port_busy ? s3_set_reg : init_reg ? init_set_reg : issue_set;
  wire port_we_next = port_busy || init_reg;
  wire port_en_next = port_we_next || issue_read;

  // Port registers in copies. Each copy is kept apart in synthesis, so that
  // no net drives more than its share of the macros.
  wire [PORT_COPIES-1:0] ram_en;
  wire [PORT_COPIES-1:0] ram_we;
  wire [PORT_COPIES*SET_W-1:0] ram_addr;
  wire [ROW_W-1:0] ram_rdata;

  genvar copy;
  generate
    for (copy = 0; copy < PORT_COPIES; copy = copy + 1) begin : g_port
      (* keep *) reg en_reg;
      (* keep *) reg we_reg;
      (* keep *) reg [SET_W-1:0] addr_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          en_reg <= 1'b0;
          we_reg <= 1'b0;
        end else begin
          en_reg <= port_en_next;
          we_reg <= port_we_next;
        end
        addr_reg <= port_addr_next;
      end

      assign ram_en[copy] = en_reg;
      assign ram_we[copy] = we_reg;
      assign ram_addr[copy*SET_W+:SET_W] = addr_reg;
    end
  endgenerate

  rk_ram_sp #(
      .WIDTH (ROW_W),
      .DEPTH (SETS),
      .COPIES(PORT_COPIES)
  ) u_sets (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(port_row_reg),
      .rdata(ram_rdata)
  );

  // Drain range check on the row as read
  reg [WAYS-1:0] read_in_range;
  integer range_way;

  always @(*) begin
    for (range_way = 0; range_way < WAYS; range_way = range_way + 1) begin
      read_in_range[range_way] =
          {1'b0, ram_rdata[range_way*ENTRY_W+TAG_LSB+:TAG_W]} >= s1_low_reg &&
          {2'b0, ram_rdata[range_way*ENTRY_W+TAG_LSB+:TAG_W]} < s1_high_reg;
    end
  end

  // Decide: newest row of the set
  wire use_s3 = s3_modifies_reg && s2_same_s3_reg;
  wire use_port = port_write_reg && s2_same_port_reg;
  wire use_written = written_valid_reg && s2_same_written_reg;
  wire [ROW_W-1:0] row = use_s3 ? s3_row_reg : use_port ? port_row_reg :
      use_written ? written_row_reg : s2_row_reg;

  reg [WAYS-1:0] way_match;
  reg [WAYS-1:0] way_free;
  reg [WAYS-1:0] way_recalling;
  reg [WAYS-1:0] way_drain;
  reg [`RK_MASK_W-1:0] hit_present;
  reg [`RK_FILTER_STATE_W-1:0] hit_state;
  reg [2:0] hit_way;
  reg [2:0] free_way;
  reg [2:0] drain_way;
  integer way;

  always @(*) begin
    hit_present = {`RK_MASK_W{1'b0}};
    hit_state   = `RK_FILTER_INVALID;
    hit_way     = 3'd0;
    free_way    = 3'd0;
    drain_way   = 3'd0;
    for (way = 0; way < WAYS; way = way + 1) begin
      way_free[way] = row[way*ENTRY_W+STATE_LSB+:`RK_FILTER_STATE_W] == `RK_FILTER_INVALID;
      way_recalling[way] = row[way*ENTRY_W+STATE_LSB+:`RK_FILTER_STATE_W] == `RK_FILTER_RECALLING;
      way_match[way] = !way_free[way] && row[way*ENTRY_W+TAG_LSB+:TAG_W] == s2_tag_reg;
      way_drain[way] = s2_in_range_reg[way] && s_walk_ways[way] &&
          row[way*ENTRY_W+STATE_LSB+:`RK_FILTER_STATE_W] == `RK_FILTER_VALID;
      if (way_match[way]) begin
        hit_present = hit_present | row[way*ENTRY_W+PRESENT_LSB+:`RK_MASK_W];
        hit_state   = hit_state | row[way*ENTRY_W+STATE_LSB+:`RK_FILTER_STATE_W];
        hit_way     = way[2:0];
      end
    end
    for (way = WAYS - 1; way >= 0; way = way - 1) begin
      if (way_free[way]) begin
        free_way = way[2:0];
      end
      if (way_drain[way]) begin
        drain_way = way[2:0];
      end
    end
  end

  wire [`RK_MASK_W-1:0] line_bit = {{(`RK_MASK_W - 1) {1'b0}}, 1'b1} << s2_line_reg;
  wire hit = |way_match;
  wire hit_valid = hit && hit_state == `RK_FILTER_VALID;
  wire line_present = hit && |(hit_present & line_bit);
  wire any_free = |way_free;
  wire set_recalling = |way_recalling;
  wire walk_bypassed = use_s3 || use_port || use_written;

  // Pseudo-LRU victim and update
  wire [PLRU_W-1:0] plru = plru_reg[s2_set_reg];
  wire [2:0] victim_way;

  assign victim_way[2] = plru[0];
  assign victim_way[1] = victim_way[2] ? plru[2] : plru[1];
  assign victim_way[0] = plru[3+victim_way[2:1]];

  function [PLRU_W-1:0] plru_touch(input [PLRU_W-1:0] bits, input [2:0] used);
    begin
      plru_touch = bits;
      plru_touch[0] = !used[2];
      plru_touch[1+used[2]] = !used[1];
      plru_touch[3+used[2:1]] = !used[0];
    end
  endfunction

  // Decide
  reg [ROW_W-1:0] new_row;
  reg modifies;
  reg [`RK_HOP_RESULT_W-1:0] result;
  reg touch;
  reg [2:0] touch_way;
  reg start;
  reg [2:0] start_at;
  reg push;
  reg queued_clear;
  reg starve;
  reg insert;
  reg release_now;
  reg [WAYS-1:0] walk_ways;

  always @(*) begin
    new_row = row;
    modifies = 1'b0;
    result = `RK_HOP_GRANTED;
    touch = 1'b0;
    touch_way = hit_way;
    start = 1'b0;
    start_at = victim_way;
    push = 1'b0;
    queued_clear = 1'b0;
    starve = 1'b0;
    insert = 1'b0;
    release_now = 1'b0;
    walk_ways = s_walk_ways;

    if (s2_valid_reg) begin
      case (s2_kind_reg)
        KIND_DONE: begin
          new_row[s2_way_reg*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
          modifies = 1'b1;
          release_now = 1'b1;
        end

        KIND_HOST: begin
          if (s2_write_reg) begin
            if (!line_present && !s2_untrusted_reg) begin
              result = `RK_HOP_UNCOVERED;
            end
          end else if (hit_valid) begin
            new_row[hit_way*ENTRY_W+PRESENT_LSB+:`RK_MASK_W] = hit_present | line_bit;
            modifies = !line_present;
            touch = 1'b1;
          end else if (hit) begin
            result = `RK_HOP_PARKED;
          end else if (any_free) begin
            new_row[free_way*ENTRY_W+:ENTRY_W] = {`RK_FILTER_VALID, s2_tag_reg, line_bit};
            modifies = 1'b1;
            touch = 1'b1;
            touch_way = free_way;
            insert = 1'b1;
          end else begin
            result = `RK_HOP_PARKED;
            if (!set_recalling) begin
              if (tracker_free && !queue_valid) begin
                start = 1'b1;
              end else begin
                starve = 1'b1;
                push   = !queued_reg[s2_set_reg];
              end
            end
          end
        end

        KIND_PICK: begin
          if (starved_reg[s2_set_reg] && !any_free && !set_recalling) begin
            if (tracker_free) begin
              start = 1'b1;
              queued_clear = 1'b1;
            end else begin
              push = 1'b1;
            end
          end else begin
            queued_clear = 1'b1;
          end
        end

        KIND_WALK: begin
          // The walk holds its way mask until the result comes back, with
          // one operation in flight, so decide reads it from the port.
          if (!walk_bypassed) begin
            walk_ways = way_drain;
          end
          if (!walk_bypassed && |way_drain && !set_recalling && tracker_free) begin
            start = 1'b1;
            start_at = drain_way;
            walk_ways[drain_way] = 1'b0;
          end
        end

        default: begin
        end
      endcase
    end

    if (start) begin
      new_row[start_at*ENTRY_W+STATE_LSB+:`RK_FILTER_STATE_W] = `RK_FILTER_RECALLING;
      modifies = 1'b1;
    end
  end

  wire decide_lookup = s2_valid_reg && s2_kind_reg == KIND_LOOKUP;
  wire decide_host = s2_valid_reg && s2_kind_reg == KIND_HOST;
  wire decide_walk = s2_valid_reg && s2_kind_reg == KIND_WALK;
  wire decide_pick = s2_valid_reg && s2_kind_reg == KIND_PICK;

  // Pipeline registers
  always @(posedge clk) begin
    if (!rst_n) begin
      s0_valid_reg          <= 1'b0;
      s1_valid_reg          <= 1'b0;
      s2_valid_reg          <= 1'b0;
      s3_modifies_reg       <= 1'b0;
      port_write_reg        <= 1'b0;
      written_valid_reg     <= 1'b0;
      active_reg            <= 1'b0;
      init_reg              <= 1'b1;
      init_set_reg          <= {SET_W{1'b0}};
      lookup_valid_reg      <= 1'b0;
      hop_valid_reg         <= 1'b0;
      wake_valid_reg        <= 1'b0;
      start_valid_reg       <= 1'b0;
      push_valid_reg        <= 1'b0;
      walk_result_valid_reg <= 1'b0;
      inserted_reg          <= 1'b0;
      freed_reg             <= 1'b0;
      victim_wait_reg       <= 1'b0;
      parked_reg            <= 1'b0;
      pick_busy_reg         <= 1'b0;
      walk_hold_reg         <= 1'b0;
      walk_hold_age_reg     <= HOLD_CYCLES;
    end else begin
      s0_valid_reg      <= issue_done || issue_host || issue_pick || issue_walk || issue_lookup;
      active_reg        <= 1'b1;
      s1_valid_reg      <= s0_valid_reg;
      s2_valid_reg      <= s1_valid_reg;
      s3_modifies_reg   <= s2_valid_reg && modifies;
      port_write_reg    <= s3_modifies_reg;
      written_valid_reg <= port_write_reg;

      if (init_reg) begin
        init_set_reg <= init_set_reg + 1'b1;
        if (init_set_reg == LAST_SET) begin
          init_reg <= 1'b0;
        end
      end

      lookup_valid_reg      <= decide_lookup;
      hop_valid_reg         <= decide_host;
      wake_valid_reg        <= release_now;
      start_valid_reg       <= start;
      push_valid_reg        <= push;
      walk_result_valid_reg <= decide_walk;
      inserted_reg          <= insert;
      freed_reg             <= release_now;
      victim_wait_reg       <= push && decide_host;
      parked_reg            <= decide_host && result == `RK_HOP_PARKED;

      if (issue_pick) begin
        pick_busy_reg <= 1'b1;
      end else if (decide_pick) begin
        pick_busy_reg <= 1'b0;
      end

      if (decide_walk && walk_bypassed) begin
        walk_hold_reg     <= 1'b1;
        walk_hold_age_reg <= 2'd0;
      end else begin
        if (issue_walk) begin
          walk_hold_reg <= 1'b0;
        end
        if (walk_hold_age_reg != HOLD_CYCLES) begin
          walk_hold_age_reg <= walk_hold_age_reg + 1'b1;
        end
      end
    end

    // Issue to s0
    s0_kind_reg           <= issue_kind;
    s0_set_reg            <= issue_set;
    s0_tag_reg            <= issue_tag;
    s0_line_reg           <= issue_line;
    s0_tracker_reg        <= issue_tracker;
    s0_write_reg          <= s_hop_write;
    s0_way_reg            <= s_done_way;
    s0_id_reg             <= s_lookup_id;
    s0_held_reg           <= init_reg;
    s0_untrusted_reg      <= !trusted;
    s0_low_reg            <= issue_low;
    s0_high_reg           <= issue_high;

    // s0 to s1
    s1_kind_reg           <= s0_kind_reg;
    s1_set_reg            <= s0_set_reg;
    s1_tag_reg            <= s0_tag_reg;
    s1_line_reg           <= s0_line_reg;
    s1_tracker_reg        <= s0_tracker_reg;
    s1_write_reg          <= s0_write_reg;
    s1_way_reg            <= s0_way_reg;
    s1_id_reg             <= s0_id_reg;
    s1_held_reg           <= s0_held_reg;
    s1_untrusted_reg      <= s0_untrusted_reg;
    s1_low_reg            <= s0_low_reg;
    s1_high_reg           <= s0_high_reg;

    // s1 to s2
    s2_kind_reg           <= s1_kind_reg;
    s2_set_reg            <= s1_set_reg;
    s2_tag_reg            <= s1_tag_reg;
    s2_line_reg           <= s1_line_reg;
    s2_tracker_reg        <= s1_tracker_reg;
    s2_write_reg          <= s1_write_reg;
    s2_way_reg            <= s1_way_reg;
    s2_id_reg             <= s1_id_reg;
    s2_held_reg           <= s1_held_reg;
    s2_untrusted_reg      <= s1_untrusted_reg;
    s2_row_reg            <= ram_rdata;
    s2_in_range_reg       <= read_in_range;
    s2_same_s3_reg        <= s1_set_reg == s2_set_reg;
    s2_same_port_reg      <= s1_set_reg == s3_set_reg;
    s2_same_written_reg   <= s1_set_reg == port_set_reg;

    // s2 to s3, the port and the previous write-back. The port writes zeros
    // while the RAM is cleared.
    s3_set_reg            <= s2_set_reg;
    s3_row_reg            <= new_row;
    port_set_reg          <= s3_set_reg;
    port_row_reg          <= init_reg ? {ROW_W{1'b0}} : s3_row_reg;
    written_row_reg       <= port_row_reg;

    // Outputs
    lookup_id_reg        <= s2_id_reg;
    lookup_held_reg      <= s2_held_reg || s2_untrusted_reg || line_present;
    hop_tracker_reg      <= s2_tracker_reg;
    hop_result_reg       <= result;
    wake_set_reg         <= s2_set_reg;
    start_tracker_reg    <= tracker_free_index;
    start_set_reg        <= s2_set_reg;
    start_way_reg        <= start_at;
    start_tag_reg        <= row[start_at*ENTRY_W+TAG_LSB+:TAG_W];
    start_mask_reg       <= row[start_at*ENTRY_W+PRESENT_LSB+:`RK_MASK_W];
    push_set_reg         <= s2_set_reg;
    walk_result_ways_reg <= walk_ways;
  end

  // Per-set flags and pseudo-LRU, written only at decide. Every set has its
  // own write enable, so synthesis keeps the pseudo-LRU table in flops.
  integer set;

  always @(posedge clk) begin
    if (!rst_n) begin
      queued_reg  <= {SETS{1'b0}};
      starved_reg <= {SETS{1'b0}};
    end else begin
      if (push) begin
        queued_reg[s2_set_reg] <= 1'b1;
      end else if (queued_clear) begin
        queued_reg[s2_set_reg] <= 1'b0;
      end
      if (starve) begin
        starved_reg[s2_set_reg] <= 1'b1;
      end else if (release_now) begin
        starved_reg[s2_set_reg] <= 1'b0;
      end
    end

    for (set = 0; set < SETS; set = set + 1) begin
      if (!rst_n) begin
        plru_reg[set] <= {PLRU_W{1'b0}};
      end else if (touch && s2_set_reg == set[SET_W-1:0]) begin
        plru_reg[set] <= plru_touch(plru, touch_way);
      end
    end
  end

  // Victim queue: a set is queued at most once, so it never fills
  rk_fifo_ram #(
      .WIDTH(SET_W),
      .DEPTH(SETS)
  ) u_victim_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push_valid_reg),
      .s_ready(queue_ready),
      .s_data (push_set_reg),
      .m_valid(queue_valid),
      .m_ready(issue_pick),
      .m_data (queue_set),
      .count  ()
  );

  assign s_lookup_ready     = active_reg && lookup_open;
  assign m_lookup_valid     = lookup_valid_reg;
  assign m_lookup_id        = lookup_id_reg;
  assign m_lookup_host_held = lookup_held_reg;

  assign s_hop_ready        = active_reg && issue_open && !others_held && !s_done_valid;
  assign m_hop_valid        = hop_valid_reg;
  assign m_hop_tracker      = hop_tracker_reg;
  assign m_hop_result       = hop_result_reg;
  assign m_wake_valid       = wake_valid_reg;
  assign m_wake_set         = wake_set_reg;

  assign s_done_ready       = issue_open && !others_held;

  assign claim_valid        = start;
  assign claim_tracker      = tracker_free_index;
  assign release_valid      = release_now;
  assign release_tracker    = s2_tracker_reg[TRACKER_W-1:0];
  assign start_valid        = start_valid_reg;
  assign start_tracker      = start_tracker_reg;
  assign start_set          = start_set_reg;
  assign start_way          = start_way_reg;
  assign start_region       = {start_tag_reg, start_set_reg};
  assign start_mask         = start_mask_reg;

  assign s_walk_ready       = issue_walk;
  assign walk_result_valid  = walk_result_valid_reg;
  assign walk_result_ways   = walk_result_ways_reg;

  assign inserted           = inserted_reg;
  assign freed              = freed_reg;
  assign stat_victim_wait   = victim_wait_reg;
  assign stat_parked        = parked_reg;
  assign init_busy          = init_reg;

  wire unused_ok = &{1'b0, queue_ready, decide_pick};

endmodule
