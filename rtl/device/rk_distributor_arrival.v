// Per-MSHR answer state: arrived and failed sectors, waiter counts, walks
//
// Every MSHR has an arrived mask and an error mask, set by ReadData beats as
// they are written, by ReadError and WriteDone, and by abort. A complete
// answer marks its MSHR for a walk of the waiters that still wait on it and
// goes to the coalescer on a port of its kind. The marked MSHRs go one per
// cycle from one queue to the walker and from a queue of WriteDones to the
// lane beside it. The masks of an MSHR are cleared when a waiter attaches
// while the MSHR has no waiter left, because only then can the coalescer
// have reused its tag. The arrived mask and that fresh state are looked up a
// cycle before the attach, with the updates of the lookup cycle forwarded.
`include "rk_defs.vh"

module rk_distributor_arrival #(
    parameter MSHRS   = `RK_MSHRS,
    parameter WAITERS = `RK_WAITERS
) (
    input  wire                     clk,
    input  wire                     rst_n,
    // ReadData beats as written
    input  wire                     beat_valid,
    input  wire [$clog2(MSHRS)-1:0] beat_mshr,
    input  wire [   `RK_MASK_W-1:0] beat_sectors,
    input  wire [   `RK_MASK_W-1:0] beat_mask,
    input  wire                     beat_error,
    input  wire                     beat_last,
    // ReadError and WriteDone in
    input  wire                     s_rsp_valid,
    output wire                     s_rsp_ready,
    input  wire [   `RK_SLOT_W-1:0] s_rsp_header,
    // Coalescer side
    input  wire                     abort_valid,
    input  wire [$clog2(MSHRS)-1:0] abort_mshr,
    output wire                     ans_valid,
    output wire [$clog2(MSHRS)-1:0] ans_mshr,
    output wire [   `RK_MASK_W-1:0] ans_mask,
    output wire                     ans_error,
    output wire                     err_valid,
    output wire [$clog2(MSHRS)-1:0] err_mshr,
    output wire [   `RK_MASK_W-1:0] err_mask,
    output wire                     wdone_valid,
    output wire [$clog2(MSHRS)-1:0] wdone_mshr,
    output wire                     wdone_error,
    // Waiters attached and served
    input  wire [$clog2(MSHRS)-1:0] lookup_mshr,
    input  wire                     attach_valid,
    input  wire [$clog2(MSHRS)-1:0] attach_mshr,
    output wire [   `RK_MASK_W-1:0] attach_arrived,
    input  wire                     serve_read_valid,
    input  wire [$clog2(MSHRS)-1:0] serve_read_mshr,
    input  wire                     serve_write_valid,
    input  wire [$clog2(MSHRS)-1:0] serve_write_mshr,
    // Walk requests and lookups
    output wire                     walk_valid,
    output wire [$clog2(MSHRS)-1:0] walk_mshr,
    input  wire                     walk_ready,
    output wire                     lane_valid,
    output wire [$clog2(MSHRS)-1:0] lane_mshr,
    output wire                     lane_complete,
    input  wire                     lane_ready,
    input  wire [$clog2(MSHRS)-1:0] check_mshr,
    output wire [   `RK_MASK_W-1:0] check_arrived,
    input  wire [$clog2(MSHRS)-1:0] read_query_mshr,
    output wire [   `RK_MASK_W-1:0] read_query_errored,
    input  wire [$clog2(MSHRS)-1:0] write_query_mshr,
    output wire [   `RK_MASK_W-1:0] write_query_errored
);

  localparam MSHR_W = $clog2(MSHRS);
  localparam MASK_W = `RK_MASK_W;
  localparam TAG_W = `RK_TAG_W;
  localparam COUNT_W = $clog2(WAITERS) + 1;
  localparam TAG_TOP = 27;
  localparam [MASK_W-1:0] ALL_SECTORS = {MASK_W{1'b1}};

  reg  [      MASK_W-1:0] arrived_reg         [0:MSHRS-1];
  reg  [      MASK_W-1:0] errored_reg         [0:MSHRS-1];
  reg  [     COUNT_W-1:0] waiter_count_reg    [0:MSHRS-1];
  reg  [       MSHRS-1:0] read_pending_reg;
  reg  [       MSHRS-1:0] read_pending_next;
  reg  [       MSHRS-1:0] write_pending_reg;
  reg  [       MSHRS-1:0] write_pending_next;

  reg                     enable_reg;
  reg                     response_valid_reg;
  reg  [`RK_OPCODE_W-1:0] response_opcode_reg;
  reg  [      MSHR_W-1:0] response_mshr_reg;
  reg  [      MASK_W-1:0] response_mask_reg;
  reg                     response_error_reg;
  reg                     ans_valid_reg;
  reg  [      MSHR_W-1:0] ans_mshr_reg;
  reg  [      MASK_W-1:0] ans_mask_reg;
  reg                     ans_error_reg;
  reg                     err_valid_reg;
  reg  [      MSHR_W-1:0] err_mshr_reg;
  reg  [      MASK_W-1:0] err_mask_reg;
  reg                     wdone_valid_reg;
  reg  [      MSHR_W-1:0] wdone_mshr_reg;
  reg                     wdone_error_reg;
  reg                     walk_valid_reg;
  reg  [      MSHR_W-1:0] walk_mshr_reg;
  reg                     lane_valid_reg;
  reg  [      MSHR_W-1:0] lane_mshr_reg;
  reg  [      MASK_W-1:0] attach_arrived_reg;
  reg                     attach_fresh_reg;

  wire [       TAG_W-1:0] response_tag;
  wire                    response_accept;
  wire                    read_error;
  wire                    write_done;
  wire                    attach_fresh;
  wire                    answer_from_data;

  // Intake enable, low in reset and the cycle after
  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg <= 1'b0;
    end else begin
      enable_reg <= 1'b1;
    end
  end

  // Response intake
  //
  // RSP needs no back-pressure, because ReadError and WriteDone each leave on
  // a port of their own beside the ReadData answers.
  assign s_rsp_ready = enable_reg;
  assign response_accept = s_rsp_valid && s_rsp_ready;
  assign response_tag = s_rsp_header[`RK_HDR_TAG];

  always @(posedge clk) begin
    if (!rst_n) begin
      response_valid_reg <= 1'b0;
    end else begin
      response_valid_reg <= response_accept;
    end
  end

  always @(posedge clk) begin
    if (response_accept) begin
      response_opcode_reg <= s_rsp_header[`RK_HDR_OPCODE];
      response_mshr_reg   <= response_tag[MSHR_W-1:0];
      response_mask_reg   <= s_rsp_header[`RK_HDR_MASK];
      response_error_reg  <= (s_rsp_header[`RK_HDR_ERR] != `RK_ERR_OK);
    end
  end

  assign read_error = response_valid_reg && (response_opcode_reg == `RK_OP_READ_ERROR);
  assign write_done = response_valid_reg && (response_opcode_reg == `RK_OP_WRITE_DONE);

  // Answers to the coalescer
  assign answer_from_data = beat_valid && beat_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      ans_valid_reg   <= 1'b0;
      err_valid_reg   <= 1'b0;
      wdone_valid_reg <= 1'b0;
    end else begin
      ans_valid_reg   <= answer_from_data;
      err_valid_reg   <= read_error;
      wdone_valid_reg <= write_done;
    end
  end

  always @(posedge clk) begin
    if (answer_from_data) begin
      ans_mshr_reg  <= beat_mshr;
      ans_mask_reg  <= beat_mask;
      ans_error_reg <= beat_error;
    end
    if (read_error) begin
      err_mshr_reg <= response_mshr_reg;
      err_mask_reg <= response_mask_reg;
    end
    if (write_done) begin
      wdone_mshr_reg  <= response_mshr_reg;
      wdone_error_reg <= response_error_reg;
    end
  end

  assign ans_valid   = ans_valid_reg;
  assign ans_mshr    = ans_mshr_reg;
  assign ans_mask    = ans_mask_reg;
  assign ans_error   = ans_error_reg;
  assign err_valid   = err_valid_reg;
  assign err_mshr    = err_mshr_reg;
  assign err_mask    = err_mask_reg;
  assign wdone_valid = wdone_valid_reg;
  assign wdone_mshr  = wdone_mshr_reg;
  assign wdone_error = wdone_error_reg;

  // Lookup for the next attach
  //
  // The arrived mask and waiter count of the arriving waiter's MSHR are read a
  // cycle before its attach, to keep the 256-entry reads off the attach logic.
  // The registered values must be the ones the tables hold after this cycle,
  // so a clear, answer, abort, attach or serve of the same MSHR in this cycle
  // is forwarded into them.
  wire               lookup_cleared;
  wire [ MASK_W-1:0] lookup_answered;
  wire [ MASK_W-1:0] lookup_arrived_next;
  wire               lookup_attached;
  wire               lookup_served_read;
  wire               lookup_served_write;
  wire [COUNT_W-1:0] lookup_empty_count;
  wire               lookup_fresh_next;

  assign lookup_cleared = attach_fresh && (attach_mshr == lookup_mshr);
  assign lookup_answered =
      ({MASK_W{beat_valid && (beat_mshr == lookup_mshr)}} & beat_sectors) |
      ({MASK_W{read_error && (response_mshr_reg == lookup_mshr)}} & response_mask_reg) |
      {MASK_W{write_done && (response_mshr_reg == lookup_mshr)}} |
      {MASK_W{abort_valid && (abort_mshr == lookup_mshr)}};
  assign lookup_arrived_next = (lookup_cleared ? {MASK_W{1'b0}} : arrived_reg[lookup_mshr]) |
      lookup_answered;

  // The count is compared with the value that this cycle's attach and serves
  // bring to zero, so no adder follows the table read.
  assign lookup_attached = attach_valid && (attach_mshr == lookup_mshr);
  assign lookup_served_read = serve_read_valid && (serve_read_mshr == lookup_mshr);
  assign lookup_served_write = serve_write_valid && (serve_write_mshr == lookup_mshr);
  assign lookup_empty_count = {{(COUNT_W - 1) {1'b0}}, lookup_served_read} +
      {{(COUNT_W - 1) {1'b0}}, lookup_served_write} -
      {{(COUNT_W - 1) {1'b0}}, lookup_attached};
  assign lookup_fresh_next = (waiter_count_reg[lookup_mshr] == lookup_empty_count);

  always @(posedge clk) begin
    if (!rst_n) begin
      attach_fresh_reg <= 1'b0;
    end else begin
      attach_fresh_reg <= lookup_fresh_next;
    end
  end

  always @(posedge clk) begin
    attach_arrived_reg <= lookup_arrived_next;
  end

  assign attach_fresh   = attach_valid && attach_fresh_reg;
  assign attach_arrived = attach_fresh_reg ? {MASK_W{1'b0}} : attach_arrived_reg;

  // Arrived and error masks
  genvar entry;
  generate
    for (entry = 0; entry < MSHRS; entry = entry + 1) begin : g_entry
      localparam [MSHR_W-1:0] INDEX = entry;
      reg [ MASK_W-1:0] arrived;
      reg [ MASK_W-1:0] errored;
      reg [COUNT_W-1:0] count;

      always @(*) begin
        arrived = arrived_reg[entry];
        errored = errored_reg[entry];
        if (attach_fresh && (attach_mshr == INDEX)) begin
          arrived = {MASK_W{1'b0}};
          errored = {MASK_W{1'b0}};
        end
        if (beat_valid && (beat_mshr == INDEX)) begin
          arrived = arrived | beat_sectors;
          errored = errored | (beat_error ? beat_sectors : {MASK_W{1'b0}});
        end
        if (read_error && (response_mshr_reg == INDEX)) begin
          arrived = arrived | response_mask_reg;
          errored = errored | response_mask_reg;
        end
        if (write_done && (response_mshr_reg == INDEX)) begin
          arrived = ALL_SECTORS;
          errored = errored | (response_error_reg ? ALL_SECTORS : {MASK_W{1'b0}});
        end
        if (abort_valid && (abort_mshr == INDEX)) begin
          errored = errored | ~arrived;
          arrived = ALL_SECTORS;
        end

        // Waiters not yet served
        count = waiter_count_reg[entry] +
            {{(COUNT_W - 1) {1'b0}}, attach_valid && (attach_mshr == INDEX)} -
            {{(COUNT_W - 1) {1'b0}}, serve_read_valid && (serve_read_mshr == INDEX)} -
            {{(COUNT_W - 1) {1'b0}}, serve_write_valid && (serve_write_mshr == INDEX)};
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          arrived_reg[entry]      <= {MASK_W{1'b0}};
          errored_reg[entry]      <= {MASK_W{1'b0}};
          waiter_count_reg[entry] <= {COUNT_W{1'b0}};
        end else begin
          arrived_reg[entry]      <= arrived;
          errored_reg[entry]      <= errored;
          waiter_count_reg[entry] <= count;
        end
      end
    end
  endgenerate

  assign check_arrived       = arrived_reg[check_mshr];
  assign read_query_errored  = errored_reg[read_query_mshr];
  assign write_query_errored = errored_reg[write_query_mshr];

  // Walk requests
  //
  // Marked MSHRs wait in two queues in the order they were marked, WriteDones
  // in the write queue for the lane and every other answer in the read queue
  // for the walker, so the two kinds of walk never wait for each other.
  // Within a queue we keep marking order, not MSHR number, because a busy
  // walker would otherwise leave a reused low tag behind every higher one
  // while its waiters are the oldest of their IDs. A pending bit per queue
  // keeps an MSHR in at most one place of it, so MSHRS places each suffice.
  localparam WALK_POINTER_W = MSHR_W + 1;

  reg  [        MSHR_W-1:0] read_walks_reg       [0:MSHRS-1];
  reg  [        MSHR_W-1:0] write_walks_reg      [0:MSHRS-1];
  reg  [WALK_POINTER_W-1:0] read_walk_write_reg;
  reg  [WALK_POINTER_W-1:0] read_walk_read_reg;
  reg  [WALK_POINTER_W-1:0] write_walk_write_reg;
  reg  [WALK_POINTER_W-1:0] write_walk_read_reg;
  wire [        MSHR_W-1:0] read_walk_head;
  wire [        MSHR_W-1:0] write_walk_head;
  wire                      read_walk_waiting;
  wire                      write_walk_waiting;
  wire                      walk_load;
  wire                      lane_load;
  wire                      data_queued;
  wire                      error_queued;
  wire                      done_queued;
  wire                      abort_queued;
  wire                      data_push;
  wire                      error_push;
  wire                      done_push;
  wire                      abort_push;
  wire [WALK_POINTER_W-1:0] error_place;
  wire [WALK_POINTER_W-1:0] abort_place;
  wire [WALK_POINTER_W-1:0] read_walk_write_next;

  // Picks
  assign read_walk_head = read_walks_reg[read_walk_read_reg[MSHR_W-1:0]];
  assign write_walk_head = write_walks_reg[write_walk_read_reg[MSHR_W-1:0]];
  assign read_walk_waiting = (read_walk_write_reg != read_walk_read_reg);
  assign write_walk_waiting = (write_walk_write_reg != write_walk_read_reg);
  assign walk_load = (!walk_valid_reg || walk_ready) && read_walk_waiting;
  assign lane_load = (!lane_valid_reg || lane_ready) && write_walk_waiting;

  // An MSHR leaving a queue in this cycle is queued again by a new event
  assign data_queued = read_pending_reg[beat_mshr] && !(walk_load && (read_walk_head == beat_mshr));
  assign error_queued = read_pending_reg[response_mshr_reg] &&
      !(walk_load && (read_walk_head == response_mshr_reg));
  assign abort_queued = read_pending_reg[abort_mshr] && !(walk_load && (read_walk_head == abort_mshr));
  assign done_queued = write_pending_reg[response_mshr_reg] &&
      !(lane_load && (write_walk_head == response_mshr_reg));

  // Events of one cycle on the same MSHR take one place of the read queue
  assign data_push = answer_from_data && !data_queued;
  assign error_push = read_error && !error_queued &&
      !(answer_from_data && (beat_mshr == response_mshr_reg));
  assign abort_push = abort_valid && !abort_queued &&
      !(answer_from_data && (beat_mshr == abort_mshr)) &&
      !(read_error && (response_mshr_reg == abort_mshr));
  assign done_push = write_done && !done_queued;

  assign error_place = read_walk_write_reg + {{(WALK_POINTER_W - 1) {1'b0}}, data_push};
  assign abort_place = error_place + {{(WALK_POINTER_W - 1) {1'b0}}, error_push};
  assign read_walk_write_next = abort_place + {{(WALK_POINTER_W - 1) {1'b0}}, abort_push};

  always @(posedge clk) begin
    if (data_push) begin
      read_walks_reg[read_walk_write_reg[MSHR_W-1:0]] <= beat_mshr;
    end
    if (error_push) begin
      read_walks_reg[error_place[MSHR_W-1:0]] <= response_mshr_reg;
    end
    if (abort_push) begin
      read_walks_reg[abort_place[MSHR_W-1:0]] <= abort_mshr;
    end
    if (done_push) begin
      write_walks_reg[write_walk_write_reg[MSHR_W-1:0]] <= response_mshr_reg;
    end
  end

  // A new event sets the bit after the pick clears it, so a walk is never lost
  always @(*) begin
    read_pending_next = read_pending_reg;
    if (walk_load) begin
      read_pending_next[read_walk_head] = 1'b0;
    end
    if (answer_from_data) begin
      read_pending_next[beat_mshr] = 1'b1;
    end
    if (read_error) begin
      read_pending_next[response_mshr_reg] = 1'b1;
    end
    if (abort_valid) begin
      read_pending_next[abort_mshr] = 1'b1;
    end

    write_pending_next = write_pending_reg;
    if (lane_load) begin
      write_pending_next[write_walk_head] = 1'b0;
    end
    if (write_done) begin
      write_pending_next[response_mshr_reg] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_pending_reg     <= {MSHRS{1'b0}};
      write_pending_reg    <= {MSHRS{1'b0}};
      read_walk_write_reg  <= {WALK_POINTER_W{1'b0}};
      read_walk_read_reg   <= {WALK_POINTER_W{1'b0}};
      write_walk_write_reg <= {WALK_POINTER_W{1'b0}};
      write_walk_read_reg  <= {WALK_POINTER_W{1'b0}};
      walk_valid_reg       <= 1'b0;
      lane_valid_reg       <= 1'b0;
    end else begin
      read_pending_reg <= read_pending_next;
      write_pending_reg <= write_pending_next;
      read_walk_write_reg <= read_walk_write_next;
      read_walk_read_reg <= read_walk_read_reg + {{(WALK_POINTER_W - 1) {1'b0}}, walk_load};
      write_walk_write_reg <= write_walk_write_reg + {{(WALK_POINTER_W - 1) {1'b0}}, done_push};
      write_walk_read_reg <= write_walk_read_reg + {{(WALK_POINTER_W - 1) {1'b0}}, lane_load};
      if (walk_load) begin
        walk_valid_reg <= 1'b1;
      end else if (walk_ready) begin
        walk_valid_reg <= 1'b0;
      end
      if (lane_load) begin
        lane_valid_reg <= 1'b1;
      end else if (lane_ready) begin
        lane_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (walk_load) begin
      walk_mshr_reg <= read_walk_head;
    end
    if (lane_load) begin
      lane_mshr_reg <= write_walk_head;
    end
  end

  assign walk_valid = walk_valid_reg;
  assign walk_mshr  = walk_mshr_reg;
  assign lane_valid = lane_valid_reg;
  assign lane_mshr  = lane_mshr_reg;

  // All eight sectors of the lane's MSHR arrived
  wire [MSHRS-1:0] complete;

  generate
    for (entry = 0; entry < MSHRS; entry = entry + 1) begin : g_complete
      assign complete[entry] = (arrived_reg[entry] == ALL_SECTORS);
    end
  endgenerate

  assign lane_complete = complete[lane_mshr_reg];

  // Header fields a response does not use here
  wire unused_response = &{1'b0, s_rsp_header[`RK_SLOT_W-1:TAG_TOP+1], response_tag[TAG_W-1:MSHR_W]};

endmodule
