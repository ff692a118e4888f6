// Host-request handler on two lines, with models of the filter, the GPU L1s
// and GPU memory
`include "rk_defs.vh"

module rk_host_handler_formal #(
    parameter TRACKERS       = 4,
    parameter WRITE_TRACKERS = 1,
    parameter FILTER_ENTRIES = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                        s_req_valid,
    input logic [      `RK_SLOT_W-1:0] s_req_header,
    input logic                        s_wrt_valid,
    input logic [      `RK_SLOT_W-1:0] s_wrt_header,
    input logic [                13:0] wrt_fields,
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
    input logic                        m_axi_bvalid
);

  localparam INDEX_W = `RK_HOST_TRACKER_W;
  localparam SEQ_W = 4;

  // Data is left out: every WRT slot carries the same few header fields and
  // read data is zero, which keeps the proof small and loses no ordering
  logic [`RK_SLOT_W-1:0] wrt_slot;
  logic [`RK_PAYLOAD_W-1:0] s_wrt_data;

  always_comb begin
    wrt_slot = '0;
    wrt_slot[`RK_HDR_OPCODE] = wrt_fields[4:0];
    wrt_slot[`RK_HDR_MASK] = wrt_fields[12:5];
    wrt_slot[32] = wrt_fields[13];
  end

  assign s_wrt_data = {`RK_SLOTS{wrt_slot}};

  logic                        s_req_ready;
  logic                        s_wrt_ready;
  logic                        m_dat_valid;
  logic                        m_rsp_valid;
  logic                        m_hop_valid;
  logic [         INDEX_W-1:0] m_hop_tracker;
  logic [ `RK_LINE_ADDR_W-1:0] m_hop_line;
  logic                        m_hop_write;
  logic                        s_hop_valid;
  logic [         INDEX_W-1:0] s_hop_tracker;
  logic [`RK_HOP_RESULT_W-1:0] s_hop_result;
  logic [    `RK_MEM_ID_W-1:0] m_axi_awid;
  logic [  `RK_AXI_ADDR_W-1:0] m_axi_awaddr;
  logic                        m_axi_awvalid;
  logic                        m_axi_wlast;
  logic                        m_axi_wvalid;
  logic [    `RK_MEM_ID_W-1:0] m_axi_arid;
  logic [  `RK_AXI_ADDR_W-1:0] m_axi_araddr;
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
      .link_up           (1'b1),
      .link_down         (1'b0),
      .s_req_valid       (s_req_valid),
      .s_req_ready       (s_req_ready),
      .s_req_header      (s_req_header),
      .s_wrt_valid       (s_wrt_valid),
      .s_wrt_ready       (s_wrt_ready),
      .s_wrt_header      (s_wrt_header),
      .s_wrt_data        (s_wrt_data),
      .s_wrt_count       (s_wrt_count),
      .s_wrt_last        (s_wrt_last),
      .m_dat_valid       (m_dat_valid),
      .m_dat_ready       (m_dat_ready),
      .m_dat_header      (),
      .m_dat_data        (),
      .m_dat_count       (),
      .m_dat_last        (),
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
      .m_axi_awaddr      (m_axi_awaddr),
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
      .m_axi_araddr      (m_axi_araddr),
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
  // MemWrite never parked
  logic [2:0] hop_valid_reg;
  logic [INDEX_W-1:0] hop_tracker_reg[3];
  logic [2:0] hop_write_reg;
  logic hop_taken;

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
    hop_write_reg <= {hop_write_reg[1:0], m_hop_write};
  end

  assign s_hop_valid   = hop_valid_reg[2];
  assign s_hop_tracker = hop_tracker_reg[2];
  assign s_hop_result  = hop_result;

  // GPU memory: R beats only for a read outstanding, two beats a line; B only
  // once every write burst has its last beat
  logic [TRACKERS-1:0] read_out_reg;
  logic [TRACKERS-1:0] read_beat_reg;
  logic [TRACKERS-1:0] write_out_reg;
  logic [SEQ_W-1:0] aw_count_reg;
  logic [SEQ_W-1:0] wlast_count_reg;
  logic ar_taken;
  logic aw_taken;

  assign ar_taken = m_axi_arvalid && m_axi_arready;
  assign aw_taken = m_axi_awvalid && m_axi_awready;
  assign rlast = read_beat_reg[m_axi_rid[1:0]];

  // L1: acknowledgements in order, one per invalidation taken
  logic [SEQ_W-1:0] inval_count_reg;
  logic [SEQ_W-1:0] ack_count_reg;
  logic inval_taken;

  assign inval_taken = m_inval_valid && m_inval_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_out_reg    <= '0;
      read_beat_reg   <= '0;
      write_out_reg   <= '0;
      aw_count_reg    <= '0;
      wlast_count_reg <= '0;
      inval_count_reg <= '0;
      ack_count_reg   <= '0;
    end else begin
      if (ar_taken) begin
        read_out_reg[m_axi_arid[1:0]] <= 1'b1;
      end
      if (m_axi_rvalid) begin
        read_beat_reg[m_axi_rid[1:0]] <= !rlast;
        if (rlast) begin
          read_out_reg[m_axi_rid[1:0]] <= 1'b0;
        end
      end
      if (aw_taken) begin
        write_out_reg[m_axi_awid[1:0]] <= 1'b1;
        aw_count_reg <= aw_count_reg + 1'b1;
      end
      if (m_axi_wvalid && m_axi_wready && m_axi_wlast) begin
        wlast_count_reg <= wlast_count_reg + 1'b1;
      end
      if (m_axi_bvalid) begin
        write_out_reg[m_axi_bid[1:0]] <= 1'b0;
      end
      inval_count_reg <= inval_count_reg + inval_taken;
      ack_count_reg   <= ack_count_reg + s_inval_ack;
    end
  end

  always_comb begin
    if (!started_reg) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      // Two lines, 0 and 1, on REQ and in every WRT slot
      assume (s_req_header[`RK_HDR_LINE] <= 1);
      assume (s_wrt_header[`RK_HDR_LINE] <= 1);
      assume (!s_hop_valid ||
              (hop_write_reg[2] ? hop_result != `RK_HOP_PARKED : hop_result != `RK_HOP_UNCOVERED));
      assume (hop_result <= `RK_HOP_UNCOVERED);
      assume (!s_inval_ack || ack_count_reg != inval_count_reg);
      assume (!m_axi_rvalid || (m_axi_rid < TRACKERS && read_out_reg[m_axi_rid[1:0]]));
      assume (!m_axi_bvalid || (m_axi_bid < TRACKERS && write_out_reg[m_axi_bid[1:0]] &&
                                aw_count_reg == wlast_count_reg));
    end
  end

  // Per tracker: the line and kind of its granted operation, its place among
  // the accesses of that line, and the invalidation that followed its grant
  logic [TRACKERS-1:0] granted_reg;
  logic [TRACKERS-1:0] line_reg;
  logic [TRACKERS-1:0] write_reg;
  logic [TRACKERS-1:0] claim_reg;
  logic [SEQ_W-1:0] seq_reg[TRACKERS];
  logic [TRACKERS-1:0] inval_seen_reg;
  logic [SEQ_W-1:0] inval_seq_reg[TRACKERS];
  logic [SEQ_W-1:0] granted_count_reg[2];
  logic [SEQ_W-1:0] accessed_count_reg[2];
  logic granted;
  logic [1:0] result_tracker;
  logic result_line;
  logic result_claim;
  logic [1:0] ar_tracker;
  logic [1:0] aw_tracker;
  logic [1:0] rsp_tracker;
  logic rsp_taken;

  assign granted = s_hop_valid && s_hop_result != `RK_HOP_PARKED;
  assign result_tracker = s_hop_tracker[1:0];
  assign result_line = u_handler.u_table.line_reg[result_tracker][0];
  assign result_claim = u_handler.u_table.claim_reg[result_tracker];
  assign ar_tracker = m_axi_arid[1:0];
  assign aw_tracker = m_axi_awid[1:0];
  assign rsp_tracker = u_handler.rsp_index_reg[1:0];
  assign rsp_taken = m_rsp_valid && m_rsp_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted_reg           <= '0;
      inval_seen_reg        <= '0;
      granted_count_reg[0]  <= '0;
      granted_count_reg[1]  <= '0;
      accessed_count_reg[0] <= '0;
      accessed_count_reg[1] <= '0;
    end else begin
      if (granted) begin
        granted_reg[result_tracker]    <= 1'b1;
        line_reg[result_tracker]       <= result_line;
        write_reg[result_tracker]      <= hop_write_reg[2];
        claim_reg[result_tracker]      <= result_claim;
        seq_reg[result_tracker]        <= granted_count_reg[result_line];
        inval_seen_reg[result_tracker] <= 1'b0;
        if (!result_claim) begin
          granted_count_reg[result_line] <= granted_count_reg[result_line] + 1'b1;
        end
      end
      for (int tracker = 0; tracker < TRACKERS; tracker++) begin
        if (inval_taken && granted_reg[tracker] && !inval_seen_reg[tracker] &&
            m_inval_line[0] == line_reg[tracker] &&
            !(granted && result_tracker == tracker)) begin
          inval_seen_reg[tracker] <= 1'b1;
          inval_seq_reg[tracker]  <= inval_count_reg;
        end
      end
      if (ar_taken) begin
        granted_reg[ar_tracker] <= 1'b0;
        accessed_count_reg[line_reg[ar_tracker]] <= accessed_count_reg[line_reg[ar_tracker]] + 1'b1;
      end
      if (aw_taken) begin
        granted_reg[aw_tracker] <= 1'b0;
        accessed_count_reg[line_reg[aw_tracker]] <= accessed_count_reg[line_reg[aw_tracker]] + 1'b1;
      end
      if (rsp_taken && claim_reg[rsp_tracker]) begin
        granted_reg[rsp_tracker] <= 1'b0;
      end
    end
  end

  logic invalidated_ar;
  logic invalidated_claim;

  assign invalidated_ar = inval_seen_reg[ar_tracker] &&
      ack_count_reg - inval_seq_reg[ar_tracker] != 0 &&
      ack_count_reg - inval_seq_reg[ar_tracker] <= inval_count_reg - inval_seq_reg[ar_tracker];
  assign invalidated_claim = inval_seen_reg[rsp_tracker] &&
      ack_count_reg - inval_seq_reg[rsp_tracker] != 0 &&
      ack_count_reg - inval_seq_reg[rsp_tracker] <= inval_count_reg - inval_seq_reg[rsp_tracker];

  always_comb begin
    if (started_reg && rst_n) begin
      read_after_grant :
      assert (!ar_taken || (granted_reg[ar_tracker] && !write_reg[ar_tracker] &&
                                               !claim_reg[ar_tracker]));
      write_after_grant : assert (!aw_taken || (granted_reg[aw_tracker] && write_reg[aw_tracker]));
      read_in_grant_order :
      assert (!ar_taken || accessed_count_reg[line_reg[ar_tracker]] == seq_reg[ar_tracker]);
      write_in_grant_order :
      assert (!aw_taken || accessed_count_reg[line_reg[aw_tracker]] == seq_reg[aw_tracker]);
      read_invalidated_first : assert (!ar_taken || invalidated_ar);
      claim_invalidated_first :
      assert (!(rsp_taken && claim_reg[rsp_tracker] && granted_reg[rsp_tracker]) ||
              invalidated_claim);
      one_access_per_line_a_cycle :
      assert (!(ar_taken && aw_taken && line_reg[ar_tracker] == line_reg[aw_tracker]));
    end
  end

endmodule
