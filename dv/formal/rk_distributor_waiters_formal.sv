// Waiter bookkeeping of the distributor's read and write proofs
//
// A waiter is attached while idle, dispatched once by the first or second
// port, and idle again when served. Each dispatch takes the next ordinal, and
// waiters must be served in ordinal order. The fields given at attach are kept
// per waiter and read back for one waiter, with an attach of the same cycle
// forwarded.
module rk_distributor_waiters_formal #(
    parameter WAITERS   = 4,
    parameter ORDINAL_W = 4,
    parameter FIELDS_W  = 1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       check_enable,
    input  logic                       attach,
    input  logic [$clog2(WAITERS)-1:0] attach_waiter,
    input  logic [       FIELDS_W-1:0] attach_fields,
    input  logic                       first,
    input  logic [$clog2(WAITERS)-1:0] first_waiter,
    input  logic                       second,
    input  logic [$clog2(WAITERS)-1:0] second_waiter,
    input  logic                       serve,
    input  logic [$clog2(WAITERS)-1:0] serve_waiter,
    input  logic [$clog2(WAITERS)-1:0] lookup_waiter,
    output logic [       FIELDS_W-1:0] lookup_fields,
    output logic [      ORDINAL_W-1:0] dispatched,
    output logic [      ORDINAL_W-1:0] served
);

  logic                 waiter_attached_reg[WAITERS];
  logic                 waiter_pushed_reg  [WAITERS];
  logic [ORDINAL_W-1:0] waiter_ordinal_reg [WAITERS];
  logic [ FIELDS_W-1:0] waiter_fields_reg  [WAITERS];
  logic [ORDINAL_W-1:0] dispatched_reg;
  logic [ORDINAL_W-1:0] served_reg;

  // Legal attach and dispatch
  always_comb begin
    if (attach) begin
      assume (!waiter_attached_reg[attach_waiter]);
    end
    if (first) begin
      assume ((waiter_attached_reg[first_waiter] || (attach && attach_waiter == first_waiter)) &&
              !waiter_pushed_reg[first_waiter]);
    end
    if (second) begin
      assume (waiter_attached_reg[second_waiter] && !waiter_pushed_reg[second_waiter]);
      assume (!(attach && attach_waiter == second_waiter));
      assume (!(first && first_waiter == second_waiter));
    end
  end

  // Waiter states
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int w = 0; w < WAITERS; w++) begin
        waiter_attached_reg[w] <= 1'b0;
        waiter_pushed_reg[w]   <= 1'b0;
      end
    end else begin
      if (serve) begin
        waiter_attached_reg[serve_waiter] <= 1'b0;
        waiter_pushed_reg[serve_waiter]   <= 1'b0;
      end
      if (attach) begin
        waiter_attached_reg[attach_waiter] <= 1'b1;
      end
      if (first) begin
        waiter_pushed_reg[first_waiter] <= 1'b1;
      end
      if (second) begin
        waiter_pushed_reg[second_waiter] <= 1'b1;
      end
    end
  end

  // Dispatch ordinals, the first port ahead of the second in one cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dispatched_reg <= '0;
      served_reg     <= '0;
    end else begin
      dispatched_reg <= dispatched_reg + first + second;
      served_reg     <= served_reg + serve;
    end
    if (first) begin
      waiter_ordinal_reg[first_waiter] <= dispatched_reg;
    end
    if (second) begin
      waiter_ordinal_reg[second_waiter] <= dispatched_reg + first;
    end
    if (attach) begin
      waiter_fields_reg[attach_waiter] <= attach_fields;
    end
  end

  assign lookup_fields = (attach && attach_waiter == lookup_waiter) ?
      attach_fields : waiter_fields_reg[lookup_waiter];
  assign dispatched = dispatched_reg;
  assign served = served_reg;

  always_comb begin
    if (check_enable) begin
      served_in_order : assert (!serve || waiter_ordinal_reg[serve_waiter] == served_reg);
    end
  end

endmodule
