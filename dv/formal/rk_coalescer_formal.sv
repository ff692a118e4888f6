// Request coalescer on two lines, with models of the host and the
// distributor
`include "rk_defs.vh"

// Delivery, request, retire, epoch, flush and link-down rules, one bit each,
// left out of the cover jobs
`ifndef COALESCER_RULES
`ifdef COVER
`define COALESCER_RULES 6'b000000
`else
`define COALESCER_RULES 6'b111111
`endif
`endif

module rk_coalescer_formal #(
    parameter MSHRS      = 4,
    parameter WAITERS    = 4,
    parameter HOST_SLOTS = 2,
    parameter FLUSH      = 0,
    parameter LINK       = 0,
    parameter TRAFFIC    = 0,
    parameter DOWN_BY    = 0,
    parameter RETURN     = 0
) (
    input logic clk,
    input logic rst_n,

    input logic [     `RK_GRANULE_W-1:0] granule,
    input logic                          arvalid,
    input logic                          arid,
    input logic                          ar_line,
    input logic [ `RK_LINE_OFFSET_W-1:0] ar_offset,
    input logic                          arlen,
    input logic [    `RK_AXI_SIZE_W-1:0] arsize,
    input logic [   `RK_AXI_BURST_W-1:0] arburst,
    input logic                          awvalid,
    input logic                          awid,
    input logic                          aw_line,
    input logic [ `RK_LINE_OFFSET_W-1:0] aw_offset,
    input logic [    `RK_AXI_SIZE_W-1:0] awsize,
    input logic [   `RK_AXI_BURST_W-1:0] awburst,
    input logic                          wvalid,
    input logic                          req_ready,
    input logic                          wrt_ready,
    input logic                          ans_offer,
    input logic [$clog2(HOST_SLOTS)-1:0] ans_slot,
    input logic                          ans_error,
    input logic                          err_offer,
    input logic [$clog2(HOST_SLOTS)-1:0] err_slot,
    input logic                          wdone_offer,
    input logic [     $clog2(MSHRS)-1:0] wdone_mshr,
    input logic                          wdone_error,
    input logic                          srv_read_valid,
    input logic [   $clog2(WAITERS)-1:0] srv_read_waiter,
    input logic                          srv_write_valid,
    input logic [   $clog2(WAITERS)-1:0] srv_write_waiter,
    input logic                          track,
    input logic                          flush_offer,
    input logic                          flush_page,
    input logic                          flush_big,
    input logic                          flush_release,
    input logic                          link_state
);

  localparam logic [5:0] RULES = `COALESCER_RULES;
  localparam INDEX_W = $clog2(MSHRS);
  localparam WAITER_W = $clog2(WAITERS);
  localparam SLOT_INDEX_W = $clog2(HOST_SLOTS);
  localparam MASK_W = `RK_MASK_W;
  localparam LINE_W = `RK_LINE_ADDR_W;
  localparam COUNT_W = `RK_OUTSTANDING_W + 1;

  // The flush job puts its two lines on different 4 KB pages of one 64 KB
  // page. Answers received before a link_down reach the coalescer at most
  // LATE_CYCLES after it. The link port takes every packet while the link
  // is down, so the walk starts 16 cycles after link_down and is over
  // WALK_BOUND cycles after it.
  localparam LINE_BIT = FLUSH ? (`RK_PAGE_OFFSET_W - `RK_LINE_OFFSET_W) : 0;
  localparam LATE_CYCLES = 15;
  localparam WALK_BOUND = 17 + MSHRS;
  localparam SINCE_W = 6;

  logic [    `RK_GRANULE_W-1:0] cfg_granule;
  logic                         m_req_valid;
  logic                         m_req_ready;
  logic                         m_wrt_ready;
  logic [       `RK_SLOT_W-1:0] m_req_header;
  logic                         arready;
  logic                         awready;
  logic                         wready;
  logic [   `RK_AXI_ADDR_W-1:0] araddr;
  logic [   `RK_AXI_ADDR_W-1:0] awaddr;
  logic                         m_wrt_valid;
  logic [       `RK_SLOT_W-1:0] m_wrt_header;
  logic [    `RK_PAYLOAD_W-1:0] m_wrt_data;
  logic [ `RK_SLOT_COUNT_W-1:0] m_wrt_count;
  logic                         m_wrt_last;
  logic                         s_flush_ready;
  logic                         m_flush_drained;
  logic                         wt_valid;
  logic [         WAITER_W-1:0] wt_waiter;
  logic                         wt_write;
  logic [          INDEX_W-1:0] wt_mshr;
  logic                         wt_id;
  logic [           MASK_W-1:0] wt_sectors;
  logic [`RK_LINE_OFFSET_W-1:0] wt_addr;
  logic [    `RK_AXI_LEN_W-1:0] wt_len;
  logic [   `RK_AXI_SIZE_W-1:0] wt_size;
  logic [  `RK_AXI_BURST_W-1:0] wt_burst;
  logic                         wt_error;
  logic                         ans_valid;
  logic [          INDEX_W-1:0] ans_mshr;
  logic [           MASK_W-1:0] ans_mask;
  logic                         err_valid;
  logic [          INDEX_W-1:0] err_mshr;
  logic [           MASK_W-1:0] err_mask;
  logic                         wdone_valid;
  logic [          INDEX_W-1:0] srv_read_mshr;
  logic [          INDEX_W-1:0] srv_write_mshr;
  logic                         abort_valid;
  logic [          INDEX_W-1:0] abort_mshr;
  logic                         stat_read;
  logic                         stat_read_merged;
  logic                         stat_followup;
  logic                         stat_write;
  logic [                  3:0] stat_sectors_discarded;
  logic [            INDEX_W:0] mshr_count;
  logic                         started_reg = 1'b0;

  logic                         link_up;
  logic                         link_down;
  logic                         link_was_up_reg;
  logic                         s_flush_valid;
  logic [           LINE_W-1:0] s_flush_line;
  logic                         s_flush_size;
  logic                         s_flush_release;

  // Reads are one or two beats and writes one beat, on two lines. Without
  // LINK the link stays up, and without FLUSH no page is flushed.
  assign araddr = (`RK_AXI_ADDR_W'(ar_line) << (`RK_LINE_OFFSET_W + LINE_BIT)) |
      `RK_AXI_ADDR_W'(ar_offset);
  assign awaddr = (`RK_AXI_ADDR_W'(aw_line) << (`RK_LINE_OFFSET_W + LINE_BIT)) |
      `RK_AXI_ADDR_W'(aw_offset);

  // Link down pulses in the first cycle the link is down, as the link port
  // drives it
  assign link_up = LINK ? link_state : 1'b1;
  assign link_down = started_reg && link_was_up_reg && !link_up;

  always_ff @(posedge clk) begin
    link_was_up_reg <= !started_reg || link_up;
  end

  // Flush of the page of either line, or of the 64 KB page of both
  assign s_flush_valid   = FLUSH ? flush_offer : 1'b0;
  assign s_flush_line    = flush_page ? (LINE_W'(1) << LINE_BIT) : '0;
  assign s_flush_size    = flush_big;
  assign s_flush_release = FLUSH ? flush_release : 1'b0;

  rk_coalescer #(
      .MSHRS   (MSHRS),
      .WAITERS (WAITERS),
      .AXI_ID_W(1)
  ) u_coal (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_axi_arid            (arid),
      .s_axi_araddr          (araddr),
      .s_axi_arlen           (`RK_AXI_LEN_W'(arlen)),
      .s_axi_arsize          (arsize),
      .s_axi_arburst         (arburst),
      .s_axi_arvalid         (arvalid),
      .s_axi_arready         (arready),
      .s_axi_awid            (awid),
      .s_axi_awaddr          (awaddr),
      .s_axi_awlen           ('0),
      .s_axi_awsize          (awsize),
      .s_axi_awburst         (awburst),
      .s_axi_awvalid         (awvalid),
      .s_axi_awready         (awready),
      .s_axi_wdata           ('0),
      .s_axi_wstrb           ('1),
      .s_axi_wlast           (1'b1),
      .s_axi_wvalid          (wvalid),
      .s_axi_wready          (wready),
      .m_req_valid           (m_req_valid),
      .m_req_ready           (m_req_ready),
      .m_req_header          (m_req_header),
      .m_wrt_valid           (m_wrt_valid),
      .m_wrt_ready           (m_wrt_ready),
      .m_wrt_header          (m_wrt_header),
      .m_wrt_data            (m_wrt_data),
      .m_wrt_count           (m_wrt_count),
      .m_wrt_last            (m_wrt_last),
      .link_up               (link_up),
      .link_down             (link_down),
      .cfg_granule           (cfg_granule),
      .s_flush_valid         (s_flush_valid),
      .s_flush_ready         (s_flush_ready),
      .s_flush_line          (s_flush_line),
      .s_flush_size          (s_flush_size),
      .m_flush_drained       (m_flush_drained),
      .s_flush_release       (s_flush_release),
      .wt_valid              (wt_valid),
      .wt_waiter             (wt_waiter),
      .wt_write              (wt_write),
      .wt_mshr               (wt_mshr),
      .wt_id                 (wt_id),
      .wt_sectors            (wt_sectors),
      .wt_addr               (wt_addr),
      .wt_len                (wt_len),
      .wt_size               (wt_size),
      .wt_burst              (wt_burst),
      .wt_error              (wt_error),
      .ans_valid             (ans_valid),
      .ans_mshr              (ans_mshr),
      .ans_mask              (ans_mask),
      .ans_error             (ans_error),
      .err_valid             (err_valid),
      .err_mshr              (err_mshr),
      .err_mask              (err_mask),
      .wdone_valid           (wdone_valid),
      .wdone_mshr            (wdone_mshr),
      .wdone_error           (wdone_error),
      .srv_read_valid        (srv_read_valid),
      .srv_read_waiter       (srv_read_waiter),
      .srv_read_mshr         (srv_read_mshr),
      .srv_write_valid       (srv_write_valid),
      .srv_write_waiter      (srv_write_waiter),
      .srv_write_mshr        (srv_write_mshr),
      .abort_valid           (abort_valid),
      .abort_mshr            (abort_mshr),
      .stat_read             (stat_read),
      .stat_read_merged      (stat_read_merged),
      .stat_followup         (stat_followup),
      .stat_write            (stat_write),
      .stat_sectors_discarded(stat_sectors_discarded),
      .mshr_count            (mshr_count)
  );

  defparam u_coal.u_req_issue.GROUP_W = 1; defparam u_coal.u_slots.GROUPS = 2;

  // Reset in the first cycle only
  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_reg);
  end

  // Granule set at reset
  always_ff @(posedge clk) begin
    if (!started_reg) begin
      cfg_granule <= granule;
    end
  end

  // Table state
  logic [  MSHRS-1:0] valid;
  logic [  MSHRS-1:0] write;
  logic [  MSHRS-1:0] retire;
  logic               alloc_valid;
  logic [INDEX_W-1:0] alloc_index;

  assign valid       = u_coal.u_table.valid_reg;
  assign write       = u_coal.u_table.write_reg;
  assign retire      = u_coal.u_table.retire_vector;
  assign alloc_valid = u_coal.u_table.alloc_valid;
  assign alloc_index = u_coal.u_table.alloc_index;

  // AR and AW held with their payload until taken
  logic        ar_held_reg;
  logic        aw_held_reg;
  logic [13:0] ar_payload_reg;
  logic [12:0] aw_payload_reg;

  always_ff @(posedge clk) begin
    ar_held_reg    <= rst_n && arvalid && !arready;
    aw_held_reg    <= rst_n && awvalid && !awready;
    ar_payload_reg <= {arid, ar_line, ar_offset, arlen, arsize, arburst};
    aw_payload_reg <= {awid, aw_line, aw_offset, awsize, awburst};
  end

`ifdef COVER
  // Single-sector bursts at a 16-byte granule, and no writes with LINK, keep
  // the cover search short
  always_comb begin
    if (started_reg) begin
      assume (arburst == `RK_AXI_BURST_INCR && arsize == 3'd4 && !arlen && ar_offset[3:0] == '0);
      assume (awburst == `RK_AXI_BURST_INCR && awsize == 3'd4 && aw_offset[3:0] == '0);
      assume (!arid && !awid && cfg_granule == `RK_GRANULE_16);
      if (LINK) begin
        assume (!awvalid && !wvalid);
      end
    end
  end
`endif

  // With TRAFFIC set, new AR and AW start only in cycles 1 to TRAFFIC. With
  // LINK the link goes down exactly once, at the latest in cycle DOWN_BY, and
  // stays down, and no AR or AW starts after that.
  //
  // With RETURN set the link may come back up from the second cycle after
  // link_down and go down once more, every read is of one sector and there
  // are no writes. Up to RETURN reads start while the link is up after its
  // return.
  logic [5:0] step_reg;
  logic       link_went_down_reg;
  logic       link_went_twice_reg;
  logic       link_down_last_reg;
  logic       link_returned_reg;
  logic [1:0] returned_reads_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_reg            <= '0;
      link_went_down_reg  <= 1'b0;
      link_went_twice_reg <= 1'b0;
      link_down_last_reg  <= 1'b0;
      link_returned_reg   <= 1'b0;
      returned_reads_reg  <= '0;
    end else begin
      if (step_reg != '1) begin
        step_reg <= step_reg + 1'b1;
      end
      if (link_down) begin
        link_went_down_reg  <= 1'b1;
        link_went_twice_reg <= link_went_down_reg;
      end
      link_down_last_reg <= link_down;
      if (link_went_down_reg && link_up) begin
        link_returned_reg <= 1'b1;
      end
      if (link_returned_reg && arvalid && arready) begin
        returned_reads_reg <= returned_reads_reg + 1'b1;
      end
    end
  end

  wire traffic_open = step_reg < 6'(TRAFFIC) && !link_went_down_reg;
  wire read_open = traffic_open ||
      (link_returned_reg && link_up && returned_reads_reg < 2'(RETURN));

  always_comb begin
    if (started_reg && TRAFFIC != 0 && !read_open) begin
      assume (!arvalid || ar_held_reg);
    end
    if (started_reg && RETURN) begin
      assume (!arvalid || (arburst == `RK_AXI_BURST_INCR && arsize == 3'd4 && !arlen &&
                           ar_offset[3:0] == '0));
      assume (!awvalid && !wvalid);
    end
    if (started_reg && TRAFFIC != 0 && !traffic_open) begin
      assume (!awvalid || aw_held_reg);
    end
    if (started_reg && LINK && DOWN_BY != 0) begin
      if (RETURN) begin
        assume (!(link_went_twice_reg && link_down));
        assume (!(link_down_last_reg && link_up));
      end else begin
        assume (!(link_went_down_reg && link_down));
        assume (!link_went_down_reg || !link_up);
      end
      if (step_reg >= 6'(DOWN_BY - 1)) begin
        assume (link_went_down_reg || link_down);
      end
    end
  end

  always_comb begin
    if (started_reg && ar_held_reg) begin
      assume (arvalid && {arid, ar_line, ar_offset, arlen, arsize, arburst} == ar_payload_reg);
    end
    if (started_reg && aw_held_reg) begin
      assume (awvalid && {awid, aw_line, aw_offset, awsize, awburst} == aw_payload_reg);
    end
  end

  // Maintenance engine: a flush held until taken, pages aligned to their
  // size, and the release only once drained
  logic       flush_held_reg;
  logic [1:0] flush_payload_reg;

  always_ff @(posedge clk) begin
    flush_held_reg    <= rst_n && s_flush_valid && !s_flush_ready;
    flush_payload_reg <= {flush_page, flush_big};
  end

  always_comb begin
    if (started_reg) begin
      assume (!(flush_big && flush_page));
      if (flush_held_reg) begin
        assume (s_flush_valid && {flush_page, flush_big} == flush_payload_reg);
      end
      if (s_flush_release) begin
        assume (m_flush_drained);
      end
    end
  end

  // Cycles since the last link_down, saturating; the reset value stands for
  // no link_down yet
  logic [SINCE_W-1:0] since_down_reg;
  logic               late_open;
  logic               late_last;
  logic               walk_idle;

  assign late_open = since_down_reg <= SINCE_W'(LATE_CYCLES);
  assign late_last = since_down_reg == SINCE_W'(LATE_CYCLES);
  assign walk_idle = !u_coal.walk_pending_reg && !u_coal.walk_active_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_down_reg <= '1;
    end else if (link_down) begin
      since_down_reg <= SINCE_W'(1);
    end else if (since_down_reg != '1) begin
      since_down_reg <= since_down_reg + 1'b1;
    end
  end

  // The walk has visited the last MSHR since the last link_down, and its
  // aborts have reached the counts
  logic walk_last_reg;
  logic walk_aborted_reg;
  logic walk_done_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || link_down) begin
      walk_last_reg    <= 1'b0;
      walk_aborted_reg <= 1'b0;
      walk_done_reg    <= 1'b0;
    end else begin
      walk_last_reg    <= u_coal.walk_active_reg && u_coal.walk_index_reg == INDEX_W'(MSHRS - 1);
      walk_aborted_reg <= walk_last_reg;
      walk_done_reg    <= walk_done_reg || walk_aborted_reg;
    end
  end

  // Line of the operation at the waiter output
  logic [LINE_W-1:0] wt_line_reg;

  always_ff @(posedge clk) begin
    wt_line_reg <= u_coal.u_table.alloc_line;
  end

  // WriteDone once for every WriteSectors that has left. While the link is
  // down the link port takes every packet and drops it, and a WriteDone
  // received before link_down comes at the latest LATE_CYCLES after it.
  logic [  MSHRS-1:0] wrt_waiting_reg;
  logic [  MSHRS-1:0] wrt_old_reg;
  logic               wrt_take;
  logic [INDEX_W-1:0] wrt_mshr;

  assign m_wrt_ready = link_up ? wrt_ready : 1'b1;
  assign wrt_take = m_wrt_valid && m_wrt_ready && m_wrt_last;
  assign wrt_mshr = m_wrt_header[`RK_HDR_TAG] & INDEX_W'('1);
  assign wdone_valid = wdone_offer && wrt_waiting_reg[wdone_mshr] &&
      (!wrt_old_reg[wdone_mshr] || late_open);

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < MSHRS; entry++) begin
      if (!rst_n) begin
        wrt_waiting_reg[entry] <= 1'b0;
      end else if (wrt_take && link_up && int'(wrt_mshr) == entry) begin
        wrt_waiting_reg[entry] <= 1'b1;
        wrt_old_reg[entry]     <= 1'b0;
      end else if (wdone_valid && int'(wdone_mshr) == entry) begin
        wrt_waiting_reg[entry] <= 1'b0;
      end else if (link_down) begin
        wrt_old_reg[entry] <= 1'b1;
      end else if (late_last && wrt_old_reg[entry]) begin
        wrt_waiting_reg[entry] <= 1'b0;
      end
    end
  end

  // Host: HOST_SLOTS ReadSectors held, each answered once in any order with
  // its own mask, by a ReadData on ans_* or a ReadError on err_*. Two slots
  // may be answered in one cycle, one on each port, also for one MSHR. The
  // slots held at link_down are old: they may still be answered for
  // LATE_CYCLES and are then lost.
  logic [  HOST_SLOTS-1:0] host_valid_reg;
  logic [  HOST_SLOTS-1:0] host_old_reg;
  logic [     INDEX_W-1:0] host_mshr_reg  [HOST_SLOTS];
  logic [      MASK_W-1:0] host_mask_reg  [HOST_SLOTS];
  logic                    req_take;
  logic                    req_kept;
  logic [     INDEX_W-1:0] req_mshr;
  logic [      MASK_W-1:0] req_mask;
  logic [SLOT_INDEX_W-1:0] host_free_slot;

  assign m_req_ready = link_up ? (req_ready && (host_valid_reg != '1)) : 1'b1;
  assign req_take = m_req_valid && m_req_ready;
  assign req_kept = req_take && link_up;
  assign req_mshr = m_req_header[`RK_HDR_TAG] & INDEX_W'('1);
  assign req_mask = m_req_header[`RK_HDR_MASK];
  assign ans_valid = ans_offer && host_valid_reg[ans_slot] &&
      (!host_old_reg[ans_slot] || late_open);
  assign ans_mshr = host_mshr_reg[ans_slot];
  assign ans_mask = host_mask_reg[ans_slot];
  assign err_valid = err_offer && host_valid_reg[err_slot] &&
      (!host_old_reg[err_slot] || late_open) && !(ans_valid && ans_slot == err_slot);
  assign err_mshr = host_mshr_reg[err_slot];
  assign err_mask = host_mask_reg[err_slot];

  // Sectors of an MSHR answered on either port in this cycle
  function automatic logic [MASK_W-1:0] answered(input logic [INDEX_W-1:0] mshr);
    return ((ans_valid && ans_mshr == mshr) ? ans_mask : '0) |
        ((err_valid && err_mshr == mshr) ? err_mask : '0);
  endfunction

  always_comb begin
    host_free_slot = '0;
    for (int slot = HOST_SLOTS - 1; slot >= 0; slot--) begin
      if (!host_valid_reg[slot]) begin
        host_free_slot = SLOT_INDEX_W'(slot);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_valid_reg <= '0;
    end else begin
      if (link_down) begin
        host_old_reg <= host_valid_reg;
      end else if (late_last) begin
        host_valid_reg <= host_valid_reg & ~host_old_reg;
      end
      if (ans_valid) begin
        host_valid_reg[ans_slot] <= 1'b0;
      end
      if (err_valid) begin
        host_valid_reg[err_slot] <= 1'b0;
      end
      if (req_kept) begin
        host_valid_reg[host_free_slot] <= 1'b1;
        host_old_reg[host_free_slot]   <= 1'b0;
        host_mshr_reg[host_free_slot]  <= req_mshr;
        host_mask_reg[host_free_slot]  <= req_mask;
      end
    end
  end

  // Distributor: a waiter slot is served once, a read on the read path and
  // a write on the write path, both possibly in one cycle. A write is served
  // only after its WriteDone or abort, the followed read only once all its
  // sectors have come or its MSHR was aborted. With LINK or FLUSH every read
  // waits so.
  logic [ WAITERS-1:0] busy_reg;
  logic [ INDEX_W-1:0] waiter_mshr_reg    [WAITERS];
  logic [ WAITERS-1:0] waiter_write_reg;
  logic [ WAITERS-1:0] waiter_error_reg;
  logic [ WAITERS-1:0] waiter_done_reg;
  logic [  MASK_W-1:0] waiter_need_reg    [WAITERS];
  logic [  MASK_W-1:0] waiter_got_reg     [WAITERS];
  logic [ WAITERS-1:0] waiter_aborted_reg;
  logic [ WAITERS-1:0] waiter_page_reg;
  logic [ WAITERS-1:0] waiter_complete;
  logic                following_reg;
  logic                followed_reg;
  logic                follow_aborted_reg;
  logic                follow_old_reg;
  logic [WAITER_W-1:0] follow_waiter_reg;
  logic [ INDEX_W-1:0] follow_mshr_reg;
  logic [  MASK_W-1:0] follow_need_reg;
  logic [  MASK_W-1:0] follow_got_reg;
  logic                follow_start;
  logic                follow_answer;
  logic [  MASK_W-1:0] follow_now;
  logic                follow_serve;
  logic [  MASK_W-1:0] follow_missing;

  assign srv_read_mshr = waiter_mshr_reg[srv_read_waiter];
  assign srv_write_mshr = waiter_mshr_reg[srv_write_waiter];
  assign follow_start = !following_reg && !followed_reg && track && wt_valid && !wt_write &&
      !wt_error;
  assign follow_now = answered(follow_mshr_reg);
  assign follow_answer = following_reg && follow_now != '0;
  assign follow_serve = following_reg && srv_read_valid && srv_read_waiter == follow_waiter_reg;
  assign follow_missing = follow_need_reg & ~follow_got_reg;

  // A slot taken again gets its sectors from the attach alone. Two writes of
  // one slot in a cycle made the trace simulation after a cover hang.
  logic [WAITERS-1:0] retaken;

  assign retaken = wt_valid ? (WAITERS'(1) << wt_waiter) : '0;

  always_comb begin
    for (int waiter = 0; waiter < WAITERS; waiter++) begin
      waiter_complete[waiter] = (waiter_need_reg[waiter] & ~waiter_got_reg[waiter]) == '0 ||
          waiter_aborted_reg[waiter];
    end
  end

  always_comb begin
    if (started_reg && srv_read_valid) begin
      assume (busy_reg[srv_read_waiter] && !waiter_write_reg[srv_read_waiter]);
      if (LINK || FLUSH) begin
        assume (waiter_error_reg[srv_read_waiter] || waiter_complete[srv_read_waiter]);
      end
      if (following_reg && srv_read_waiter == follow_waiter_reg) begin
        assume (follow_missing == '0 || follow_aborted_reg);
      end
    end
    if (started_reg && srv_write_valid) begin
      assume (busy_reg[srv_write_waiter] && waiter_write_reg[srv_write_waiter]);
      assume (waiter_error_reg[srv_write_waiter] || waiter_done_reg[srv_write_waiter]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_reg      <= '0;
      following_reg <= 1'b0;
      followed_reg  <= 1'b0;
    end else begin
      for (int waiter = 0; waiter < WAITERS; waiter++) begin
        if (wdone_valid && waiter_mshr_reg[waiter] == wdone_mshr) begin
          waiter_done_reg[waiter] <= 1'b1;
        end
        if (!retaken[waiter] && answered(waiter_mshr_reg[waiter]) != '0) begin
          waiter_got_reg[waiter] <= waiter_got_reg[waiter] |
              (answered(waiter_mshr_reg[waiter]) & waiter_need_reg[waiter]);
        end
        if (abort_valid && waiter_mshr_reg[waiter] == abort_mshr) begin
          waiter_done_reg[waiter]    <= 1'b1;
          waiter_aborted_reg[waiter] <= 1'b1;
        end
      end
      if (srv_read_valid) begin
        busy_reg[srv_read_waiter] <= 1'b0;
      end
      if (srv_write_valid) begin
        busy_reg[srv_write_waiter] <= 1'b0;
      end
      if (wt_valid) begin
        busy_reg[wt_waiter]           <= 1'b1;
        waiter_mshr_reg[wt_waiter]    <= wt_mshr;
        waiter_write_reg[wt_waiter]   <= wt_write;
        waiter_error_reg[wt_waiter]   <= wt_error;
        waiter_done_reg[wt_waiter]    <= 1'b0;
        waiter_need_reg[wt_waiter]    <= wt_write ? '0 : wt_sectors;
        waiter_got_reg[wt_waiter]     <= answered(wt_mshr) & wt_sectors;
        waiter_aborted_reg[wt_waiter] <= 1'b0;
        waiter_page_reg[wt_waiter]    <= wt_line_reg[LINE_BIT];
      end
      if (follow_start) begin
        following_reg      <= 1'b1;
        followed_reg       <= 1'b1;
        follow_aborted_reg <= 1'b0;
        follow_old_reg     <= link_down;
        follow_waiter_reg  <= wt_waiter;
        follow_mshr_reg    <= wt_mshr;
        follow_need_reg    <= wt_sectors;
        follow_got_reg     <= answered(wt_mshr) & wt_sectors;
      end else begin
        if (follow_answer) begin
          follow_got_reg <= follow_got_reg | (follow_now & follow_need_reg);
        end
        if (following_reg && abort_valid && abort_mshr == follow_mshr_reg) begin
          follow_aborted_reg <= 1'b1;
        end
        if (link_down) begin
          follow_old_reg <= 1'b1;
        end
        if (follow_serve) begin
          following_reg <= 1'b0;
        end
      end
    end
  end

  // Port counts of every MSHR since its allocation; an abort answers every
  // request of its MSHR
  logic [ MASK_W-1:0] asked_reg        [MSHRS];
  logic [COUNT_W-1:0] outstanding_reg  [MSHRS];
  logic [COUNT_W-1:0] waiting_reg      [MSHRS];
  logic [  MSHRS-1:0] before_write_reg;
  logic [  MSHRS-1:0] behind_reg       [MSHRS];
  logic [  MSHRS-1:0] aborted_reg;
  logic [  MSHRS-1:0] owed_at_down_reg;
  logic               write_op;
  logic               read_alloc;

  assign write_op   = wt_valid && wt_write && !wt_error;
  assign read_alloc = alloc_valid && !u_coal.u_table.alloc_write;

  // Newest write of each line and whether its WriteDone or abort has come.
  // The host performs the writes of a line in AW order, so a read need wait
  // only for the newest one.
  logic [        1:0] newest_valid_reg;
  logic [INDEX_W-1:0] newest_index_reg [2];
  logic               alloc_line;
  logic [  MSHRS-1:0] write_open;

  assign alloc_line = u_coal.u_table.alloc_line[LINE_BIT];

  always_comb begin
    write_open = '0;
    if (newest_valid_reg[alloc_line] &&
        !(wdone_valid && wdone_mshr == newest_index_reg[alloc_line]) &&
        !(abort_valid && abort_mshr == newest_index_reg[alloc_line])) begin
      write_open[newest_index_reg[alloc_line]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int line = 0; line < 2; line++) begin
      if (!rst_n) begin
        newest_valid_reg[line] <= 1'b0;
      end else if (alloc_valid && !read_alloc && int'(alloc_line) == line) begin
        newest_valid_reg[line] <= 1'b1;
        newest_index_reg[line] <= alloc_index;
      end else if ((wdone_valid && wdone_mshr == newest_index_reg[line]) ||
                   (abort_valid && abort_mshr == newest_index_reg[line])) begin
        newest_valid_reg[line] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < MSHRS; entry++) begin
      if (!rst_n) begin
        asked_reg[entry]        <= '0;
        outstanding_reg[entry]  <= '0;
        waiting_reg[entry]      <= '0;
        before_write_reg[entry] <= 1'b0;
        behind_reg[entry]       <= '0;
        aborted_reg[entry]      <= 1'b0;
        owed_at_down_reg[entry] <= 1'b0;
      end else begin
        if (link_down) begin
          owed_at_down_reg[entry] <= valid[entry] && u_coal.u_table.busy[entry];
        end
        if (alloc_valid && int'(alloc_index) == entry) begin
          asked_reg[entry]        <= '0;
          before_write_reg[entry] <= 1'b0;
          behind_reg[entry]       <= read_alloc ? write_open : '0;
          aborted_reg[entry]      <= 1'b0;
          owed_at_down_reg[entry] <= 1'b0;
        end else begin
          if (req_take && int'(req_mshr) == entry) begin
            asked_reg[entry] <= asked_reg[entry] | req_mask;
          end
          if (write_op && valid[entry] && !write[entry] &&
              u_coal.u_table.line_reg[entry] == wt_line_reg) begin
            before_write_reg[entry] <= 1'b1;
          end
          if (wdone_valid) begin
            behind_reg[entry][wdone_mshr] <= 1'b0;
          end
          if (abort_valid) begin
            behind_reg[entry][abort_mshr] <= 1'b0;
          end
          if (abort_valid && int'(abort_mshr) == entry) begin
            aborted_reg[entry] <= 1'b1;
          end
        end
        if (abort_valid && int'(abort_mshr) == entry) begin
          outstanding_reg[entry] <= '0;
        end else begin
          outstanding_reg[entry] <= outstanding_reg[entry] +
              COUNT_W'((req_take && int'(req_mshr) == entry) ||
                       (wrt_take && int'(wrt_mshr) == entry)) -
              COUNT_W'((ans_valid && int'(ans_mshr) == entry) ||
                       (wdone_valid && int'(wdone_mshr) == entry)) -
              COUNT_W'(err_valid && int'(err_mshr) == entry);
        end
        waiting_reg[entry] <= waiting_reg[entry] +
            COUNT_W'(wt_valid && !wt_error && int'(wt_mshr) == entry) -
            COUNT_W'(srv_read_valid && !waiter_error_reg[srv_read_waiter] &&
                     int'(srv_read_mshr) == entry) -
            COUNT_W'(srv_write_valid && !waiter_error_reg[srv_write_waiter] &&
                     int'(srv_write_mshr) == entry);
      end
    end
  end

  // Page under flush, and the reads taken that have not yet reached the
  // waiter output, per line
  logic       page_active_reg;
  logic       page_line_reg;
  logic       page_big_reg;
  logic [2:0] reads_in_pipe_reg[2];
  logic       ar_take;
  logic       wt_read;

  function automatic logic on_page(input logic line);
    return page_big_reg || line == page_line_reg;
  endfunction

  assign ar_take = arvalid && arready;
  assign wt_read = wt_valid && !wt_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      page_active_reg <= 1'b0;
    end else if (s_flush_valid && s_flush_ready) begin
      page_active_reg <= 1'b1;
      page_line_reg   <= flush_page;
      page_big_reg    <= flush_big;
    end else if (s_flush_release) begin
      page_active_reg <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    for (int line = 0; line < 2; line++) begin
      if (!rst_n) begin
        reads_in_pipe_reg[line] <= '0;
      end else begin
        reads_in_pipe_reg[line] <= reads_in_pipe_reg[line] +
            3'(ar_take && int'(ar_line) == line) -
            3'(wt_read && int'(wt_line_reg[LINE_BIT]) == line);
      end
    end
  end

  // Marks one cycle old
  logic [MSHRS-1:0] marked_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marked_reg <= '0;
    end else begin
      marked_reg <= u_coal.u_table.flush_mark_reg;
    end
  end

  // Rules
  logic checking;
  logic [MASK_W-1:0] on_the_way;
  logic follow_stale;
  logic pipe_clear;
  logic [MSHRS-1:0] page_read_rows;

  assign checking = started_reg && rst_n;
  assign follow_stale = u_coal.u_table.stale_reg[follow_mshr_reg] || follow_aborted_reg;
  assign pipe_clear = reads_in_pipe_reg[page_line_reg] == '0 &&
      (!page_big_reg || reads_in_pipe_reg[!page_line_reg] == '0);

  always_comb begin
    for (int entry = 0; entry < MSHRS; entry++) begin
      page_read_rows[entry] = valid[entry] && !write[entry] &&
          on_page(u_coal.u_table.line_reg[entry][LINE_BIT]);
    end
  end

  always_comb begin
    on_the_way = u_coal.u_table.pending_reg[follow_mshr_reg];
    if (m_req_valid && req_mshr == follow_mshr_reg) begin
      on_the_way = on_the_way | req_mask;
    end
    for (int slot = 0; slot < HOST_SLOTS; slot++) begin
      if (host_valid_reg[slot] && host_mshr_reg[slot] == follow_mshr_reg) begin
        on_the_way = on_the_way | host_mask_reg[slot];
      end
    end
  end

  always_comb begin
    if (checking) begin
      if ((RULES[0] || (LINK && RULES[5])) && follow_answer) begin
        sector_once : assert ((follow_now & follow_got_reg & follow_need_reg) == '0);
      end
      if (RULES[0] && following_reg && !follow_stale) begin
        sector_on_the_way : assert ((follow_missing & ~on_the_way) == '0);
      end
      if (RULES[1] && req_take) begin
        request_once : assert ((req_mask & asked_reg[req_mshr]) == '0);
      end
      if (RULES[2] && wt_valid) begin
        waiter_slot_free : assert (!busy_reg[wt_waiter]);
      end
      if (RULES[3] && wt_valid && !wt_write && !wt_error) begin
        read_not_behind_write : assert (!before_write_reg[wt_mshr]);
      end
      if (RULES[3] && m_req_valid) begin
        read_after_write_done : assert (behind_reg[req_mshr] == '0);
      end
      if (FLUSH && RULES[4] && page_active_reg && ar_take) begin
        read_of_page_held : assert (!on_page(ar_line));
      end
      if (FLUSH && RULES[4] && u_coal.attach) begin
        no_join_after_mark : assert (!marked_reg[u_coal.resolved_open_index]);
      end
      if (FLUSH && RULES[4] && m_flush_drained) begin
        drained_reads_in_pipe : assert (pipe_clear);
      end
      if (LINK && RULES[5] && abort_valid) begin
        abort_once : assert (!aborted_reg[abort_mshr]);
      end
      if (LINK && RULES[5] && ans_valid) begin
        answer_not_after_abort : assert (!aborted_reg[ans_mshr]);
      end
      if (LINK && RULES[5] && err_valid) begin
        error_not_after_abort : assert (!aborted_reg[err_mshr]);
      end
      if (LINK && RULES[5] && wdone_valid) begin
        done_not_after_abort : assert (!aborted_reg[wdone_mshr]);
      end
      if (LINK && RULES[5] && since_down_reg >= SINCE_W'(WALK_BOUND)) begin
        walk_in_bound : assert (walk_idle);
      end
      if (LINK && RULES[5] && walk_done_reg && following_reg && follow_old_reg) begin
        answered_after_walk : assert (follow_aborted_reg || follow_missing == '0);
      end
      if (LINK && RETURN && RULES[5] && abort_valid) begin
        abort_only_owed : assert (owed_at_down_reg[abort_mshr]);
      end
      if (LINK && RETURN && RULES[5] && abort_valid && following_reg && !follow_old_reg) begin
        fresh_read_not_aborted : assert (abort_mshr != follow_mshr_reg);
      end
    end
  end

  for (genvar entry = 0; entry < MSHRS; entry++) begin : g_rules
    always_comb begin
      if (RULES[2] && checking && retire[entry]) begin
        retire_served : assert (waiting_reg[entry] == '0);
        retire_answered : assert (outstanding_reg[entry] == '0);
      end
      if (FLUSH && RULES[4] && checking && m_flush_drained) begin
        drained_after_marks : assert (!page_read_rows[entry]);
      end
      if (LINK && RULES[5] && checking && walk_done_reg && owed_at_down_reg[entry]) begin
        nothing_owed_after_walk :
        assert (outstanding_reg[entry] == '0 && !u_coal.u_table.busy[entry]);
      end
    end
  end

  for (genvar waiter = 0; waiter < WAITERS; waiter++) begin : g_waiter_rules
    always_comb begin
      if (checking && busy_reg[waiter] && !waiter_write_reg[waiter] && !waiter_error_reg[waiter]) begin
        if (FLUSH && RULES[4] && m_flush_drained) begin
          drained_after_reads : assert (!on_page(waiter_page_reg[waiter]));
        end
      end
    end
  end

`ifdef COVER
  // Reach
  logic             follow_late_reg;
  logic [MSHRS-1:0] was_behind_reg;
  logic             marked_owed_reg;
  logic             page_read_held_reg;
  logic [      2:0] aborts_reg;
  logic             follow_returned_reg;

  always_ff @(posedge clk) begin
    if (follow_start) begin
      follow_late_reg     <= u_coal.u_table.answered_reg[wt_mshr] != '0;
      follow_returned_reg <= link_returned_reg;
    end
    for (int entry = 0; entry < MSHRS; entry++) begin
      if (alloc_valid && int'(alloc_index) == entry) begin
        was_behind_reg[entry] <= read_alloc && write_open != '0;
      end
    end
    if (!rst_n) begin
      marked_owed_reg    <= 1'b0;
      page_read_held_reg <= 1'b0;
      aborts_reg         <= '0;
    end else begin
      for (int entry = 0; entry < MSHRS; entry++) begin
        if (u_coal.u_table.flush_mark_reg[entry] && outstanding_reg[entry] != '0) begin
          marked_owed_reg <= 1'b1;
        end
      end
      if (page_active_reg && arvalid && !arready && on_page(ar_line)) begin
        page_read_held_reg <= 1'b1;
      end
      if (link_down) begin
        aborts_reg <= '0;
      end else if (abort_valid && aborts_reg != '1) begin
        aborts_reg <= aborts_reg + 1'b1;
      end
    end
  end

  always_comb begin
    if (checking) begin
      if (!FLUSH && !LINK) begin
        followed_served : cover (follow_serve);
        joined_after_answer_served : cover (follow_serve && follow_late_reg);
        followup_sent : cover (stat_followup);
        both_ports_one_mshr : cover (ans_valid && err_valid && ans_mshr == err_mshr);
        held_read_sent : cover (m_req_valid && was_behind_reg[req_mshr]);
        older_read_retired : cover ((retire & before_write_reg) != '0);
      end
      if (FLUSH) begin
        drained_after_answer : cover (m_flush_drained && marked_owed_reg);
        held_read_taken :
        cover (!page_active_reg && page_read_held_reg && ar_take && on_page(ar_line));
      end
      if (LINK && !RETURN) begin
        late_answer : cover (ans_valid && host_old_reg[ans_slot]);
        walk_two_aborts : cover (walk_done_reg && aborts_reg >= 3'd2);
      end
      if (LINK && RETURN) begin
        read_after_return :
        cover (follow_serve && follow_returned_reg && !follow_aborted_reg && follow_missing == '0);
        walk_past_returned_read :
        cover (abort_valid && following_reg && follow_returned_reg && !follow_aborted_reg);
        returned_read_after_abort :
        cover (follow_serve && follow_returned_reg && !follow_aborted_reg && follow_missing == '0 &&
               aborts_reg != '0);
        return_in_walk : cover (link_up && !link_was_up_reg && u_coal.walk_active_reg);
        joined_answered_after_return :
        cover (walk_done_reg && following_reg && follow_old_reg && !follow_aborted_reg &&
               follow_missing == '0 && (outstanding_reg[follow_mshr_reg] != '0 ||
               u_coal.u_table.pending_reg[follow_mshr_reg] != '0));
        second_down : cover (link_down && link_went_down_reg);
      end
    end
  end
`endif

endmodule
