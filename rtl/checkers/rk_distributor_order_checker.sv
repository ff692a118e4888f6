// The WriteDone lane takes a write waiting on its MSHR and shares the B side
// with the walker without a conflict, and no data-ready head is left behind
module rk_distributor_order_checker #(
    parameter int WAITERS = 1024,
    parameter int WAITER_W = 10,
    parameter int ID_W = 10,
    parameter int MSHR_W = 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic                attach_valid,
    input logic                attach_counted,
    input logic [WAITER_W-1:0] attach_waiter,
    input logic                attach_write,
    input logic [  MSHR_W-1:0] attach_mshr,
    input logic [    ID_W-1:0] attach_id,
    input logic                lane_take,
    input logic [  MSHR_W-1:0] lane_mshr,
    input logic [WAITER_W-1:0] lane_list_head,
    input logic [WAITER_W-1:0] lane_list_tail,
    input logic                lane_check,
    input logic [WAITER_W-1:0] lane_waiter,
    input logic [    ID_W-1:0] lane_id,
    input logic                lane_ready,
    input logic                lane_head,
    input logic                lane_waiter_ready,
    input logic                write_promotion_room,
    input logic                check_holds_write,
    input logic                check_valid,
    input logic [WAITER_W-1:0] check_waiter,
    input logic                check_write_push,
    input logic                check_write_dispatch,
    input logic                lane_push,
    input logic                lane_dispatch,
    input logic [ WAITERS-1:0] head,
    input logic [ WAITERS-1:0] data_ready,
    input logic                read_push_valid,
    input logic [WAITER_W-1:0] read_push_waiter,
    input logic                read_check_valid,
    input logic [WAITER_W-1:0] read_check_waiter,
    input logic                write_push_valid,
    input logic [WAITER_W-1:0] write_push_waiter,
    input logic                read_first_valid,
    input logic [WAITER_W-1:0] read_first_waiter,
    input logic                read_second_valid,
    input logic [WAITER_W-1:0] read_second_waiter,
    input logic                read_pop,
    input logic [WAITER_W-1:0] read_pop_waiter,
    input logic                write_first_valid,
    input logic [WAITER_W-1:0] write_first_waiter,
    input logic                write_second_valid,
    input logic [WAITER_W-1:0] write_second_waiter,
    input logic                write_pop,
    input logic [WAITER_W-1:0] write_pop_waiter
);

  // Channel and ID of every waiter, from its attach
  logic [WAITERS-1:0] write_of_reg;
  logic [   ID_W-1:0] id_of_reg    [WAITERS];
  logic               took_reg;

  always_ff @(posedge clk) begin
    if (attach_valid) begin
      write_of_reg[attach_waiter] <= attach_write;
      id_of_reg[attach_waiter]    <= attach_id;
    end
    if (!rst_n) begin
      took_reg <= 1'b0;
    end else begin
      took_reg <= lane_take;
    end
  end

  lane_one_waiter :
  assert property (@(posedge clk) disable iff (!rst_n) lane_take |-> lane_list_head == lane_list_tail)
  else $error("the lane took a wait list of more than one waiter");

  // The write ID RAM returns the old word for a row written in the cycle of
  // its read, so no write attaches to the MSHR that the lane takes
  lane_id_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_take |-> !(attach_counted && attach_write && attach_mshr == lane_mshr))
  else $error("a write attaches to MSHR %0d as the lane takes it", $sampled(lane_mshr));

  lane_takes_write :
  assert property (@(posedge clk) disable iff (!rst_n) lane_check |->
      write_of_reg[lane_waiter] && lane_id == id_of_reg[lane_waiter])
  else
    $error(
        "lane waiter %0d is a %s of ID %0d, the lane has ID %0d",
        $sampled(
            lane_waiter
        ),
        $sampled(
            write_of_reg[lane_waiter]
        ) ? "write" : "read",
        $sampled(
            id_of_reg[lane_waiter]
        ),
        $sampled(
            lane_id
        )
    );

  lane_takes_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && took_reg |-> !lane_waiter_ready)
  else $error("the lane took waiter %0d, which was already ready", $sampled(lane_waiter));

  walker_and_lane_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_valid && lane_check |-> check_waiter != lane_waiter)
  else $error("the walker and the lane both hold waiter %0d", $sampled(lane_waiter));

  // The lane is held only by the B side, never by reads
  lane_held_by_writes :
  assert property (@(posedge clk) disable iff (!rst_n) lane_check && !lane_ready |->
      lane_head && (!write_promotion_room || check_holds_write))
  else $error("the lane is held without a write in its way");

  one_late_b_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(check_write_push && lane_push) && !(check_write_dispatch && lane_dispatch))
  else $error("the walker and the lane both use the last B port or promotion place");

  // Waiters attached and not yet dispatched, and those in a promotion queue
  logic [WAITERS-1:0] undispatched_reg;
  logic [WAITERS-1:0] queued_reg;
  logic [WAITERS-1:0] parked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      undispatched_reg <= '0;
      queued_reg       <= '0;
    end else begin
      if (attach_valid) begin
        undispatched_reg[attach_waiter] <= 1'b1;
      end
      if (read_push_valid) begin
        undispatched_reg[read_push_waiter] <= 1'b0;
      end
      if (read_check_valid) begin
        undispatched_reg[read_check_waiter] <= 1'b0;
      end
      if (write_push_valid) begin
        undispatched_reg[write_push_waiter] <= 1'b0;
      end
      if (read_pop) begin
        queued_reg[read_pop_waiter] <= 1'b0;
      end
      if (write_pop) begin
        queued_reg[write_pop_waiter] <= 1'b0;
      end
      if (read_first_valid) begin
        queued_reg[read_first_waiter] <= 1'b1;
      end
      if (read_second_valid) begin
        queued_reg[read_second_waiter] <= 1'b1;
      end
      if (write_first_valid) begin
        queued_reg[write_first_waiter] <= 1'b1;
      end
      if (write_second_valid) begin
        queued_reg[write_second_waiter] <= 1'b1;
      end
    end
  end

  always_comb begin
    parked = undispatched_reg & head & data_ready & ~queued_reg;
    if (lane_check) begin
      parked[lane_waiter] = 1'b0;
    end
  end

  // A data-ready head that is neither dispatched nor on its way through the
  // lane or a promotion queue would never leave
  ready_head_on_its_way :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> parked == '0)
  else $error("%0d data-ready heads left behind", $sampled($countones(parked)));

endmodule
