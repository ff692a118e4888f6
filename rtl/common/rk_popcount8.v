// Number of set bits in a byte
module rk_popcount8 (
    input  wire [7:0] in,
    output wire [3:0] count
);

  wire [1:0] pair_count  [0:3];
  wire [2:0] nibble_count[0:1];

  genvar pair;
  generate
    for (pair = 0; pair < 4; pair = pair + 1) begin : g_pair
      assign pair_count[pair] = {1'b0, in[2*pair]} + {1'b0, in[2*pair+1]};
    end
  endgenerate

  assign nibble_count[0] = {1'b0, pair_count[0]} + {1'b0, pair_count[1]};
  assign nibble_count[1] = {1'b0, pair_count[2]} + {1'b0, pair_count[3]};
  assign count = {1'b0, nibble_count[0]} + {1'b0, nibble_count[1]};

endmodule
