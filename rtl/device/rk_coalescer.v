// Request coalescer of the GPU port
//
// AR and AW share one intake pipeline of three stages: the first compares the
// line against the MSHR CAM, the second encodes the match and compares the
// line with the two operations ahead of it, and the third picks the MSHR,
// applies the merge rule and updates the table. Every operation gets a waiter
// slot in the third stage and is handed to the distributor the cycle after.
// ReadSectors and WriteSectors leave from their own issue blocks. A link down
// marks every MSHR still waiting on the link, and a walk over the table then
// aborts the marked ones while new traffic goes on.
`include "rk_defs.vh"

module rk_coalescer (
    input wire clk,
    input wire rst_n,

    // AXI AR
    input  wire [   `RK_AXI_ID_W-1:0] s_axi_arid,
    input  wire [ `RK_AXI_ADDR_W-1:0] s_axi_araddr,
    input  wire [  `RK_AXI_LEN_W-1:0] s_axi_arlen,
    input  wire [ `RK_AXI_SIZE_W-1:0] s_axi_arsize,
    input  wire [`RK_AXI_BURST_W-1:0] s_axi_arburst,
    input  wire                       s_axi_arvalid,
    output wire                       s_axi_arready,

    // AXI AW
    input  wire [   `RK_AXI_ID_W-1:0] s_axi_awid,
    input  wire [ `RK_AXI_ADDR_W-1:0] s_axi_awaddr,
    input  wire [  `RK_AXI_LEN_W-1:0] s_axi_awlen,
    input  wire [ `RK_AXI_SIZE_W-1:0] s_axi_awsize,
    input  wire [`RK_AXI_BURST_W-1:0] s_axi_awburst,
    input  wire                       s_axi_awvalid,
    output wire                       s_axi_awready,

    // AXI W
    input  wire [`RK_AXI_DATA_W-1:0] s_axi_wdata,
    input  wire [`RK_AXI_STRB_W-1:0] s_axi_wstrb,
    input  wire                      s_axi_wlast,
    input  wire                      s_axi_wvalid,
    output wire                      s_axi_wready,

    // ReadSectors and WriteSectors
    output wire                        m_req_valid,
    input  wire                        m_req_ready,
    output wire [      `RK_SLOT_W-1:0] m_req_header,
    output wire                        m_wrt_valid,
    input  wire                        m_wrt_ready,
    output wire [      `RK_SLOT_W-1:0] m_wrt_header,
    output wire [   `RK_PAYLOAD_W-1:0] m_wrt_data,
    output wire [`RK_SLOT_COUNT_W-1:0] m_wrt_count,
    output wire                        m_wrt_last,

    input wire                     link_up,
    input wire                     link_down,
    input wire [`RK_GRANULE_W-1:0] cfg_granule,

    // Waiters to the distributor
    output wire                         wt_valid,
    output wire [     `RK_WAITER_W-1:0] wt_waiter,
    output wire                         wt_write,
    output wire [       `RK_MSHR_W-1:0] wt_mshr,
    output wire [     `RK_AXI_ID_W-1:0] wt_id,
    output wire [       `RK_MASK_W-1:0] wt_sectors,
    output wire [`RK_LINE_OFFSET_W-1:0] wt_addr,
    output wire [    `RK_AXI_LEN_W-1:0] wt_len,
    output wire [   `RK_AXI_SIZE_W-1:0] wt_size,
    output wire [  `RK_AXI_BURST_W-1:0] wt_burst,
    output wire                         wt_error,

    // Answers and service from the distributor
    input  wire                    ans_valid,
    input  wire [  `RK_MSHR_W-1:0] ans_mshr,
    input  wire [  `RK_MASK_W-1:0] ans_mask,
    input  wire                    ans_error,
    input  wire                    wdone_valid,
    input  wire [  `RK_MSHR_W-1:0] wdone_mshr,
    input  wire                    wdone_error,
    input  wire                    srv_valid,
    input  wire [`RK_WAITER_W-1:0] srv_waiter,
    input  wire [  `RK_MSHR_W-1:0] srv_mshr,
    input  wire                    srv_write,
    output wire                    abort_valid,
    output wire [  `RK_MSHR_W-1:0] abort_mshr,

    // Statistics
    output wire                stat_read,
    output wire                stat_read_merged,
    output wire                stat_followup,
    output wire                stat_write,
    output wire [         3:0] stat_sectors_discarded,
    output wire [`RK_MSHR_W:0] mshr_count
);

  localparam MSHRS = `RK_MSHRS;
  localparam INDEX_W = `RK_MSHR_W;
  localparam MASK_W = `RK_MASK_W;
  localparam LINE_W = `RK_LINE_ADDR_W;
  localparam OFFSET_W = `RK_LINE_OFFSET_W;
  localparam ID_W = `RK_AXI_ID_W;
  localparam LEN_W = `RK_AXI_LEN_W;
  localparam SIZE_W = `RK_AXI_SIZE_W;
  localparam BURST_W = `RK_AXI_BURST_W;
  localparam WAITERS = `RK_WAITERS;
  localparam WAITER_W = `RK_WAITER_W;
  localparam MSHR_COUNT_W = INDEX_W + 1;
  localparam WAITER_COUNT_W = WAITER_W + 1;
  localparam GROUPS = 16;
  localparam GROUP_SIZE = MSHRS / GROUPS;
  localparam GROUP_COUNT_W = 5;
  localparam [MSHR_COUNT_W-1:0] ALL_MSHRS = MSHRS;
  localparam [WAITER_COUNT_W-1:0] ALL_WAITERS = WAITERS;
  localparam integer LAST_MSHR_VALUE = MSHRS - 1;
  localparam [INDEX_W-1:0] LAST_MSHR = LAST_MSHR_VALUE[INDEX_W-1:0];
  localparam DRAIN_W = 4;
  localparam [DRAIN_W-1:0] DRAIN_CYCLES = 15;

  // Lowest set bit of an MSHR vector
  function [INDEX_W-1:0] lowest_index(input [MSHRS-1:0] vector);
    integer entry;
    begin
      lowest_index = {INDEX_W{1'b0}};
      for (entry = MSHRS - 1; entry >= 0; entry = entry - 1) begin
        if (vector[entry]) begin
          lowest_index = entry[INDEX_W-1:0];
        end
      end
    end
  endfunction

  // Index of a one-hot MSHR vector
  function [INDEX_W-1:0] onehot_index(input [MSHRS-1:0] vector);
    integer entry;
    begin
      onehot_index = {INDEX_W{1'b0}};
      for (entry = 0; entry < MSHRS; entry = entry + 1) begin
        onehot_index = onehot_index | (vector[entry] ? entry[INDEX_W-1:0] : {INDEX_W{1'b0}});
      end
    end
  endfunction

  // Request rounded out to whole granules
  function [MASK_W-1:0] round_to_granule(input [MASK_W-1:0] sectors,
                                         input [`RK_GRANULE_W-1:0] granule);
    begin
      case (granule)
        `RK_GRANULE_16: round_to_granule = sectors;
        `RK_GRANULE_32:
        round_to_granule = {
          {2{|sectors[7:6]}}, {2{|sectors[5:4]}}, {2{|sectors[3:2]}}, {2{|sectors[1:0]}}
        };
        `RK_GRANULE_64: round_to_granule = {{4{|sectors[7:4]}}, {4{|sectors[3:0]}}};
        default: round_to_granule = {MASK_W{|sectors}};
      endcase
    end
  endfunction

  // Table ports
  wire [         MSHRS-1:0] open_match;
  wire [         MSHRS-1:0] write_match;
  wire [         MSHRS-1:0] valid_vector;
  wire [         MSHRS-1:0] issue_ready;
  wire [         MSHRS-1:0] retire_vector;
  wire                      open_valid;
  wire                      open_open;
  wire                      open_has_waiter;
  wire [        MASK_W-1:0] open_requested;
  wire [        MASK_W-1:0] open_pending;
  wire [        MASK_W-1:0] open_last;
  wire [        MASK_W-1:0] open_answered;
  wire                      write_valid;
  wire                      write_latest;
  wire                      write_done;
  wire                      pick_valid;
  wire [       INDEX_W-1:0] pick_index;
  wire [        MASK_W-1:0] pick_pending;
  wire [        LINE_W-1:0] pick_line;
  wire                      pick_sent;
  wire [       INDEX_W-1:0] send_index;
  wire [        LINE_W-1:0] send_line;
  wire                      send_valid;
  wire                      walk_valid;
  wire                      walk_write;
  wire                      walk_abort;
  wire [        MASK_W-1:0] answer_needed;
  wire                      issue_valid;
  wire                      req_busy;
  wire                      wrt_busy;
  wire                      reject_done;

  // Intake
  reg                       b_valid_reg;
  reg                       c_valid_reg;
  reg                       enable_reg;
  reg                       prefer_write_reg;
  reg  [  MSHR_COUNT_W-1:0] mshr_free_reg;
  reg  [WAITER_COUNT_W-1:0] waiter_free_reg;
  reg                       in_valid_reg;
  reg                       in_write_reg;
  reg                       in_down_reg;
  reg  [          ID_W-1:0] in_id_reg;
  reg  [        LINE_W-1:0] in_line_reg;
  reg  [      OFFSET_W-1:0] in_offset_reg;
  reg  [         LEN_W-1:0] in_len_reg;
  reg  [        SIZE_W-1:0] in_size_reg;
  reg  [       BURST_W-1:0] in_burst_reg;
  wire [               1:0] in_flight;
  wire                      room;
  wire                      intake_open;
  wire                      desc_ready;
  wire                      write_wants;
  wire                      read_wants;
  wire                      ar_take;
  wire                      aw_take;
  wire                      aw_enter;
  wire                      in_load;

  // Rejected writes wait for their W beats
  //
  // A rejected AW goes to the write buffer at once but enters the intake only
  // after its last W beat is taken, so its B can never come before its data.
  // AW stays closed meanwhile, which keeps B in AW order within each ID.
  reg                       deferred_reg;
  reg                       released_reg;
  reg  [          ID_W-1:0] deferred_id_reg;
  reg  [`RK_AXI_ADDR_W-1:0] deferred_addr_reg;
  reg  [         LEN_W-1:0] deferred_len_reg;
  reg  [        SIZE_W-1:0] deferred_size_reg;
  reg  [       BURST_W-1:0] deferred_burst_reg;
  wire                      aw_reject;
  wire [        MASK_W-1:0] aw_sectors;
  wire [      OFFSET_W-1:0] aw_wrap_mask;
  wire                      deferred_take;

  rk_axi_burst_decode u_aw_decode (
      .offset   (s_axi_awaddr[OFFSET_W-1:0]),
      .len      (s_axi_awlen),
      .size     (s_axi_awsize),
      .burst    (s_axi_awburst),
      .reject   (aw_reject),
      .sectors  (aw_sectors),
      .wrap_mask(aw_wrap_mask)
  );

  assign in_flight = {1'b0, in_valid_reg} + {1'b0, b_valid_reg} + {1'b0, c_valid_reg};
  assign room = (mshr_free_reg > {{(MSHR_COUNT_W - 2) {1'b0}}, in_flight}) &&
      (waiter_free_reg > {{(WAITER_COUNT_W - 2) {1'b0}}, in_flight});
  assign intake_open = enable_reg && room;
  assign read_wants = s_axi_arvalid;
  assign write_wants = s_axi_awvalid && desc_ready && !deferred_reg;
  assign deferred_take = deferred_reg && released_reg && intake_open;
  assign s_axi_arready = intake_open && !(write_wants && prefer_write_reg) &&
      !(deferred_reg && released_reg);
  assign s_axi_awready = intake_open && desc_ready && !deferred_reg &&
      !(read_wants && !prefer_write_reg);
  assign ar_take = s_axi_arvalid && s_axi_arready;
  assign aw_take = s_axi_awvalid && s_axi_awready;
  assign aw_enter = aw_take && !aw_reject;
  assign in_load = ar_take || aw_enter || deferred_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      deferred_reg <= 1'b0;
      released_reg <= 1'b0;
    end else if (aw_take && aw_reject) begin
      deferred_reg <= 1'b1;
      released_reg <= reject_done;
    end else if (deferred_take) begin
      deferred_reg <= 1'b0;
      released_reg <= 1'b0;
    end else if (reject_done) begin
      released_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (aw_take && aw_reject) begin
      deferred_id_reg    <= s_axi_awid;
      deferred_addr_reg  <= s_axi_awaddr;
      deferred_len_reg   <= s_axi_awlen;
      deferred_size_reg  <= s_axi_awsize;
      deferred_burst_reg <= s_axi_awburst;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg       <= 1'b0;
      prefer_write_reg <= 1'b0;
      in_valid_reg     <= 1'b0;
    end else begin
      enable_reg   <= 1'b1;
      in_valid_reg <= in_load;
      if (ar_take) begin
        prefer_write_reg <= 1'b1;
      end else if (aw_take) begin
        prefer_write_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (deferred_take) begin
      in_write_reg  <= 1'b1;
      in_down_reg   <= !link_up;
      in_id_reg     <= deferred_id_reg;
      in_line_reg   <= deferred_addr_reg[`RK_AXI_ADDR_W-1:OFFSET_W];
      in_offset_reg <= deferred_addr_reg[OFFSET_W-1:0];
      in_len_reg    <= deferred_len_reg;
      in_size_reg   <= deferred_size_reg;
      in_burst_reg  <= deferred_burst_reg;
    end else if (ar_take || aw_enter) begin
      in_write_reg <= aw_enter;
      in_down_reg <= !link_up;
      in_id_reg <= aw_enter ? s_axi_awid : s_axi_arid;
      in_line_reg   <= aw_enter ? s_axi_awaddr[`RK_AXI_ADDR_W-1:OFFSET_W] :
          s_axi_araddr[`RK_AXI_ADDR_W-1:OFFSET_W];
      in_offset_reg <= aw_enter ? s_axi_awaddr[OFFSET_W-1:0] : s_axi_araddr[OFFSET_W-1:0];
      in_len_reg <= aw_enter ? s_axi_awlen : s_axi_arlen;
      in_size_reg <= aw_enter ? s_axi_awsize : s_axi_arsize;
      in_burst_reg <= aw_enter ? s_axi_awburst : s_axi_arburst;
    end
  end

  // Stage 1: decode and CAM compare
  wire                in_reject;
  wire [  MASK_W-1:0] in_sectors;
  wire [OFFSET_W-1:0] in_wrap_mask;

  rk_axi_burst_decode u_decode (
      .offset   (in_offset_reg),
      .len      (in_len_reg),
      .size     (in_size_reg),
      .burst    (in_burst_reg),
      .reject   (in_reject),
      .sectors  (in_sectors),
      .wrap_mask(in_wrap_mask)
  );

  reg                b_write_reg;
  reg                b_error_reg;
  reg [    ID_W-1:0] b_id_reg;
  reg [  LINE_W-1:0] b_line_reg;
  reg [OFFSET_W-1:0] b_offset_reg;
  reg [   LEN_W-1:0] b_len_reg;
  reg [  SIZE_W-1:0] b_size_reg;
  reg [ BURST_W-1:0] b_burst_reg;
  reg [  MASK_W-1:0] b_need_reg;
  reg [  MASK_W-1:0] b_round_reg;
  reg [   MSHRS-1:0] b_open_match_reg;
  reg [   MSHRS-1:0] b_write_match_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= in_valid_reg;
    end
  end

  always @(posedge clk) begin
    b_write_reg       <= in_write_reg;
    b_error_reg       <= ((in_down_reg || link_down) && !in_write_reg) || in_reject;
    b_id_reg          <= in_id_reg;
    b_line_reg        <= in_line_reg;
    b_offset_reg      <= in_offset_reg;
    b_len_reg         <= in_len_reg;
    b_size_reg        <= in_size_reg;
    b_burst_reg       <= in_burst_reg;
    b_need_reg        <= in_sectors;
    b_round_reg       <= round_to_granule(in_sectors, cfg_granule);
    b_open_match_reg  <= open_match;
    b_write_match_reg <= write_match;
  end

  // Stage 2: encode, compare with the operations ahead
  reg                 c_write_reg;
  reg                 c_error_reg;
  wire                c_fail;
  reg  [    ID_W-1:0] c_id_reg;
  reg  [  LINE_W-1:0] c_line_reg;
  reg  [OFFSET_W-1:0] c_offset_reg;
  reg  [   LEN_W-1:0] c_len_reg;
  reg  [  SIZE_W-1:0] c_size_reg;
  reg  [ BURST_W-1:0] c_burst_reg;
  reg  [  MASK_W-1:0] c_need_reg;
  reg  [  MASK_W-1:0] c_round_reg;
  reg                 c_cam_open_hit_reg;
  reg  [ INDEX_W-1:0] c_cam_open_index_reg;
  reg                 c_cam_write_hit_reg;
  reg  [ INDEX_W-1:0] c_cam_write_index_reg;
  reg                 c_after_first_reg;
  reg                 c_after_second_reg;
  reg                 first_valid_reg;
  reg  [  LINE_W-1:0] first_line_reg;
  reg                 first_open_valid_reg;
  reg  [ INDEX_W-1:0] first_open_index_reg;
  reg                 first_write_valid_reg;
  reg  [ INDEX_W-1:0] first_write_index_reg;
  reg                 second_open_valid_reg;
  reg  [ INDEX_W-1:0] second_open_index_reg;
  reg                 second_write_valid_reg;
  reg  [ INDEX_W-1:0] second_write_index_reg;
  wire [   MSHRS-1:0] b_open_live;
  wire [   MSHRS-1:0] b_write_live;

  assign b_open_live  = b_open_match_reg & valid_vector;
  assign b_write_live = b_write_match_reg & valid_vector;

  always @(posedge clk) begin
    if (!rst_n) begin
      c_valid_reg <= 1'b0;
    end else begin
      c_valid_reg <= b_valid_reg;
    end
  end

  always @(posedge clk) begin
    c_write_reg           <= b_write_reg;
    c_error_reg           <= b_error_reg || (link_down && !b_write_reg);
    c_id_reg              <= b_id_reg;
    c_line_reg            <= b_line_reg;
    c_offset_reg          <= b_offset_reg;
    c_len_reg             <= b_len_reg;
    c_size_reg            <= b_size_reg;
    c_burst_reg           <= b_burst_reg;
    c_need_reg            <= b_need_reg;
    c_round_reg           <= b_round_reg;
    c_cam_open_hit_reg    <= (b_open_live != {MSHRS{1'b0}});
    c_cam_open_index_reg  <= onehot_index(b_open_live);
    c_cam_write_hit_reg   <= (b_write_live != {MSHRS{1'b0}});
    c_cam_write_index_reg <= onehot_index(b_write_live);
    c_after_first_reg     <= c_valid_reg && !c_fail && (c_line_reg == b_line_reg);
    c_after_second_reg    <= first_valid_reg && (first_line_reg == b_line_reg);
  end

  // Reads still in the intake when the link goes down fail like the MSHRs
  // they would have joined, so none of them is left waiting on the link.
  assign c_fail = c_error_reg || (link_down && !c_write_reg);

  // Stage 3: line state, forwarded from the two operations ahead
  reg               resolved_open_hit;
  reg [INDEX_W-1:0] resolved_open_index;
  reg               resolved_write_hit;
  reg [INDEX_W-1:0] resolved_write_index;

  always @(*) begin
    if (c_after_first_reg) begin
      resolved_open_hit    = first_open_valid_reg;
      resolved_open_index  = first_open_index_reg;
      resolved_write_hit   = first_write_valid_reg;
      resolved_write_index = first_write_index_reg;
    end else if (c_after_second_reg) begin
      resolved_open_hit    = second_open_valid_reg;
      resolved_open_index  = second_open_index_reg;
      resolved_write_hit   = second_write_valid_reg;
      resolved_write_index = second_write_index_reg;
    end else begin
      resolved_open_hit    = c_cam_open_hit_reg;
      resolved_open_index  = c_cam_open_index_reg;
      resolved_write_hit   = c_cam_write_hit_reg;
      resolved_write_index = c_cam_write_index_reg;
    end
  end

  // Merge rule
  reg                walk_active_reg;
  reg  [INDEX_W-1:0] walk_index_reg;
  reg                alloc_valid_reg;
  reg  [INDEX_W-1:0] alloc_index_reg;
  wire               abort_now;
  wire               op_read;
  wire               op_write;
  wire               open_ok;
  wire               write_ok;
  wire               write_pending;
  wire [ MASK_W-1:0] answered_now;
  wire               frozen;
  wire               attachable;
  wire               fits_followup;
  wire               fits_pending;
  wire               fits_widen;
  wire               fits_last;
  wire               attach;
  wire [ MASK_W-1:0] added;
  wire               alloc;

  assign op_read = c_valid_reg && !c_fail && !c_write_reg;
  assign op_write = c_valid_reg && !c_fail && c_write_reg;

  assign open_ok = resolved_open_hit && open_valid && open_open &&
      !(abort_now && (walk_index_reg == resolved_open_index));
  assign write_ok = resolved_write_hit && write_valid && write_latest;
  assign write_pending = write_ok && !write_done &&
      !(wdone_valid && (wdone_mshr == resolved_write_index)) &&
      !(abort_now && (walk_index_reg == resolved_write_index));

  assign answered_now = open_answered |
      ((ans_valid && (ans_mshr == resolved_open_index)) ? ans_mask : {MASK_W{1'b0}});
  assign frozen = pick_valid && (pick_index == resolved_open_index);
  assign attachable = open_ok && open_has_waiter;

  // A read joins only the pending request, the most recent one sent, or a
  // new follow-up, so it is always served by exactly one ReadSectors.
  assign fits_followup = ((c_need_reg & open_requested) == {MASK_W{1'b0}});
  assign fits_pending = ((c_need_reg & ~open_pending) == {MASK_W{1'b0}});
  assign fits_widen = !frozen && ((c_need_reg & open_requested & ~open_pending) == {MASK_W{1'b0}});
  assign fits_last = ((c_need_reg & ~open_last) == {MASK_W{1'b0}}) &&
      ((c_need_reg & answered_now) == {MASK_W{1'b0}});
  assign attach = op_read && attachable &&
      (fits_followup || fits_pending || fits_widen || fits_last);
  assign added = (fits_followup || fits_widen) ? (c_round_reg & ~open_requested) : {MASK_W{1'b0}};
  assign alloc = op_write || (op_read && !attach);

  // Operations ahead, for forwarding
  always @(posedge clk) begin
    if (!rst_n) begin
      first_valid_reg <= 1'b0;
    end else begin
      first_valid_reg <= c_valid_reg && !c_fail;
    end
  end

  always @(posedge clk) begin
    first_line_reg         <= c_line_reg;
    first_open_valid_reg   <= !c_write_reg;
    first_open_index_reg   <= attach ? resolved_open_index : alloc_index_reg;
    first_write_valid_reg  <= c_write_reg || write_ok;
    first_write_index_reg  <= c_write_reg ? alloc_index_reg : resolved_write_index;
    second_open_valid_reg  <= first_open_valid_reg;
    second_open_index_reg  <= first_open_index_reg;
    second_write_valid_reg <= first_write_valid_reg;
    second_write_index_reg <= first_write_index_reg;
  end

  // Free MSHR, found one cycle ahead
  reg  [MSHRS-1:0] alloc_exclude;
  wire [MSHRS-1:0] free_candidates;
  wire             alloc_refill;

  always @(*) begin
    alloc_exclude = {MSHRS{1'b0}};
    alloc_exclude[alloc_index_reg] = alloc_valid_reg;
  end

  assign free_candidates = ~valid_vector & ~alloc_exclude;
  assign alloc_refill = !alloc_valid_reg || alloc;

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_valid_reg <= 1'b0;
      alloc_index_reg <= {INDEX_W{1'b0}};
    end else if (alloc_refill) begin
      alloc_valid_reg <= (free_candidates != {MSHRS{1'b0}});
      alloc_index_reg <= lowest_index(free_candidates);
    end
  end

  // Waiter slots: fresh slots after reset, then the free queue
  reg  [WAITER_COUNT_W-1:0] fresh_reg;
  wire                      fresh_left;
  wire                      free_m_valid;
  wire [      WAITER_W-1:0] free_m_data;
  wire                      free_s_ready;
  wire [WAITER_COUNT_W-1:0] free_count;
  wire                      take_waiter;
  wire [      WAITER_W-1:0] waiter_slot;

  assign fresh_left  = !fresh_reg[WAITER_W];
  assign take_waiter = c_valid_reg;
  assign waiter_slot = fresh_left ? fresh_reg[WAITER_W-1:0] : free_m_data;

  rk_fifo_ram #(
      .WIDTH(WAITER_W),
      .DEPTH(WAITERS)
  ) u_waiter_free (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(srv_valid),
      .s_ready(free_s_ready),
      .s_data (srv_waiter),
      .m_valid(free_m_valid),
      .m_ready(take_waiter && !fresh_left),
      .m_data (free_m_data),
      .count  (free_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_reg <= {WAITER_COUNT_W{1'b0}};
    end else if (take_waiter && fresh_left) begin
      fresh_reg <= fresh_reg + 1'b1;
    end
  end

  // Waiters with an MSHR, looked up when served
  wire attached_data;
  reg serve_valid_reg;
  reg [INDEX_W-1:0] serve_index_reg;

  rk_ram_1r1w #(
      .WIDTH(1),
      .DEPTH(WAITERS)
  ) u_attached (
      .clk    (clk),
      .wr_en  (take_waiter),
      .wr_addr(waiter_slot),
      .wr_data(!c_fail),
      .rd_en  (srv_valid),
      .rd_addr(srv_waiter),
      .rd_data(attached_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      serve_valid_reg <= 1'b0;
    end else begin
      serve_valid_reg <= srv_valid;
    end
  end

  always @(posedge clk) begin
    serve_index_reg <= srv_mshr;
  end

  // Waiter output
  reg                wt_valid_reg;
  reg [WAITER_W-1:0] wt_waiter_reg;
  reg                wt_write_reg;
  reg [ INDEX_W-1:0] wt_mshr_reg;
  reg [    ID_W-1:0] wt_id_reg;
  reg [  MASK_W-1:0] wt_sectors_reg;
  reg [OFFSET_W-1:0] wt_addr_reg;
  reg [   LEN_W-1:0] wt_len_reg;
  reg [  SIZE_W-1:0] wt_size_reg;
  reg [ BURST_W-1:0] wt_burst_reg;
  reg                wt_error_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wt_valid_reg <= 1'b0;
    end else begin
      wt_valid_reg <= c_valid_reg;
    end
  end

  always @(posedge clk) begin
    wt_waiter_reg  <= waiter_slot;
    wt_write_reg   <= c_write_reg;
    wt_mshr_reg    <= attach ? resolved_open_index : (alloc ? alloc_index_reg : {INDEX_W{1'b0}});
    wt_id_reg      <= c_id_reg;
    wt_sectors_reg <= c_need_reg;
    wt_addr_reg    <= c_offset_reg;
    wt_len_reg     <= c_len_reg;
    wt_size_reg    <= c_size_reg;
    wt_burst_reg   <= c_burst_reg;
    wt_error_reg   <= c_fail;
  end

  // Free counts; retirements are counted three cycles late, which only
  // makes the intake more careful
  reg  [   MSHRS-1:0] retired_reg;
  reg  [GROUP_COUNT_W-1:0] group_count_reg[0:GROUPS-1];
  reg  [MSHR_COUNT_W-1:0] retired_count_reg;
  reg  [MSHR_COUNT_W-1:0] retired_sum;

  integer group;

  always @(*) begin
    retired_sum = {MSHR_COUNT_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      retired_sum = retired_sum + {{(MSHR_COUNT_W - GROUP_COUNT_W) {1'b0}}, group_count_reg[group]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      retired_reg       <= {MSHRS{1'b0}};
      retired_count_reg <= {MSHR_COUNT_W{1'b0}};
      for (group = 0; group < GROUPS; group = group + 1) begin
        group_count_reg[group] <= {GROUP_COUNT_W{1'b0}};
      end
    end else begin
      retired_reg       <= retire_vector;
      retired_count_reg <= retired_sum;
      for (group = 0; group < GROUPS; group = group + 1) begin
        group_count_reg[group] <= popcount_group(retired_reg[GROUP_SIZE*group+:GROUP_SIZE]);
      end
    end
  end

  function [GROUP_COUNT_W-1:0] popcount_group(input [GROUP_SIZE-1:0] bits);
    integer bit_index;
    begin
      popcount_group = {GROUP_COUNT_W{1'b0}};
      for (bit_index = 0; bit_index < GROUP_SIZE; bit_index = bit_index + 1) begin
        popcount_group = popcount_group + {{(GROUP_COUNT_W - 1) {1'b0}}, bits[bit_index]};
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      mshr_free_reg   <= ALL_MSHRS;
      waiter_free_reg <= ALL_WAITERS;
    end else begin
      mshr_free_reg <= mshr_free_reg + retired_count_reg -
          {{(MSHR_COUNT_W - 1) {1'b0}}, alloc && c_valid_reg};
      waiter_free_reg <= waiter_free_reg + {{(WAITER_COUNT_W - 1) {1'b0}}, srv_valid} -
          {{(WAITER_COUNT_W - 1) {1'b0}}, take_waiter};
    end
  end

  // Link-down walk
  //
  // The walk starts DRAIN_CYCLES after link_down, once the REQ and WRT outputs
  // are empty. Answers the distributor had already taken can still come out
  // of its pipeline for a few cycles, and an abort must never overtake them.
  reg                walk_pending_reg;
  reg  [DRAIN_W-1:0] drain_reg;
  reg                abort_valid_reg;
  reg  [INDEX_W-1:0] abort_mshr_reg;
  wire               drained;
  wire               walk_start;
  wire               issue_enable;

  assign drained = (drain_reg == {DRAIN_W{1'b0}});
  assign walk_start = walk_pending_reg && drained && !req_busy && !wrt_busy;
  assign abort_now = walk_active_reg && walk_valid && walk_abort;
  assign issue_enable = link_up;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_pending_reg <= 1'b0;
      walk_active_reg  <= 1'b0;
      walk_index_reg   <= {INDEX_W{1'b0}};
      drain_reg        <= {DRAIN_W{1'b0}};
      abort_valid_reg  <= 1'b0;
      abort_mshr_reg   <= {INDEX_W{1'b0}};
    end else begin
      abort_valid_reg <= abort_now;
      abort_mshr_reg  <= walk_index_reg;
      if (link_down) begin
        drain_reg <= DRAIN_CYCLES;
      end else if (!drained) begin
        drain_reg <= drain_reg - 1'b1;
      end
      if (link_down) begin
        walk_pending_reg <= 1'b1;
        walk_active_reg  <= 1'b0;
      end else if (walk_start) begin
        walk_pending_reg <= 1'b0;
        walk_active_reg  <= 1'b1;
        walk_index_reg   <= {INDEX_W{1'b0}};
      end else if (walk_active_reg) begin
        walk_active_reg <= (walk_index_reg != LAST_MSHR);
        walk_index_reg  <= walk_index_reg + 1'b1;
      end
    end
  end

  // Statistics
  reg        stat_read_reg;
  reg        stat_merged_reg;
  reg        stat_write_reg;
  reg  [3:0] stat_discarded_reg;
  wire [3:0] discarded_count;

  rk_popcount8 u_discarded (
      .in   (ans_mask & ~answer_needed),
      .count(discarded_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      stat_read_reg      <= 1'b0;
      stat_merged_reg    <= 1'b0;
      stat_write_reg     <= 1'b0;
      stat_discarded_reg <= 4'd0;
    end else begin
      stat_read_reg      <= ar_take;
      stat_merged_reg    <= attach;
      stat_write_reg     <= aw_take;
      stat_discarded_reg <= (ans_valid && !ans_error) ? discarded_count : 4'd0;
    end
  end

  // MSHR table
  rk_mshr_table u_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .lookup_line     (in_line_reg),
      .open_match      (open_match),
      .write_match     (write_match),
      .valid_vector    (valid_vector),
      .issue_ready     (issue_ready),
      .retire_vector   (retire_vector),
      .open_index      (resolved_open_index),
      .open_valid      (open_valid),
      .open_open       (open_open),
      .open_has_waiter (open_has_waiter),
      .open_requested  (open_requested),
      .open_pending    (open_pending),
      .open_last       (open_last),
      .open_answered   (open_answered),
      .write_index     (resolved_write_index),
      .write_valid     (write_valid),
      .write_latest    (write_latest),
      .write_done      (write_done),
      .pick_index      (pick_index),
      .pick_pending    (pick_pending),
      .pick_line       (pick_line),
      .pick_sent       (pick_sent),
      .send_index      (send_index),
      .send_line       (send_line),
      .walk_index      (walk_index_reg),
      .walk_valid      (walk_valid),
      .walk_write      (walk_write),
      .walk_abort      (walk_abort),
      .answer_index    (ans_mshr),
      .answer_needed   (answer_needed),
      .alloc_valid     (alloc),
      .alloc_index     (alloc_index_reg),
      .alloc_write     (c_write_reg),
      .alloc_line      (c_line_reg),
      .alloc_request   (c_write_reg ? {MASK_W{1'b0}} : c_round_reg),
      .alloc_need      (c_need_reg),
      .alloc_held      (!c_write_reg && write_pending),
      .alloc_hold_index(resolved_write_index),
      .attach_valid    (attach),
      .attach_index    (resolved_open_index),
      .attach_add      (added),
      .attach_need     (c_need_reg),
      .close_valid     ((op_write || (op_read && !attach)) && open_ok),
      .close_index     (resolved_open_index),
      .unlatest_valid  (op_write && write_ok),
      .unlatest_index  (resolved_write_index),
      .issue_valid     (issue_valid),
      .issue_index     (pick_index),
      .send_valid      (send_valid),
      .answer_valid    (ans_valid),
      .answer_mask     (ans_mask),
      .done_valid      (wdone_valid),
      .done_index      (wdone_mshr),
      .serve_valid     (serve_valid_reg && attached_data),
      .serve_index     (serve_index_reg),
      .abort_valid     (abort_now),
      .abort_write     (walk_write),
      .link_down       (link_down)
  );

  // ReadSectors issue
  rk_req_issue u_req_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (issue_enable),
      .ready_vector (issue_ready),
      .pick_valid   (pick_valid),
      .pick_index   (pick_index),
      .pick_pending (pick_pending),
      .pick_line    (pick_line),
      .pick_sent    (pick_sent),
      .issue_valid  (issue_valid),
      .m_req_valid  (m_req_valid),
      .m_req_ready  (m_req_ready),
      .m_req_header (m_req_header),
      .busy         (req_busy),
      .stat_followup(stat_followup)
  );

  // Write data and WriteSectors
  rk_write_buffer u_write_buffer (
      .clk          (clk),
      .rst_n        (rst_n),
      .intake_enable(enable_reg),
      .send_enable  (issue_enable),
      .desc_valid   (aw_take),
      .desc_ready   (desc_ready),
      .desc_offset  (s_axi_awaddr[OFFSET_W-1:0]),
      .desc_len     (s_axi_awlen),
      .desc_size    (s_axi_awsize),
      .desc_burst   (s_axi_awburst),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .order_valid  (op_write),
      .order_index  (alloc_index_reg),
      .send_index   (send_index),
      .send_line    (send_line),
      .send_valid   (send_valid),
      .m_wrt_valid  (m_wrt_valid),
      .m_wrt_ready  (m_wrt_ready),
      .m_wrt_header (m_wrt_header),
      .m_wrt_data   (m_wrt_data),
      .m_wrt_count  (m_wrt_count),
      .m_wrt_last   (m_wrt_last),
      .reject_done  (reject_done),
      .busy         (wrt_busy)
  );

  assign wt_valid               = wt_valid_reg;
  assign wt_waiter              = wt_waiter_reg;
  assign wt_write               = wt_write_reg;
  assign wt_mshr                = wt_mshr_reg;
  assign wt_id                  = wt_id_reg;
  assign wt_sectors             = wt_sectors_reg;
  assign wt_addr                = wt_addr_reg;
  assign wt_len                 = wt_len_reg;
  assign wt_size                = wt_size_reg;
  assign wt_burst               = wt_burst_reg;
  assign wt_error               = wt_error_reg;
  assign abort_valid            = abort_valid_reg;
  assign abort_mshr             = abort_mshr_reg;
  assign stat_read              = stat_read_reg;
  assign stat_read_merged       = stat_merged_reg;
  assign stat_write             = stat_write_reg;
  assign stat_sectors_discarded = stat_discarded_reg;
  assign mshr_count             = ALL_MSHRS - mshr_free_reg;

  wire unused_ok = &{
    1'b0,
    s_axi_araddr[OFFSET_W-1:0],
    in_wrap_mask,
    aw_sectors,
    aw_wrap_mask,
    wdone_error,
    srv_write,
    free_m_valid,
    free_s_ready,
    free_count
  };

endmodule
