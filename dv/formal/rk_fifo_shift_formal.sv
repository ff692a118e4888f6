// rk_fifo against the shift-register FIFO that stands in for it in the
// handler proof, from reset and with the same inputs
module rk_fifo_shift_formal #(
    parameter WIDTH = 3,
    parameter DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic [WIDTH-1:0] s_data,
    input logic             m_ready
);

  localparam COUNT_W = $clog2(DEPTH + 1);

  logic               fifo_s_ready;
  logic               fifo_m_valid;
  logic [  WIDTH-1:0] fifo_m_data;
  logic [COUNT_W-1:0] fifo_count;
  logic               shift_s_ready;
  logic               shift_m_valid;
  logic [  WIDTH-1:0] shift_m_data;
  logic [COUNT_W-1:0] shift_count;

  rk_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(fifo_s_ready),
      .s_data (s_data),
      .m_valid(fifo_m_valid),
      .m_ready(m_ready),
      .m_data (fifo_m_data),
      .count  (fifo_count)
  );

  rk_fifo_shift #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_shift (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(shift_s_ready),
      .s_data (s_data),
      .m_valid(shift_m_valid),
      .m_ready(m_ready),
      .m_data (shift_m_data),
      .count  (shift_count)
  );

  // Reset in the first cycle
  logic started_reg = 1'b0;

  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  // The units around a FIFO read m_data only while m_valid is high
  always_comb begin
    if (!started_reg) begin
      assume (!rst_n);
    end
    if (started_reg && rst_n) begin
      same_ready : assert (fifo_s_ready == shift_s_ready);
      same_valid : assert (fifo_m_valid == shift_m_valid);
      same_count : assert (fifo_count == shift_count);
      same_head : assert (!fifo_m_valid || fifo_m_data == shift_m_data);
    end
  end

endmodule
