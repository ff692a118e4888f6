// Two header channels onto one, by round robin
//
// A grant that was offered and not taken is held, so the header at the
// output stays put until the transfer.
`include "rk_defs.vh"

module rk_header_arb (
    input wire clk,
    input wire rst_n,

    input  wire                  s0_valid,
    output wire                  s0_ready,
    input  wire [`RK_SLOT_W-1:0] s0_header,

    input  wire                  s1_valid,
    output wire                  s1_ready,
    input  wire [`RK_SLOT_W-1:0] s1_header,

    output wire                  m_valid,
    input  wire                  m_ready,
    output wire [`RK_SLOT_W-1:0] m_header
);

  reg        locked_reg;
  reg  [1:0] locked_grant_reg;
  wire [1:0] request = {s1_valid, s0_valid};
  wire [1:0] turn_grant;
  wire [1:0] grant = locked_reg ? locked_grant_reg : turn_grant;
  wire       transfer;

  rk_arb_rr #(
      .N(2)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(transfer),
      .grant  (turn_grant)
  );

  assign m_valid  = |(grant & request);
  assign transfer = m_valid && m_ready;
  assign m_header = grant[1] ? s1_header : s0_header;
  assign s0_ready = m_ready && grant[0];
  assign s1_ready = m_ready && grant[1];

  always @(posedge clk) begin
    if (!rst_n) begin
      locked_reg <= 1'b0;
      locked_grant_reg <= 2'b00;
    end else begin
      locked_reg <= m_valid && !m_ready;
      locked_grant_reg <= grant;
    end
  end

endmodule
