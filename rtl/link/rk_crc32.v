// CRC-32 of a flit's payload and link word, one XOR tree per CRC bit
`include "rk_defs.vh"

module rk_crc32 (
    input  wire [`RK_PAYLOAD_W+`RK_LINK_WORD_W-1:0] data,
    output wire [                    `RK_CRC_W-1:0] crc
);

  localparam DATA_W = `RK_PAYLOAD_W + `RK_LINK_WORD_W;
  localparam [`RK_CRC_W-1:0] POLY = `RK_CRC_POLY;
  localparam [`RK_CRC_W-1:0] INIT = `RK_CRC_INIT;

  // Data bit k is shifted in with k bits after it, so it adds x^(k+32) mod G
  // to the remainder. Bit out_bit of those terms selects the XOR inputs.
  function [DATA_W-1:0] tap_mask;
    input integer out_bit;
    reg [`RK_CRC_W-1:0] term;
    reg [`RK_CRC_W-1:0] select;
    integer k;
    begin
      term = POLY;
      select = {{(`RK_CRC_W - 1) {1'b0}}, 1'b1} << out_bit;
      tap_mask = {DATA_W{1'b0}};
      for (k = 0; k < DATA_W; k = k + 1) begin
        tap_mask[k] = |(term & select);
        term = {term[`RK_CRC_W-2:0], 1'b0} ^ (term[`RK_CRC_W-1] ? POLY : {`RK_CRC_W{1'b0}});
      end
    end
  endfunction

  // Initial value shifted through zero_bits zero bits
  function [`RK_CRC_W-1:0] init_term;
    input integer zero_bits;
    reg [`RK_CRC_W-1:0] term;
    integer k;
    begin
      term = INIT;
      for (k = 0; k < zero_bits; k = k + 1) begin
        term = {term[`RK_CRC_W-2:0], 1'b0} ^ (term[`RK_CRC_W-1] ? POLY : {`RK_CRC_W{1'b0}});
      end
      init_term = term;
    end
  endfunction

  localparam [`RK_CRC_W-1:0] INIT_TERM = init_term(DATA_W);

  genvar out_index;
  generate
    for (out_index = 0; out_index < `RK_CRC_W; out_index = out_index + 1) begin : g_bit
      localparam [DATA_W-1:0] TAPS = tap_mask(out_index);
      assign crc[out_index] = (^(data & TAPS)) ^ INIT_TERM[out_index];
    end
  endgenerate

endmodule
