// Device-range proxy tag table
//
// Every home request the proxy takes holds one tag from intake until its
// answer has been delivered to the home. The table keeps the request and a
// few state bits per tag in flops, so the request and write senders can pick
// any sendable tag in one cycle. A request waits behind the newest earlier
// write of its line (found by a line compare at intake) until that write has
// its MemWriteDone, which keeps per-line order across a resend too.
`include "rk_defs.vh"

module rk_proxy_tags #(
    parameter TAGS       = `RK_PROXY_TAGS,
    parameter WRITE_TAGS = `RK_PROXY_WRITE_TAGS
) (
    input wire clk,
    input wire rst_n,
    input wire link_down,

    // Intake
    input  wire                        intake_valid,
    output wire                        intake_ready,
    input  wire [`RK_PROXY_KIND_W-1:0] intake_kind,
    input  wire [ `RK_LINE_ADDR_W-1:0] intake_line,
    input  wire [   `RK_FAB_TXN_W-1:0] intake_txn,
    input  wire [      `RK_MASK_W-1:0] intake_mask,
    output wire [ `RK_PROXY_TAG_W-1:0] intake_tag,
    output wire                        read_free,
    output wire                        write_free,

    // Write progress
    input wire                       data_done_valid,
    input wire [`RK_PROXY_TAG_W-1:0] data_done_tag,
    input wire                       accept_sent_valid,
    input wire [`RK_PROXY_TAG_W-1:0] accept_sent_tag,

    // Senders
    input  wire                       req_pick_enable,
    output wire                       req_pick_valid,
    output wire [`RK_PROXY_TAG_W-1:0] req_pick_tag,
    output wire [           TAGS-1:0] req_pick_grant,
    input  wire                       wrt_pick_enable,
    output wire                       wrt_pick_valid,
    output wire [`RK_PROXY_TAG_W-1:0] wrt_pick_tag,

    // Answers from the device
    input wire                       answer_rsp_valid,
    input wire [`RK_PROXY_TAG_W-1:0] answer_rsp_tag,
    input wire                       answer_write_done,
    input wire                       answer_dat_valid,
    input wire [`RK_PROXY_TAG_W-1:0] answer_dat_tag,

    // Answers delivered to the home
    input wire                       free_rsp_valid,
    input wire [`RK_PROXY_TAG_W-1:0] free_rsp_tag,
    input wire                       free_dat_valid,
    input wire [`RK_PROXY_TAG_W-1:0] free_dat_tag,

    // Writes not yet done, for the recall path and the device flush
    input  wire [`RK_REGION_ADDR_W-1:0] cam_region,
    output wire [             TAGS-1:0] cam_writes,
    output wire [             TAGS-1:0] pending_writes,
    output wire [             TAGS-1:0] write_done_now,

    // Table contents
    output wire [ TAGS*`RK_LINE_ADDR_W-1:0] tag_line,
    output wire [   TAGS*`RK_FAB_TXN_W-1:0] tag_txn,
    output wire [      TAGS*`RK_MASK_W-1:0] tag_mask,
    output wire [TAGS*`RK_PROXY_KIND_W-1:0] tag_kind,
    output wire [                 TAGS-1:0] tag_busy,
    output wire [                 TAGS-1:0] tag_sent,
    output wire [                 TAGS-1:0] tag_answered,
    output wire [        `RK_PROXY_TAG_W:0] busy_count
);

  localparam TAG_W = `RK_PROXY_TAG_W;
  localparam COUNT_W = TAG_W + 1;
  localparam integer READ_LIMIT = TAGS - WRITE_TAGS;
  localparam [COUNT_W-1:0] READ_TAGS_MAX = READ_LIMIT[COUNT_W-1:0];
  localparam integer TAG_COUNT = TAGS;
  localparam [COUNT_W-1:0] ALL_TAGS = TAG_COUNT[COUNT_W-1:0];
  localparam [TAGS-1:0] ONE = {{(TAGS - 1) {1'b0}}, 1'b1};

  function [TAG_W-1:0] encode;
    input [TAGS-1:0] onehot;
    integer bit_index;
    integer position;
    begin
      encode = {TAG_W{1'b0}};
      for (bit_index = 0; bit_index < TAG_W; bit_index = bit_index + 1) begin
        for (position = 0; position < TAGS; position = position + 1) begin
          if (position[bit_index]) begin
            encode[bit_index] = encode[bit_index] | onehot[position];
          end
        end
      end
    end
  endfunction

  // Table
  reg     [            TAGS-1:0] busy_reg;
  reg     [            TAGS-1:0] write_reg;
  reg     [            TAGS-1:0] data_ready_reg;
  reg     [            TAGS-1:0] accepted_reg;
  reg     [            TAGS-1:0] sent_reg;
  reg     [            TAGS-1:0] answered_reg;
  reg     [            TAGS-1:0] waiting_reg;
  reg     [            TAGS-1:0] newest_reg;
  reg     [         COUNT_W-1:0] read_count_reg;
  reg     [         COUNT_W-1:0] busy_count_reg;
  reg     [ `RK_LINE_ADDR_W-1:0] line_reg       [0:TAGS-1];
  reg     [   `RK_FAB_TXN_W-1:0] txn_reg        [0:TAGS-1];
  reg     [      `RK_MASK_W-1:0] mask_reg       [0:TAGS-1];
  reg     [`RK_PROXY_KIND_W-1:0] kind_reg       [0:TAGS-1];
  reg     [           TAG_W-1:0] ahead_reg      [0:TAGS-1];
  integer                        index;

  // Lowest free tag, within each group of 32 and then the lowest group with
  // one, so no carry runs across the whole table. Below 64 tags the groups
  // halve the table, so the formal job's small sizes build.
  localparam FREE_GROUP = (TAGS >= 64) ? 32 : TAGS / 2;
  localparam FREE_GROUPS = TAGS / FREE_GROUP;
  localparam [FREE_GROUPS-1:0] GROUP_ONE = {{(FREE_GROUPS - 1) {1'b0}}, 1'b1};

  wire [       TAGS-1:0] free_tags = ~busy_reg;
  wire [       TAGS-1:0] group_first;
  wire [FREE_GROUPS-1:0] group_free;
  wire [FREE_GROUPS-1:0] first_group = group_free & (~group_free + GROUP_ONE);
  wire [       TAGS-1:0] free_first;

  genvar group;
  generate
    for (group = 0; group < FREE_GROUPS; group = group + 1) begin : g_free
      wire [FREE_GROUP-1:0] members = free_tags[group*FREE_GROUP+:FREE_GROUP];

      assign group_free[group] = |members;
      assign group_first[group*FREE_GROUP+:FREE_GROUP] = members & (~members + 1'b1);
      assign free_first[group*FREE_GROUP+:FREE_GROUP] = first_group[group] ?
          group_first[group*FREE_GROUP+:FREE_GROUP] : {FREE_GROUP{1'b0}};
    end
  endgenerate

  // Class limit
  wire intake_write = (intake_kind == `RK_PROXY_WRITE);
  wire read_room = (read_count_reg < READ_TAGS_MAX);
  // The counts give a free tag sooner than an OR over the table
  wire any_free = (busy_count_reg != ALL_TAGS);
  wire allocate;

  assign intake_ready = any_free && (intake_write || read_room);
  assign read_free = any_free && read_room;
  assign write_free = any_free;
  assign allocate = intake_valid && intake_ready;
  assign intake_tag = encode(free_first);

  // Done writes this cycle
  wire [TAGS-1:0] answer_onehot = ONE << answer_rsp_tag;
  wire            write_done = answer_rsp_valid && answer_write_done;

  assign write_done_now = write_done ? answer_onehot : {TAGS{1'b0}};
  assign pending_writes = busy_reg & write_reg & ~answered_reg & ~write_done_now;

  // Writes of one region
  reg [TAGS-1:0] region_match;

  always @(*) begin
    for (index = 0; index < TAGS; index = index + 1) begin
      region_match[index] = pending_writes[index] &&
          (line_reg[index][`RK_LINE_ADDR_W-1:`RK_LINE_ADDR_W-`RK_REGION_ADDR_W] == cam_region);
    end
  end

  assign cam_writes = region_match;

  // Sendable tags
  wire [TAGS-1:0] req_ready = busy_reg & ~write_reg & ~sent_reg & ~answered_reg & ~waiting_reg;
  wire [TAGS-1:0] wrt_ready = busy_reg & write_reg & ~sent_reg & ~answered_reg & ~waiting_reg &
      data_ready_reg & accepted_reg;
  wire [TAGS-1:0] req_grant;
  wire [TAGS-1:0] wrt_grant;
  wire req_pick = req_pick_enable && (req_ready != {TAGS{1'b0}});
  // A pick in the link_down cycle is dropped, so it releases nothing
  wire req_pick_kept = req_pick && !link_down;
  wire wrt_pick = wrt_pick_enable && (wrt_ready != {TAGS{1'b0}});

  rk_proxy_pick #(
      .TAGS (TAGS),
      .GROUP(FREE_GROUP)
  ) u_req_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (req_ready),
      .advance    (req_pick),
      .grant      (req_grant),
      .grant_index(req_pick_tag)
  );

  rk_proxy_pick #(
      .TAGS (TAGS),
      .GROUP(FREE_GROUP)
  ) u_wrt_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (wrt_ready),
      .advance    (wrt_pick),
      .grant      (wrt_grant),
      .grant_index(wrt_pick_tag)
  );

  assign req_pick_valid = (req_ready != {TAGS{1'b0}});
  assign req_pick_grant = req_grant;
  assign wrt_pick_valid = (wrt_ready != {TAGS{1'b0}});

  // Newest earlier request of the intake line
  //
  // A write holds the requests behind it until its MemWriteDone, a read or
  // claim only until it is sent, so every request of a line leaves in order
  // and nothing passes a write that is not done.
  wire [TAGS-1:0] holding = (write_reg & ~answered_reg & ~write_done_now) | (~write_reg & ~sent_reg);
  reg [TAGS-1:0] same_line;

  always @(*) begin
    for (index = 0; index < TAGS; index = index + 1) begin
      same_line[index] = busy_reg[index] && newest_reg[index] && (line_reg[index] == intake_line);
    end
  end

  // At most one entry is the newest of a line, so a read picked in this
  // cycle is simply taken off at the end. That keeps the late pick out of
  // the reduction over the table.
  wire intake_waits = |(same_line & holding) && !(req_pick_kept && |(same_line & req_grant));
  wire [TAG_W-1:0] intake_ahead = encode(same_line);

  // Frees
  wire [TAGS-1:0] free_rsp_onehot = free_rsp_valid ? (ONE << free_rsp_tag) : {TAGS{1'b0}};
  wire [TAGS-1:0] free_dat_onehot = free_dat_valid ? (ONE << free_dat_tag) : {TAGS{1'b0}};
  wire [TAGS-1:0] freed = free_rsp_onehot | free_dat_onehot;
  wire [TAGS-1:0] freed_reads = freed & ~write_reg;
  wire [TAGS-1:0] allocated = allocate ? free_first : {TAGS{1'b0}};
  wire [TAGS-1:0] picked = (req_pick ? req_grant : {TAGS{1'b0}}) |
      (wrt_pick ? wrt_grant : {TAGS{1'b0}});
  wire [TAGS-1:0] data_done_onehot = data_done_valid ? (ONE << data_done_tag) : {TAGS{1'b0}};
  wire [TAGS-1:0] accept_onehot = accept_sent_valid ? (ONE << accept_sent_tag) : {TAGS{1'b0}};
  wire [TAGS-1:0] answered_now = (answer_rsp_valid ? answer_onehot : {TAGS{1'b0}}) |
      (answer_dat_valid ? (ONE << answer_dat_tag) : {TAGS{1'b0}});

  // Release of the requests behind a done write or a sent read
  reg [TAGS-1:0] released;

  always @(*) begin
    for (index = 0; index < TAGS; index = index + 1) begin
      released[index] = (write_done && (ahead_reg[index] == answer_rsp_tag)) ||
          (req_pick_kept && (ahead_reg[index] == req_pick_tag));
    end
  end

  // Read tag count
  wire [1:0] reads_freed = {1'b0, freed_reads[free_rsp_tag] & free_rsp_valid} +
      {1'b0, freed_reads[free_dat_tag] & free_dat_valid};
  wire read_taken = allocate && !intake_write;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg       <= {TAGS{1'b0}};
      write_reg      <= {TAGS{1'b0}};
      data_ready_reg <= {TAGS{1'b0}};
      accepted_reg   <= {TAGS{1'b0}};
      sent_reg       <= {TAGS{1'b0}};
      answered_reg   <= {TAGS{1'b0}};
      waiting_reg    <= {TAGS{1'b0}};
      newest_reg     <= {TAGS{1'b0}};
      read_count_reg <= {COUNT_W{1'b0}};
      busy_count_reg <= {COUNT_W{1'b0}};
    end else begin
      busy_reg <= (busy_reg & ~freed) | allocated;
      write_reg <= (write_reg & ~allocated) | (intake_write ? allocated : {TAGS{1'b0}});
      data_ready_reg <= (data_ready_reg & ~allocated) | data_done_onehot |
          (intake_write ? {TAGS{1'b0}} : allocated);
      accepted_reg <= (accepted_reg & ~allocated) | accept_onehot |
          (intake_write ? {TAGS{1'b0}} : allocated);
      answered_reg <= (answered_reg & ~allocated) | answered_now;

      // An unanswered request is sent again after bring-up. An answer taken
      // in the link_down cycle itself counts as received, so its tag stays sent.
      if (link_down) begin
        sent_reg <= sent_reg & (answered_reg | answered_now) & ~allocated;
      end else begin
        sent_reg <= (sent_reg & ~allocated) | picked;
      end

      waiting_reg <= (waiting_reg & ~released & ~allocated) |
          (intake_waits ? allocated : {TAGS{1'b0}});
      newest_reg <= (newest_reg & ~allocated & ~(allocate ? same_line : {TAGS{1'b0}})) | allocated;

      read_count_reg <= read_count_reg + {{(COUNT_W - 1) {1'b0}}, read_taken} -
          {{(COUNT_W - 2) {1'b0}}, reads_freed};
      busy_count_reg <= busy_count_reg + {{(COUNT_W - 1) {1'b0}}, allocate} -
          {{(COUNT_W - 2) {1'b0}}, ({1'b0, free_rsp_valid} + {1'b0, free_dat_valid})};
    end
  end

  always @(posedge clk) begin
    // Written entry by entry, so the table stays in flops for the compares
    for (index = 0; index < TAGS; index = index + 1) begin
      if (allocated[index]) begin
        line_reg[index]  <= intake_line;
        txn_reg[index]   <= intake_txn;
        mask_reg[index]  <= intake_mask;
        kind_reg[index]  <= intake_kind;
        ahead_reg[index] <= intake_ahead;
      end
    end
  end

  // Flattened contents
  genvar tag;
  generate
    for (tag = 0; tag < TAGS; tag = tag + 1) begin : g_flat
      assign tag_line[tag*`RK_LINE_ADDR_W+:`RK_LINE_ADDR_W] = line_reg[tag];
      assign tag_txn[tag*`RK_FAB_TXN_W+:`RK_FAB_TXN_W] = txn_reg[tag];
      assign tag_mask[tag*`RK_MASK_W+:`RK_MASK_W] = mask_reg[tag];
      assign tag_kind[tag*`RK_PROXY_KIND_W+:`RK_PROXY_KIND_W] = kind_reg[tag];
    end
  endgenerate

  assign tag_busy = busy_reg;
  assign tag_sent = sent_reg;
  assign tag_answered = answered_reg;
  assign busy_count = busy_count_reg;

endmodule
