// Single-port RAM wrapper
//
// A cycle either reads or writes. Read data shows on rdata the cycle after the
// read and holds until the next read. In synthesis an array over
// FLOP_BITS_MAX bits is built from the PDK's single-port macros, and smaller
// arrays stay in flops. With COPIES above one the caller gives that many equal
// copies of en, we and addr, and each copy drives its own share of the macros.
module rk_ram_sp #(
    parameter WIDTH  = 128,
    parameter DEPTH  = 256,
    parameter COPIES = 1
) (
    input  wire                            clk,
    input  wire [              COPIES-1:0] en,
    input  wire [              COPIES-1:0] we,
    input  wire [COPIES*$clog2(DEPTH)-1:0] addr,
    input  wire [               WIDTH-1:0] wdata,
    output wire [               WIDTH-1:0] rdata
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
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .COPIES(COPIES)
      ) u_tiles (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );
    end else begin : g_flop
      localparam ADDR_W = $clog2(DEPTH);

      reg  [ WIDTH-1:0] memory    [0:DEPTH-1];
      reg  [ WIDTH-1:0] rdata_reg;
      wire [ADDR_W-1:0] first_addr = addr[ADDR_W-1:0];

      always @(posedge clk) begin
        if (en[0] && we[0]) begin
          memory[first_addr] <= wdata;
        end
        if (en[0] && !we[0]) begin
          rdata_reg <= memory[first_addr];
        end
      end

      assign rdata = rdata_reg;

      if (COPIES > 1) begin : g_other_copies
        wire unused_ok = &{1'b0, en[COPIES-1:1], we[COPIES-1:1], addr[COPIES*ADDR_W-1:ADDR_W]};
      end
    end
  endgenerate

endmodule
