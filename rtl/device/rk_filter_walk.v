// Drain walk of the remote filter
//
// A drain visits the sets its region range maps to once, one walk operation
// at a time. At the first visit to a set it notes the ways holding a valid
// entry of the range, and it stays on the set until each of them has had its
// recall started or has left the range. After the last set it waits until
// every recall tracker busy at that point has been freed, then reports done.
`include "rk_defs.vh"

module rk_filter_walk #(
    parameter ENTRIES  = `RK_FILTER_ENTRIES,
    parameter TRACKERS = `RK_RECALL_TRACKERS,
    parameter SET_W    = $clog2(ENTRIES / `RK_FILTER_WAYS),
    parameter TAG_W    = `RK_REGION_ADDR_W - SET_W
) (
    input wire clk,
    input wire rst_n,

    // Drain requests
    input  wire                         s_drain_valid,
    output wire                         s_drain_ready,
    input  wire [`RK_REGION_ADDR_W-1:0] s_drain_first,
    input  wire [  `RK_REGION_ADDR_W:0] s_drain_limit,
    output wire                         m_drain_done,

    // Walk operations
    output wire                       m_walk_valid,
    input  wire                       m_walk_ready,
    output wire [          SET_W-1:0] m_walk_set,
    output wire [            TAG_W:0] m_walk_low,
    output wire [          TAG_W+1:0] m_walk_high,
    output wire [`RK_FILTER_WAYS-1:0] m_walk_ways,
    input  wire                       walk_result_valid,
    input  wire [`RK_FILTER_WAYS-1:0] walk_result_ways,

    // Recall trackers in use
    input wire [TRACKERS-1:0] busy_trackers
);

  localparam SETS = ENTRIES / `RK_FILTER_WAYS;
  localparam WAYS = `RK_FILTER_WAYS;
  localparam HIGH_W = `RK_REGION_ADDR_W + 1 - SET_W;
  localparam [SET_W:0] SETS_COUNT = SETS[SET_W:0];
  localparam [HIGH_W-1:0] HIGH_ONE = 1;

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] IDLE = 3'd0;
  localparam [STATE_W-1:0] SPAN = 3'd1;
  localparam [STATE_W-1:0] SETUP = 3'd2;
  localparam [STATE_W-1:0] RUN = 3'd3;
  localparam [STATE_W-1:0] WAIT = 3'd4;

  reg [STATE_W-1:0] state_reg;
  reg [`RK_REGION_ADDR_W-1:0] first_reg;
  reg [`RK_REGION_ADDR_W:0] limit_reg;
  reg [TAG_W-1:0] low_tag_reg;
  reg [TAG_W:0] low_tag_plus_reg;
  reg [TAG_W:0] high_tag_reg;
  reg [TAG_W+1:0] high_tag_plus_reg;
  reg [SET_W-1:0] set_reg;
  reg [SET_W:0] left_reg;
  reg [WAYS-1:0] ways_reg;
  reg [TRACKERS-1:0] wait_reg;
  reg in_flight_reg;
  reg done_reg;
  reg active_reg;
  reg [SET_W:0] low_span_reg;
  reg [HIGH_W-1:0] high_span_reg;
  reg empty_reg;

  // Range size in sets, capped at all sets. The region numbers are
  // subtracted in a set-index part and a tag part, and the borrow between
  // them is applied the next cycle, because one 43-bit subtraction misses
  // the clock. The range covers every set unless the tag part, less the
  // borrow, is zero.
  wire span_borrow = low_span_reg[SET_W];
  wire all_sets = !(high_span_reg == {HIGH_W{1'b0}} || (high_span_reg == HIGH_ONE && span_borrow));
  wire [SET_W:0] span_sets = all_sets ? SETS_COUNT : {1'b0, low_span_reg[SET_W-1:0]};

  wire accept = active_reg && state_reg == IDLE && s_drain_valid;
  wire last_set = left_reg == {{SET_W{1'b0}}, 1'b1};
  wire set_finished = walk_result_ways == {WAYS{1'b0}};
  wire [TRACKERS-1:0] wait_left = wait_reg & busy_trackers;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= IDLE;
      active_reg    <= 1'b0;
      in_flight_reg <= 1'b0;
      done_reg      <= 1'b0;
    end else begin
      active_reg <= 1'b1;
      done_reg   <= 1'b0;
      case (state_reg)
        IDLE: begin
          if (accept) begin
            state_reg <= SPAN;
          end
        end
        SPAN: begin
          state_reg <= SETUP;
        end
        SETUP: begin
          if (empty_reg) begin
            state_reg <= IDLE;
            done_reg  <= 1'b1;
          end else begin
            state_reg <= RUN;
          end
        end
        RUN: begin
          if (m_walk_valid && m_walk_ready) begin
            in_flight_reg <= 1'b1;
          end
          if (walk_result_valid) begin
            in_flight_reg <= 1'b0;
            if (last_set && set_finished) begin
              state_reg <= WAIT;
            end
          end
        end
        default: begin
          if (wait_left == {TRACKERS{1'b0}}) begin
            state_reg <= IDLE;
            done_reg  <= 1'b1;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      first_reg <= s_drain_first;
      limit_reg <= s_drain_limit;
    end

    if (state_reg == SPAN) begin
      low_span_reg <= {1'b0, limit_reg[SET_W-1:0]} - {1'b0, first_reg[SET_W-1:0]};
      high_span_reg <= limit_reg[`RK_REGION_ADDR_W:SET_W] - {1'b0, first_reg[`RK_REGION_ADDR_W-1:SET_W]};
      empty_reg <= limit_reg <= {1'b0, first_reg};
    end

    if (state_reg == SETUP) begin
      low_tag_reg       <= first_reg[SET_W+:TAG_W];
      low_tag_plus_reg  <= {1'b0, first_reg[SET_W+:TAG_W]} + 1'b1;
      high_tag_reg      <= limit_reg[SET_W+:TAG_W+1];
      high_tag_plus_reg <= {1'b0, limit_reg[SET_W+:TAG_W+1]} + 1'b1;
      set_reg           <= first_reg[SET_W-1:0];
      left_reg          <= span_sets;
      ways_reg          <= {WAYS{1'b1}};
    end else if (walk_result_valid) begin
      if (!set_finished) begin
        ways_reg <= walk_result_ways;
      end else begin
        set_reg  <= set_reg + 1'b1;
        left_reg <= left_reg - 1'b1;
        ways_reg <= {WAYS{1'b1}};
      end
    end

    // A recall started by the last operation is claimed in the cycle its
    // result arrives, so the trackers busy then cover it.
    if (state_reg == RUN) begin
      wait_reg <= busy_trackers;
    end else begin
      wait_reg <= wait_left;
    end
  end

  assign s_drain_ready = active_reg && state_reg == IDLE;
  assign m_drain_done  = done_reg;
  assign m_walk_valid  = state_reg == RUN && !in_flight_reg;
  assign m_walk_set    = set_reg;
  assign m_walk_low    = set_reg < first_reg[SET_W-1:0] ? low_tag_plus_reg : {1'b0, low_tag_reg};
  assign m_walk_high   = set_reg < limit_reg[SET_W-1:0] ? high_tag_plus_reg : {1'b0, high_tag_reg};
  assign m_walk_ways   = ways_reg;

endmodule
