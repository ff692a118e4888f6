// Request coalescer of the GPU port
//
// We turn AXI reads and writes into ReadSectors and WriteSectors, merging reads
// of one line into one MSHR, and give every operation a waiter slot for the
// distributor. A link down marks every MSHR still waiting on the link, and a
// walk over the table then aborts the marked ones while new traffic goes on.
`include "rk_defs.vh"

module rk_coalescer #(
    parameter MSHRS = `RK_MSHRS,
    parameter WAITERS = `RK_WAITERS,
    parameter AXI_ID_W = `RK_AXI_ID_W
) (
    input wire clk,
    input wire rst_n,

    // AXI AR
    input  wire [       AXI_ID_W-1:0] s_axi_arid,
    input  wire [ `RK_AXI_ADDR_W-1:0] s_axi_araddr,
    input  wire [  `RK_AXI_LEN_W-1:0] s_axi_arlen,
    input  wire [ `RK_AXI_SIZE_W-1:0] s_axi_arsize,
    input  wire [`RK_AXI_BURST_W-1:0] s_axi_arburst,
    input  wire                       s_axi_arvalid,
    output wire                       s_axi_arready,

    // AXI AW
    input  wire [       AXI_ID_W-1:0] s_axi_awid,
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

    // Page flush
    input  wire                       s_flush_valid,
    output wire                       s_flush_ready,
    input  wire [`RK_LINE_ADDR_W-1:0] s_flush_line,
    input  wire                       s_flush_size,
    output wire                       m_flush_drained,
    input  wire                       s_flush_release,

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
    output wire                         wt_error,

    // Answers and service from the distributor
    input  wire                       ans_valid,
    input  wire [  $clog2(MSHRS)-1:0] ans_mshr,
    input  wire [     `RK_MASK_W-1:0] ans_mask,
    input  wire                       ans_error,
    input  wire                       err_valid,
    input  wire [  $clog2(MSHRS)-1:0] err_mshr,
    input  wire [     `RK_MASK_W-1:0] err_mask,
    input  wire                       wdone_valid,
    input  wire [  $clog2(MSHRS)-1:0] wdone_mshr,
    input  wire                       wdone_error,
    input  wire                       srv_read_valid,
    input  wire [$clog2(WAITERS)-1:0] srv_read_waiter,
    input  wire [  $clog2(MSHRS)-1:0] srv_read_mshr,
    input  wire                       srv_write_valid,
    input  wire [$clog2(WAITERS)-1:0] srv_write_waiter,
    input  wire [  $clog2(MSHRS)-1:0] srv_write_mshr,
    output wire                       abort_valid,
    output wire [  $clog2(MSHRS)-1:0] abort_mshr,

    // Statistics
    output wire                   stat_read,
    output wire                   stat_read_merged,
    output wire                   stat_followup,
    output wire                   stat_write,
    output wire [            3:0] stat_sectors_discarded,
    output wire [$clog2(MSHRS):0] mshr_count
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
  localparam MSHR_COUNT_W = INDEX_W + 1;
  localparam WAITER_COUNT_W = WAITER_W + 1;
  localparam [MSHR_COUNT_W-1:0] ALL_MSHRS = MSHRS;
  localparam integer LAST_MSHR_VALUE = MSHRS - 1;
  localparam [INDEX_W-1:0] LAST_MSHR = LAST_MSHR_VALUE[INDEX_W-1:0];
  localparam DRAIN_W = 4;
  localparam [DRAIN_W-1:0] DRAIN_CYCLES = 15;
  localparam SETTLE_W = 3;
  localparam [SETTLE_W-1:0] SETTLE_CYCLES = 5;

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
  wire                      desc_ready;

  // Intake
  wire                      intake_enable;
  wire                      ar_take;
  wire                      aw_take;
  wire                      in_valid;
  wire                      in_write;
  wire                      in_down;
  wire [          ID_W-1:0] in_id;
  wire [        LINE_W-1:0] in_line;
  wire [      OFFSET_W-1:0] in_offset;
  wire [         LEN_W-1:0] in_len;
  wire [        SIZE_W-1:0] in_size;
  wire [       BURST_W-1:0] in_burst;

  // Pipeline stages and stage 3 results
  wire                      b_valid;
  wire                      c_valid;
  wire                      c_fail;
  wire                      c_write;
  wire [        LINE_W-1:0] c_line;
  wire [        MASK_W-1:0] c_need;
  wire [        MASK_W-1:0] c_round;
  wire [       INDEX_W-1:0] resolved_open_index;
  wire [       INDEX_W-1:0] resolved_write_index;
  wire                      op_read;
  wire                      op_write;
  wire                      open_ok;
  wire                      write_ok;
  wire                      write_pending;
  wire                      attach;
  wire                      widen;
  wire                      alloc;

  // MSHR and waiter slots
  wire [       INDEX_W-1:0] alloc_index;
  wire [      WAITER_W-1:0] waiter_slot;
  wire                      serve_read_valid;
  wire [       INDEX_W-1:0] serve_read_index;
  wire                      serve_write_valid;
  wire [       INDEX_W-1:0] serve_write_index;
  wire [  MSHR_COUNT_W-1:0] mshr_free;
  wire [WAITER_COUNT_W-1:0] waiter_free;

  // Link-down walk
  //
  // The walk starts once DRAIN_CYCLES have passed after the link_down cycle
  // and the packets that were on the REQ and WRT outputs at link_down have
  // left. Answers the distributor had already taken can still come out of its
  // pipeline for a few cycles, and an abort must never overtake them. Packets
  // loaded after link_down belong to fresh MSHRs, and we never wait for them,
  // as with the link back up in the drain, streaming reads keep REQ busy.
  reg                       walk_pending_reg;
  reg                       walk_active_reg;
  reg  [       INDEX_W-1:0] walk_index_reg;
  reg  [       DRAIN_W-1:0] drain_reg;
  reg                       req_before_down_reg;
  reg                       wrt_before_down_reg;
  reg                       abort_valid_reg;
  reg  [       INDEX_W-1:0] abort_mshr_reg;
  wire                      drained;
  wire                      req_leaves;
  wire                      wrt_packet_leaves;
  wire                      walk_start;
  wire                      abort_now;
  wire                      issue_enable;

  assign drained = (drain_reg == {DRAIN_W{1'b0}});
  assign req_leaves = m_req_valid && m_req_ready;
  assign wrt_packet_leaves = m_wrt_valid && m_wrt_ready && m_wrt_last;
  assign walk_start = walk_pending_reg && drained && !req_before_down_reg && !wrt_before_down_reg;
  assign abort_now = walk_active_reg && walk_valid && walk_abort;
  assign issue_enable = link_up;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_pending_reg    <= 1'b0;
      walk_active_reg     <= 1'b0;
      walk_index_reg      <= {INDEX_W{1'b0}};
      drain_reg           <= {DRAIN_W{1'b0}};
      req_before_down_reg <= 1'b0;
      wrt_before_down_reg <= 1'b0;
      abort_valid_reg     <= 1'b0;
      abort_mshr_reg      <= {INDEX_W{1'b0}};
    end else begin
      abort_valid_reg <= abort_now;
      abort_mshr_reg  <= walk_index_reg;
      if (link_down) begin
        drain_reg <= DRAIN_CYCLES;
      end else if (!drained) begin
        drain_reg <= drain_reg - 1'b1;
      end

      // Packets on the outputs at link_down
      if (link_down) begin
        req_before_down_reg <= (req_busy && !req_leaves) || issue_valid;
        wrt_before_down_reg <= (wrt_busy && !wrt_packet_leaves) || send_valid;
      end else begin
        req_before_down_reg <= req_before_down_reg && !m_req_ready;
        wrt_before_down_reg <= wrt_before_down_reg && !wrt_packet_leaves;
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

  // Page flush
  //
  // Reads of the page are held at the port from the cycle after the flush is
  // taken. A read taken in the flush's own cycle writes the table three cycles
  // later, and its mark reaches flush_marked_any_reg two cycles after that, so
  // drained waits SETTLE_CYCLES before it trusts the marks.
  reg                 flush_active_reg;
  reg  [  LINE_W-1:0] flush_line_reg;
  reg                 flush_size_reg;
  reg  [SETTLE_W-1:0] settle_reg;
  reg                 flush_marked_any_reg;
  wire [   MSHRS-1:0] flush_marked;
  wire                flush_take;

  assign s_flush_ready = intake_enable && !flush_active_reg;
  assign flush_take = s_flush_valid && s_flush_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_active_reg     <= 1'b0;
      flush_line_reg       <= {LINE_W{1'b0}};
      flush_size_reg       <= 1'b0;
      settle_reg           <= {SETTLE_W{1'b0}};
      flush_marked_any_reg <= 1'b0;
    end else begin
      flush_marked_any_reg <= |flush_marked;
      if (flush_take) begin
        flush_active_reg <= 1'b1;
        flush_line_reg   <= s_flush_line;
        flush_size_reg   <= s_flush_size;
        settle_reg       <= SETTLE_CYCLES;
      end else begin
        if (s_flush_release) begin
          flush_active_reg <= 1'b0;
        end
        if (settle_reg != {SETTLE_W{1'b0}}) begin
          settle_reg <= settle_reg - 1'b1;
        end
      end
    end
  end

  assign m_flush_drained = flush_active_reg && (settle_reg == {SETTLE_W{1'b0}}) &&
      !flush_marked_any_reg;

  rk_coalescer_intake #(
      .MSHRS(MSHRS),
      .WAITERS(WAITERS),
      .AXI_ID_W(AXI_ID_W)
  ) u_intake (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .desc_ready   (desc_ready),
      .reject_done  (reject_done),
      .link_up      (link_up),
      .flush_hold   (flush_active_reg),
      .flush_line   (flush_line_reg),
      .flush_size   (flush_size_reg),
      .b_valid      (b_valid),
      .c_valid      (c_valid),
      .mshr_free    (mshr_free),
      .waiter_free  (waiter_free),
      .enable       (intake_enable),
      .ar_take      (ar_take),
      .aw_take      (aw_take),
      .in_valid     (in_valid),
      .in_write     (in_write),
      .in_down      (in_down),
      .in_id        (in_id),
      .in_line      (in_line),
      .in_offset    (in_offset),
      .in_len       (in_len),
      .in_size      (in_size),
      .in_burst     (in_burst)
  );

  rk_coalescer_pipeline #(
      .MSHRS(MSHRS),
      .WAITERS(WAITERS),
      .AXI_ID_W(AXI_ID_W)
  ) u_pipeline (
      .clk                 (clk),
      .rst_n               (rst_n),
      .link_down           (link_down),
      .cfg_granule         (cfg_granule),
      .in_valid            (in_valid),
      .in_write            (in_write),
      .in_down             (in_down),
      .in_id               (in_id),
      .in_line             (in_line),
      .in_offset           (in_offset),
      .in_len              (in_len),
      .in_size             (in_size),
      .in_burst            (in_burst),
      .open_match          (open_match),
      .write_match         (write_match),
      .valid_vector        (valid_vector),
      .open_valid          (open_valid),
      .open_open           (open_open),
      .open_has_waiter     (open_has_waiter),
      .open_requested      (open_requested),
      .open_pending        (open_pending),
      .open_last           (open_last),
      .open_answered       (open_answered),
      .write_valid         (write_valid),
      .write_latest        (write_latest),
      .write_done          (write_done),
      .pick_valid          (pick_valid),
      .pick_index          (pick_index),
      .ans_valid           (ans_valid),
      .ans_mshr            (ans_mshr),
      .ans_mask            (ans_mask),
      .err_valid           (err_valid),
      .err_mshr            (err_mshr),
      .err_mask            (err_mask),
      .wdone_valid         (wdone_valid),
      .wdone_mshr          (wdone_mshr),
      .abort_now           (abort_now),
      .walk_index          (walk_index_reg),
      .alloc_index         (alloc_index),
      .waiter_slot         (waiter_slot),
      .b_valid             (b_valid),
      .c_valid             (c_valid),
      .c_fail              (c_fail),
      .c_write             (c_write),
      .c_line              (c_line),
      .c_need              (c_need),
      .c_round             (c_round),
      .resolved_open_index (resolved_open_index),
      .resolved_write_index(resolved_write_index),
      .op_read             (op_read),
      .op_write            (op_write),
      .open_ok             (open_ok),
      .write_ok            (write_ok),
      .write_pending       (write_pending),
      .attach              (attach),
      .widen               (widen),
      .alloc               (alloc),
      .wt_valid            (wt_valid),
      .wt_waiter           (wt_waiter),
      .wt_write            (wt_write),
      .wt_mshr             (wt_mshr),
      .wt_id               (wt_id),
      .wt_sectors          (wt_sectors),
      .wt_addr             (wt_addr),
      .wt_len              (wt_len),
      .wt_size             (wt_size),
      .wt_burst            (wt_burst),
      .wt_error            (wt_error)
  );

  rk_coalescer_slots #(
      .MSHRS  (MSHRS),
      .WAITERS(WAITERS)
  ) u_slots (
      .clk              (clk),
      .rst_n            (rst_n),
      .valid_vector     (valid_vector),
      .retire_vector    (retire_vector),
      .alloc            (alloc),
      .c_valid          (c_valid),
      .c_fail           (c_fail),
      .srv_read_valid   (srv_read_valid),
      .srv_read_waiter  (srv_read_waiter),
      .srv_read_mshr    (srv_read_mshr),
      .srv_write_valid  (srv_write_valid),
      .srv_write_waiter (srv_write_waiter),
      .srv_write_mshr   (srv_write_mshr),
      .alloc_index      (alloc_index),
      .waiter_slot      (waiter_slot),
      .serve_read_valid (serve_read_valid),
      .serve_read_index (serve_read_index),
      .serve_write_valid(serve_write_valid),
      .serve_write_index(serve_write_index),
      .mshr_free        (mshr_free),
      .waiter_free      (waiter_free)
  );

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
  rk_mshr_table #(
      .MSHRS  (MSHRS),
      .WAITERS(WAITERS)
  ) u_table (
      .clk              (clk),
      .rst_n            (rst_n),
      .lookup_line      (in_line),
      .open_match       (open_match),
      .write_match      (write_match),
      .valid_vector     (valid_vector),
      .issue_ready      (issue_ready),
      .retire_vector    (retire_vector),
      .open_index       (resolved_open_index),
      .open_valid       (open_valid),
      .open_open        (open_open),
      .open_has_waiter  (open_has_waiter),
      .open_requested   (open_requested),
      .open_pending     (open_pending),
      .open_last        (open_last),
      .open_answered    (open_answered),
      .write_index      (resolved_write_index),
      .write_valid      (write_valid),
      .write_latest     (write_latest),
      .write_done       (write_done),
      .pick_index       (pick_index),
      .pick_pending     (pick_pending),
      .pick_line        (pick_line),
      .pick_sent        (pick_sent),
      .send_index       (send_index),
      .send_line        (send_line),
      .walk_index       (walk_index_reg),
      .walk_valid       (walk_valid),
      .walk_write       (walk_write),
      .walk_abort       (walk_abort),
      .answer_index     (ans_mshr),
      .answer_needed    (answer_needed),
      .alloc_valid      (alloc),
      .alloc_index      (alloc_index),
      .alloc_write      (c_write),
      .alloc_line       (c_line),
      .alloc_request    (c_write ? {MASK_W{1'b0}} : c_round),
      .alloc_need       (c_need),
      .alloc_held       (!c_write && write_pending),
      .alloc_hold_index (resolved_write_index),
      .attach_valid     (attach),
      .attach_index     (resolved_open_index),
      .attach_widen     (widen),
      .attach_round     (c_round),
      .attach_need      (c_need),
      .close_valid      ((op_write || (op_read && !attach)) && open_ok),
      .close_index      (resolved_open_index),
      .unlatest_valid   (op_write && write_ok),
      .unlatest_index   (resolved_write_index),
      .issue_valid      (issue_valid),
      .issue_index      (pick_index),
      .send_valid       (send_valid),
      .answer_valid     (ans_valid),
      .answer_mask      (ans_mask),
      .error_valid      (err_valid),
      .error_index      (err_mshr),
      .error_mask       (err_mask),
      .done_valid       (wdone_valid),
      .done_index       (wdone_mshr),
      .serve_read_valid (serve_read_valid),
      .serve_read_index (serve_read_index),
      .serve_write_valid(serve_write_valid),
      .serve_write_index(serve_write_index),
      .abort_valid      (abort_now),
      .abort_write      (walk_write),
      .link_down        (link_down),
      .flush_active     (flush_active_reg),
      .flush_line       (flush_line_reg),
      .flush_size       (flush_size_reg),
      .flush_marked     (flush_marked)
  );

  // ReadSectors issue
  rk_req_issue #(
      .MSHRS(MSHRS)
  ) u_req_issue (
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
  rk_write_buffer #(
      .MSHRS(MSHRS)
  ) u_write_buffer (
      .clk          (clk),
      .rst_n        (rst_n),
      .intake_enable(intake_enable),
      .send_enable  (issue_enable),
      .s_desc_valid (aw_take),
      .s_desc_ready (desc_ready),
      .s_desc_offset(s_axi_awaddr[OFFSET_W-1:0]),
      .s_desc_len   (s_axi_awlen),
      .s_desc_size  (s_axi_awsize),
      .s_desc_burst (s_axi_awburst),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .order_valid  (op_write),
      .order_index  (alloc_index),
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

  assign abort_valid            = abort_valid_reg;
  assign abort_mshr             = abort_mshr_reg;
  assign stat_read              = stat_read_reg;
  assign stat_read_merged       = stat_merged_reg;
  assign stat_write             = stat_write_reg;
  assign stat_sectors_discarded = stat_discarded_reg;
  assign mshr_count             = ALL_MSHRS - mshr_free;

  wire unused_ok = &{1'b0, wdone_error};

endmodule
