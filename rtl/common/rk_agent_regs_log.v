// First-error log of one error class
`include "rk_defs.vh"

module rk_agent_regs_log (
    input wire clk,
    input wire rst_n,

    input wire                       error_valid,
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

  reg               valid_reg;
  reg  [CODE_W-1:0] code_reg;
  reg  [ADDR_W-1:0] addr_reg;
  reg  [DATA_W-1:0] count_reg;

  wire              count_full = &count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
      code_reg  <= {CODE_W{1'b0}};
      addr_reg  <= {ADDR_W{1'b0}};
      count_reg <= {DATA_W{1'b0}};
    end else if (clear || (error_valid && !valid_reg)) begin
      // An error in the clearing cycle becomes the new first error
      valid_reg <= error_valid;
      code_reg  <= error_valid ? error_code : {CODE_W{1'b0}};
      addr_reg  <= error_valid ? error_addr : {ADDR_W{1'b0}};
      count_reg <= {DATA_W{1'b0}};
    end else if (error_valid && !count_full) begin
      count_reg <= count_reg + 1'b1;
    end
  end

  assign code_word    = {valid_reg, {(DATA_W - CODE_W - 1) {1'b0}}, code_reg};
  assign addr_lo_word = addr_reg[DATA_W-1:0];
  assign addr_hi_word = {{(DATA_W - ADDR_HI_W) {1'b0}}, addr_reg[ADDR_W-1:DATA_W]};
  assign count_word   = count_reg;

endmodule
