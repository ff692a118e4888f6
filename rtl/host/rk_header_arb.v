// Two header channels onto one, by round robin
//
// The winner is loaded into an output register, so neither source's logic
// reaches the link port's packer in the same cycle.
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

  reg                   out_valid_reg;
  reg  [`RK_SLOT_W-1:0] out_header_reg;
  wire [           1:0] grant;
  wire                  load = (s0_valid || s1_valid) && (!out_valid_reg || m_ready);

  rk_arb_rr #(
      .N(2)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request({s1_valid, s0_valid}),
      .advance(load),
      .grant  (grant)
  );

  assign s0_ready = load && grant[0];
  assign s1_ready = load && grant[1];

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else if (load) begin
      out_valid_reg <= 1'b1;
    end else if (m_ready) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      out_header_reg <= grant[1] ? s1_header : s0_header;
    end
  end

  assign m_valid  = out_valid_reg;
  assign m_header = out_header_reg;

endmodule
