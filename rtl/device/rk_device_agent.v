// Device agent top
//
// The GPU port sends GPU reads and writes across the link port and takes
// their answers back by RSP opcode. Host requests go to the host-request
// handler, which sets presence bits in the remote filter, invalidates the
// GPU L1s and reaches GPU memory through the memory arbiter that it shares
// with the maintenance engine. The filter sends Recall on SNP and answers the
// GPU L2's lookups.

`include "rk_defs.vh"

module rk_device_agent #(
    parameter FILTER_ENTRIES      = `RK_FILTER_ENTRIES,
    parameter HOST_TRACKERS       = `RK_HOST_TRACKERS,
    parameter HOST_WRITE_TRACKERS = `RK_HOST_WRITE_TRACKERS,
    parameter MSHRS               = `RK_MSHRS,
    parameter WAITERS             = `RK_WAITERS,
    parameter AXI_ID_W            = `RK_AXI_ID_W,
    parameter RECALL_TRACKERS     = `RK_RECALL_TRACKERS,
    parameter REPLAY_DEPTH        = `RK_REPLAY_DEPTH,
    parameter REQ_RX_DEPTH        = `RK_RX_DEPTH_REQ,
    parameter WRT_RX_DEPTH        = `RK_RX_DEPTH_WRT,
    parameter SNP_RX_DEPTH        = `RK_RX_DEPTH_SNP,
    parameter RSP_RX_DEPTH        = `RK_RX_DEPTH_RSP,
    parameter DAT_RX_DEPTH        = `RK_RX_DEPTH_DAT
) (
    input wire clk,
    input wire rst_n,

    // GPU AXI4 slave
    input  wire [       AXI_ID_W-1:0] s_axi_awid,
    input  wire [ `RK_AXI_ADDR_W-1:0] s_axi_awaddr,
    input  wire [  `RK_AXI_LEN_W-1:0] s_axi_awlen,
    input  wire [ `RK_AXI_SIZE_W-1:0] s_axi_awsize,
    input  wire [`RK_AXI_BURST_W-1:0] s_axi_awburst,
    input  wire                       s_axi_awlock,
    input  wire [`RK_AXI_CACHE_W-1:0] s_axi_awcache,
    input  wire [ `RK_AXI_PROT_W-1:0] s_axi_awprot,
    input  wire                       s_axi_awvalid,
    output wire                       s_axi_awready,
    input  wire [ `RK_AXI_DATA_W-1:0] s_axi_wdata,
    input  wire [ `RK_AXI_STRB_W-1:0] s_axi_wstrb,
    input  wire                       s_axi_wlast,
    input  wire                       s_axi_wvalid,
    output wire                       s_axi_wready,
    output wire [       AXI_ID_W-1:0] s_axi_bid,
    output wire [ `RK_AXI_RESP_W-1:0] s_axi_bresp,
    output wire                       s_axi_bvalid,
    input  wire                       s_axi_bready,
    input  wire [       AXI_ID_W-1:0] s_axi_arid,
    input  wire [ `RK_AXI_ADDR_W-1:0] s_axi_araddr,
    input  wire [  `RK_AXI_LEN_W-1:0] s_axi_arlen,
    input  wire [ `RK_AXI_SIZE_W-1:0] s_axi_arsize,
    input  wire [`RK_AXI_BURST_W-1:0] s_axi_arburst,
    input  wire                       s_axi_arlock,
    input  wire [`RK_AXI_CACHE_W-1:0] s_axi_arcache,
    input  wire [ `RK_AXI_PROT_W-1:0] s_axi_arprot,
    input  wire                       s_axi_arvalid,
    output wire                       s_axi_arready,
    output wire [       AXI_ID_W-1:0] s_axi_rid,
    output wire [ `RK_AXI_DATA_W-1:0] s_axi_rdata,
    output wire [ `RK_AXI_RESP_W-1:0] s_axi_rresp,
    output wire                       s_axi_rlast,
    output wire                       s_axi_rvalid,
    input  wire                       s_axi_rready,

    // GPU memory AXI4 master
    output wire [   `RK_MEM_ID_W-1:0] m_axi_awid,
    output wire [ `RK_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [  `RK_AXI_LEN_W-1:0] m_axi_awlen,
    output wire [ `RK_AXI_SIZE_W-1:0] m_axi_awsize,
    output wire [`RK_AXI_BURST_W-1:0] m_axi_awburst,
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [ `RK_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [ `RK_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    input  wire [   `RK_MEM_ID_W-1:0] m_axi_bid,
    input  wire [ `RK_AXI_RESP_W-1:0] m_axi_bresp,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,
    output wire [   `RK_MEM_ID_W-1:0] m_axi_arid,
    output wire [ `RK_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [  `RK_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [ `RK_AXI_SIZE_W-1:0] m_axi_arsize,
    output wire [`RK_AXI_BURST_W-1:0] m_axi_arburst,
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    input  wire [   `RK_MEM_ID_W-1:0] m_axi_rid,
    input  wire [ `RK_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [ `RK_AXI_RESP_W-1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,

    // Filter lookup port
    input  wire                       s_lookup_valid,
    output wire                       s_lookup_ready,
    input  wire [`RK_LINE_ADDR_W-1:0] s_lookup_line,
    input  wire [`RK_LOOKUP_ID_W-1:0] s_lookup_id,
    output wire                       m_lookup_valid,
    output wire [`RK_LOOKUP_ID_W-1:0] m_lookup_id,
    output wire                       m_lookup_host_held,

    // GPU L1 invalidation port
    output wire                        m_inval_valid,
    input  wire                        m_inval_ready,
    output wire [ `RK_LINE_ADDR_W-1:0] m_inval_line,
    output wire [`RK_INVAL_SIZE_W-1:0] m_inval_size,
    input  wire                        s_inval_ack,

    // PHY
    output wire [`RK_FLIT_W-1:0] m_phy_flit,
    output wire                  m_phy_valid,
    input  wire [`RK_FLIT_W-1:0] s_phy_flit,
    input  wire                  s_phy_valid,

    // APB
    input  wire                      s_apb_psel,
    input  wire                      s_apb_penable,
    input  wire                      s_apb_pwrite,
    input  wire [`RK_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`RK_APB_DATA_W-1:0] s_apb_pwdata,
    output wire [`RK_APB_DATA_W-1:0] s_apb_prdata,
    output wire                      s_apb_pready,
    output wire                      s_apb_pslverr,

    output wire irq
);


  localparam FILTER_SET_W = $clog2(FILTER_ENTRIES / `RK_FILTER_WAYS);
  localparam FILTER_COUNT_W = $clog2(FILTER_ENTRIES) + 1;
  localparam RECALL_COUNT_W = `RK_RECALL_TAG_W + 1;
  localparam FILTER_RECALL_COUNT_W = $clog2(RECALL_TRACKERS) + 1;
  localparam COUNT_W = `RK_SLOT_COUNT_W;

  // Size checks
  //
  // The MSHR number is sent in the TAG field, and the recall tag and the
  // handler's blocked vector are built for the default tracker count, so
  // elaboration stops on sizes that those fields cannot hold.
  localparam MSHR_W = $clog2(MSHRS);
  localparam MSHRS_VALID = (MSHRS >= 32) && (MSHRS == (1 << MSHR_W)) && (MSHR_W < `RK_TAG_W);
  localparam WAITERS_VALID = (WAITERS == (1 << $clog2(WAITERS)));
  localparam RECALLS_VALID = (RECALL_TRACKERS >= 2) && (RECALL_TRACKERS <= `RK_RECALL_TRACKERS);
  localparam REPLAY_VALID = (REPLAY_DEPTH < (1 << `RK_SEQ_W));

  generate
    if (!MSHRS_VALID) begin : g_bad_mshrs
      $error("rk_device_agent: MSHRS must be a power of two from 32 to %0d", 1 << (`RK_TAG_W - 1));
    end
    if (!WAITERS_VALID) begin : g_bad_waiters
      $error("rk_device_agent: WAITERS must be a power of two");
    end
    if (!RECALLS_VALID) begin : g_bad_recalls
      $error("rk_device_agent: RECALL_TRACKERS must be 2 to %0d", `RK_RECALL_TRACKERS);
    end
    if (!REPLAY_VALID) begin : g_bad_replay
      $error("rk_device_agent: REPLAY_DEPTH must be below %0d", 1 << `RK_SEQ_W);
    end
  endgenerate

  // Ports open one cycle after reset ends
  reg active_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
    end else begin
      active_reg <= 1'b1;
    end
  end

  // Outputs close with rst_n itself. active_reg falls only at the first edge
  // in reset, and a transfer at that edge would land in logic being reset.
  wire                            ports_open = rst_n && active_reg;

  wire                            link_up;
  wire                            link_down;
  wire [       `RK_GRANULE_W-1:0] cfg_granule;

  // Link port channels
  wire                            phy_valid;
  wire                            req_tx_valid;
  wire                            req_tx_ready;
  wire [          `RK_SLOT_W-1:0] req_tx_header;
  wire                            wrt_tx_valid;
  wire                            wrt_tx_ready;
  wire [          `RK_SLOT_W-1:0] wrt_tx_header;
  wire [       `RK_PAYLOAD_W-1:0] wrt_tx_data;
  wire [             COUNT_W-1:0] wrt_tx_count;
  wire                            wrt_tx_last;
  wire                            snp_tx_valid;
  wire                            snp_tx_ready;
  wire [          `RK_SLOT_W-1:0] snp_tx_header;
  wire                            rsp_tx_valid;
  wire                            rsp_tx_ready;
  wire [          `RK_SLOT_W-1:0] rsp_tx_header;
  wire                            dat_tx_valid;
  wire                            dat_tx_ready;
  wire [          `RK_SLOT_W-1:0] dat_tx_header;
  wire [       `RK_PAYLOAD_W-1:0] dat_tx_data;
  wire [             COUNT_W-1:0] dat_tx_count;
  wire                            dat_tx_last;

  wire                            req_rx_valid;
  wire                            req_rx_ready;
  wire [          `RK_SLOT_W-1:0] req_rx_header;
  wire                            wrt_rx_valid;
  wire                            wrt_rx_ready;
  wire [          `RK_SLOT_W-1:0] wrt_rx_header;
  wire [       `RK_PAYLOAD_W-1:0] wrt_rx_data;
  wire [             COUNT_W-1:0] wrt_rx_count;
  wire                            wrt_rx_last;
  wire                            snp_rx_valid;
  wire [          `RK_SLOT_W-1:0] snp_rx_header;
  wire                            rsp_rx_valid;
  wire                            rsp_rx_ready;
  wire [          `RK_SLOT_W-1:0] rsp_rx_header;
  wire                            dat_rx_valid;
  wire                            dat_rx_ready;
  wire [          `RK_SLOT_W-1:0] dat_rx_header;
  wire [       `RK_PAYLOAD_W-1:0] dat_rx_data;
  wire [             COUNT_W-1:0] dat_rx_count;
  wire                            dat_rx_last;

  wire                            stat_flit_tx;
  wire [             COUNT_W-1:0] stat_slots_tx;
  wire [             COUNT_W-1:0] stat_data_slots_tx;
  wire                            stat_flit_rx;
  wire                            stat_crc_error;
  wire [           `RK_SEQ_W-1:0] stat_crc_seq;
  wire                            stat_replay;
  wire                            stat_idle_tx;
  wire [             COUNT_W-1:0] stat_slots_rx;
  wire [             COUNT_W-1:0] stat_data_slots_rx;
  wire [`RK_CHANNELS*COUNT_W-1:0] stat_tx_headers;

  rk_link_port #(
      .REQ_RX_DEPTH(REQ_RX_DEPTH),
      .WRT_RX_DEPTH(WRT_RX_DEPTH),
      .SNP_RX_DEPTH(SNP_RX_DEPTH),
      .RSP_RX_DEPTH(RSP_RX_DEPTH),
      .DAT_RX_DEPTH(DAT_RX_DEPTH),
      .REPLAY_DEPTH(REPLAY_DEPTH)
  ) u_link_port (
      .clk               (clk),
      .rst_n             (rst_n),
      .m_phy_flit        (m_phy_flit),
      .m_phy_valid       (phy_valid),
      .s_phy_flit        (s_phy_flit),
      .s_phy_valid       (s_phy_valid),
      .s_req_valid       (req_tx_valid),
      .s_req_ready       (req_tx_ready),
      .s_req_header      (req_tx_header),
      .s_snp_valid       (snp_tx_valid),
      .s_snp_ready       (snp_tx_ready),
      .s_snp_header      (snp_tx_header),
      .s_rsp_valid       (rsp_tx_valid),
      .s_rsp_ready       (rsp_tx_ready),
      .s_rsp_header      (rsp_tx_header),
      .s_wrt_valid       (wrt_tx_valid),
      .s_wrt_ready       (wrt_tx_ready),
      .s_wrt_header      (wrt_tx_header),
      .s_wrt_data        (wrt_tx_data),
      .s_wrt_count       (wrt_tx_count),
      .s_wrt_last        (wrt_tx_last),
      .s_dat_valid       (dat_tx_valid),
      .s_dat_ready       (dat_tx_ready),
      .s_dat_header      (dat_tx_header),
      .s_dat_data        (dat_tx_data),
      .s_dat_count       (dat_tx_count),
      .s_dat_last        (dat_tx_last),
      .m_req_valid       (req_rx_valid),
      .m_req_ready       (req_rx_ready),
      .m_req_header      (req_rx_header),
      .m_snp_valid       (snp_rx_valid),
      .m_snp_ready       (1'b1),
      .m_snp_header      (snp_rx_header),
      .m_rsp_valid       (rsp_rx_valid),
      .m_rsp_ready       (rsp_rx_ready),
      .m_rsp_header      (rsp_rx_header),
      .m_wrt_valid       (wrt_rx_valid),
      .m_wrt_ready       (wrt_rx_ready),
      .m_wrt_header      (wrt_rx_header),
      .m_wrt_data        (wrt_rx_data),
      .m_wrt_count       (wrt_rx_count),
      .m_wrt_last        (wrt_rx_last),
      .m_dat_valid       (dat_rx_valid),
      .m_dat_ready       (dat_rx_ready),
      .m_dat_header      (dat_rx_header),
      .m_dat_data        (dat_rx_data),
      .m_dat_count       (dat_rx_count),
      .m_dat_last        (dat_rx_last),
      .link_up           (link_up),
      .link_down         (link_down),
      .stat_flit_tx      (stat_flit_tx),
      .stat_slots_tx     (stat_slots_tx),
      .stat_data_slots_tx(stat_data_slots_tx),
      .stat_flit_rx      (stat_flit_rx),
      .stat_crc_error    (stat_crc_error),
      .stat_crc_seq      (stat_crc_seq),
      .stat_replay       (stat_replay),
      .stat_idle_tx      (stat_idle_tx),
      .stat_slots_rx     (stat_slots_rx),
      .stat_data_slots_rx(stat_data_slots_rx),
      .stat_tx_headers   (stat_tx_headers),
      .stat_rx_headers   ()
  );

  assign m_phy_valid = phy_valid & ports_open;

  // RSP routing by opcode
  wire [`RK_OPCODE_W-1:0] rsp_opcode = rsp_rx_header[`RK_HDR_OPCODE];
  wire rsp_for_gpu = (rsp_opcode == `RK_OP_READ_ERROR) || (rsp_opcode == `RK_OP_WRITE_DONE);
  wire rsp_recall_ack = (rsp_opcode == `RK_OP_RECALL_ACK);
  wire rsp_flush_done = (rsp_opcode == `RK_OP_DEVICE_FLUSH_DONE);
  wire [`RK_TAG_W-1:0] rsp_rx_header_tag = rsp_rx_header[`RK_HDR_TAG];
  wire gpu_rsp_ready;

  assign rsp_rx_ready = rsp_for_gpu ? gpu_rsp_ready : 1'b1;

  // The filter sees only the tracker bits of a RecallAck's tag, so one with a
  // higher bit set is refused here, as naming no recall.
  wire rsp_recall_ack_high = |rsp_rx_header_tag[`RK_TAG_W-1:`RK_RECALL_TAG_W];
  wire recall_ack_valid = rsp_rx_valid && rsp_recall_ack && !rsp_recall_ack_high;

  // Packets no unit of this agent takes: any SNP, RSP of other opcodes and a
  // RecallAck refused above
  wire stray_rsp = rsp_rx_valid && !rsp_for_gpu && !recall_ack_valid && !rsp_flush_done;

  // Request and sector counts of the link traffic
  wire [3:0] req_tx_sectors;
  wire [3:0] dat_rx_sectors;
  reg dat_rx_first_reg;
  reg dat_tx_first_reg;

  rk_popcount8 u_req_sectors (
      .in   (req_tx_header[`RK_HDR_MASK]),
      .count(req_tx_sectors)
  );

  rk_popcount8 u_dat_sectors (
      .in   (dat_rx_header[`RK_HDR_MASK]),
      .count(dat_rx_sectors)
  );

  wire read_req_sent = req_tx_valid && req_tx_ready;
  wire dat_rx_start = dat_rx_valid && dat_rx_ready && dat_rx_first_reg &&
      (dat_rx_header[`RK_HDR_OPCODE] == `RK_OP_READ_DATA);
  wire dat_tx_start = dat_tx_valid && dat_tx_ready && dat_tx_first_reg;
  wire rsp_tx_taken = rsp_tx_valid && rsp_tx_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      dat_rx_first_reg <= 1'b1;
      dat_tx_first_reg <= 1'b1;
    end else begin
      if (dat_rx_valid && dat_rx_ready) begin
        dat_rx_first_reg <= dat_rx_last;
      end
      if (dat_tx_valid && dat_tx_ready) begin
        dat_tx_first_reg <= dat_tx_last;
      end
    end
  end

  // Answers taken by the link port and answer headers sent, per channel, for
  // the filter's recall order
  wire [COUNT_W-1:0] tx_dat_sent = stat_tx_headers[`RK_CH_DAT*COUNT_W+:COUNT_W];
  wire [COUNT_W-1:0] tx_rsp_sent = stat_tx_headers[`RK_CH_RSP*COUNT_W+:COUNT_W];

  // GPU port
  wire gpu_arready;
  wire gpu_awready;
  wire gpu_wready;
  wire gpu_rvalid;
  wire gpu_bvalid;
  wire flush_valid;
  wire flush_ready;
  wire [`RK_LINE_ADDR_W-1:0] flush_line;
  wire flush_size;
  wire flush_drained;
  wire flush_release;
  wire stat_read;
  wire stat_read_merged;
  wire stat_followup;
  wire stat_write;
  wire [3:0] stat_sectors_discarded;

  rk_gpu_port #(
      .MSHRS(MSHRS),
      .WAITERS(WAITERS),
      .AXI_ID_W(AXI_ID_W)
  ) u_gpu_port (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_axi_awid            (s_axi_awid),
      .s_axi_awaddr          (s_axi_awaddr),
      .s_axi_awlen           (s_axi_awlen),
      .s_axi_awsize          (s_axi_awsize),
      .s_axi_awburst         (s_axi_awburst),
      .s_axi_awvalid         (s_axi_awvalid & active_reg),
      .s_axi_awready         (gpu_awready),
      .s_axi_wdata           (s_axi_wdata),
      .s_axi_wstrb           (s_axi_wstrb),
      .s_axi_wlast           (s_axi_wlast),
      .s_axi_wvalid          (s_axi_wvalid & active_reg),
      .s_axi_wready          (gpu_wready),
      .s_axi_bid             (s_axi_bid),
      .s_axi_bresp           (s_axi_bresp),
      .s_axi_bvalid          (gpu_bvalid),
      .s_axi_bready          (s_axi_bready),
      .s_axi_arid            (s_axi_arid),
      .s_axi_araddr          (s_axi_araddr),
      .s_axi_arlen           (s_axi_arlen),
      .s_axi_arsize          (s_axi_arsize),
      .s_axi_arburst         (s_axi_arburst),
      .s_axi_arvalid         (s_axi_arvalid & active_reg),
      .s_axi_arready         (gpu_arready),
      .s_axi_rid             (s_axi_rid),
      .s_axi_rdata           (s_axi_rdata),
      .s_axi_rresp           (s_axi_rresp),
      .s_axi_rlast           (s_axi_rlast),
      .s_axi_rvalid          (gpu_rvalid),
      .s_axi_rready          (s_axi_rready),
      .m_req_valid           (req_tx_valid),
      .m_req_ready           (req_tx_ready),
      .m_req_header          (req_tx_header),
      .m_wrt_valid           (wrt_tx_valid),
      .m_wrt_ready           (wrt_tx_ready),
      .m_wrt_header          (wrt_tx_header),
      .m_wrt_data            (wrt_tx_data),
      .m_wrt_count           (wrt_tx_count),
      .m_wrt_last            (wrt_tx_last),
      .s_dat_valid           (dat_rx_valid),
      .s_dat_ready           (dat_rx_ready),
      .s_dat_header          (dat_rx_header),
      .s_dat_data            (dat_rx_data),
      .s_dat_count           (dat_rx_count),
      .s_dat_last            (dat_rx_last),
      .s_rsp_valid           (rsp_rx_valid & rsp_for_gpu),
      .s_rsp_ready           (gpu_rsp_ready),
      .s_rsp_header          (rsp_rx_header),
      .link_up               (link_up),
      .link_down             (link_down),
      .cfg_granule           (cfg_granule),
      .s_flush_valid         (flush_valid),
      .s_flush_ready         (flush_ready),
      .s_flush_line          (flush_line),
      .s_flush_size          (flush_size),
      .m_flush_drained       (flush_drained),
      .s_flush_release       (flush_release),
      .stat_read             (stat_read),
      .stat_read_merged      (stat_read_merged),
      .stat_followup         (stat_followup),
      .stat_write            (stat_write),
      .stat_sectors_discarded(stat_sectors_discarded),
      .mshr_count            ()
  );

  assign s_axi_awready = gpu_awready & ports_open;
  assign s_axi_wready  = gpu_wready & ports_open;
  assign s_axi_arready = gpu_arready & ports_open;
  assign s_axi_rvalid  = gpu_rvalid & ports_open;
  assign s_axi_bvalid  = gpu_bvalid & ports_open;

  // Remote filter
  wire                             hop_valid;
  wire                             hop_ready;
  wire [   `RK_HOST_TRACKER_W-1:0] hop_tracker;
  wire [      `RK_LINE_ADDR_W-1:0] hop_line;
  wire                             hop_write;
  wire                             hop_result_valid;
  wire [   `RK_HOST_TRACKER_W-1:0] hop_result_tracker;
  wire [     `RK_HOP_RESULT_W-1:0] hop_result;
  wire                             wake_valid;
  wire [         FILTER_SET_W-1:0] wake_set;
  wire                             snap_valid;
  wire [     `RK_RECALL_TAG_W-1:0] snap_recall;
  wire [    `RK_REGION_ADDR_W-1:0] snap_region;
  wire [  `RK_RECALL_TRACKERS-1:0] recall_blocked;
  wire                             drain_valid;
  wire                             drain_ready;
  wire [    `RK_REGION_ADDR_W-1:0] drain_first;
  wire [      `RK_REGION_ADDR_W:0] drain_limit;
  wire                             drain_done;
  wire                             filter_trusted;
  wire [       FILTER_COUNT_W-1:0] filter_valid_count;
  wire [FILTER_RECALL_COUNT_W-1:0] filter_recalls_in_flight;
  wire [       RECALL_COUNT_W-1:0] recalls_in_flight;
  wire                             stat_recall;
  wire                             stat_recall_done;
  wire                             stat_victim_wait;
  wire                             stat_parked;
  wire                             filter_protocol_error;
  wire                             lookup_ready;
  wire                             lookup_valid;

  rk_filter #(
      .ENTRIES        (FILTER_ENTRIES),
      .HOST_TRACKERS  (HOST_TRACKERS),
      .RECALL_TRACKERS(RECALL_TRACKERS)
  ) u_filter (
      .clk               (clk),
      .rst_n             (rst_n),
      .link_up           (link_up),
      .link_down         (link_down),
      .s_lookup_valid    (s_lookup_valid & active_reg),
      .s_lookup_ready    (lookup_ready),
      .s_lookup_line     (s_lookup_line),
      .s_lookup_id       (s_lookup_id),
      .m_lookup_valid    (lookup_valid),
      .m_lookup_id       (m_lookup_id),
      .m_lookup_host_held(m_lookup_host_held),
      .s_hop_valid       (hop_valid),
      .s_hop_ready       (hop_ready),
      .s_hop_tracker     (hop_tracker),
      .s_hop_line        (hop_line),
      .s_hop_write       (hop_write),
      .m_hop_valid       (hop_result_valid),
      .m_hop_tracker     (hop_result_tracker),
      .m_hop_result      (hop_result),
      .m_wake_valid      (wake_valid),
      .m_wake_set        (wake_set),
      .m_snap_valid      (snap_valid),
      .m_snap_recall     (snap_recall),
      .m_snap_region     (snap_region),
      .s_recall_blocked  (recall_blocked[RECALL_TRACKERS-1:0]),
      .tx_dat_taken      (dat_tx_start),
      .tx_rsp_taken      (rsp_tx_taken),
      .tx_dat_sent       (tx_dat_sent),
      .tx_rsp_sent       (tx_rsp_sent),
      .m_recall_valid    (snp_tx_valid),
      .m_recall_ready    (snp_tx_ready),
      .m_recall_header   (snp_tx_header),
      .s_recall_ack_valid(recall_ack_valid),
      .s_recall_ack_tag  (rsp_rx_header_tag[`RK_RECALL_TAG_W-1:0]),
      .s_flush_done_valid(rsp_rx_valid & rsp_flush_done),
      .s_drain_valid     (drain_valid),
      .s_drain_ready     (drain_ready),
      .s_drain_first     (drain_first),
      .s_drain_limit     (drain_limit),
      .m_drain_done      (drain_done),
      .filter_trusted    (filter_trusted),
      .filter_valid_count(filter_valid_count),
      .recalls_in_flight (filter_recalls_in_flight),
      .stat_recall       (stat_recall),
      .stat_recall_done  (stat_recall_done),
      .stat_victim_wait  (stat_victim_wait),
      .stat_parked       (stat_parked),
      .evt_protocol_error(filter_protocol_error)
  );

  // Zero-extended for the register block, which counts up to the default size
  assign recalls_in_flight = filter_recalls_in_flight | {RECALL_COUNT_W{1'b0}};

  assign s_lookup_ready = lookup_ready & ports_open;
  assign m_lookup_valid = lookup_valid & ports_open;

  // Host-request handler
  wire [    `RK_MEM_ID_W-1:0] handler_awid;
  wire [  `RK_AXI_ADDR_W-1:0] handler_awaddr;
  wire [   `RK_AXI_LEN_W-1:0] handler_awlen;
  wire [  `RK_AXI_SIZE_W-1:0] handler_awsize;
  wire [ `RK_AXI_BURST_W-1:0] handler_awburst;
  wire                        handler_awvalid;
  wire                        handler_awready;
  wire [  `RK_AXI_DATA_W-1:0] handler_wdata;
  wire [  `RK_AXI_STRB_W-1:0] handler_wstrb;
  wire                        handler_wlast;
  wire                        handler_wvalid;
  wire                        handler_wready;
  wire [    `RK_MEM_ID_W-1:0] handler_bid;
  wire [  `RK_AXI_RESP_W-1:0] handler_bresp;
  wire                        handler_bvalid;
  wire                        handler_bready;
  wire [    `RK_MEM_ID_W-1:0] handler_arid;
  wire [  `RK_AXI_ADDR_W-1:0] handler_araddr;
  wire [   `RK_AXI_LEN_W-1:0] handler_arlen;
  wire [  `RK_AXI_SIZE_W-1:0] handler_arsize;
  wire [ `RK_AXI_BURST_W-1:0] handler_arburst;
  wire                        handler_arvalid;
  wire                        handler_arready;
  wire [    `RK_MEM_ID_W-1:0] handler_rid;
  wire [  `RK_AXI_DATA_W-1:0] handler_rdata;
  wire [  `RK_AXI_RESP_W-1:0] handler_rresp;
  wire                        handler_rlast;
  wire                        handler_rvalid;
  wire                        handler_rready;
  wire                        handler_inval_valid;
  wire                        handler_inval_ready;
  wire [ `RK_LINE_ADDR_W-1:0] handler_inval_line;
  wire [`RK_INVAL_SIZE_W-1:0] handler_inval_size;
  wire                        handler_inval_ack;
  wire                        stat_host_req;
  wire                        memory_error;
  wire [       `RK_ERR_W-1:0] memory_code;
  wire [ `RK_LINE_ADDR_W-1:0] memory_line;
  wire [                 1:0] handler_protocol_count;
  wire [ `RK_LINE_ADDR_W-1:0] handler_protocol_line;

  rk_host_handler #(
      .TRACKERS      (HOST_TRACKERS),
      .WRITE_TRACKERS(HOST_WRITE_TRACKERS),
      .FILTER_ENTRIES(FILTER_ENTRIES)
  ) u_handler (
      .clk               (clk),
      .rst_n             (rst_n),
      .link_up           (link_up),
      .link_down         (link_down),
      .s_req_valid       (req_rx_valid),
      .s_req_ready       (req_rx_ready),
      .s_req_header      (req_rx_header),
      .s_wrt_valid       (wrt_rx_valid),
      .s_wrt_ready       (wrt_rx_ready),
      .s_wrt_header      (wrt_rx_header),
      .s_wrt_data        (wrt_rx_data),
      .s_wrt_count       (wrt_rx_count),
      .s_wrt_last        (wrt_rx_last),
      .m_dat_valid       (dat_tx_valid),
      .m_dat_ready       (dat_tx_ready),
      .m_dat_header      (dat_tx_header),
      .m_dat_data        (dat_tx_data),
      .m_dat_count       (dat_tx_count),
      .m_dat_last        (dat_tx_last),
      .m_rsp_valid       (rsp_tx_valid),
      .m_rsp_ready       (rsp_tx_ready),
      .m_rsp_header      (rsp_tx_header),
      .m_hop_valid       (hop_valid),
      .m_hop_ready       (hop_ready),
      .m_hop_tracker     (hop_tracker),
      .m_hop_line        (hop_line),
      .m_hop_write       (hop_write),
      .s_hop_valid       (hop_result_valid),
      .s_hop_tracker     (hop_result_tracker),
      .s_hop_result      (hop_result),
      .s_wake_valid      (wake_valid),
      .s_wake_set        (wake_set),
      .s_snap_valid      (snap_valid),
      .s_snap_recall     (snap_recall),
      .s_snap_region     (snap_region),
      .m_recall_blocked  (recall_blocked),
      .m_axi_awid        (handler_awid),
      .m_axi_awaddr      (handler_awaddr),
      .m_axi_awlen       (handler_awlen),
      .m_axi_awsize      (handler_awsize),
      .m_axi_awburst     (handler_awburst),
      .m_axi_awvalid     (handler_awvalid),
      .m_axi_awready     (handler_awready),
      .m_axi_wdata       (handler_wdata),
      .m_axi_wstrb       (handler_wstrb),
      .m_axi_wlast       (handler_wlast),
      .m_axi_wvalid      (handler_wvalid),
      .m_axi_wready      (handler_wready),
      .m_axi_bid         (handler_bid),
      .m_axi_bresp       (handler_bresp),
      .m_axi_bvalid      (handler_bvalid),
      .m_axi_bready      (handler_bready),
      .m_axi_arid        (handler_arid),
      .m_axi_araddr      (handler_araddr),
      .m_axi_arlen       (handler_arlen),
      .m_axi_arsize      (handler_arsize),
      .m_axi_arburst     (handler_arburst),
      .m_axi_arvalid     (handler_arvalid),
      .m_axi_arready     (handler_arready),
      .m_axi_rid         (handler_rid),
      .m_axi_rdata       (handler_rdata),
      .m_axi_rresp       (handler_rresp),
      .m_axi_rlast       (handler_rlast),
      .m_axi_rvalid      (handler_rvalid),
      .m_axi_rready      (handler_rready),
      .m_inval_valid     (handler_inval_valid),
      .m_inval_ready     (handler_inval_ready),
      .m_inval_line      (handler_inval_line),
      .m_inval_size      (handler_inval_size),
      .s_inval_ack       (handler_inval_ack),
      .stat_host_req     (stat_host_req),
      .evt_memory_error  (memory_error),
      .evt_memory_code   (memory_code),
      .evt_memory_line   (memory_line),
      .evt_protocol_count(handler_protocol_count),
      .evt_protocol_line (handler_protocol_line)
  );

  // Maintenance engine
  wire [         `RK_ADDR_W-1:0] cfg_ring_base;
  wire [`RK_RING_LOG_SIZE_W-1:0] cfg_ring_log_size;
  wire [   `RK_RING_INDEX_W-1:0] cfg_ring_tail;
  wire                           cfg_ring_enable;
  wire                           ring_restart;
  wire                           ring_clear;
  wire [   `RK_RING_INDEX_W-1:0] ring_head;
  wire [   `RK_RING_INDEX_W-1:0] ring_done;
  wire                           ring_busy;
  wire                           ring_stopped;
  wire                           evt_ring_complete;
  wire                           evt_ring_error;
  wire [     `RK_RING_ERR_W-1:0] evt_ring_cause;
  wire [   `RK_RING_INDEX_W-1:0] evt_ring_index;
  wire [       `RK_MEM_ID_W-1:0] maint_arid;
  wire [     `RK_AXI_ADDR_W-1:0] maint_araddr;
  wire [      `RK_AXI_LEN_W-1:0] maint_arlen;
  wire [     `RK_AXI_SIZE_W-1:0] maint_arsize;
  wire [    `RK_AXI_BURST_W-1:0] maint_arburst;
  wire                           maint_arvalid;
  wire                           maint_arready;
  wire [       `RK_MEM_ID_W-1:0] maint_rid;
  wire [     `RK_AXI_DATA_W-1:0] maint_rdata;
  wire [     `RK_AXI_RESP_W-1:0] maint_rresp;
  wire                           maint_rlast;
  wire                           maint_rvalid;
  wire                           maint_rready;
  wire                           maint_inval_valid;
  wire                           maint_inval_ready;
  wire [    `RK_LINE_ADDR_W-1:0] maint_inval_line;
  wire [   `RK_INVAL_SIZE_W-1:0] maint_inval_size;
  wire                           maint_inval_ack;

  rk_maint u_maint (
      .clk              (clk),
      .rst_n            (rst_n),
      .link_up          (link_up),
      .cfg_ring_base    (cfg_ring_base),
      .cfg_ring_log_size(cfg_ring_log_size),
      .cfg_ring_tail    (cfg_ring_tail),
      .cfg_ring_enable  (cfg_ring_enable),
      .ring_restart     (ring_restart),
      .ring_clear       (ring_clear),
      .ring_head        (ring_head),
      .ring_done        (ring_done),
      .ring_busy        (ring_busy),
      .ring_stopped     (ring_stopped),
      .evt_ring_complete(evt_ring_complete),
      .evt_ring_error   (evt_ring_error),
      .evt_ring_cause   (evt_ring_cause),
      .evt_ring_index   (evt_ring_index),
      .m_axi_arid       (maint_arid),
      .m_axi_araddr     (maint_araddr),
      .m_axi_arlen      (maint_arlen),
      .m_axi_arsize     (maint_arsize),
      .m_axi_arburst    (maint_arburst),
      .m_axi_arvalid    (maint_arvalid),
      .m_axi_arready    (maint_arready),
      .m_axi_rid        (maint_rid),
      .m_axi_rdata      (maint_rdata),
      .m_axi_rresp      (maint_rresp),
      .m_axi_rlast      (maint_rlast),
      .m_axi_rvalid     (maint_rvalid),
      .m_axi_rready     (maint_rready),
      .m_inval_valid    (maint_inval_valid),
      .m_inval_ready    (maint_inval_ready),
      .m_inval_line     (maint_inval_line),
      .m_inval_size     (maint_inval_size),
      .s_inval_ack      (maint_inval_ack),
      .m_drain_valid    (drain_valid),
      .m_drain_ready    (drain_ready),
      .m_drain_first    (drain_first),
      .m_drain_limit    (drain_limit),
      .s_drain_done     (drain_done),
      .filter_trusted   (filter_trusted),
      .m_flush_valid    (flush_valid),
      .m_flush_ready    (flush_ready),
      .m_flush_line     (flush_line),
      .m_flush_size     (flush_size),
      .s_flush_drained  (flush_drained),
      .m_flush_release  (flush_release)
  );

  // GPU memory arbiter
  wire mem_awvalid;
  wire mem_wvalid;
  wire mem_bready;
  wire mem_arvalid;
  wire mem_rready;
  wire inval_valid;

  rk_mem_arb u_mem_arb (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_handler_axi_awid   (handler_awid),
      .s_handler_axi_awaddr (handler_awaddr),
      .s_handler_axi_awlen  (handler_awlen),
      .s_handler_axi_awsize (handler_awsize),
      .s_handler_axi_awburst(handler_awburst),
      .s_handler_axi_awvalid(handler_awvalid),
      .s_handler_axi_awready(handler_awready),
      .s_handler_axi_wdata  (handler_wdata),
      .s_handler_axi_wstrb  (handler_wstrb),
      .s_handler_axi_wlast  (handler_wlast),
      .s_handler_axi_wvalid (handler_wvalid),
      .s_handler_axi_wready (handler_wready),
      .s_handler_axi_bid    (handler_bid),
      .s_handler_axi_bresp  (handler_bresp),
      .s_handler_axi_bvalid (handler_bvalid),
      .s_handler_axi_bready (handler_bready),
      .s_handler_axi_arid   (handler_arid),
      .s_handler_axi_araddr (handler_araddr),
      .s_handler_axi_arlen  (handler_arlen),
      .s_handler_axi_arsize (handler_arsize),
      .s_handler_axi_arburst(handler_arburst),
      .s_handler_axi_arvalid(handler_arvalid),
      .s_handler_axi_arready(handler_arready),
      .s_handler_axi_rid    (handler_rid),
      .s_handler_axi_rdata  (handler_rdata),
      .s_handler_axi_rresp  (handler_rresp),
      .s_handler_axi_rlast  (handler_rlast),
      .s_handler_axi_rvalid (handler_rvalid),
      .s_handler_axi_rready (handler_rready),
      .s_maint_axi_arid     (maint_arid),
      .s_maint_axi_araddr   (maint_araddr),
      .s_maint_axi_arlen    (maint_arlen),
      .s_maint_axi_arsize   (maint_arsize),
      .s_maint_axi_arburst  (maint_arburst),
      .s_maint_axi_arvalid  (maint_arvalid),
      .s_maint_axi_arready  (maint_arready),
      .s_maint_axi_rid      (maint_rid),
      .s_maint_axi_rdata    (maint_rdata),
      .s_maint_axi_rresp    (maint_rresp),
      .s_maint_axi_rlast    (maint_rlast),
      .s_maint_axi_rvalid   (maint_rvalid),
      .s_maint_axi_rready   (maint_rready),
      .s_handler_inval_valid(handler_inval_valid),
      .s_handler_inval_ready(handler_inval_ready),
      .s_handler_inval_line (handler_inval_line),
      .s_handler_inval_size (handler_inval_size),
      .m_handler_inval_ack  (handler_inval_ack),
      .s_maint_inval_valid  (maint_inval_valid),
      .s_maint_inval_ready  (maint_inval_ready),
      .s_maint_inval_line   (maint_inval_line),
      .s_maint_inval_size   (maint_inval_size),
      .m_maint_inval_ack    (maint_inval_ack),
      .m_axi_awid           (m_axi_awid),
      .m_axi_awaddr         (m_axi_awaddr),
      .m_axi_awlen          (m_axi_awlen),
      .m_axi_awsize         (m_axi_awsize),
      .m_axi_awburst        (m_axi_awburst),
      .m_axi_awvalid        (mem_awvalid),
      .m_axi_awready        (m_axi_awready & active_reg),
      .m_axi_wdata          (m_axi_wdata),
      .m_axi_wstrb          (m_axi_wstrb),
      .m_axi_wlast          (m_axi_wlast),
      .m_axi_wvalid         (mem_wvalid),
      .m_axi_wready         (m_axi_wready & active_reg),
      .m_axi_bid            (m_axi_bid),
      .m_axi_bresp          (m_axi_bresp),
      .m_axi_bvalid         (m_axi_bvalid & active_reg),
      .m_axi_bready         (mem_bready),
      .m_axi_arid           (m_axi_arid),
      .m_axi_araddr         (m_axi_araddr),
      .m_axi_arlen          (m_axi_arlen),
      .m_axi_arsize         (m_axi_arsize),
      .m_axi_arburst        (m_axi_arburst),
      .m_axi_arvalid        (mem_arvalid),
      .m_axi_arready        (m_axi_arready & active_reg),
      .m_axi_rid            (m_axi_rid),
      .m_axi_rdata          (m_axi_rdata),
      .m_axi_rresp          (m_axi_rresp),
      .m_axi_rlast          (m_axi_rlast),
      .m_axi_rvalid         (m_axi_rvalid & active_reg),
      .m_axi_rready         (mem_rready),
      .m_inval_valid        (inval_valid),
      .m_inval_ready        (m_inval_ready & active_reg),
      .m_inval_line         (m_inval_line),
      .m_inval_size         (m_inval_size),
      .s_inval_ack          (s_inval_ack & active_reg)
  );

  assign m_axi_awvalid = mem_awvalid & ports_open;
  assign m_axi_wvalid  = mem_wvalid & ports_open;
  assign m_axi_bready  = mem_bready & ports_open;
  assign m_axi_arvalid = mem_arvalid & ports_open;
  assign m_axi_rready  = mem_rready & ports_open;
  assign m_inval_valid = inval_valid & ports_open;

  // Registers
  wire                       apb_pready;

  // Protocol errors. The handler and the filter report a packet one cycle
  // after taking it, so stray packets are staged to the same cycle, and the
  // RSP's tag is kept for the filter's RecallAck errors.
  reg                        stray_snp_reg;
  reg                        stray_rsp_reg;
  reg  [`RK_LINE_ADDR_W-1:0] stray_snp_line_reg;
  reg  [      `RK_TAG_W-1:0] rsp_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stray_snp_reg <= 1'b0;
      stray_rsp_reg <= 1'b0;
    end else begin
      stray_snp_reg <= snp_rx_valid;
      stray_rsp_reg <= stray_rsp;
    end
  end

  always @(posedge clk) begin
    stray_snp_line_reg <= snp_rx_header[`RK_HDR_LINE];
    rsp_tag_reg        <= rsp_rx_header_tag;
  end

  wire rsp_protocol_error = stray_rsp_reg || filter_protocol_error;
  wire [`RK_LOG_COUNT_W-1:0] protocol_count = {1'b0, handler_protocol_count} +
      {2'd0, stray_snp_reg} + {2'd0, rsp_protocol_error};
  wire [`RK_LINE_ADDR_W-1:0] protocol_addr =
      (handler_protocol_count != 2'd0) ? handler_protocol_line :
      stray_snp_reg ? stray_snp_line_reg :
      {{(`RK_LINE_ADDR_W - `RK_TAG_W) {1'b0}}, rsp_tag_reg};

  rk_agent_regs #(
      .DEVICE        (1),
      .FILTER_COUNT_W(FILTER_COUNT_W)
  ) u_regs (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_apb_psel            (s_apb_psel),
      .s_apb_penable         (s_apb_penable),
      .s_apb_pwrite          (s_apb_pwrite),
      .s_apb_paddr           (s_apb_paddr),
      .s_apb_pwdata          (s_apb_pwdata),
      .s_apb_prdata          (s_apb_prdata),
      .s_apb_pready          (apb_pready),
      .s_apb_pslverr         (s_apb_pslverr),
      .cfg_granule           (cfg_granule),
      .link_up               (link_up),
      .evt_link_down         (link_down),
      .filter_trusted        (filter_trusted),
      .irq                   (irq),
      .stat_flit_tx          (stat_flit_tx),
      .stat_slots_tx         (stat_slots_tx),
      .stat_data_slots_tx    (stat_data_slots_tx),
      .stat_flit_rx          (stat_flit_rx),
      .stat_crc_error        (stat_crc_error),
      .stat_crc_seq          (stat_crc_seq),
      .stat_replay           (stat_replay),
      .stat_idle_tx          (stat_idle_tx),
      .stat_slots_rx         (stat_slots_rx),
      .stat_data_slots_rx    (stat_data_slots_rx),
      .stat_read             (stat_read),
      .stat_read_merged      (stat_read_merged),
      .stat_followup         (stat_followup),
      .stat_read_req         (read_req_sent),
      .stat_sectors_req      (read_req_sent ? req_tx_sectors : 4'd0),
      .stat_sectors_rx       (dat_rx_start ? dat_rx_sectors : 4'd0),
      .stat_sectors_discarded(stat_sectors_discarded),
      .stat_write            (stat_write),
      .filter_valid_count    (filter_valid_count),
      .stat_recall           (stat_recall),
      .stat_recall_done      (stat_recall_done),
      .stat_victim_wait      (stat_victim_wait),
      .stat_host_req         (stat_host_req),
      .stat_parked           (stat_parked),
      .stat_hit              (1'b0),
      .stat_miss             (1'b0),
      .stat_snoop            (1'b0),
      .stat_writeback        (1'b0),
      .stat_proxy_read       (1'b0),
      .stat_proxy_claim      (1'b0),
      .stat_proxy_write      (1'b0),
      .stat_recall_rx        (1'b0),
      .stat_recall_line      (1'b0),
      .recalls_in_flight     (recalls_in_flight),
      .evt_protocol_count    (protocol_count),
      .evt_protocol_code     (`RK_ERR_PROTOCOL),
      .evt_protocol_addr     (protocol_addr),
      .evt_memory_error      (memory_error),
      .evt_memory_code       (memory_code),
      .evt_memory_line       (memory_line),
      .evt_poison_error      (1'b0),
      .evt_poison_line       ({`RK_LINE_ADDR_W{1'b0}}),
      .cfg_ring_base         (cfg_ring_base),
      .cfg_ring_log_size     (cfg_ring_log_size),
      .cfg_ring_tail         (cfg_ring_tail),
      .cfg_ring_enable       (cfg_ring_enable),
      .ring_restart          (ring_restart),
      .ring_clear            (ring_clear),
      .ring_head             (ring_head),
      .ring_done             (ring_done),
      .ring_busy             (ring_busy),
      .ring_stopped          (ring_stopped),
      .evt_ring_complete     (evt_ring_complete),
      .evt_ring_error        (evt_ring_error),
      .evt_ring_cause        (evt_ring_cause),
      .evt_ring_index        (evt_ring_index)
  );

  assign s_apb_pready = apb_pready & ports_open;

endmodule
