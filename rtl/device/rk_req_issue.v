// ReadSectors issue
//
// A two-level round robin picks an MSHR with a pending mask into the pick
// register, and the pick moves into the REQ output register once that is
// free. The header takes the pending mask in the cycle of that move, so a read
// that adds unrequested sectors while the pick waits goes out in the request.
`include "rk_defs.vh"

module rk_req_issue #(
    parameter MSHRS   = `RK_MSHRS,
    parameter GROUP_W = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       enable,
    input  wire [          MSHRS-1:0] ready_vector,
    output wire                       pick_valid,
    output wire [  $clog2(MSHRS)-1:0] pick_index,
    input  wire [     `RK_MASK_W-1:0] pick_pending,
    input  wire [`RK_LINE_ADDR_W-1:0] pick_line,
    input  wire                       pick_sent,
    output wire                       issue_valid,
    output wire                       m_req_valid,
    input  wire                       m_req_ready,
    output wire [     `RK_SLOT_W-1:0] m_req_header,
    output wire                       busy,
    output wire                       stat_followup
);

  localparam INDEX_W = $clog2(MSHRS);
  localparam MASK_W = `RK_MASK_W;
  localparam GROUP = 1 << GROUP_W;
  localparam GROUPS = MSHRS / GROUP;
  localparam GROUP_INDEX_W = INDEX_W - GROUP_W;

  reg                          pick_valid_reg;
  reg     [       INDEX_W-1:0] pick_index_reg;
  reg                          pick_valid_next;
  reg     [       INDEX_W-1:0] pick_index_next;
  reg                          req_valid_reg;
  reg     [    `RK_SLOT_W-1:0] req_header_reg;
  reg                          followup_reg;
  reg     [         MSHRS-1:0] picked_mask;
  wire    [         MSHRS-1:0] candidates;
  wire    [        GROUPS-1:0] group_request;
  wire    [        GROUPS-1:0] group_grant;
  wire    [         MSHRS-1:0] member_grant;
  reg     [GROUPS*GROUP_W-1:0] member_index;
  reg     [ GROUP_INDEX_W-1:0] grant_group;
  reg     [       GROUP_W-1:0] grant_member;
  wire    [       INDEX_W-1:0] grant_index;
  wire                         out_free;
  wire                         consume;
  wire                         load;
  wire                         advance;
  reg     [    `RK_SLOT_W-1:0] header;

  integer                      group_entry;
  integer                      member_entry;

  // Candidate MSHRs
  always @(*) begin
    picked_mask = {MSHRS{1'b0}};
    picked_mask[pick_index_reg] = pick_valid_reg;
  end

  assign candidates = ready_vector & ~picked_mask;

  // Two-level round robin over groups of 16 MSHRs. A flat 256-way arbiter
  // puts two 256-bit carry chains in series, and this keeps every chain at
  // 16 bits. Only the winning group's own pointer moves, so a waiting MSHR
  // is still picked within 256 picks.
  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      assign group_request[group] = (candidates[group*GROUP+:GROUP] != {GROUP{1'b0}});

      rk_arb_rr #(
          .N(GROUP)
      ) u_member_arb (
          .clk    (clk),
          .rst_n  (rst_n),
          .request(candidates[group*GROUP+:GROUP]),
          .advance(advance && group_grant[group]),
          .grant  (member_grant[group*GROUP+:GROUP])
      );
    end
  endgenerate

  rk_arb_rr #(
      .N(GROUPS)
  ) u_group_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(group_request),
      .advance(advance),
      .grant  (group_grant)
  );

  // Member index of every group, then the winning group's
  always @(*) begin
    member_index = {(GROUPS * GROUP_W) {1'b0}};
    for (group_entry = 0; group_entry < GROUPS; group_entry = group_entry + 1) begin
      for (member_entry = 0; member_entry < GROUP; member_entry = member_entry + 1) begin
        if (member_grant[group_entry*GROUP+member_entry]) begin
          member_index[group_entry*GROUP_W+:GROUP_W] =
              member_index[group_entry*GROUP_W+:GROUP_W] | member_entry[GROUP_W-1:0];
        end
      end
    end
  end

  always @(*) begin
    grant_group  = {GROUP_INDEX_W{1'b0}};
    grant_member = {GROUP_W{1'b0}};
    for (group_entry = 0; group_entry < GROUPS; group_entry = group_entry + 1) begin
      if (group_grant[group_entry]) begin
        grant_group  = grant_group | group_entry[GROUP_INDEX_W-1:0];
        grant_member = grant_member | member_index[group_entry*GROUP_W+:GROUP_W];
      end
    end
  end

  assign grant_index = {grant_group, grant_member};

  // Pick register, then load into the REQ output
  assign out_free    = !req_valid_reg || m_req_ready;
  assign consume     = pick_valid_reg && enable && out_free;
  assign load        = consume && (pick_pending != {MASK_W{1'b0}});
  assign advance     = !pick_valid_reg || consume;

  always @(*) begin
    pick_valid_next = pick_valid_reg;
    pick_index_next = pick_index_reg;
    if (advance) begin
      pick_valid_next = (group_request != {GROUPS{1'b0}});
      pick_index_next = grant_index;
    end
  end

  // ReadSectors header
  always @(*) begin
    header                 = {`RK_SLOT_W{1'b0}};
    header[`RK_HDR_OPCODE] = `RK_OP_READ_SECTORS;
    header[`RK_HDR_ERR]    = `RK_ERR_OK;
    header[`RK_HDR_MASK]   = pick_pending;
    header[`RK_HDR_TAG]    = {{(`RK_TAG_W - INDEX_W) {1'b0}}, pick_index_reg};
    header[`RK_HDR_LINE]   = pick_line;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg <= 1'b0;
      pick_index_reg <= {INDEX_W{1'b0}};
      req_valid_reg  <= 1'b0;
      followup_reg   <= 1'b0;
    end else begin
      pick_valid_reg <= pick_valid_next;
      pick_index_reg <= pick_index_next;
      followup_reg   <= load && pick_sent;
      if (load) begin
        req_valid_reg <= 1'b1;
      end else if (m_req_ready) begin
        req_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      req_header_reg <= header;
    end
  end

  assign pick_valid    = pick_valid_reg;
  assign pick_index    = pick_index_reg;
  assign issue_valid   = load;
  assign m_req_valid   = req_valid_reg;
  assign m_req_header  = req_header_reg;
  assign busy          = req_valid_reg;
  assign stat_followup = followup_reg;

endmodule
