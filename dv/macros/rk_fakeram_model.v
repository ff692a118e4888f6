// Behavioural model of a single-port PDK macro
//
// The read port is driven with X in every cycle that does not read, because
// the macro gives no promise to hold it, so the wrapper's hold logic is
// exercised in simulation.
module rk_fakeram_model #(
    parameter WIDTH = 64,
    parameter DEPTH = 256
) (
    input  wire                     clk,
    input  wire                     ce_in,
    input  wire                     we_in,
    input  wire [$clog2(DEPTH)-1:0] addr_in,
    input  wire [        WIDTH-1:0] wd_in,
    output reg  [        WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] memory[0:DEPTH-1];

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      memory[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= memory[addr_in];
    end else begin
      rd_out <= {WIDTH{1'bx}};
    end
  end

endmodule
