// One-read one-write RAM wrapper
//
// Read latency is one cycle, and a read of the address written in the same
// cycle returns the old data. Read data holds until the next read. In
// synthesis an array over FLOP_BITS_MAX bits is built from the PDK's
// two-port register-file macros.
module rk_ram_1r1w #(
    parameter WIDTH = 64,
    parameter DEPTH = 64
) (
    input  wire                     clk,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data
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
      rk_ram_1r1w_tiles #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_tiles (
          .clk    (clk),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data)
      );
    end else begin : g_flop
      reg [WIDTH-1:0] memory[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          memory[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_data_reg <= memory[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
