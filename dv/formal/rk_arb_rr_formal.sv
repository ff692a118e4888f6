// Bounded wait and single grant of rk_arb_rr
module rk_arb_rr_formal #(
    parameter N = 5
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [        N-1:0] request,
    input logic                 advance,
    input logic [$clog2(N)-1:0] watched
);

  localparam INDEX_W = $clog2(N);
  localparam WAIT_W = $clog2(N + 1);

  logic [N-1:0] grant;

  rk_arb_rr #(
      .N(N)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(advance),
      .grant  (grant)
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

  // The requester we follow, picked once by the solver
  logic [INDEX_W-1:0] watched_reg;

  always_ff @(posedge clk) begin
    watched_reg <= watched;
  end

  always_comb begin
    assume (watched < N);
    if (started_reg) begin
      assume (watched == watched_reg);
    end
  end

  // Grants to others while the watched request is held
  logic [WAIT_W-1:0] passed_reg;
  logic              served;

  assign served = grant[watched] && advance;

  always_ff @(posedge clk) begin
    if (!rst_n || !request[watched] || served) begin
      passed_reg <= '0;
    end else if (advance && grant != '0) begin
      passed_reg <= passed_reg + 1'b1;
    end
  end

  always_comb begin
    if (started_reg && rst_n) begin
      one_grant : assert ((grant & (grant - 1'b1)) == '0);
      grant_requested : assert ((grant & ~request) == '0);
      grant_given : assert (request == '0 || grant != '0);
      wait_bound : assert (!request[watched] || passed_reg < N);
    end
  end

endmodule
