// B channel of the distributor, fed dispatched write waiters
`include "rk_defs.vh"

module rk_distributor_write_formal #(
    parameter MSHRS    = 2,
    parameter WAITERS  = 4,
    parameter AXI_ID_W = 1
) (
    input logic                       clk,
    input logic                       rst_n,
    // Attach and dispatch
    input logic                       attach,
    input logic [$clog2(WAITERS)-1:0] attach_waiter,
    input logic [       AXI_ID_W-1:0] attach_id,
    input logic [  $clog2(MSHRS)-1:0] attach_mshr,
    input logic                       attach_error,
    input logic                       push,
    input logic [$clog2(WAITERS)-1:0] push_waiter,
    input logic [     `RK_MASK_W-1:0] errored,
    input logic                       bready,
    input logic                       mark
);

  localparam WAITER_W = $clog2(WAITERS);
  localparam ORDINAL_W = 4;

  logic [      AXI_ID_W-1:0] bid;
  logic [`RK_AXI_RESP_W-1:0] bresp;
  logic                      bvalid;
  logic                      serve_valid;
  logic [      WAITER_W-1:0] serve_waiter;

  rk_distributor_write #(
      .MSHRS   (MSHRS),
      .WAITERS (WAITERS),
      .AXI_ID_W(AXI_ID_W)
  ) u_write (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (push),
      .push_waiter  (push_waiter),
      .attach_valid (attach),
      .attach_waiter(attach_waiter),
      .attach_id    (attach_id),
      .attach_mshr  (attach_mshr),
      .attach_error (attach_error),
      .query_mshr   (),
      .query_errored(errored),
      .s_axi_bid    (bid),
      .s_axi_bresp  (bresp),
      .s_axi_bvalid (bvalid),
      .s_axi_bready (bready),
      .serve_valid  (serve_valid),
      .serve_waiter (serve_waiter),
      .serve_mshr   (),
      .serve_counted()
  );

  // Reset in the first cycle only
  logic started_reg = 1'b0;

  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_reg);
  end

  // Waiters, dispatched by the attach port only
  logic [ORDINAL_W-1:0] dispatched;
  logic [ AXI_ID_W-1:0] push_id;
  logic                 push_error;

  rk_distributor_waiters_formal #(
      .WAITERS  (WAITERS),
      .ORDINAL_W(ORDINAL_W),
      .FIELDS_W (AXI_ID_W + 1)
  ) u_waiters (
      .clk          (clk),
      .rst_n        (rst_n),
      .check_enable (started_reg && rst_n),
      .attach       (attach),
      .attach_waiter(attach_waiter),
      .attach_fields({attach_id, attach_error}),
      .first        (push),
      .first_waiter (push_waiter),
      .second       (1'b0),
      .second_waiter('0),
      .serve        (serve_valid),
      .serve_waiter (serve_waiter),
      .lookup_waiter(push_waiter),
      .lookup_fields({push_id, push_error}),
      .dispatched   (dispatched),
      .served       ()
  );

  // One marked response
  logic [ORDINAL_W-1:0] responses_reg;
  logic                 marked_reg;
  logic [ORDINAL_W-1:0] marked_ordinal_reg;
  logic [ AXI_ID_W-1:0] marked_id_reg;
  logic                 marked_error_reg;
  logic                 marked_done_reg;
  logic                 marked_response;

  assign marked_response = marked_reg && bvalid && bready && responses_reg == marked_ordinal_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      responses_reg   <= '0;
      marked_reg      <= 1'b0;
      marked_done_reg <= 1'b0;
    end else begin
      responses_reg <= responses_reg + (bvalid && bready);
      if (marked_response) begin
        marked_done_reg <= 1'b1;
      end
      if (!marked_reg && mark && push) begin
        marked_reg         <= 1'b1;
        marked_ordinal_reg <= dispatched;
        marked_id_reg      <= push_id;
        marked_error_reg   <= push_error;
      end
    end
  end

  always_comb begin
    if (started_reg && rst_n) begin
      write_response_attached : assert (!(bvalid && bready) || responses_reg != dispatched);
      response_id : assert (!marked_response || bid == marked_id_reg);
      response_error : assert (!marked_response || !marked_error_reg || bresp != `RK_AXI_RESP_OKAY);
    end
  end

`ifdef COVER
  always_comb begin
    if (started_reg && rst_n) begin
      marked_response_taken : cover (marked_done_reg && marked_ordinal_reg == 4'd2);
    end
  end
`endif

endmodule
