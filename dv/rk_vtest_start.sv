// Assertion hold-off at time 0 for the Verilator runs

// Each public port of the top gets a second copy with a random start value of
// its own, so the first evaluation can see a clock edge at time 0 while the
// resets still hold random values. We keep assertions off for time 0 only,
// before the testbench has driven any input.
module rk_vtest_start (
    input logic clk
);

  initial $assertoff;

  always @(clk) begin
    if ($time != 0) $asserton;
  end

endmodule

bind `RK_VTEST_TOP rk_vtest_start u_vtest_start (.clk(clk));
