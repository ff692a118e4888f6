// Two-level round-robin pick over the proxy tags or the recall entries
//
// Tags are taken in groups of GROUP, each group with its own round-robin
// pointer, and a second round robin chooses among the groups that have a
// request. Both levels move only when the pick is taken, so a waiting tag is
// reached within two rounds, and no carry runs across all the tags.
module rk_proxy_pick #(
    parameter TAGS  = 128,
    parameter GROUP = 32
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [        TAGS-1:0] request,
    input  wire                    advance,
    output wire [        TAGS-1:0] grant,
    output wire [$clog2(TAGS)-1:0] grant_index
);

  localparam GROUPS = TAGS / GROUP;
  localparam MEMBER_W = $clog2(GROUP);
  localparam GROUP_W = $clog2(GROUPS);

  function [MEMBER_W-1:0] encode_member;
    input [GROUP-1:0] onehot;
    integer bit_index;
    integer position;
    begin
      encode_member = {MEMBER_W{1'b0}};
      for (bit_index = 0; bit_index < MEMBER_W; bit_index = bit_index + 1) begin
        for (position = 0; position < GROUP; position = position + 1) begin
          if (position[bit_index]) begin
            encode_member[bit_index] = encode_member[bit_index] | onehot[position];
          end
        end
      end
    end
  endfunction

  function [GROUP_W-1:0] encode_group;
    input [GROUPS-1:0] onehot;
    integer bit_index;
    integer position;
    begin
      encode_group = {GROUP_W{1'b0}};
      for (bit_index = 0; bit_index < GROUP_W; bit_index = bit_index + 1) begin
        for (position = 0; position < GROUPS; position = position + 1) begin
          if (position[bit_index]) begin
            encode_group[bit_index] = encode_group[bit_index] | onehot[position];
          end
        end
      end
    end
  endfunction

  wire    [      GROUPS-1:0] group_request;
  wire    [      GROUPS-1:0] group_grant;
  wire    [        TAGS-1:0] member_grant;
  wire    [GROUPS*GROUP-1:0] granted_member;
  reg     [       GROUP-1:0] chosen_member;
  integer                    index;

  // Pick within each group
  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      assign group_request[group] = |request[group*GROUP+:GROUP];

      rk_arb_rr #(
          .N(GROUP)
      ) u_member_arb (
          .clk    (clk),
          .rst_n  (rst_n),
          .request(request[group*GROUP+:GROUP]),
          .advance(advance && group_grant[group]),
          .grant  (member_grant[group*GROUP+:GROUP])
      );

      assign granted_member[group*GROUP+:GROUP] = group_grant[group] ?
          member_grant[group*GROUP+:GROUP] : {GROUP{1'b0}};
    end
  endgenerate

  // Pick among the groups
  rk_arb_rr #(
      .N(GROUPS)
  ) u_group_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(group_request),
      .advance(advance),
      .grant  (group_grant)
  );

  always @(*) begin
    chosen_member = {GROUP{1'b0}};
    for (index = 0; index < GROUPS; index = index + 1) begin
      chosen_member = chosen_member | granted_member[index*GROUP+:GROUP];
    end
  end

  assign grant = granted_member;
  assign grant_index = {encode_group(group_grant), encode_member(chosen_member)};

endmodule
