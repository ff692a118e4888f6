// One two-port PDK register file of the given shape
module rk_ram_1r1w_macro #(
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

  // Whole-word writes only
  wire [WIDTH-1:0] write_mask = {WIDTH{1'b1}};

  generate
    if (DEPTH == 64 && WIDTH == 64) begin : g_64x64
      fakeregfile_64x64 u_regfile (
          .wclk     (clk),
          .rclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (write_mask),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data)
      );
    end else if (DEPTH == 32 && WIDTH == 46) begin : g_32x46
      fakeregfile_32x46 u_regfile (
          .wclk     (clk),
          .rclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (write_mask),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data)
      );
    end else begin : g_unlisted
      $error("rk_ram_1r1w_macro: no register file is %0d x %0d", DEPTH, WIDTH);
    end
  endgenerate

endmodule
