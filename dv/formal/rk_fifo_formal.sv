// Tracked-token proof of rk_fifo and rk_fifo_ram
module rk_fifo_formal #(
    parameter RAM   = 0,
    parameter WIDTH = 3,
    parameter DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic [WIDTH-1:0] s_data,
    input logic             m_ready,
    input logic             mark
);

  localparam COUNT_W = $clog2(DEPTH + 1);

  logic               s_ready;
  logic               m_valid;
  logic [  WIDTH-1:0] m_data;
  logic [COUNT_W-1:0] count;

  generate
    if (RAM) begin : g_ram
      rk_fifo_ram #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_fifo (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(s_valid),
          .s_ready(s_ready),
          .s_data (s_data),
          .m_valid(m_valid),
          .m_ready(m_ready),
          .m_data (m_data),
          .count  (count)
      );
    end else begin : g_flop
      rk_fifo #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_fifo (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(s_valid),
          .s_ready(s_ready),
          .s_data (s_data),
          .m_valid(m_valid),
          .m_ready(m_ready),
          .m_data (m_data),
          .count  (count)
      );
    end
  endgenerate

  // Reset in the first cycle
  logic started_reg = 1'b0;

  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always_comb begin
    if (!started_reg) begin
      assume (!rst_n);
    end
  end

  logic push;
  logic pop;
  logic checking;

  assign push = s_valid && s_ready;
  assign pop = m_valid && m_ready;
  assign checking = started_reg && rst_n;

  // Occupancy
  logic [COUNT_W-1:0] occupancy_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy_reg <= '0;
    end else begin
      occupancy_reg <= occupancy_reg + push - pop;
    end
  end

  // Tracked token and the words ahead of it
  logic               tracking_reg;
  logic [  WIDTH-1:0] token_reg;
  logic [COUNT_W-1:0] ahead_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking_reg <= 1'b0;
    end else if (tracking_reg) begin
      if (pop) begin
        tracking_reg <= ahead_reg != '0;
        ahead_reg <= ahead_reg - 1'b1;
      end
    end else if (push && mark) begin
      tracking_reg <= 1'b1;
      token_reg <= s_data;
      ahead_reg <= occupancy_reg - pop;
    end
  end

  logic offered_late_reg;

  always_ff @(posedge clk) begin
    offered_late_reg <= rst_n && occupancy_reg != '0 && !m_valid;
  end

  always_comb begin
    if (checking) begin
      count_exact : assert (count == occupancy_reg);
      count_bound : assert (occupancy_reg <= DEPTH);
      ready_exact : assert (s_ready == (occupancy_reg != DEPTH));
      valid_only_held : assert (!m_valid || occupancy_reg != '0);
      token_held : assert (!tracking_reg || ahead_reg < occupancy_reg);
      token_in_order :
      assert (!(tracking_reg && ahead_reg == '0 && m_valid) || m_data == token_reg);
      if (!RAM) begin
        valid_exact : assert (m_valid == (occupancy_reg != '0));
      end else begin
        valid_next_cycle : assert (!offered_late_reg || m_valid);
      end
    end
  end

endmodule
