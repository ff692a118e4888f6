// One-read one-write RAM wrapper
//
// Read latency is one cycle, and a read of the address written in the same
// cycle returns the old data. Read data holds until the next read. In
// synthesis an array over FLOP_BITS_MAX bits is built from the PDK's
// two-port register-file macros. With COPIES above one the caller gives that
// many equal copies of the write address, and each copy drives its own share
// of the macros.
module rk_ram_1r1w #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 64,
    parameter COPIES = 1
) (
    input  wire                            clk,
    input  wire                            wr_en,
    input  wire [COPIES*$clog2(DEPTH)-1:0] wr_addr,
    input  wire [               WIDTH-1:0] wr_data,
    input  wire                            rd_en,
    input  wire [       $clog2(DEPTH)-1:0] rd_addr,
    output wire [               WIDTH-1:0] rd_data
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
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .COPIES(COPIES)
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
      localparam ADDR_W = $clog2(DEPTH);

      reg  [ WIDTH-1:0] memory      [0:DEPTH-1];
      reg  [ WIDTH-1:0] rd_data_reg;
      wire [ADDR_W-1:0] first_wr_addr = wr_addr[ADDR_W-1:0];

      always @(posedge clk) begin
        if (wr_en) begin
          memory[first_wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_data_reg <= memory[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;

      if (COPIES > 1) begin : g_other_copies
        wire unused_ok = &{1'b0, wr_addr[COPIES*ADDR_W-1:ADDR_W]};
      end
    end
  endgenerate

endmodule
