// Intake pipeline of the request coalescer
//
// An operation from the intake register moves through three stages and never
// stalls. Stage 1 decodes the burst and takes the MSHR CAM result, stage 2
// encodes the hits and compares the line with the two operations ahead, and
// stage 3 takes the line state, applies the merge rule and drives the table.
// The waiter goes to the distributor from a register the cycle after stage 3.
`include "rk_defs.vh"

module rk_coalescer_pipeline #(
    parameter MSHRS = `RK_MSHRS,
    parameter WAITERS = `RK_WAITERS,
    parameter AXI_ID_W = `RK_AXI_ID_W
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     link_down,
    input wire [`RK_GRANULE_W-1:0] cfg_granule,

    // Intake register
    input wire                         in_valid,
    input wire                         in_write,
    input wire                         in_down,
    input wire [         AXI_ID_W-1:0] in_id,
    input wire [  `RK_LINE_ADDR_W-1:0] in_line,
    input wire [`RK_LINE_OFFSET_W-1:0] in_offset,
    input wire [    `RK_AXI_LEN_W-1:0] in_len,
    input wire [   `RK_AXI_SIZE_W-1:0] in_size,
    input wire [  `RK_AXI_BURST_W-1:0] in_burst,

    // MSHR table
    input wire [     MSHRS-1:0] open_match,
    input wire [     MSHRS-1:0] write_match,
    input wire [     MSHRS-1:0] valid_vector,
    input wire                  open_valid,
    input wire                  open_open,
    input wire                  open_has_waiter,
    input wire [`RK_MASK_W-1:0] open_requested,
    input wire [`RK_MASK_W-1:0] open_pending,
    input wire [`RK_MASK_W-1:0] open_last,
    input wire [`RK_MASK_W-1:0] open_answered,
    input wire                  write_valid,
    input wire                  write_latest,
    input wire                  write_done,

    // Issue, answers and the link-down walk
    input wire                     pick_valid,
    input wire [$clog2(MSHRS)-1:0] pick_index,
    input wire                     ans_valid,
    input wire [$clog2(MSHRS)-1:0] ans_mshr,
    input wire [   `RK_MASK_W-1:0] ans_mask,
    input wire                     err_valid,
    input wire [$clog2(MSHRS)-1:0] err_mshr,
    input wire [   `RK_MASK_W-1:0] err_mask,
    input wire                     wdone_valid,
    input wire [$clog2(MSHRS)-1:0] wdone_mshr,
    input wire                     abort_now,
    input wire [$clog2(MSHRS)-1:0] walk_index,

    // Free MSHR and waiter slot
    input wire [  $clog2(MSHRS)-1:0] alloc_index,
    input wire [$clog2(WAITERS)-1:0] waiter_slot,

    // Stages in flight and stage 3 results
    output wire                       b_valid,
    output wire                       c_valid,
    output wire                       c_fail,
    output wire                       c_write,
    output wire [`RK_LINE_ADDR_W-1:0] c_line,
    output wire [     `RK_MASK_W-1:0] c_need,
    output wire [     `RK_MASK_W-1:0] c_round,
    output reg  [  $clog2(MSHRS)-1:0] resolved_open_index,
    output reg  [  $clog2(MSHRS)-1:0] resolved_write_index,
    output wire                       op_read,
    output wire                       op_write,
    output wire                       open_ok,
    output wire                       write_ok,
    output wire                       write_pending,
    output wire                       attach,
    output wire                       widen,
    output wire                       alloc,

    // Waiters to the distributor
    output wire                         wt_valid,
    output wire [  $clog2(WAITERS)-1:0] wt_waiter,
    output wire                         wt_write,
    output wire [    $clog2(MSHRS)-1:0] wt_mshr,
    output wire [         AXI_ID_W-1:0] wt_id,
    output wire [       `RK_MASK_W-1:0] wt_sectors,
    output wire [`RK_LINE_OFFSET_W-1:0] wt_addr,
    output wire [    `RK_AXI_LEN_W-1:0] wt_len,
    output wire [   `RK_AXI_SIZE_W-1:0] wt_size,
    output wire [  `RK_AXI_BURST_W-1:0] wt_burst,
    output wire                         wt_error
);

  localparam INDEX_W = $clog2(MSHRS);
  localparam MASK_W = `RK_MASK_W;
  localparam LINE_W = `RK_LINE_ADDR_W;
  localparam OFFSET_W = `RK_LINE_OFFSET_W;
  localparam ID_W = AXI_ID_W;
  localparam LEN_W = `RK_AXI_LEN_W;
  localparam SIZE_W = `RK_AXI_SIZE_W;
  localparam BURST_W = `RK_AXI_BURST_W;
  localparam WAITER_W = $clog2(WAITERS);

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

  // Stage 1: decode and CAM compare
  wire                in_reject;
  wire [  MASK_W-1:0] in_sectors;
  wire [OFFSET_W-1:0] in_wrap_mask;

  rk_axi_burst_decode u_decode (
      .offset   (in_offset),
      .len      (in_len),
      .size     (in_size),
      .burst    (in_burst),
      .reject   (in_reject),
      .sectors  (in_sectors),
      .wrap_mask(in_wrap_mask)
  );

  reg                b_valid_reg;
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
      b_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    b_write_reg       <= in_write;
    b_error_reg       <= ((in_down || link_down) && !in_write) || in_reject;
    b_id_reg          <= in_id;
    b_line_reg        <= in_line;
    b_offset_reg      <= in_offset;
    b_len_reg         <= in_len;
    b_size_reg        <= in_size;
    b_burst_reg       <= in_burst;
    b_need_reg        <= in_sectors;
    b_round_reg       <= round_to_granule(in_sectors, cfg_granule);
    b_open_match_reg  <= open_match;
    b_write_match_reg <= write_match;
  end

  // Stage 2: encode, compare with the operations ahead
  reg                 c_valid_reg;
  reg                 c_write_reg;
  reg                 c_error_reg;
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
      c_valid_reg        <= 1'b0;
      c_after_first_reg  <= 1'b0;
      c_after_second_reg <= 1'b0;
    end else begin
      c_valid_reg        <= b_valid_reg;
      c_after_first_reg  <= c_valid_reg && !c_fail && (c_line_reg == b_line_reg);
      c_after_second_reg <= first_valid_reg && (first_line_reg == b_line_reg);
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
  end

  // Reads still in the intake when the link goes down fail like the MSHRs
  // they would have joined, so none of them is left waiting on the link.
  assign c_fail = c_error_reg || (link_down && !c_write_reg);

  // Stage 3: line state, forwarded from the two operations ahead
  reg resolved_open_hit;
  reg resolved_write_hit;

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

  // Answers of this cycle to each candidate MSHR
  //
  // The compares run on the three candidate indices before the select, so
  // none follows the index mux on the path to the MSHR rows.
  wire [MASK_W-1:0] first_answered;
  wire [MASK_W-1:0] second_answered;
  wire [MASK_W-1:0] cam_answered;
  reg  [MASK_W-1:0] resolved_answered;

  assign first_answered =
      ((ans_valid && (ans_mshr == first_open_index_reg)) ? ans_mask : {MASK_W{1'b0}}) |
      ((err_valid && (err_mshr == first_open_index_reg)) ? err_mask : {MASK_W{1'b0}});
  assign second_answered =
      ((ans_valid && (ans_mshr == second_open_index_reg)) ? ans_mask : {MASK_W{1'b0}}) |
      ((err_valid && (err_mshr == second_open_index_reg)) ? err_mask : {MASK_W{1'b0}});
  assign cam_answered =
      ((ans_valid && (ans_mshr == c_cam_open_index_reg)) ? ans_mask : {MASK_W{1'b0}}) |
      ((err_valid && (err_mshr == c_cam_open_index_reg)) ? err_mask : {MASK_W{1'b0}});

  always @(*) begin
    if (c_after_first_reg) begin
      resolved_answered = first_answered;
    end else if (c_after_second_reg) begin
      resolved_answered = second_answered;
    end else begin
      resolved_answered = cam_answered;
    end
  end

  // Merge rule
  wire [MASK_W-1:0] answered_now;
  wire              frozen;
  wire              attachable;
  wire              fits_followup;
  wire              fits_pending;
  wire              fits_widen;
  wire              fits_last;

  assign op_read = c_valid_reg && !c_fail && !c_write_reg;
  assign op_write = c_valid_reg && !c_fail && c_write_reg;

  assign open_ok = resolved_open_hit && open_valid && open_open &&
      !(abort_now && (walk_index == resolved_open_index));
  assign write_ok = resolved_write_hit && write_valid && write_latest;
  assign write_pending = write_ok && !write_done &&
      !(wdone_valid && (wdone_mshr == resolved_write_index)) &&
      !(abort_now && (walk_index == resolved_write_index));

  assign answered_now = open_answered | resolved_answered;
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
  assign widen = fits_followup || fits_widen;
  assign alloc = op_write || (op_read && !attach);

  // Operations ahead, for forwarding
  always @(posedge clk) begin
    if (!rst_n) begin
      first_valid_reg        <= 1'b0;
      first_open_valid_reg   <= 1'b0;
      first_write_valid_reg  <= 1'b0;
      second_open_valid_reg  <= 1'b0;
      second_write_valid_reg <= 1'b0;
    end else begin
      first_valid_reg        <= c_valid_reg && !c_fail;
      first_open_valid_reg   <= !c_write_reg;
      first_write_valid_reg  <= c_write_reg || write_ok;
      second_open_valid_reg  <= first_open_valid_reg;
      second_write_valid_reg <= first_write_valid_reg;
    end
  end

  always @(posedge clk) begin
    first_line_reg         <= c_line_reg;
    first_open_index_reg   <= attach ? resolved_open_index : alloc_index;
    first_write_index_reg  <= c_write_reg ? alloc_index : resolved_write_index;
    second_open_index_reg  <= first_open_index_reg;
    second_write_index_reg <= first_write_index_reg;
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
    wt_mshr_reg    <= attach ? resolved_open_index : (alloc ? alloc_index : {INDEX_W{1'b0}});
    wt_id_reg      <= c_id_reg;
    wt_sectors_reg <= c_need_reg;
    wt_addr_reg    <= c_offset_reg;
    wt_len_reg     <= c_len_reg;
    wt_size_reg    <= c_size_reg;
    wt_burst_reg   <= c_burst_reg;
    wt_error_reg   <= c_fail;
  end

  assign b_valid    = b_valid_reg;
  assign c_valid    = c_valid_reg;
  assign c_write    = c_write_reg;
  assign c_line     = c_line_reg;
  assign c_need     = c_need_reg;
  assign c_round    = c_round_reg;
  assign wt_valid   = wt_valid_reg;
  assign wt_waiter  = wt_waiter_reg;
  assign wt_write   = wt_write_reg;
  assign wt_mshr    = wt_mshr_reg;
  assign wt_id      = wt_id_reg;
  assign wt_sectors = wt_sectors_reg;
  assign wt_addr    = wt_addr_reg;
  assign wt_len     = wt_len_reg;
  assign wt_size    = wt_size_reg;
  assign wt_burst   = wt_burst_reg;
  assign wt_error   = wt_error_reg;

  wire unused_ok = &{1'b0, in_wrap_mask};

endmodule
