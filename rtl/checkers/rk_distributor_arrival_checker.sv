// Arrived and fresh lookup taken a cycle ahead of the attach agrees with the
// tables, and walks start in marking order, WriteDones and the rest sharing
// the walker
module rk_distributor_arrival_checker #(
    parameter int MASK_W = 8,
    parameter int COUNT_W = 11,
    parameter int MSHRS = 256,
    parameter int MSHR_W = 8,
    parameter int BALANCE_W = 6
) (
    input logic               clk,
    input logic               rst_n,
    input logic               attach_valid,
    input logic [ MASK_W-1:0] lookup_arrived,
    input logic               lookup_fresh,
    input logic [ MASK_W-1:0] table_arrived,
    input logic [COUNT_W-1:0] table_count,
    input logic               data_event,
    input logic [ MSHR_W-1:0] data_mshr,
    input logic               response_event,
    input logic               response_done,
    input logic [ MSHR_W-1:0] response_mshr,
    input logic               abort_event,
    input logic [ MSHR_W-1:0] abort_mshr,
    input logic               walk_load,
    input logic [ MSHR_W-1:0] walk_head,
    input logic               walk_valid,
    input logic               walk_ready
);

  localparam int EVENTS = 3;

  arrived_matches :
  assert property (@(posedge clk) disable iff (!rst_n) attach_valid |->
      lookup_arrived == table_arrived)
  else
    $error("arrived lookup 0x%0h, table 0x%0h", $sampled(lookup_arrived), $sampled(table_arrived));

  fresh_matches :
  assert property (@(posedge clk) disable iff (!rst_n) attach_valid |->
      lookup_fresh == (table_count == '0))
  else
    $error(
        "fresh lookup %0b, table waiter count %0d", $sampled(lookup_fresh), $sampled(table_count)
    );

  // Marks kept from the answer events
  //
  // An event on an MSHR that is already marked keeps the older mark and its
  // kind, unless the walk of that mark starts in the same cycle. A mark made
  // by a WriteDone alone is a write mark, and any other is a read mark.
  int unsigned              cycle_reg;
  logic        [ MSHRS-1:0] marked_reg;
  logic        [ MSHRS-1:0] write_mark_reg;
  int unsigned              since_reg      [ MSHRS];
  int unsigned              oldest_read;
  int unsigned              oldest_write;
  logic                     read_waits;
  logic                     write_waits;
  logic                     head_write;
  logic        [EVENTS-1:0] event_valid;
  logic        [EVENTS-1:0] event_write;
  logic        [MSHR_W-1:0] event_mshr     [EVENTS];

  assign event_valid   = {abort_event, response_event, data_event};
  assign event_write   = {1'b0, response_done, 1'b0};
  assign event_mshr[0] = data_mshr;
  assign event_mshr[1] = response_mshr;
  assign event_mshr[2] = abort_mshr;
  assign head_write    = write_mark_reg[walk_head];

  always_comb begin
    oldest_read  = '1;
    oldest_write = '1;
    for (int entry = 0; entry < MSHRS; entry++) begin
      if (marked_reg[entry] && write_mark_reg[entry]) begin
        if (since_reg[entry] < oldest_write) begin
          oldest_write = since_reg[entry];
        end
      end else if (marked_reg[entry] && since_reg[entry] < oldest_read) begin
        oldest_read = since_reg[entry];
      end
    end
    read_waits  = |(marked_reg & ~write_mark_reg);
    write_waits = |(marked_reg & write_mark_reg);
  end

  // The first event of a cycle on an unmarked MSHR sets the kind of its mark,
  // so the events are visited last to first.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_reg  <= 0;
      marked_reg <= '0;
    end else begin
      cycle_reg <= cycle_reg + 1;
      if (walk_load) begin
        marked_reg[walk_head] <= 1'b0;
      end
      for (int index = EVENTS - 1; index >= 0; index--) begin
        if (event_valid[index]) begin
          if (!marked_reg[event_mshr[index]] || (walk_load && walk_head == event_mshr[index])) begin
            since_reg[event_mshr[index]]      <= cycle_reg;
            write_mark_reg[event_mshr[index]] <= event_write[index];
          end
          marked_reg[event_mshr[index]] <= 1'b1;
        end
      end
    end
  end

  walk_of_marked :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && walk_load |-> marked_reg[walk_head])
  else $error("walk of MSHR %0d, which is not marked", $sampled(walk_head));

  walk_oldest_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && walk_load |-> since_reg[walk_head] == (head_write ? oldest_write : oldest_read))
  else
    $error(
        "walk of MSHR %0d marked at cycle %0d while a mark of its kind of cycle %0d waits",
        $sampled(
            walk_head
        ),
        $sampled(
            since_reg[walk_head]
        ),
        $sampled(
            head_write ? oldest_write : oldest_read
        )
    );

  // Walker share
  //
  // Read cycles less write cycles of the walker, as the architecture defines
  // them, while both kinds of mark wait. The pick goes to the write marks
  // while that balance is not negative.
  localparam int BALANCE_MAX = 2 ** (BALANCE_W - 1) - 1;
  localparam int BALANCE_MIN = -(2 ** (BALANCE_W - 1));
  localparam int READS_IN_A_ROW = 2 ** (BALANCE_W - 1) + 1;

  logic picked_write_reg;
  logic walker_write_reg;
  logic cycle_write;
  int   balance_reg;
  int   reads_in_a_row_reg;

  assign cycle_write = (walk_valid && walk_ready) ? picked_write_reg : walker_write_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walker_write_reg   <= 1'b0;
      balance_reg        <= 0;
      reads_in_a_row_reg <= 0;
    end else begin
      if (walk_load) begin
        picked_write_reg   <= head_write;
        reads_in_a_row_reg <= (head_write || !write_waits) ? 0 : reads_in_a_row_reg + 1;
      end
      if (walk_valid && walk_ready) begin
        walker_write_reg <= picked_write_reg;
      end
      if (!read_waits || !write_waits) begin
        balance_reg <= 0;
      end else if (cycle_write) begin
        balance_reg <= (balance_reg > BALANCE_MIN) ? balance_reg - 1 : balance_reg;
      end else begin
        balance_reg <= (balance_reg < BALANCE_MAX) ? balance_reg + 1 : balance_reg;
      end
    end
  end

  walk_shares_walker :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && walk_load && read_waits && write_waits |-> head_write == (balance_reg >= 0))
  else
    $error(
        "walk of MSHR %0d (write %0b) with balance %0d",
        $sampled(
            walk_head
        ),
        $sampled(
            head_write
        ),
        $sampled(
            balance_reg
        )
    );

  // Each read walk adds at least one cycle to the balance, so a WriteDone
  // waits behind a bounded number of read walks.
  write_walk_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && walk_load && !head_write && write_waits |-> reads_in_a_row_reg < READS_IN_A_ROW)
  else
    $error(
        "read walk of MSHR %0d after %0d in a row while a WriteDone waits",
        $sampled(
            walk_head
        ),
        $sampled(
            reads_in_a_row_reg
        )
    );

endmodule
