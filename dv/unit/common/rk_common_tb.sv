// Test harness holding one instance of each common module
module rk_common_tb #(
    parameter DATA_WIDTH = 16,
    parameter FIFO_DEPTH = 5,
    parameter FIFO_RAM_DEPTH = 8,
    parameter REQUESTERS = 5,
    parameter CREDIT_WIDTH = 9,
    parameter RAM_WIDTH = 16,
    parameter RAM_DEPTH = 32,
    parameter RAM_COPIES = 1
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // rk_fifo
    input  logic                                fifo_s_valid,
    output logic                                fifo_s_ready,
    input  logic [              DATA_WIDTH-1:0] fifo_s_data,
    output logic                                fifo_m_valid,
    input  logic                                fifo_m_ready,
    output logic [              DATA_WIDTH-1:0] fifo_m_data,
    output logic [    $clog2(FIFO_DEPTH+1)-1:0] fifo_count,
    // rk_fifo_ram
    input  logic                                fifo_ram_s_valid,
    output logic                                fifo_ram_s_ready,
    input  logic [              DATA_WIDTH-1:0] fifo_ram_s_data,
    output logic                                fifo_ram_m_valid,
    input  logic                                fifo_ram_m_ready,
    output logic [              DATA_WIDTH-1:0] fifo_ram_m_data,
    output logic [$clog2(FIFO_RAM_DEPTH+1)-1:0] fifo_ram_count,
    // rk_arb_rr
    input  logic [              REQUESTERS-1:0] arb_request,
    input  logic                                arb_advance,
    output logic [              REQUESTERS-1:0] arb_grant,
    // rk_credit_counter
    input  logic                                credit_load,
    input  logic [            CREDIT_WIDTH-1:0] credit_load_value,
    input  logic [            CREDIT_WIDTH-1:0] credit_add,
    input  logic [            CREDIT_WIDTH-1:0] credit_sub,
    output logic [            CREDIT_WIDTH-1:0] credit_count,
    // rk_popcount8
    input  logic [                         7:0] popcount_in,
    output logic [                         3:0] popcount_count,
    // rk_ram_sp
    input  logic                                sp_en,
    input  logic                                sp_we,
    input  logic [       $clog2(RAM_DEPTH)-1:0] sp_addr,
    input  logic [               RAM_WIDTH-1:0] sp_wdata,
    output logic [               RAM_WIDTH-1:0] sp_rdata,
    // rk_ram_1r1w
    input  logic                                tp_wr_en,
    input  logic [       $clog2(RAM_DEPTH)-1:0] tp_wr_addr,
    input  logic [               RAM_WIDTH-1:0] tp_wr_data,
    input  logic                                tp_rd_en,
    input  logic [       $clog2(RAM_DEPTH)-1:0] tp_rd_addr,
    output logic [               RAM_WIDTH-1:0] tp_rd_data
);

  rk_fifo #(
      .WIDTH(DATA_WIDTH),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fifo_s_valid),
      .s_ready(fifo_s_ready),
      .s_data (fifo_s_data),
      .m_valid(fifo_m_valid),
      .m_ready(fifo_m_ready),
      .m_data (fifo_m_data),
      .count  (fifo_count)
  );

  rk_fifo_ram #(
      .WIDTH(DATA_WIDTH),
      .DEPTH(FIFO_RAM_DEPTH)
  ) u_fifo_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fifo_ram_s_valid),
      .s_ready(fifo_ram_s_ready),
      .s_data (fifo_ram_s_data),
      .m_valid(fifo_ram_m_valid),
      .m_ready(fifo_ram_m_ready),
      .m_data (fifo_ram_m_data),
      .count  (fifo_ram_count)
  );

  rk_arb_rr #(
      .N(REQUESTERS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(arb_request),
      .advance(arb_advance),
      .grant  (arb_grant)
  );

  rk_credit_counter #(
      .WIDTH(CREDIT_WIDTH)
  ) u_credit (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (credit_load),
      .load_value(credit_load_value),
      .add       (credit_add),
      .sub       (credit_sub),
      .count     (credit_count)
  );

  rk_popcount8 u_popcount (
      .in   (popcount_in),
      .count(popcount_count)
  );

  rk_ram_sp #(
      .WIDTH (RAM_WIDTH),
      .DEPTH (RAM_DEPTH),
      .COPIES(RAM_COPIES)
  ) u_ram_sp (
      .clk  (clk),
      .en   ({RAM_COPIES{sp_en}}),
      .we   ({RAM_COPIES{sp_we}}),
      .addr ({RAM_COPIES{sp_addr}}),
      .wdata(sp_wdata),
      .rdata(sp_rdata)
  );

  rk_ram_1r1w #(
      .WIDTH (RAM_WIDTH),
      .DEPTH (RAM_DEPTH),
      .COPIES(RAM_COPIES)
  ) u_ram_1r1w (
      .clk    (clk),
      .wr_en  (tp_wr_en),
      .wr_addr({RAM_COPIES{tp_wr_addr}}),
      .wr_data(tp_wr_data),
      .rd_en  (tp_rd_en),
      .rd_addr(tp_rd_addr),
      .rd_data(tp_rd_data)
  );

endmodule
