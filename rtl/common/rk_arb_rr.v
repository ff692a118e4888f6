// Round-robin arbiter
//
// The grant is the first request at or above the pointer, wrapping to the
// lowest request. The pointer is kept as a mask of the positions above the
// last taken grant, and moves only on advance.
module rk_arb_rr #(
    parameter N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] request,
    input  wire         advance,
    output wire [N-1:0] grant
);

  reg  [N-1:0] mask_reg;
  reg  [N-1:0] mask_next;
  wire [N-1:0] masked_request;
  wire [N-1:0] masked_grant;
  wire [N-1:0] plain_grant;

  // Lowest set bit of each request vector
  assign masked_request = request & mask_reg;
  assign masked_grant = masked_request & (~masked_request + 1'b1);
  assign plain_grant = request & (~request + 1'b1);
  assign grant = (masked_request != {N{1'b0}}) ? masked_grant : plain_grant;

  // Positions above the taken grant
  always @(*) begin
    mask_next = mask_reg;
    if (advance && (grant != {N{1'b0}})) begin
      mask_next = ~((grant << 1) - 1'b1);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {N{1'b1}};
    end else begin
      mask_reg <= mask_next;
    end
  end

endmodule
