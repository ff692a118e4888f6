// Behavioural model of a two-port PDK register file
//
// A read of the address written in the same cycle returns the old word. The
// Liberty model states no collision behaviour, and this is the one the
// wrapper promises. The read port is X in a cycle without a read.
module rk_fakeregfile_model #(
    parameter WIDTH = 64,
    parameter DEPTH = 64
) (
    input  wire                     wclk,
    input  wire                     rclk,
    input  wire                     wen_in,
    input  wire [$clog2(DEPTH)-1:0] waddr_in,
    input  wire [        WIDTH-1:0] wdata_in,
    input  wire [        WIDTH-1:0] wmask_in,
    input  wire                     ren_in,
    input  wire [$clog2(DEPTH)-1:0] raddr_in,
    output reg  [        WIDTH-1:0] rdata_out
);

  reg [WIDTH-1:0] memory[0:DEPTH-1];

  always @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory[raddr_in];
    end else begin
      rdata_out <= {WIDTH{1'bx}};
    end
  end

endmodule
