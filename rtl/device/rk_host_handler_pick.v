// Round-robin pick over the tracker table
//
// The same grant and pointer as rk_arb_rr, built in two levels so that the
// lowest-request searches stay short at 128 trackers. Each group of GROUP
// trackers finds its lowest request at or above the pointer and its lowest
// request overall, and the first group with a request of the kind in use
// takes the grant.
module rk_host_handler_pick #(
    parameter N = 128,
    parameter GROUP = 16
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] request,
    input  wire         advance,
    output wire [N-1:0] grant
);

  localparam GROUPS = (N + GROUP - 1) / GROUP;
  localparam PADDED = GROUPS * GROUP;

  reg  [     N-1:0] mask_reg;
  reg  [PADDED-1:0] padded_request;
  reg  [PADDED-1:0] padded_mask;
  wire [PADDED-1:0] masked_below;
  wire [PADDED-1:0] plain_below;
  wire              request_seen = request != {N{1'b0}};
  wire [GROUPS-1:0] masked_any;
  wire [GROUPS-1:0] request_any;
  wire [PADDED-1:0] padded_grant;
  wire [PADDED-1:0] padded_mask_next;

  always @(*) begin
    padded_request = {PADDED{1'b0}};
    padded_request[N-1:0] = request;
    padded_mask = {PADDED{1'b0}};
    padded_mask[N-1:0] = mask_reg;
  end

  // Bits below each position that are set, by OR trees rather than a carry
  function [GROUP-1:0] group_lower;
    input [GROUP-1:0] bits;
    integer position;
    begin
      group_lower[0] = 1'b0;
      for (position = 1; position < GROUP; position = position + 1) begin
        group_lower[position] = |(bits & ({GROUP{1'b1}} >> (GROUP - position)));
      end
    end
  endfunction

  function [GROUPS-1:0] groups_lower;
    input [GROUPS-1:0] bits;
    integer position;
    begin
      groups_lower[0] = 1'b0;
      for (position = 1; position < GROUPS; position = position + 1) begin
        groups_lower[position] = |(bits & ({GROUPS{1'b1}} >> (GROUPS - position)));
      end
    end
  endfunction

  // Requests of each group, above the pointer and overall
  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      wire [GROUP-1:0] group_request = padded_request[group*GROUP+:GROUP];
      wire [GROUP-1:0] group_masked = group_request & padded_mask[group*GROUP+:GROUP];

      assign masked_any[group] = group_masked != {GROUP{1'b0}};
      assign request_any[group] = group_request != {GROUP{1'b0}};
      assign masked_below[group*GROUP+:GROUP] = group_lower(group_masked);
      assign plain_below[group*GROUP+:GROUP] = group_lower(group_request);
    end
  endgenerate

  // First group with a request of the kind in use
  wire              use_masked = masked_any != {GROUPS{1'b0}};
  wire [GROUPS-1:0] group_candidates = use_masked ? masked_any : request_any;
  wire [GROUPS-1:0] group_above = groups_lower(group_candidates);
  wire [GROUPS-1:0] group_grant = group_candidates & ~group_above;

  // Grant, and the positions above it for the pointer. Above the lowest
  // request of a group lies every position with a request below it.
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_grant
      wire [GROUP-1:0] local_request = use_masked ?
          padded_request[group*GROUP+:GROUP] & padded_mask[group*GROUP+:GROUP] :
          padded_request[group*GROUP+:GROUP];
      wire [GROUP-1:0] local_above = use_masked ? masked_below[group*GROUP+:GROUP] :
          plain_below[group*GROUP+:GROUP];

      assign padded_grant[group*GROUP+:GROUP] = {GROUP{group_grant[group]}} & local_request &
          ~local_above;
      assign padded_mask_next[group*GROUP+:GROUP] = {GROUP{group_above[group]}} |
          ({GROUP{group_grant[group]}} & local_above);
    end
  endgenerate

  assign grant = padded_grant[N-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {N{1'b1}};
    end else if (advance && request_seen) begin
      mask_reg <= padded_mask_next[N-1:0];
    end
  end

  wire unused_ok = &{1'b0, padded_grant, padded_mask_next};

endmodule
