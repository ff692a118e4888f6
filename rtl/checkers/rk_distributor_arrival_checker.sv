// Arrived and fresh lookup taken a cycle ahead of the attach agrees with the
// tables, and walks start in the order their MSHRs were marked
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
    input logic               response_event,
    input logic [ MSHR_W-1:0] response_mshr,
    input logic               abort_event,
    input logic [ MSHR_W-1:0] abort_mshr,
    input logic               walk_load,
    input logic [ MSHR_W-1:0] walk_head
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
  // An event on an MSHR that is already marked keeps the older mark, unless
  // the walk of that mark starts in the same cycle.
  int unsigned              cycle_reg;
  logic        [ MSHRS-1:0] marked_reg;
  int unsigned              since_reg   [ MSHRS];
  int unsigned              oldest;
  logic        [EVENTS-1:0] event_valid;
  logic        [MSHR_W-1:0] event_mshr  [EVENTS];

  assign event_valid   = {abort_event, response_event, data_event};
  assign event_mshr[0] = data_mshr;
  assign event_mshr[1] = response_mshr;
  assign event_mshr[2] = abort_mshr;

  always_comb begin
    oldest = '1;
    for (int entry = 0; entry < MSHRS; entry++) begin
      if (marked_reg[entry] && since_reg[entry] < oldest) begin
        oldest = since_reg[entry];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_reg  <= 0;
      marked_reg <= '0;
    end else begin
      cycle_reg <= cycle_reg + 1;
      if (walk_load) begin
        marked_reg[walk_head] <= 1'b0;
      end
      for (int index = 0; index < EVENTS; index++) begin
        if (event_valid[index]) begin
          if (!marked_reg[event_mshr[index]] || (walk_load && walk_head == event_mshr[index])) begin
            since_reg[event_mshr[index]] <= cycle_reg;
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
      rst_n && walk_load |-> since_reg[walk_head] == oldest)
  else
    $error(
        "walk of MSHR %0d marked at cycle %0d while a mark of cycle %0d waits",
        $sampled(
            walk_head
        ),
        $sampled(
            since_reg[walk_head]
        ),
        $sampled(
            oldest
        )
    );

endmodule
