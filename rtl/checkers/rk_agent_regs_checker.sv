// Register block invariants, bound into rk_agent_regs
module rk_agent_regs_checker #(
    parameter DEVICE         = 1,
    parameter FILTER_COUNT_W = 14,
    parameter INDEX_W        = 16,
    parameter SIZE_W         = 5,
    parameter IRQ_W          = 7
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      psel,
    input logic                      penable,
    input logic                      pwrite,
    input logic                      irq,
    input logic [         IRQ_W-1:0] irq_status,
    input logic [         IRQ_W-1:0] irq_enable,
    input logic [FILTER_COUNT_W-1:0] filter_valid,
    input logic [FILTER_COUNT_W-1:0] filter_high,
    input logic                      ring_clear,
    input logic                      ring_restart,
    input logic                      ring_enable,
    input logic                      ring_busy,
    input logic [        SIZE_W-1:0] ring_size,
    input logic [       INDEX_W-1:0] ring_tail
);

  irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable))
  else
    $error(
        "irq %b with IRQ_STATUS %h and IRQ_ENABLE %h",
        $sampled(
            irq
        ),
        $sampled(
            irq_status
        ),
        $sampled(
            irq_enable
        )
    );

  high_not_below_valid :
  assert property (@(posedge clk) disable iff (!rst_n) filter_high >= filter_valid)
  else
    $error("FILTER_HIGH %0d below FILTER_VALID %0d", $sampled(filter_high), $sampled(filter_valid));

  // Ring pulses come only from a write access, and a pointer clear only while idle
  ring_pulse_in_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_clear || ring_restart |-> psel && penable && pwrite)
  else $error("ring pulse outside an APB write access");

  ring_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ring_clear |-> !ring_enable && !ring_busy)
  else $error("ring pointers cleared while the ring is enabled or busy");

  ring_size_range :
  assert property (@(posedge clk) disable iff (!rst_n) DEVICE == 0 || (ring_size >= 1 && ring_size <= 16))
  else $error("RING_SIZE %0d outside 1 to 16", $sampled(ring_size));

  ring_tail_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) (32'(ring_tail) >> ring_size) == 0)
  else $error("RING_TAIL %h not below 2^RING_SIZE %0d", $sampled(ring_tail), $sampled(ring_size));

endmodule
