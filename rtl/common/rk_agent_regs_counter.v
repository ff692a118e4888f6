// One 32-bit statistics counter with its snapshot shadow
`include "rk_defs.vh"

module rk_agent_regs_counter #(
    parameter INCREMENT_W = 4
) (
    input wire clk,
    input wire rst_n,

    input wire [INCREMENT_W-1:0] increment,
    input wire                   clear,
    input wire                   snapshot,

    output wire [`RK_APB_DATA_W-1:0] count,
    output wire [`RK_APB_DATA_W-1:0] shadow
);

  localparam COUNT_W = `RK_APB_DATA_W;

  reg  [INCREMENT_W-1:0] increment_reg;
  reg  [    COUNT_W-1:0] count_reg;
  reg  [    COUNT_W-1:0] shadow_reg;

  // The staged increment is added at the next edge, so the shadow takes
  // the sum and a snapshot with a clear loses no event.
  wire [    COUNT_W-1:0] sum = count_reg + {{(COUNT_W - INCREMENT_W) {1'b0}}, increment_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      increment_reg <= {INCREMENT_W{1'b0}};
      count_reg     <= {COUNT_W{1'b0}};
      shadow_reg    <= {COUNT_W{1'b0}};
    end else begin
      increment_reg <= increment;
      count_reg     <= clear ? {COUNT_W{1'b0}} : sum;
      if (snapshot) begin
        shadow_reg <= sum;
      end
    end
  end

  assign count  = count_reg;
  assign shadow = shadow_reg;

endmodule
