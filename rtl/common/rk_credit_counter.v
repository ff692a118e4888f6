// Credit counter with load, add and subtract in one cycle
module rk_credit_counter #(
    parameter WIDTH = 9
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             load,
    input  wire [WIDTH-1:0] load_value,
    input  wire [WIDTH-1:0] add,
    input  wire [WIDTH-1:0] sub,
    output wire [WIDTH-1:0] count
);

  reg [WIDTH-1:0] count_reg;
  reg [WIDTH-1:0] count_next;

  always @(*) begin
    if (load) begin
      count_next = load_value;
    end else begin
      count_next = count_reg + add - sub;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {WIDTH{1'b0}};
    end else begin
      count_reg <= count_next;
    end
  end

  assign count = count_reg;

endmodule
