// Host-request handler at a small size, with models of the filter, the GPU
// L1s and GPU memory, following one granted operation of one line
`include "rk_defs.vh"

module rk_host_handler_formal #(
    parameter TRACKERS       = 4,
    parameter WRITE_TRACKERS = 0,
    parameter FILTER_ENTRIES = 16,
    parameter HELPERS        = 1
) (
    input logic clk,
    input logic rst_n,
    input logic link_up,
    input logic link_down,

    input logic                        s_req_valid,
    input logic [    `RK_OPCODE_W-1:0] req_opcode,
    input logic                        req_line,
    input logic                        s_wrt_valid,
    input logic [    `RK_OPCODE_W-1:0] wrt_opcode,
    input logic                        wrt_line,
    input logic [`RK_SLOT_COUNT_W-1:0] s_wrt_count,
    input logic                        s_wrt_last,
    input logic                        m_dat_ready,
    input logic                        m_rsp_ready,
    input logic                        m_hop_ready,
    input logic [`RK_HOP_RESULT_W-1:0] hop_result,
    input logic                        s_wake_valid,
    input logic                        s_wake_set,
    input logic                        m_inval_ready,
    input logic                        s_inval_ack,
    input logic                        m_axi_arready,
    input logic [    `RK_MEM_ID_W-1:0] m_axi_rid,
    input logic [  `RK_AXI_RESP_W-1:0] m_axi_rresp,
    input logic                        m_axi_rvalid,
    input logic                        m_axi_awready,
    input logic                        m_axi_wready,
    input logic [    `RK_MEM_ID_W-1:0] m_axi_bid,
    input logic [  `RK_AXI_RESP_W-1:0] m_axi_bresp,
    input logic                        m_axi_bvalid,
    input logic                        watch_line,
    input logic                        mark
);

  localparam INDEX_W = `RK_HOST_TRACKER_W;
  localparam OUTSTANDING_W = $clog2(TRACKERS + 2);

  // Requests use lines 0 and 1 and carry no data. Every other header field
  // is zero, which loses no ordering.
  logic [`RK_SLOT_W-1:0] s_req_header;
  logic [`RK_SLOT_W-1:0] s_wrt_header;

  always_comb begin
    s_req_header = '0;
    s_req_header[`RK_HDR_OPCODE] = req_opcode;
    s_req_header[`RK_HDR_LINE] = {{(`RK_LINE_ADDR_W - 1) {1'b0}}, req_line};
    s_wrt_header = '0;
    s_wrt_header[`RK_HDR_OPCODE] = wrt_opcode;
    s_wrt_header[`RK_HDR_LINE] = {{(`RK_LINE_ADDR_W - 1) {1'b0}}, wrt_line};
  end

  logic                        s_req_ready;
  logic                        s_wrt_ready;
  logic                        m_dat_valid;
  logic                        m_dat_last;
  logic                        m_rsp_valid;
  logic                        m_hop_valid;
  logic [         INDEX_W-1:0] m_hop_tracker;
  logic [ `RK_LINE_ADDR_W-1:0] m_hop_line;
  logic                        m_hop_write;
  logic                        s_hop_valid;
  logic [         INDEX_W-1:0] s_hop_tracker;
  logic [`RK_HOP_RESULT_W-1:0] s_hop_result;
  logic [    `RK_MEM_ID_W-1:0] m_axi_awid;
  logic                        m_axi_awvalid;
  logic                        m_axi_wlast;
  logic                        m_axi_wvalid;
  logic [    `RK_MEM_ID_W-1:0] m_axi_arid;
  logic                        m_axi_arvalid;
  logic                        m_inval_valid;
  logic [ `RK_LINE_ADDR_W-1:0] m_inval_line;
  logic                        rlast;

  rk_host_handler #(
      .TRACKERS      (TRACKERS),
      .WRITE_TRACKERS(WRITE_TRACKERS),
      .FILTER_ENTRIES(FILTER_ENTRIES)
  ) u_handler (
      .clk               (clk),
      .rst_n             (rst_n),
      .link_up           (link_up),
      .link_down         (link_down),
      .s_req_valid       (s_req_valid),
      .s_req_ready       (s_req_ready),
      .s_req_header      (s_req_header),
      .s_wrt_valid       (s_wrt_valid),
      .s_wrt_ready       (s_wrt_ready),
      .s_wrt_header      (s_wrt_header),
      .s_wrt_data        ('0),
      .s_wrt_count       (s_wrt_count),
      .s_wrt_last        (s_wrt_last),
      .m_dat_valid       (m_dat_valid),
      .m_dat_ready       (m_dat_ready),
      .m_dat_header      (),
      .m_dat_data        (),
      .m_dat_count       (),
      .m_dat_last        (m_dat_last),
      .m_rsp_valid       (m_rsp_valid),
      .m_rsp_ready       (m_rsp_ready),
      .m_rsp_header      (),
      .m_hop_valid       (m_hop_valid),
      .m_hop_ready       (m_hop_ready),
      .m_hop_tracker     (m_hop_tracker),
      .m_hop_line        (m_hop_line),
      .m_hop_write       (m_hop_write),
      .s_hop_valid       (s_hop_valid),
      .s_hop_tracker     (s_hop_tracker),
      .s_hop_result      (s_hop_result),
      .s_wake_valid      (s_wake_valid),
      .s_wake_set        (s_wake_set),
      .s_snap_valid      (1'b0),
      .s_snap_recall     ('0),
      .s_snap_region     ('0),
      .m_recall_blocked  (),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (),
      .m_axi_awlen       (),
      .m_axi_awsize      (),
      .m_axi_awburst     (),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_wdata       (),
      .m_axi_wstrb       (),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (),
      .m_axi_arlen       (),
      .m_axi_arsize      (),
      .m_axi_arburst     (),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       ('0),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (rlast),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (),
      .m_inval_valid     (m_inval_valid),
      .m_inval_ready     (m_inval_ready),
      .m_inval_line      (m_inval_line),
      .m_inval_size      (),
      .s_inval_ack       (s_inval_ack),
      .stat_host_req     (),
      .evt_memory_error  (),
      .evt_memory_code   (),
      .evt_memory_line   (),
      .evt_protocol_count(),
      .evt_protocol_line ()
  );

  // Reset in the first cycle
  logic started_reg = 1'b0;

  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  // Filter: every operation answered three cycles after it was taken, a
  // MemWrite never parked. The line and kind travel with the operation.
  logic [        2:0] hop_valid_reg;
  logic [INDEX_W-1:0] hop_tracker_reg[3];
  logic [        2:0] hop_line_reg;
  logic [        2:0] hop_write_reg;
  logic               hop_taken;

  assign hop_taken = m_hop_valid && m_hop_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hop_valid_reg <= '0;
    end else begin
      hop_valid_reg <= {hop_valid_reg[1:0], hop_taken};
    end
    hop_tracker_reg[0] <= m_hop_tracker;
    hop_tracker_reg[1] <= hop_tracker_reg[0];
    hop_tracker_reg[2] <= hop_tracker_reg[1];
    hop_line_reg <= {hop_line_reg[1:0], m_hop_line[0]};
    hop_write_reg <= {hop_write_reg[1:0], m_hop_write};
  end

  assign s_hop_valid   = hop_valid_reg[2];
  assign s_hop_tracker = hop_tracker_reg[2];
  assign s_hop_result  = hop_result;

  // One-hot tracker of each event
  logic [TRACKERS-1:0] result_onehot;
  logic [TRACKERS-1:0] ar_onehot;
  logic [TRACKERS-1:0] aw_onehot;
  logic [TRACKERS-1:0] r_onehot;
  logic [TRACKERS-1:0] b_onehot;
  logic [TRACKERS-1:0] rsp_onehot;
  logic [TRACKERS-1:0] dat_onehot;
  logic [TRACKERS-1:0] orphan_onehot;

  always_comb begin
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      result_onehot[tracker] = s_hop_tracker == INDEX_W'(tracker);
      ar_onehot[tracker] = m_axi_arid == `RK_MEM_ID_W'(tracker);
      aw_onehot[tracker] = m_axi_awid == `RK_MEM_ID_W'(tracker);
      r_onehot[tracker] = m_axi_rid == `RK_MEM_ID_W'(tracker);
      b_onehot[tracker] = m_axi_bid == `RK_MEM_ID_W'(tracker);
      rsp_onehot[tracker] = u_handler.rsp_index_reg == INDEX_W'(tracker);
      dat_onehot[tracker] = u_handler.dat_out_index == INDEX_W'(tracker);
      orphan_onehot[tracker] = u_handler.orphan_release_reg &&
          u_handler.orphan_index_reg == INDEX_W'(tracker);
    end
  end

  // GPU memory: R beats only for a read outstanding, two beats a line, and B
  // only for a write outstanding once every W burst has its last beat
  logic [     TRACKERS-1:0] read_out_reg;
  logic [     TRACKERS-1:0] read_beat_reg;
  logic [     TRACKERS-1:0] write_out_reg;
  logic [OUTSTANDING_W-1:0] w_owed_reg;
  logic                     ar_taken;
  logic                     aw_taken;
  logic                     wlast_taken;

  assign ar_taken = m_axi_arvalid && m_axi_arready;
  assign aw_taken = m_axi_awvalid && m_axi_awready;
  assign wlast_taken = m_axi_wvalid && m_axi_wready && m_axi_wlast;
  assign rlast = |(read_beat_reg & r_onehot);

  // L1: one acknowledgement per invalidation taken, in order
  logic [OUTSTANDING_W-1:0] inval_owed_reg;
  logic                     inval_taken;

  assign inval_taken = m_inval_valid && m_inval_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_out_reg   <= '0;
      read_beat_reg  <= '0;
      write_out_reg  <= '0;
      w_owed_reg     <= '0;
      inval_owed_reg <= '0;
    end else begin
      for (int tracker = 0; tracker < TRACKERS; tracker++) begin
        if (ar_taken && ar_onehot[tracker]) begin
          read_out_reg[tracker] <= 1'b1;
        end
        if (m_axi_rvalid && r_onehot[tracker]) begin
          read_beat_reg[tracker] <= !rlast;
          if (rlast) begin
            read_out_reg[tracker] <= 1'b0;
          end
        end
        if (aw_taken && aw_onehot[tracker]) begin
          write_out_reg[tracker] <= 1'b1;
        end
        if (m_axi_bvalid && b_onehot[tracker]) begin
          write_out_reg[tracker] <= 1'b0;
        end
      end
      w_owed_reg <= w_owed_reg + aw_taken - wlast_taken;
      inval_owed_reg <= inval_owed_reg + inval_taken - s_inval_ack;
    end
  end

  always_comb begin
    if (!started_reg) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      assume (!(link_up && link_down));
      assume (!s_hop_valid ||
              (hop_write_reg[2] ? hop_result != `RK_HOP_PARKED : hop_result != `RK_HOP_UNCOVERED));
      assume (hop_result <= `RK_HOP_UNCOVERED);
      assume (!s_inval_ack || inval_owed_reg != 0);
      assume (!m_axi_rvalid || |(read_out_reg & r_onehot));
      assume (!m_axi_bvalid || (|(write_out_reg & b_onehot) && w_owed_reg == 0));
    end
  end

  // Every tracker: granted, then accessed, then answered or released as an
  // orphan. A MemClaim makes no access. The followed operation is the grant
  // of the watched line taken while mark is high, and ahead_reg holds the
  // trackers of that line granted before it and not yet accessed.
  logic                     watch_line_reg;
  logic [     TRACKERS-1:0] granted_reg;
  logic [     TRACKERS-1:0] accessed_reg;
  logic [     TRACKERS-1:0] line_reg;
  logic [     TRACKERS-1:0] write_reg;
  logic [     TRACKERS-1:0] claim_reg;
  logic                     followed_reg;
  logic                     followed_done_reg;
  logic [     TRACKERS-1:0] followed_onehot_reg;
  logic [     TRACKERS-1:0] ahead_reg;
  logic                     inval_seen_reg;
  logic [OUTSTANDING_W-1:0] acks_due_reg;
  logic                     behind_reg;

  logic                     granted;
  logic                     result_claim;
  logic                     rsp_taken;
  logic                     dat_taken;
  logic [     TRACKERS-1:0] access_now;
  logic [     TRACKERS-1:0] watched;
  logic                     follow;
  logic                     followed_access;
  logic                     invalidated;

  logic                     followed_claim;
  logic                     followed_claim_answered;

  assign granted = s_hop_valid && s_hop_result != `RK_HOP_PARKED;
  assign result_claim = |(u_handler.u_table.claim_reg & result_onehot);
  assign rsp_taken = m_rsp_valid && m_rsp_ready;
  assign dat_taken = m_dat_valid && m_dat_ready && !m_dat_last;
  assign access_now = (ar_taken ? ar_onehot : '0) | (aw_taken ? aw_onehot : '0);
  assign follow = granted && mark && !followed_reg && hop_line_reg[2] == watch_line_reg;
  assign followed_access = followed_reg && !followed_done_reg && |(access_now & followed_onehot_reg);
  assign invalidated = inval_seen_reg && acks_due_reg == 0;
  assign followed_claim = |(claim_reg & followed_onehot_reg);
  assign followed_claim_answered = followed_reg && !followed_done_reg && followed_claim &&
      rsp_taken && |(rsp_onehot & followed_onehot_reg);

  always_comb begin
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      watched[tracker] = granted_reg[tracker] && !claim_reg[tracker] &&
          line_reg[tracker] == watch_line_reg;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_line_reg    <= watch_line;
      granted_reg       <= '0;
      accessed_reg      <= '0;
      followed_reg      <= 1'b0;
      followed_done_reg <= 1'b0;
      inval_seen_reg    <= 1'b0;
      acks_due_reg      <= '0;
    end else begin
      for (int tracker = 0; tracker < TRACKERS; tracker++) begin
        if (access_now[tracker]) begin
          granted_reg[tracker]  <= 1'b0;
          accessed_reg[tracker] <= 1'b1;
        end
        if ((rsp_taken && rsp_onehot[tracker]) || (dat_taken && dat_onehot[tracker]) ||
            orphan_onehot[tracker]) begin
          granted_reg[tracker]  <= 1'b0;
          accessed_reg[tracker] <= 1'b0;
        end
        if (granted && result_onehot[tracker]) begin
          granted_reg[tracker] <= 1'b1;
          line_reg[tracker]    <= hop_line_reg[2];
          write_reg[tracker]   <= hop_write_reg[2];
          claim_reg[tracker]   <= result_claim;
        end
      end

      // Followed operation
      if (follow) begin
        followed_reg        <= 1'b1;
        followed_onehot_reg <= result_onehot;
        ahead_reg           <= watched & ~access_now;
        behind_reg          <= |(watched & ~access_now);
      end
      if (followed_reg) begin
        ahead_reg <= ahead_reg & ~access_now;
      end
      if (followed_access || followed_claim_answered ||
          (followed_reg && |(orphan_onehot & followed_onehot_reg))) begin
        followed_done_reg <= 1'b1;
      end
      if (followed_reg && !followed_done_reg && !inval_seen_reg && inval_taken &&
          m_inval_line[0] == watch_line_reg) begin
        inval_seen_reg <= 1'b1;
        acks_due_reg   <= inval_owed_reg + 1'b1 - s_inval_ack;
      end else if (s_inval_ack && acks_due_reg != 0) begin
        acks_due_reg <= acks_due_reg - 1'b1;
      end
    end
  end

  // Helper invariants. They place every tracker in the one register, queue
  // slot or model stage that its state allows, tie the wrapper's records to
  // the tracker table, and describe the line chains. They make the
  // properties inductive and are proved with them. The queue slots named
  // here are those of rk_fifo_shift, which the job reads in place of
  // rk_fifo. The tracker states are those of rk_host_handler_table.
  localparam STATE_W = 4;
  localparam [STATE_W-1:0] FREE = 4'd0;
  localparam [STATE_W-1:0] FILTER = 4'd1;
  localparam [STATE_W-1:0] LINK = 4'd4;
  localparam [STATE_W-1:0] ORDER = 4'd5;
  localparam [STATE_W-1:0] INVAL = 4'd6;
  localparam [STATE_W-1:0] INVAL_WAIT = 4'd7;
  localparam [STATE_W-1:0] MEMORY = 4'd8;
  localparam [STATE_W-1:0] MEMORY_WAIT = 4'd9;
  localparam [STATE_W-1:0] ANSWER = 4'd10;
  localparam [STATE_W-1:0] SEND = 4'd11;
  localparam HOP_DEPTH = 4;
  localparam OUT_DEPTH = 4;
  localparam BEAT_W = `RK_AXI_DATA_W;
  localparam OUT_W = INDEX_W + `RK_SLOT_W + 1 + BEAT_W;
  localparam PLACES_W = 4;

  logic [STATE_W-1:0] state[TRACKERS];
  logic [TRACKERS-1:0] table_write;
  logic [TRACKERS-1:0] table_claim;
  logic [TRACKERS-1:0] table_line;
  logic [TRACKERS-1:0] answer_rsp;
  logic [PLACES_W-1:0] filter_places[TRACKERS];
  logic [PLACES_W-1:0] link_places[TRACKERS];
  logic [PLACES_W-1:0] inval_places[TRACKERS];
  logic [PLACES_W-1:0] dat_beats[TRACKERS];
  logic [PLACES_W-1:0] ack_position[TRACKERS];
  logic [TRACKERS-1:0] in_result;
  logic [TRACKERS-1:0] in_link;
  logic [TRACKERS-1:0] in_ack;
  logic [TRACKERS-1:0] in_ar;
  logic [TRACKERS-1:0] in_aw;
  logic [TRACKERS-1:0] in_rsp;
  logic [TRACKERS-1:0] first_beat_out;
  logic [PLACES_W-1:0] ack_count;
  logic [OUT_W-1:0] out_entry;

  always_comb begin
    ack_count = '0;
    for (int slot = 0; slot < TRACKERS; slot++) begin
      ack_count = ack_count + u_handler.u_ack_order.used_reg[slot];
    end
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      state[tracker] = u_handler.u_table.state_reg[tracker];
      table_write[tracker] = u_handler.u_table.write_reg[tracker];
      table_claim[tracker] = u_handler.u_table.claim_reg[tracker];
      table_line[tracker] = u_handler.u_table.line_reg[tracker][0];
      answer_rsp[tracker] = table_write[tracker] || table_claim[tracker] ||
          u_handler.u_table.error_reg[tracker] != `RK_ERR_OK;

      // Filter operation: hop queue, hop register or filter model
      filter_places[tracker] = '0;
      for (int slot = 0; slot < HOP_DEPTH; slot++) begin
        filter_places[tracker] += u_handler.u_hop_queue.used_reg[slot] &&
            u_handler.u_hop_queue.entry_reg[slot] == INDEX_W'(tracker);
      end
      filter_places[tracker] += u_handler.hop_valid_reg &&
          u_handler.hop_tracker_reg == INDEX_W'(tracker);
      for (int stage = 0; stage < 3; stage++) begin
        filter_places[tracker] += hop_valid_reg[stage] &&
            hop_tracker_reg[stage] == INDEX_W'(tracker);
      end

      // Line order pipeline
      in_result[tracker] = u_handler.result_valid_reg &&
          u_handler.result_index_reg == INDEX_W'(tracker);
      in_link[tracker] = u_handler.link_valid_reg && u_handler.link_index_reg == INDEX_W'(tracker);
      link_places[tracker] = in_result[tracker] + in_link[tracker];

      // Invalidation register, acknowledgement head and order queue
      in_ack[tracker] = u_handler.ack_head_valid_reg &&
          u_handler.ack_index_reg == INDEX_W'(tracker);
      inval_places[tracker] = in_ack[tracker] + (u_handler.inval_valid_reg &&
          u_handler.inval_index_reg == INDEX_W'(tracker));
      ack_position[tracker] = '0;
      for (int slot = 0; slot < TRACKERS; slot++) begin
        if (u_handler.u_ack_order.used_reg[slot] &&
            u_handler.u_ack_order.entry_reg[slot] == INDEX_W'(tracker)) begin
          inval_places[tracker] += 1;
          ack_position[tracker] = PLACES_W'(slot + 1);
        end
      end

      // Memory and answers
      in_ar[tracker] = u_handler.ar_valid_reg && u_handler.ar_index_reg == INDEX_W'(tracker);
      in_aw[tracker] = u_handler.aw_valid_reg && u_handler.aw_index_reg == INDEX_W'(tracker);
      in_rsp[tracker] = u_handler.rsp_valid_reg && u_handler.rsp_index_reg == INDEX_W'(tracker);
      dat_beats[tracker] = '0;
      first_beat_out[tracker] = 1'b0;
      if (u_handler.u_read.packet_valid_reg &&
          u_handler.u_read.packet_index_reg == INDEX_W'(tracker)) begin
        dat_beats[tracker] += u_handler.u_read.packet_beat_reg ? 1 : 2;
        first_beat_out[tracker] |= !u_handler.u_read.packet_beat_reg;
      end
      if (u_handler.u_read.pending_reg &&
          u_handler.u_read.pending_index_reg == INDEX_W'(tracker)) begin
        dat_beats[tracker] += 1;
        first_beat_out[tracker] |= !u_handler.u_read.pending_last_reg;
      end
      for (int slot = 0; slot < OUT_DEPTH; slot++) begin
        out_entry = u_handler.u_read.u_out.entry_reg[slot];
        if (u_handler.u_read.u_out.used_reg[slot] &&
            out_entry[OUT_W-1-:INDEX_W] == INDEX_W'(tracker)) begin
          dat_beats[tracker] += 1;
          first_beat_out[tracker] |= !out_entry[BEAT_W];
        end
      end
    end
  end

  // DAT beats from the head of the output queue back to the packet being
  // read, in the order they will leave
  localparam SEQUENCE = OUT_DEPTH + 3;

  logic [SEQUENCE-1:0] beat_valid;
  logic [SEQUENCE-1:0] beat_last;
  logic [ INDEX_W-1:0] beat_index [SEQUENCE];
  logic [         2:0] beat_count;
  logic                beats_ok;

  always_comb begin
    beat_valid = '0;
    beat_last  = '0;
    beat_count = '0;
    for (int position = 0; position < SEQUENCE; position++) begin
      beat_index[position] = '0;
    end
    for (int slot = 0; slot < OUT_DEPTH; slot++) begin
      if (u_handler.u_read.u_out.used_reg[slot]) begin
        beat_valid[beat_count] = 1'b1;
        beat_last[beat_count]  = u_handler.u_read.u_out.entry_reg[slot][BEAT_W];
        beat_index[beat_count] = u_handler.u_read.u_out.entry_reg[slot][OUT_W-1-:INDEX_W];
        beat_count             = beat_count + 1'b1;
      end
    end
    if (u_handler.u_read.pending_reg) begin
      beat_valid[beat_count] = 1'b1;
      beat_last[beat_count]  = u_handler.u_read.pending_last_reg;
      beat_index[beat_count] = u_handler.u_read.pending_index_reg;
      beat_count             = beat_count + 1'b1;
    end
    if (u_handler.u_read.packet_valid_reg) begin
      if (!u_handler.u_read.packet_beat_reg) begin
        beat_valid[beat_count] = 1'b1;
        beat_index[beat_count] = u_handler.u_read.packet_index_reg;
        beat_count             = beat_count + 1'b1;
      end
      beat_valid[beat_count] = 1'b1;
      beat_last[beat_count]  = 1'b1;
      beat_index[beat_count] = u_handler.u_read.packet_index_reg;
    end

    // The first beat of a packet is followed by its last beat, and a last
    // beat away from the head follows its first beat
    beats_ok = 1'b1;
    for (int position = 0; position < SEQUENCE - 1; position++) begin
      if (beat_valid[position] && !beat_last[position] &&
          !(beat_valid[position+1] && beat_last[position+1] &&
            beat_index[position+1] == beat_index[position])) begin
        beats_ok = 1'b0;
      end
      if (beat_valid[position+1] && beat_last[position+1] &&
          !(beat_valid[position] && !beat_last[position] &&
            beat_index[position] == beat_index[position+1])) begin
        beats_ok = 1'b0;
      end
    end
    if (beat_valid[SEQUENCE-1] && !beat_last[SEQUENCE-1]) begin
      beats_ok = 1'b0;
    end
  end

  // Line chains: successors[p] holds the trackers waiting on p, and
  // reach[t][p] is set when p lies ahead of t in its chain
  logic [TRACKERS-1:0] successors[TRACKERS];
  logic [TRACKERS-1:0] reach     [TRACKERS];

  always_comb begin
    for (int ahead = 0; ahead < TRACKERS; ahead++) begin
      for (int waiting = 0; waiting < TRACKERS; waiting++) begin
        successors[ahead][waiting] = u_handler.u_table.state_reg[waiting] == ORDER &&
            u_handler.u_table.pred_reg[waiting] == INDEX_W'(ahead);
        reach[waiting][ahead] = successors[ahead][waiting];
      end
    end
    for (int step = 1; step < TRACKERS; step++) begin
      for (int waiting = 0; waiting < TRACKERS; waiting++) begin
        for (int middle = 0; middle < TRACKERS; middle++) begin
          if (reach[waiting][middle]) begin
            reach[waiting] = reach[waiting] | reach[middle];
          end
        end
      end
    end
  end

  // A tracker waiting in ORDER is woken by its predecessor's end, so that
  // predecessor must still have its chain bit
  logic [TRACKERS-1:0] waits_ok;

  always_comb begin
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      waits_ok[tracker] = u_handler.u_table.state_reg[tracker] != ORDER ||
          (u_handler.u_table.pred_reg[tracker] < TRACKERS &&
           u_handler.u_table.pred_reg[tracker] != INDEX_W'(tracker) &&
           u_handler.u_table.chain_reg[u_handler.u_table.pred_reg[tracker]]);
    end
  end

  // Every tracker number held in a register or queue is a tracker
  logic indexes_ok;

  always_comb begin
    indexes_ok =
        (!u_handler.hop_valid_reg || u_handler.hop_tracker_reg < TRACKERS) &&
        (!u_handler.result_valid_reg || u_handler.result_index_reg < TRACKERS) &&
        (!u_handler.link_valid_reg || u_handler.link_index_reg < TRACKERS) &&
        (!u_handler.inval_valid_reg || u_handler.inval_index_reg < TRACKERS) &&
        (!u_handler.ack_head_valid_reg || u_handler.ack_index_reg < TRACKERS) &&
        (!u_handler.ar_valid_reg || u_handler.ar_index_reg < TRACKERS) &&
        (!u_handler.aw_valid_reg || u_handler.aw_index_reg < TRACKERS) &&
        (!u_handler.rsp_valid_reg || u_handler.rsp_index_reg < TRACKERS);
    for (int slot = 0; slot < HOP_DEPTH; slot++) begin
      if (u_handler.u_hop_queue.used_reg[slot] &&
          u_handler.u_hop_queue.entry_reg[slot] >= TRACKERS) begin
        indexes_ok = 1'b0;
      end
    end
    for (int slot = 0; slot < TRACKERS; slot++) begin
      if (u_handler.u_ack_order.used_reg[slot] &&
          u_handler.u_ack_order.entry_reg[slot] >= TRACKERS) begin
        indexes_ok = 1'b0;
      end
    end
    for (int stage = 0; stage < 3; stage++) begin
      if (hop_valid_reg[stage] && hop_tracker_reg[stage] >= TRACKERS) begin
        indexes_ok = 1'b0;
      end
    end
    for (int position = 0; position < SEQUENCE; position++) begin
      if (beat_valid[position] && beat_index[position] >= TRACKERS) begin
        indexes_ok = 1'b0;
      end
    end
  end

  logic [TRACKERS-1:0] places_ok;
  logic [TRACKERS-1:0] records_ok;
  logic [TRACKERS-1:0] chain_ok;
  logic [TRACKERS-1:0] follow_ok;
  logic [TRACKERS-1:0] state_granted;
  logic [TRACKERS-1:0] state_accessed;
  logic [TRACKERS-1:0] chained;
  logic [TRACKERS-1:0] followed_state;
  logic [ INDEX_W-1:0] followed_index;

  always_comb begin
    followed_index = '0;
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      if (followed_onehot_reg[tracker]) begin
        followed_index = INDEX_W'(tracker);
      end
    end
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      chained[tracker] = state[tracker] inside {ORDER, INVAL, INVAL_WAIT, MEMORY, MEMORY_WAIT};
      state_granted[tracker] = state[tracker] inside {LINK, ORDER, INVAL, INVAL_WAIT, MEMORY} ||
          (state[tracker] == MEMORY_WAIT && (in_ar[tracker] || in_aw[tracker])) ||
          (table_claim[tracker] && state[tracker] inside {ANSWER, SEND});
      state_accessed[tracker] = !table_claim[tracker] &&
          ((state[tracker] == MEMORY_WAIT && !in_ar[tracker] && !in_aw[tracker]) ||
           state[tracker] == ANSWER ||
           (state[tracker] == SEND &&
           (in_rsp[tracker] || orphan_onehot[tracker] || u_handler.u_table.granted_reg[tracker])));

      places_ok[tracker] =
          filter_places[tracker] == (state[tracker] == FILTER) &&
          link_places[tracker] == (state[tracker] == LINK) &&
          inval_places[tracker] == (state[tracker] == INVAL_WAIT) &&
          (state[tracker] == MEMORY_WAIT && !table_write[tracker] ?
               in_ar[tracker] + read_out_reg[tracker] == 1 : !in_ar[tracker] && !read_out_reg[tracker]) &&
          (state[tracker] == MEMORY_WAIT && table_write[tracker] ?
               in_aw[tracker] + write_out_reg[tracker] == 1 : !in_aw[tracker] && !write_out_reg[tracker]) &&
          (!read_beat_reg[tracker] || read_out_reg[tracker]) &&
          (state[tracker] == SEND ?
               in_rsp[tracker] + orphan_onehot[tracker] + (dat_beats[tracker] != 0) == 1 :
               !in_rsp[tracker] && !orphan_onehot[tracker] && dat_beats[tracker] == 0) &&
          (!in_rsp[tracker] || answer_rsp[tracker]) &&
          (!orphan_onehot[tracker] || u_handler.u_table.orphan_reg[tracker]) &&
          (dat_beats[tracker] == 0 ||
           (!answer_rsp[tracker] &&
            dat_beats[tracker] == (u_handler.u_table.granted_reg[tracker] ? 2 : 1) &&
            first_beat_out[tracker] == u_handler.u_table.granted_reg[tracker])) &&
          (state[tracker] == SEND ?
               (dat_beats[tracker] != 0 ||
                u_handler.u_table.granted_reg[tracker] == !table_write[tracker]) :
               u_handler.u_table.granted_reg[tracker] == (!table_write[tracker] &&
                   state[tracker] inside {LINK, ORDER, INVAL, INVAL_WAIT, MEMORY, MEMORY_WAIT, ANSWER})) &&
          !(table_write[tracker] && table_claim[tracker]) &&
          !(table_claim[tracker] && state[tracker] inside {MEMORY, MEMORY_WAIT}) &&
          (!u_handler.u_table.chain_reg[tracker] || chained[tracker]) &&
          (!chained[tracker] || u_handler.u_table.chain_reg[tracker]);

      records_ok[tracker] =
          granted_reg[tracker] == state_granted[tracker] &&
          accessed_reg[tracker] == state_accessed[tracker] &&
          (!(granted_reg[tracker] || accessed_reg[tracker]) ||
           (line_reg[tracker] == table_line[tracker] && write_reg[tracker] == table_write[tracker] &&
            claim_reg[tracker] == table_claim[tracker]));

      // A waiting tracker's predecessor is chained on its line and is not the
      // tail, and a chained tracker is the tail exactly when none waits on it
      chain_ok[tracker] =
          (state[tracker] != ORDER ||
           (u_handler.u_table.pred_reg[tracker] < TRACKERS &&
            u_handler.u_table.pred_reg[tracker] != INDEX_W'(tracker) &&
            chained[u_handler.u_table.pred_reg[tracker]] &&
            table_line[u_handler.u_table.pred_reg[tracker]] == table_line[tracker] &&
            !u_handler.u_table.tail_reg[u_handler.u_table.pred_reg[tracker]])) &&
          (!chained[tracker] || u_handler.u_table.tail_reg[tracker] == (successors[tracker] == 0)) &&
          (successors[tracker] & (successors[tracker] - 1'b1)) == 0 && !reach[tracker][tracker];
      for (int other = 0; other < TRACKERS; other++) begin
        if (other != tracker && chained[tracker] && chained[other] &&
            u_handler.u_table.tail_reg[tracker] && u_handler.u_table.tail_reg[other] &&
            table_line[tracker] == table_line[other]) begin
          chain_ok[tracker] = 1'b0;
        end
      end

      // The followed operation against the others of its line
      follow_ok[tracker] = 1'b1;
      if (followed_reg && !followed_done_reg && !followed_claim) begin
        if (ahead_reg[tracker]) begin
          follow_ok[tracker] =
              granted_reg[tracker] && !claim_reg[tracker] && line_reg[tracker] == watch_line_reg &&
              !followed_onehot_reg[tracker] &&
              ((state[followed_index] == LINK &&
                (chained[tracker] || (in_link[tracker] && in_result[followed_index]))) ||
               reach[followed_index][tracker]);
        end else if (watched[tracker] && !followed_onehot_reg[tracker]) begin
          follow_ok[tracker] =
              (state[tracker] == LINK &&
               (chained[followed_index] || (in_link[followed_index] && in_result[tracker]))) ||
              reach[tracker][followed_index];
        end
      end
    end
  end

  always_comb begin
    if (HELPERS && started_reg && rst_n) begin
      tracker_places : assert (&places_ok);
      dat_beats_in_order : assert (beats_ok);
      trackers_in_range : assert (indexes_ok);
      queues_packed :
      assert ((u_handler.u_hop_queue.used_reg & (u_handler.u_hop_queue.used_reg + 1'b1)) == 0 &&
              (u_handler.u_ack_order.used_reg & (u_handler.u_ack_order.used_reg + 1'b1)) == 0 &&
              (u_handler.u_read.u_out.used_reg & (u_handler.u_read.u_out.used_reg + 1'b1)) == 0);
      tracker_records : assert (&records_ok);
      line_chains : assert (&chain_ok);
      followed_records : assert (&follow_ok);
      next_free_is_free :
      assert (!u_handler.next_free_valid_reg ||
              (u_handler.next_free_reg < TRACKERS &&
               state[u_handler.next_free_reg] == FREE &&
               u_handler.next_free_onehot_reg == TRACKERS'(1) << u_handler.next_free_reg));
      next_free_none :
      assert (u_handler.next_free_valid_reg || u_handler.next_free_onehot_reg == 0);
      orphan_in_range :
      assert (!u_handler.orphan_release_reg || u_handler.orphan_index_reg < TRACKERS);
      hop_kinds :
      assert (!u_handler.hop_valid_reg ||
              (u_handler.hop_line_reg == `RK_LINE_ADDR_W'(table_line[u_handler.hop_tracker_reg]) &&
               u_handler.hop_write_reg == table_write[u_handler.hop_tracker_reg]));
      filter_kinds :
      assert ((!hop_valid_reg[0] || (hop_line_reg[0] == table_line[hop_tracker_reg[0]] &&
                                     hop_write_reg[0] == table_write[hop_tracker_reg[0]])) &&
              (!hop_valid_reg[1] || (hop_line_reg[1] == table_line[hop_tracker_reg[1]] &&
                                     hop_write_reg[1] == table_write[hop_tracker_reg[1]])) &&
              (!hop_valid_reg[2] || (hop_line_reg[2] == table_line[hop_tracker_reg[2]] &&
                                     hop_write_reg[2] == table_write[hop_tracker_reg[2]])));
      link_line :
      assert (!u_handler.link_valid_reg ||
              u_handler.link_line_reg == `RK_LINE_ADDR_W'(table_line[u_handler.link_index_reg]));
      inval_line :
      assert (!u_handler.inval_valid_reg ||
              m_inval_line == `RK_LINE_ADDR_W'(table_line[u_handler.inval_index_reg]));
      acks_owed :
      assert (inval_owed_reg == ack_count + u_handler.ack_head_valid_reg &&
              (ack_count == 0 || u_handler.ack_head_valid_reg));
      followed_open :
      assert (!followed_reg || followed_done_reg ||
              (followed_onehot_reg != 0 && (followed_onehot_reg & (followed_onehot_reg - 1)) == 0 &&
               granted_reg[followed_index] &&
               line_reg[followed_index] == watch_line_reg));
      followed_first : assert (followed_reg || (!followed_done_reg && !inval_seen_reg));
      followed_acks :
      assert (!followed_reg || followed_done_reg || !inval_seen_reg || acks_due_reg <= inval_owed_reg);
      followed_invalidated :
      assert (!followed_reg || followed_done_reg ||
              ((state[followed_index] inside {MEMORY, ANSWER, SEND} ||
                state[followed_index] == MEMORY_WAIT) ? invalidated :
               state[followed_index] == INVAL_WAIT && !(u_handler.inval_valid_reg &&
                   u_handler.inval_index_reg == followed_index) ?
               inval_seen_reg && acks_due_reg <= (in_ack[followed_index] ? 1 :
                                                   ack_position[followed_index] + 1) :
               1'b1));
    end
  end

  always_comb begin
    if (started_reg && rst_n) begin
      // Exactly once per grant
      read_after_grant : assert (!ar_taken || |(ar_onehot & granted_reg & ~write_reg & ~claim_reg));
      write_after_grant : assert (!aw_taken || |(aw_onehot & granted_reg & write_reg));
      grant_to_idle_tracker :
      assert (!granted || !(|(result_onehot & (granted_reg | accessed_reg))));
      answer_after_access :
      assert (!rsp_taken || |(rsp_onehot & (accessed_reg | (granted_reg & claim_reg))));
      data_after_access : assert (!dat_taken || |(dat_onehot & accessed_reg & ~write_reg));
      waits_on_chained : assert (&waits_ok);

      // Order of the watched line
      read_in_grant_order :
      assert (!(ar_taken && followed_reg && !followed_done_reg && !followed_claim) ||
              (|(ar_onehot & followed_onehot_reg) ? ahead_reg == 0 :
               |(ar_onehot & (ahead_reg | ~watched))));
      write_in_grant_order :
      assert (!(aw_taken && followed_reg && !followed_done_reg && !followed_claim) ||
              (|(aw_onehot & followed_onehot_reg) ? ahead_reg == 0 :
               |(aw_onehot & (ahead_reg | ~watched))));

      // Invalidation ahead of a MemRead's read and a MemClaim's answer
      read_invalidated_first :
      assert (!(ar_taken && followed_reg && !followed_done_reg &&
                |(ar_onehot & followed_onehot_reg)) || invalidated);
      claim_invalidated_first : assert (!followed_claim_answered || invalidated);
    end
  end

  // Reached by handler_cover: a followed read, write and claim that were
  // granted behind another access of their line, and a tracker released
  // without an answer after a link down
  always_comb begin
    if (started_reg && rst_n) begin
      read_behind_access :
      cover (followed_access && behind_reg && !followed_claim && !(|(write_reg & followed_onehot_reg)));
      write_behind_access :
      cover (followed_access && behind_reg && |(write_reg & followed_onehot_reg));
      claim_behind_access : cover (followed_claim_answered && behind_reg);
      orphan_after_access : cover (|(orphan_onehot & accessed_reg));
    end
  end

endmodule
