// MSHR free list and waiter-slot bounds, bound into rk_coalescer_slots
`include "rk_defs.vh"

module rk_coalescer_slots_checker #(
    parameter GROUPS = 16,
    parameter MSHRS = `RK_MSHRS,
    parameter WAITERS = `RK_WAITERS,
    localparam INDEX_W = $clog2(MSHRS),
    localparam WAITER_W = $clog2(WAITERS)
) (
    input logic               clk,
    input logic               rst_n,
    input logic [  MSHRS-1:0] valid_vector,
    input logic [  MSHRS-1:0] retire_vector,
    input logic [  MSHRS-1:0] retired,
    input logic [ GROUPS-1:0] group_valid,
    input logic               push_first_valid,
    input logic [INDEX_W-1:0] push_first_index,
    input logic               push_second_valid,
    input logic [INDEX_W-1:0] push_second_index,
    input logic               list_take,
    input logic               list_valid,
    input logic [INDEX_W-1:0] list_data,
    input logic [  INDEX_W:0] list_count,
    input logic [  INDEX_W:0] mshr_fresh,
    input logic               alloc,
    input logic               alloc_ready,
    input logic [INDEX_W-1:0] alloc_index,
    input logic               spare_valid,
    input logic [INDEX_W-1:0] spare_index,
    input logic               take_waiter,
    input logic               fresh_left,
    input logic [ WAITER_W:0] fresh,
    input logic [ WAITER_W:0] free_count,
    input logic               free_valid,
    input logic [        1:0] free_pushes,
    input logic [  INDEX_W:0] mshr_free,
    input logic [ WAITER_W:0] waiter_free
);


  // MSHRs held by the unit (free or on their way back) and MSHRs in the FIFO
  logic [MSHRS-1:0] held_reg;
  logic [MSHRS-1:0] listed_reg;
  logic [MSHRS-1:0] alloc_mask;
  logic [MSHRS-1:0] push_mask;
  logic [MSHRS-1:0] pop_mask;
  logic [MSHRS-1:0] retire_history_reg[1:4];
  logic             list_pop;
  int               pushes;
  int               groups_waiting;
  int               fresh_count;
  int               draining;

  assign list_pop = list_take && list_valid;

  always_comb begin
    alloc_mask = '0;
    push_mask  = '0;
    pop_mask   = '0;
    if (alloc) begin
      alloc_mask[alloc_index] = 1'b1;
    end
    if (push_first_valid) begin
      push_mask[push_first_index] = 1'b1;
    end
    if (push_second_valid) begin
      push_mask[push_second_index] = 1'b1;
    end
    if (list_pop) begin
      pop_mask[list_data] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_reg   <= '1;
      listed_reg <= '0;
    end else begin
      held_reg   <= (held_reg & ~alloc_mask) | retire_vector;
      listed_reg <= (listed_reg & ~pop_mask) | push_mask;
    end
  end

  // Retirements of the last four cycles, newest first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int age = 1; age <= 4; age++) begin
        retire_history_reg[age] <= '0;
      end
    end else begin
      retire_history_reg[1] <= retire_vector;
      for (int age = 2; age <= 4; age++) begin
        retire_history_reg[age] <= retire_history_reg[age-1];
      end
    end
  end

  assign fresh_count = mshr_fresh[INDEX_W] ? 0 : MSHRS - int'(mshr_fresh);
  assign pushes = int'(push_first_valid) + int'(push_second_valid);
  assign groups_waiting = $countones(group_valid);
  assign draining = $countones(retired) + groups_waiting + pushes;

  // Allocation
  alloc_has_free_mshr :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> alloc_ready)
  else $error("MSHR allocated with none free");

  alloc_mshr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc |-> held_reg[alloc_index] && !valid_vector[alloc_index])
  else $error("MSHR %0d handed out while in use", alloc_index);

  head_not_listed :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_ready |-> !listed_reg[alloc_index])
  else $error("MSHR %0d both at the head and in the free list", alloc_index);

  spare_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      spare_valid |-> alloc_ready && spare_index != alloc_index && !listed_reg[spare_index])
  else $error("spare MSHR %0d without a head, or also held elsewhere", spare_index);

  // Retirement and the free list
  retire_only_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) (retire_vector & held_reg) == '0)
  else $error("a free MSHR retired again");

  list_push_once :
  assert property (@(posedge clk) disable iff (!rst_n) (push_mask & listed_reg) == '0)
  else $error("MSHR pushed into the free list twice (%h)", push_mask & listed_reg);

  pushes_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_first_valid && push_second_valid |-> push_first_index != push_second_index)
  else $error("MSHR %0d pushed by both picks", push_first_index);

  second_push_behind_first :
  assert property (@(posedge clk) disable iff (!rst_n) push_second_valid |-> push_first_valid)
  else $error("second push without a first");

  // The pair's s_ready drops a word early, so the count is checked instead
  list_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) int'(list_count) + pushes <= MSHRS)
  else $error("retired MSHR lost at a full free list");

  // Two picks a cycle while two groups hold a retired MSHR
  groups_drain_two :
  assert property (@(posedge clk) disable iff (!rst_n)
      groups_waiting >= 2 |=> push_first_valid && push_second_valid)
  else $error("two groups waiting but fewer than two MSHRs pushed");

  groups_drain_one :
  assert property (@(posedge clk) disable iff (!rst_n) groups_waiting > 0 |=> push_first_valid)
  else $error("a group waiting but no MSHR pushed");

  // Retired in cycle t, pushed from t + 3 and handed out from t + 5
  push_after_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
      (push_mask & (retire_vector | retire_history_reg[1] | retire_history_reg[2])) == '0)
  else $error("MSHR pushed less than three cycles after it retired");

  alloc_after_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc |-> !(retire_vector[alloc_index] || retire_history_reg[1][alloc_index] ||
      retire_history_reg[2][alloc_index] || retire_history_reg[3][alloc_index] ||
      retire_history_reg[4][alloc_index]))
  else $error("MSHR %0d handed out less than five cycles after it retired", alloc_index);

  list_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      list_pop |-> list_count != 0 && listed_reg[list_data])
  else $error("free list popped while empty or with an unlisted MSHR");

  list_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) int'(list_count) == $countones(listed_reg))
  else $error("free list count %0d for %0d listed MSHRs", list_count, $countones(listed_reg));

  // Every MSHR not in the table is counted free or on its way back
  mshr_free_counts_list :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(mshr_free) == fresh_count + int'(list_count) + int'(alloc_ready) + int'(spare_valid))
  else $error("MSHR free count %0d off the free list", mshr_free);

  mshr_none_lost :
  assert property (@(posedge clk) disable iff (!rst_n) int'(mshr_free) + draining == $countones(
      held_reg
  ))
  else
    $error(
        "MSHR free count %0d, %0d draining, %0d held", mshr_free, draining, $countones(held_reg)
    );

  // Waiter slots
  waiter_slot_available :
  assert property (@(posedge clk) disable iff (!rst_n) take_waiter && !fresh_left |-> free_valid)
  else $error("waiter slot taken from an empty free queue");

  waiter_free_never_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(free_count) + int'(free_pushes) <= WAITERS)
  else $error("freed waiter slot lost");

  // A served read and a served write of one cycle both count
  waiter_free_counts_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(waiter_free) == (fresh_left ? WAITERS - int'(fresh) : 0) + int'(free_count))
  else $error("waiter free count %0d off the free queue (%0d)", waiter_free, free_count);

  free_counts_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_free <= MSHRS && waiter_free <= WAITERS)
  else $error("free count above the pool size");

endmodule
