// Tracked-token proof of rk_fifo_ram_pair
module rk_fifo_pair_formal #(
    parameter WIDTH = 3,
    parameter DEPTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             first_valid,
    input logic [WIDTH-1:0] first_data,
    input logic             second_valid,
    input logic [WIDTH-1:0] second_data,
    input logic             m_ready,
    input logic             mark,
    input logic             mark_second
);

  localparam COUNT_W = $clog2(DEPTH + 1);

  logic               s_ready;
  logic               m_valid;
  logic [  WIDTH-1:0] m_data;
  logic [COUNT_W-1:0] count;

  rk_fifo_ram_pair #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_pair (
      .clk         (clk),
      .rst_n       (rst_n),
      .first_valid (first_valid),
      .first_data  (first_data),
      .second_valid(second_valid),
      .second_data (second_data),
      .s_ready     (s_ready),
      .m_valid     (m_valid),
      .m_ready     (m_ready),
      .m_data      (m_data),
      .count       (count)
  );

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

  logic               pop;
  logic               checking;
  logic [COUNT_W-1:0] pushes;

  assign pop = m_valid && m_ready;
  assign checking = started_reg && rst_n;
  assign pushes = COUNT_W'(first_valid) + COUNT_W'(second_valid);

  // Occupancy, which the user keeps within DEPTH
  logic [COUNT_W:0] occupancy_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy_reg <= '0;
    end else begin
      occupancy_reg <= occupancy_reg + pushes - pop;
    end
  end

  always_comb begin
    if (checking) begin
      assume (occupancy_reg + pushes <= DEPTH);
    end
  end

  // Tracked token, either word of a cycle, and the words ahead of it
  logic               tracking_reg;
  logic [  WIDTH-1:0] token_reg;
  logic [COUNT_W-1:0] ahead_reg;
  logic               pick_second;

  assign pick_second = second_valid && (mark_second || !first_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking_reg <= 1'b0;
    end else if (tracking_reg) begin
      if (pop) begin
        tracking_reg <= ahead_reg != '0;
        ahead_reg <= ahead_reg - 1'b1;
      end
    end else if (mark && (first_valid || second_valid)) begin
      tracking_reg <= 1'b1;
      token_reg <= pick_second ? second_data : first_data;
      ahead_reg <= COUNT_W'(occupancy_reg) - COUNT_W'(pop) + COUNT_W'(pick_second && first_valid);
    end
  end

  logic offered_late_reg;

  always_ff @(posedge clk) begin
    offered_late_reg <= rst_n && occupancy_reg != '0 && !m_valid;
  end

  always_comb begin
    if (checking) begin
      count_exact : assert (count == COUNT_W'(occupancy_reg));
      bank_has_room : assert ((u_pair.bank_push & ~u_pair.bank_ready) == '0);
      ready_exact : assert (s_ready == (occupancy_reg < DEPTH - 1));
      valid_only_held : assert (!m_valid || occupancy_reg != '0);
      valid_next_cycle : assert (!offered_late_reg || m_valid);
      token_held : assert (!tracking_reg || ahead_reg < occupancy_reg);
      token_in_order :
      assert (!(tracking_reg && ahead_reg == '0 && m_valid) || m_data == token_reg);
    end
  end

endmodule
