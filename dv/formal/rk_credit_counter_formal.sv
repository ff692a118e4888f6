// Credit loop around rk_credit_counter: a sender that takes at most the count
// and a receiver that returns a credit for each item it frees
module rk_credit_counter_formal #(
    parameter WIDTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             load,
    input logic [WIDTH-1:0] load_value,
    input logic [WIDTH-1:0] add,
    input logic [WIDTH-1:0] sub,
    input logic [WIDTH-1:0] freed,
    input logic [WIDTH-1:0] reset_credits
);

  logic [WIDTH-1:0] count;

  rk_credit_counter #(
      .WIDTH(WIDTH)
  ) u_counter (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (load),
      .load_value(load_value),
      .add       (add),
      .sub       (sub),
      .count     (count)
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

  // Buffer size of a receiver that hands out its credits after reset, as the
  // host fabric does, instead of through a load. The solver picks it once.
  logic [WIDTH-1:0] reset_credits_reg;

  always_ff @(posedge clk) begin
    reset_credits_reg <= reset_credits;
  end

  always_comb begin
    if (started_reg) begin
      assume (reset_credits == reset_credits_reg);
    end
  end

  // Receiver: items held, and credits freed but not yet returned
  logic [WIDTH-1:0] initial_reg;
  logic [WIDTH-1:0] held_reg;
  logic [WIDTH-1:0] owed_reg;

  always_comb begin
    if (rst_n) begin
      if (load) begin
        assume (add == '0 && sub == '0);
      end else begin
        assume (sub <= count);
        assume (freed <= held_reg);
        assume (add <= owed_reg);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      initial_reg <= reset_credits;
      held_reg    <= '0;
      owed_reg    <= reset_credits;
    end else if (load) begin
      initial_reg <= load_value;
      held_reg    <= '0;
      owed_reg    <= '0;
    end else begin
      held_reg <= held_reg + sub - freed;
      owed_reg <= owed_reg + freed - add;
    end
  end

  logic [WIDTH+1:0] total;

  assign total = count + held_reg + owed_reg;

  always_comb begin
    if (started_reg && rst_n) begin
      credits_kept : assert (total == initial_reg);
      count_within_initial : assert (count <= initial_reg);
      receiver_within_initial : assert (held_reg <= initial_reg);
    end
  end

endmodule
