// Single-port RAM wrapper
//
// A cycle either reads or writes. Read data shows on rdata the cycle after the
// read and holds until the next read. In synthesis an array over
// FLOP_BITS_MAX bits is built from the PDK's single-port macros, and smaller
// arrays stay in flops.
module rk_ram_sp #(
    parameter WIDTH = 128,
    parameter DEPTH = 256
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam FLOP_BITS_MAX = 4096;
`ifdef SYNTHESIS
  localparam MACROS_ENABLED = 1;
`else
  localparam MACROS_ENABLED = 0;
`endif
  localparam USE_MACROS = MACROS_ENABLED && (WIDTH * DEPTH > FLOP_BITS_MAX);

  generate
    if (USE_MACROS) begin : g_macro
      rk_ram_sp_tiles #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_tiles (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );
    end else begin : g_flop
      reg [WIDTH-1:0] memory[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en && we) begin
          memory[addr] <= wdata;
        end
        if (en && !we) begin
          rdata_reg <= memory[addr];
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
