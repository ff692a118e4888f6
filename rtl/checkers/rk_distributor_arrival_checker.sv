// Arrived and fresh lookup taken a cycle ahead of the attach agrees with the
// tables, and walks start in marking order, the walker's and the lane's each
// on their own
module rk_distributor_arrival_checker #(
    parameter int MASK_W  = 8,
    parameter int COUNT_W = 11,
    parameter int MSHRS   = 256,
    parameter int MSHR_W  = 8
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
    input logic               error_event,
    input logic               done_event,
    input logic [ MSHR_W-1:0] response_mshr,
    input logic               abort_event,
    input logic [ MSHR_W-1:0] abort_mshr,
    input logic               walk_load,
    input logic [ MSHR_W-1:0] walk_head,
    input logic               lane_load,
    input logic [ MSHR_W-1:0] lane_head,
    input logic               lane_valid,
    input logic               lane_ready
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
  // ReadData, ReadError and abort mark an MSHR for the walker, and WriteDone
  // for the lane. An event on an MSHR that already holds a mark of its kind
  // keeps the older mark, unless the walk of that mark starts in the same
  // cycle.
  int unsigned              cycle_reg;
  logic        [ MSHRS-1:0] read_marked_reg;
  logic        [ MSHRS-1:0] write_marked_reg;
  int unsigned              read_since_reg   [ MSHRS];
  int unsigned              write_since_reg  [ MSHRS];
  int unsigned              oldest_read;
  int unsigned              oldest_write;
  logic                     write_waits;
  logic        [EVENTS-1:0] event_valid;
  logic        [MSHR_W-1:0] event_mshr       [EVENTS];

  assign event_valid   = {abort_event, error_event, data_event};
  assign event_mshr[0] = data_mshr;
  assign event_mshr[1] = response_mshr;
  assign event_mshr[2] = abort_mshr;

  always_comb begin
    oldest_read  = '1;
    oldest_write = '1;
    for (int entry = 0; entry < MSHRS; entry++) begin
      if (read_marked_reg[entry] && read_since_reg[entry] < oldest_read) begin
        oldest_read = read_since_reg[entry];
      end
      if (write_marked_reg[entry] && write_since_reg[entry] < oldest_write) begin
        oldest_write = write_since_reg[entry];
      end
    end
    write_waits = |write_marked_reg;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_reg        <= 0;
      read_marked_reg  <= '0;
      write_marked_reg <= '0;
    end else begin
      cycle_reg <= cycle_reg + 1;
      if (walk_load) begin
        read_marked_reg[walk_head] <= 1'b0;
      end
      if (lane_load) begin
        write_marked_reg[lane_head] <= 1'b0;
      end
      for (int index = 0; index < EVENTS; index++) begin
        if (event_valid[index]) begin
          if (!read_marked_reg[event_mshr[index]] ||
              (walk_load && walk_head == event_mshr[index])) begin
            read_since_reg[event_mshr[index]] <= cycle_reg;
          end
          read_marked_reg[event_mshr[index]] <= 1'b1;
        end
      end
      if (done_event) begin
        if (!write_marked_reg[response_mshr] || (lane_load && lane_head == response_mshr)) begin
          write_since_reg[response_mshr] <= cycle_reg;
        end
        write_marked_reg[response_mshr] <= 1'b1;
      end
    end
  end

  walk_of_marked :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && walk_load |-> read_marked_reg[walk_head])
  else $error("walk of MSHR %0d, which is not marked", $sampled(walk_head));

  walk_oldest_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && walk_load |-> read_since_reg[walk_head] == oldest_read)
  else
    $error(
        "walk of MSHR %0d marked at cycle %0d while a mark of cycle %0d waits",
        $sampled(
            walk_head
        ),
        $sampled(
            read_since_reg[walk_head]
        ),
        $sampled(
            oldest_read
        )
    );

  lane_of_marked :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && lane_load |-> write_marked_reg[lane_head])
  else $error("lane walk of MSHR %0d, which has no WriteDone mark", $sampled(lane_head));

  lane_oldest_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && lane_load |-> write_since_reg[lane_head] == oldest_write)
  else
    $error(
        "lane walk of MSHR %0d marked at cycle %0d while a WriteDone mark of cycle %0d waits",
        $sampled(
            lane_head
        ),
        $sampled(
            write_since_reg[lane_head]
        ),
        $sampled(
            oldest_write
        )
    );

  // A WriteDone walk waits only behind older WriteDone walks and while the
  // lane holds its last one, never for the walker
  write_walk_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && write_waits && !(lane_valid && !lane_ready) |-> lane_load)
  else $error("a WriteDone walk waits while the lane is free");

endmodule
