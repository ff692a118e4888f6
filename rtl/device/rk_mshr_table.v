// MSHR state of the request coalescer
//
// Every MSHR is a row of flops: line address, sector masks, counts and the
// write-epoch hold. The coalescer sends one command per event (allocate,
// attach, close, issue, answer, serve, abort) and the row applies all that hit
// it in the same cycle. A row retires on its own once it has no waiter, no
// request outstanding and nothing pending. At link down every row still
// waiting on the link is marked stale: it closes, stops issuing and waits for
// the abort walk, while rows allocated later work normally.
`include "rk_defs.vh"

module rk_mshr_table #(
    parameter MSHRS   = `RK_MSHRS,
    parameter WAITERS = `RK_WAITERS
) (
    input wire clk,
    input wire rst_n,

    // Line lookup
    input  wire [`RK_LINE_ADDR_W-1:0] lookup_line,
    output wire [          MSHRS-1:0] open_match,
    output wire [          MSHRS-1:0] write_match,
    output wire [          MSHRS-1:0] valid_vector,
    output wire [          MSHRS-1:0] issue_ready,
    output wire [          MSHRS-1:0] retire_vector,

    // Open read MSHR port
    input  wire [$clog2(MSHRS)-1:0] open_index,
    output wire                     open_valid,
    output wire                     open_open,
    output wire                     open_has_waiter,
    output wire [   `RK_MASK_W-1:0] open_requested,
    output wire [   `RK_MASK_W-1:0] open_pending,
    output wire [   `RK_MASK_W-1:0] open_last,
    output wire [   `RK_MASK_W-1:0] open_answered,

    // Latest write port
    input  wire [$clog2(MSHRS)-1:0] write_index,
    output wire                     write_valid,
    output wire                     write_latest,
    output wire                     write_done,

    // Request issue port
    input  wire [  $clog2(MSHRS)-1:0] pick_index,
    output wire [     `RK_MASK_W-1:0] pick_pending,
    output wire [`RK_LINE_ADDR_W-1:0] pick_line,
    output wire                       pick_sent,

    // Write issue port
    input  wire [  $clog2(MSHRS)-1:0] send_index,
    output wire [`RK_LINE_ADDR_W-1:0] send_line,

    // Link-down walk port
    input  wire [$clog2(MSHRS)-1:0] walk_index,
    output wire                     walk_valid,
    output wire                     walk_write,
    output wire                     walk_abort,

    // Answer port
    input wire [$clog2(MSHRS)-1:0] answer_index,
    output wire [`RK_MASK_W-1:0] answer_needed,

    // Commands
    input wire                       alloc_valid,
    input wire [  $clog2(MSHRS)-1:0] alloc_index,
    input wire                       alloc_write,
    input wire [`RK_LINE_ADDR_W-1:0] alloc_line,
    input wire [     `RK_MASK_W-1:0] alloc_request,
    input wire [     `RK_MASK_W-1:0] alloc_need,
    input wire                       alloc_held,
    input wire [  $clog2(MSHRS)-1:0] alloc_hold_index,
    input wire                       attach_valid,
    input wire [  $clog2(MSHRS)-1:0] attach_index,
    input wire                       attach_widen,
    input wire [     `RK_MASK_W-1:0] attach_round,
    input wire [     `RK_MASK_W-1:0] attach_need,
    input wire                       close_valid,
    input wire [  $clog2(MSHRS)-1:0] close_index,
    input wire                       unlatest_valid,
    input wire [  $clog2(MSHRS)-1:0] unlatest_index,
    input wire                       issue_valid,
    input wire [  $clog2(MSHRS)-1:0] issue_index,
    input wire                       send_valid,
    input wire                       answer_valid,
    input wire [     `RK_MASK_W-1:0] answer_mask,
    input wire                       error_valid,
    input wire [  $clog2(MSHRS)-1:0] error_index,
    input wire [     `RK_MASK_W-1:0] error_mask,
    input wire                       done_valid,
    input wire [  $clog2(MSHRS)-1:0] done_index,
    input wire                       serve_read_valid,
    input wire [  $clog2(MSHRS)-1:0] serve_read_index,
    input wire                       serve_write_valid,
    input wire [  $clog2(MSHRS)-1:0] serve_write_index,
    input wire                       abort_valid,
    input wire                       abort_write,
    input wire                       link_down,

    // Page flush
    input  wire                       flush_active,
    input  wire [`RK_LINE_ADDR_W-1:0] flush_line,
    input  wire                       flush_size,
    output wire [          MSHRS-1:0] flush_marked
);

  localparam MASK_W = `RK_MASK_W;
  localparam LINE_W = `RK_LINE_ADDR_W;
  localparam INDEX_W = $clog2(MSHRS);
  localparam WAITER_COUNT_W = $clog2(WAITERS) + 1;
  localparam OUTSTANDING_W = `RK_OUTSTANDING_W;
  localparam PAGE_LINES_W = `RK_PAGE_OFFSET_W - `RK_LINE_OFFSET_W;
  localparam BIG_PAGE_LINES_W = `RK_PAGE_64K_OFFSET_W - `RK_LINE_OFFSET_W;

  reg     [         MSHRS-1:0] valid_reg;
  reg     [         MSHRS-1:0] valid_next;
  reg     [         MSHRS-1:0] open_reg;
  reg     [         MSHRS-1:0] open_next;
  reg     [         MSHRS-1:0] write_reg;
  reg     [         MSHRS-1:0] write_next;
  reg     [         MSHRS-1:0] latest_reg;
  reg     [         MSHRS-1:0] latest_next;
  reg     [         MSHRS-1:0] done_reg;
  reg     [         MSHRS-1:0] done_next;
  reg     [         MSHRS-1:0] held_reg;
  reg     [         MSHRS-1:0] held_next;
  reg     [         MSHRS-1:0] sent_reg;
  reg     [         MSHRS-1:0] sent_next;
  reg     [         MSHRS-1:0] stale_reg;
  reg     [         MSHRS-1:0] stale_next;
  reg     [        LINE_W-1:0] line_reg        [0:MSHRS-1];
  reg     [        LINE_W-1:0] line_next       [0:MSHRS-1];
  reg     [        MASK_W-1:0] requested_reg   [0:MSHRS-1];
  reg     [        MASK_W-1:0] requested_next  [0:MSHRS-1];
  reg     [        MASK_W-1:0] pending_reg     [0:MSHRS-1];
  reg     [        MASK_W-1:0] pending_next    [0:MSHRS-1];
  reg     [        MASK_W-1:0] last_reg        [0:MSHRS-1];
  reg     [        MASK_W-1:0] last_next       [0:MSHRS-1];
  reg     [        MASK_W-1:0] answered_reg    [0:MSHRS-1];
  reg     [        MASK_W-1:0] answered_next   [0:MSHRS-1];
  reg     [        MASK_W-1:0] needed_reg      [0:MSHRS-1];
  reg     [        MASK_W-1:0] needed_next     [0:MSHRS-1];
  reg     [WAITER_COUNT_W-1:0] waiters_reg     [0:MSHRS-1];
  reg     [WAITER_COUNT_W-1:0] waiters_next    [0:MSHRS-1];
  reg     [ OUTSTANDING_W-1:0] outstanding_reg [0:MSHRS-1];
  reg     [ OUTSTANDING_W-1:0] outstanding_next[0:MSHRS-1];
  reg     [       INDEX_W-1:0] hold_reg        [0:MSHRS-1];
  reg     [       INDEX_W-1:0] hold_next       [0:MSHRS-1];
  reg     [         MSHRS-1:0] line_equal;
  reg     [         MSHRS-1:0] ready_vector;
  reg     [         MSHRS-1:0] retiring;
  reg     [         MSHRS-1:0] busy;
  reg     [         MSHRS-1:0] page_equal;
  reg     [         MSHRS-1:0] flush_mark_reg;
  wire    [        LINE_W-1:0] page_mask;

  integer                      entry;

  // Lookup and status vectors
  always @(*) begin
    for (entry = 0; entry < MSHRS; entry = entry + 1) begin
      line_equal[entry] = (line_reg[entry] == lookup_line);
      busy[entry] = valid_reg[entry] && ((outstanding_reg[entry] != {OUTSTANDING_W{1'b0}}) ||
          (!write_reg[entry] && (pending_reg[entry] != {MASK_W{1'b0}})));
      ready_vector[entry] = valid_reg[entry] && !write_reg[entry] && !held_reg[entry] &&
          !stale_reg[entry] && (pending_reg[entry] != {MASK_W{1'b0}});
      retiring[entry] = valid_reg[entry] && (waiters_reg[entry] == {WAITER_COUNT_W{1'b0}}) &&
          (outstanding_reg[entry] == {OUTSTANDING_W{1'b0}}) &&
          (pending_reg[entry] == {MASK_W{1'b0}});
    end
  end

  // Page flush marks
  //
  // Every read MSHR of the page is marked while the flush lasts, whether open,
  // closed or held. A mark closes the MSHR one cycle later, so a read in stage 3
  // may still join it in between, which only adds a waiter to a marked MSHR.
  assign page_mask = flush_size ? {{(LINE_W - BIG_PAGE_LINES_W) {1'b1}}, {BIG_PAGE_LINES_W{1'b0}}} :
      {{(LINE_W - PAGE_LINES_W) {1'b1}}, {PAGE_LINES_W{1'b0}}};

  always @(*) begin
    for (entry = 0; entry < MSHRS; entry = entry + 1) begin
      page_equal[entry] = (((line_reg[entry] ^ flush_line) & page_mask) == {LINE_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_mark_reg <= {MSHRS{1'b0}};
    end else begin
      flush_mark_reg <= {MSHRS{flush_active}} & valid_reg & ~write_reg & page_equal;
    end
  end

  assign flush_marked = flush_mark_reg;

  assign open_match = line_equal & valid_reg & open_reg;
  assign write_match = line_equal & valid_reg & latest_reg;
  assign valid_vector = valid_reg;
  assign issue_ready = ready_vector;
  assign retire_vector = retiring;

  // Read ports
  assign open_valid = valid_reg[open_index];
  assign open_open = open_reg[open_index];
  assign open_has_waiter = (waiters_reg[open_index] != {WAITER_COUNT_W{1'b0}});
  assign open_requested = requested_reg[open_index];
  assign open_pending = pending_reg[open_index];
  assign open_last = last_reg[open_index];
  assign open_answered = answered_reg[open_index];
  assign write_valid = valid_reg[write_index];
  assign write_latest = latest_reg[write_index];
  assign write_done = done_reg[write_index];
  // A pick made before the link went down finds nothing pending and is dropped
  assign pick_pending = stale_reg[pick_index] ? {MASK_W{1'b0}} : pending_reg[pick_index];
  assign pick_line = line_reg[pick_index];
  assign pick_sent = sent_reg[pick_index];
  assign send_line = line_reg[send_index];
  assign walk_valid = valid_reg[walk_index];
  assign walk_write = write_reg[walk_index];
  assign walk_abort = stale_reg[walk_index] && busy[walk_index];
  assign answer_needed = needed_reg[answer_index];

  // Row updates
  always @(*) begin : row_update
    reg alloc_hit;
    reg attach_hit;
    reg close_hit;
    reg unlatest_hit;
    reg issue_hit;
    reg send_hit;
    reg answer_hit;
    reg error_hit;
    reg done_hit;
    reg serve_hit;
    reg abort_hit;
    reg release_hit;
    reg down_hit;
    reg [MASK_W-1:0] added;
    reg [1:0] answers;

    for (entry = 0; entry < MSHRS; entry = entry + 1) begin
      alloc_hit = alloc_valid && (alloc_index == entry[INDEX_W-1:0]);
      attach_hit = attach_valid && (attach_index == entry[INDEX_W-1:0]);
      close_hit = close_valid && (close_index == entry[INDEX_W-1:0]);
      unlatest_hit = unlatest_valid && (unlatest_index == entry[INDEX_W-1:0]);
      issue_hit = issue_valid && (issue_index == entry[INDEX_W-1:0]);
      send_hit = send_valid && (send_index == entry[INDEX_W-1:0]);
      answer_hit = answer_valid && (answer_index == entry[INDEX_W-1:0]);
      error_hit = error_valid && (error_index == entry[INDEX_W-1:0]);
      done_hit = done_valid && (done_index == entry[INDEX_W-1:0]);
      // A read and a write serve never meet on one row
      serve_hit = (serve_read_valid && (serve_read_index == entry[INDEX_W-1:0])) ||
          (serve_write_valid && (serve_write_index == entry[INDEX_W-1:0]));
      abort_hit = abort_valid && (walk_index == entry[INDEX_W-1:0]);
      release_hit = (done_valid && (hold_reg[entry] == done_index)) ||
          (abort_valid && abort_write && (hold_reg[entry] == walk_index));
      down_hit = link_down && busy[entry];
      added = (attach_hit && attach_widen) ? (attach_round & ~requested_reg[entry]) : {MASK_W{1'b0}};
      answers = {1'b0, answer_hit || done_hit} + {1'b0, error_hit};

      if (alloc_hit) begin
        valid_next[entry]       = 1'b1;
        open_next[entry]        = !alloc_write;
        write_next[entry]       = alloc_write;
        latest_next[entry]      = alloc_write;
        done_next[entry]        = 1'b0;
        held_next[entry]        = alloc_held;
        sent_next[entry]        = 1'b0;
        line_next[entry]        = alloc_line;
        requested_next[entry]   = alloc_request;
        pending_next[entry]     = alloc_write ? {MASK_W{1'b0}} : alloc_request;
        last_next[entry]        = {MASK_W{1'b0}};
        answered_next[entry]    = {MASK_W{1'b0}};
        needed_next[entry]      = alloc_need;
        waiters_next[entry]     = {{(WAITER_COUNT_W - 1) {1'b0}}, 1'b1};
        outstanding_next[entry] = {OUTSTANDING_W{1'b0}};
        hold_next[entry]        = alloc_hold_index;
        stale_next[entry]       = 1'b0;
      end else begin
        valid_next[entry] = valid_reg[entry] && !retiring[entry];
        open_next[entry] = open_reg[entry] && !close_hit && !abort_hit && !down_hit &&
            !flush_mark_reg[entry] && !retiring[entry];
        write_next[entry] = write_reg[entry];
        latest_next[entry] = latest_reg[entry] && !unlatest_hit && !retiring[entry];
        done_next[entry] = done_reg[entry] || done_hit || (abort_hit && write_reg[entry]);
        held_next[entry] = held_reg[entry] && !release_hit && !abort_hit;
        sent_next[entry] = sent_reg[entry] || issue_hit || send_hit;
        line_next[entry] = line_reg[entry];
        requested_next[entry] = requested_reg[entry] | added;
        last_next[entry] = issue_hit ? pending_reg[entry] : last_reg[entry];
        needed_next[entry] = needed_reg[entry] | (attach_hit ? attach_need : {MASK_W{1'b0}});
        waiters_next[entry] = waiters_reg[entry] + {{(WAITER_COUNT_W - 1) {1'b0}}, attach_hit} -
            {{(WAITER_COUNT_W - 1) {1'b0}}, serve_hit};
        hold_next[entry] = hold_reg[entry];
        stale_next[entry] = (stale_reg[entry] || down_hit) && !abort_hit && !retiring[entry];

        if (abort_hit) begin
          pending_next[entry]     = {MASK_W{1'b0}};
          answered_next[entry]    = answered_reg[entry] | requested_reg[entry];
          outstanding_next[entry] = {OUTSTANDING_W{1'b0}};
        end else begin
          pending_next[entry] = (issue_hit ? {MASK_W{1'b0}} : pending_reg[entry]) | added;
          answered_next[entry] = answered_reg[entry] | (answer_hit ? answer_mask : {MASK_W{1'b0}}) |
              (error_hit ? error_mask : {MASK_W{1'b0}});
          outstanding_next[entry] = outstanding_reg[entry] +
              {{(OUTSTANDING_W - 1) {1'b0}}, issue_hit || send_hit} - {{(OUTSTANDING_W - 2) {1'b0}}, answers};
        end
      end
    end
  end

  // Control flops
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg  <= {MSHRS{1'b0}};
      open_reg   <= {MSHRS{1'b0}};
      write_reg  <= {MSHRS{1'b0}};
      latest_reg <= {MSHRS{1'b0}};
      done_reg   <= {MSHRS{1'b0}};
      held_reg   <= {MSHRS{1'b0}};
      sent_reg   <= {MSHRS{1'b0}};
      stale_reg  <= {MSHRS{1'b0}};
      for (entry = 0; entry < MSHRS; entry = entry + 1) begin
        requested_reg[entry]   <= {MASK_W{1'b0}};
        pending_reg[entry]     <= {MASK_W{1'b0}};
        last_reg[entry]        <= {MASK_W{1'b0}};
        answered_reg[entry]    <= {MASK_W{1'b0}};
        needed_reg[entry]      <= {MASK_W{1'b0}};
        waiters_reg[entry]     <= {WAITER_COUNT_W{1'b0}};
        outstanding_reg[entry] <= {OUTSTANDING_W{1'b0}};
        hold_reg[entry]        <= {INDEX_W{1'b0}};
      end
    end else begin
      valid_reg  <= valid_next;
      open_reg   <= open_next;
      write_reg  <= write_next;
      latest_reg <= latest_next;
      done_reg   <= done_next;
      held_reg   <= held_next;
      sent_reg   <= sent_next;
      stale_reg  <= stale_next;
      for (entry = 0; entry < MSHRS; entry = entry + 1) begin
        requested_reg[entry]   <= requested_next[entry];
        pending_reg[entry]     <= pending_next[entry];
        last_reg[entry]        <= last_next[entry];
        answered_reg[entry]    <= answered_next[entry];
        needed_reg[entry]      <= needed_next[entry];
        waiters_reg[entry]     <= waiters_next[entry];
        outstanding_reg[entry] <= outstanding_next[entry];
        hold_reg[entry]        <= hold_next[entry];
      end
    end
  end

  // Line addresses are qualified by valid_reg, so they need no reset
  always @(posedge clk) begin
    for (entry = 0; entry < MSHRS; entry = entry + 1) begin
      line_reg[entry] <= line_next[entry];
    end
  end

endmodule
