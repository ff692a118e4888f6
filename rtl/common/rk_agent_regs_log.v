// First-error log of one error class
`include "rk_defs.vh"

module rk_agent_regs_log (
    input wire clk,
    input wire rst_n,

    input wire [`RK_LOG_COUNT_W-1:0] error_count,
    input wire [ `RK_LOG_CODE_W-1:0] error_code,
    input wire [`RK_LINE_ADDR_W-1:0] error_addr,
    input wire                       clear,

    output wire [`RK_APB_DATA_W-1:0] code_word,
    output wire [`RK_APB_DATA_W-1:0] addr_lo_word,
    output wire [`RK_APB_DATA_W-1:0] addr_hi_word,
    output wire [`RK_APB_DATA_W-1:0] count_word
);

  localparam DATA_W = `RK_APB_DATA_W;
  localparam CODE_W = `RK_LOG_CODE_W;
  localparam ADDR_W = `RK_LINE_ADDR_W;
  localparam ADDR_HI_W = ADDR_W - DATA_W;
  localparam COUNT_W = `RK_LOG_COUNT_W;

  reg                valid_reg;
  reg  [ CODE_W-1:0] code_reg;
  reg  [ ADDR_W-1:0] addr_reg;
  reg  [ DATA_W-1:0] count_reg;

  wire               error_valid = |error_count;
  wire [COUNT_W-1:0] errors_after_first = error_count - 1'b1;
  wire [   DATA_W:0] count_sum = {1'b0, count_reg} + {{(DATA_W + 1 - COUNT_W) {1'b0}}, error_count};

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
      code_reg  <= {CODE_W{1'b0}};
      addr_reg  <= {ADDR_W{1'b0}};
      count_reg <= {DATA_W{1'b0}};
    end else if (clear || (error_valid && !valid_reg)) begin
      // An error in the clearing cycle becomes the new first error
      valid_reg <= error_valid;
      code_reg <= error_valid ? error_code : {CODE_W{1'b0}};
      addr_reg <= error_valid ? error_addr : {ADDR_W{1'b0}};
      count_reg <= error_valid ? {{(DATA_W - COUNT_W) {1'b0}}, errors_after_first} : {DATA_W{1'b0}};
    end else if (error_valid) begin
      count_reg <= count_sum[DATA_W] ? {DATA_W{1'b1}} : count_sum[DATA_W-1:0];
    end
  end

  assign code_word    = {valid_reg, {(DATA_W - CODE_W - 1) {1'b0}}, code_reg};
  assign addr_lo_word = addr_reg[DATA_W-1:0];
  assign addr_hi_word = {{(DATA_W - ADDR_HI_W) {1'b0}}, addr_reg[ADDR_W-1:DATA_W]};
  assign count_word   = count_reg;

endmodule
