// Host agent top
//
// The client (client cache with its miss and snoop controller) serves GPU
// reads and writes that arrive over the link port, and reaches the CPU's
// fabric through the fabric port. The device-range proxy carries the home's
// requests for GPU memory across the link and runs the device's recalls
// through the fabric port's recall class.

`include "rk_defs.vh"

module rk_host_agent #(
    // Table sizes, the specification's by default
    parameter CACHE_BYTES       = 524288,
    parameter CLIENT_MSHRS      = `RK_CLIENT_MSHRS,
    parameter WRITEBACK_ENTRIES = `RK_WRITEBACK_ENTRIES,
    parameter REPLAY_DEPTH      = `RK_REPLAY_DEPTH,
    parameter REQ_RX_DEPTH      = `RK_RX_DEPTH_REQ,
    parameter WRT_RX_DEPTH      = `RK_RX_DEPTH_WRT,
    parameter SNP_RX_DEPTH      = `RK_RX_DEPTH_SNP,
    parameter RSP_RX_DEPTH      = `RK_RX_DEPTH_RSP,
    parameter DAT_RX_DEPTH      = `RK_RX_DEPTH_DAT,
    parameter FAB_SNP_DEPTH     = 16,
    parameter FAB_RSP_DEPTH     = 16,
    parameter FAB_DAT_DEPTH     = 16
) (
    input wire clk,
    input wire rst_n,

    // Fabric requests to the home
    output wire                       m_fab_req_valid,
    output wire [   `RK_FAB_OP_W-1:0] m_fab_req_op,
    output wire [  `RK_FAB_TXN_W-1:0] m_fab_req_txn,
    output wire [`RK_LINE_ADDR_W-1:0] m_fab_req_line,
    output wire [     `RK_MASK_W-1:0] m_fab_req_mask,
    output wire                       m_fab_req_recall,
    input  wire                       m_fab_req_credit,
    input  wire                       m_fab_req_recall_credit,

    // Fabric responses to the home
    output wire                       m_fab_rsp_valid,
    output wire [   `RK_FAB_OP_W-1:0] m_fab_rsp_op,
    output wire [  `RK_FAB_TXN_W-1:0] m_fab_rsp_txn,
    output wire [`RK_LINE_ADDR_W-1:0] m_fab_rsp_line,
    output wire [    `RK_MOESI_W-1:0] m_fab_rsp_state,
    output wire                       m_fab_rsp_data,
    output wire [      `RK_ERR_W-1:0] m_fab_rsp_err,
    input  wire                       m_fab_rsp_credit,

    // Fabric data to the home
    output wire                            m_fab_dat_valid,
    output wire [        `RK_FAB_OP_W-1:0] m_fab_dat_kind,
    output wire [       `RK_FAB_TXN_W-1:0] m_fab_dat_txn,
    output wire [     `RK_LINE_ADDR_W-1:0] m_fab_dat_line,
    output wire                            m_fab_dat_half,
    output wire [`RK_FAB_HALF_SECTORS-1:0] m_fab_dat_sectors,
    output wire [`RK_FAB_HALF_SECTORS-1:0] m_fab_dat_dirty,
    output wire [      `RK_FAB_DATA_W-1:0] m_fab_dat_data,
    input  wire                            m_fab_dat_credit,

    // Fabric snoops from the home
    input  wire                       s_fab_snp_valid,
    input  wire [   `RK_FAB_OP_W-1:0] s_fab_snp_op,
    input  wire [  `RK_FAB_TXN_W-1:0] s_fab_snp_txn,
    input  wire [`RK_LINE_ADDR_W-1:0] s_fab_snp_line,
    output wire                       s_fab_snp_credit,

    // Fabric completions from the home
    input  wire                     s_fab_rsp_valid,
    input  wire [ `RK_FAB_OP_W-1:0] s_fab_rsp_op,
    input  wire [`RK_FAB_TXN_W-1:0] s_fab_rsp_txn,
    input  wire [  `RK_MOESI_W-1:0] s_fab_rsp_state,
    input  wire [   `RK_MASK_W-1:0] s_fab_rsp_mask,
    input  wire [    `RK_ERR_W-1:0] s_fab_rsp_err,
    output wire                     s_fab_rsp_credit,

    // Fabric data from the home
    input  wire                            s_fab_dat_valid,
    input  wire [        `RK_FAB_OP_W-1:0] s_fab_dat_kind,
    input  wire [       `RK_FAB_TXN_W-1:0] s_fab_dat_txn,
    input  wire [     `RK_LINE_ADDR_W-1:0] s_fab_dat_line,
    input  wire                            s_fab_dat_half,
    input  wire [`RK_FAB_HALF_SECTORS-1:0] s_fab_dat_sectors,
    input  wire [`RK_FAB_HALF_SECTORS-1:0] s_fab_dat_dirty,
    input  wire [      `RK_FAB_DATA_W-1:0] s_fab_dat_data,
    output wire                            s_fab_dat_credit,

    // Home requests for GPU memory
    input  wire                       s_fab_req_valid,
    input  wire [   `RK_FAB_OP_W-1:0] s_fab_req_op,
    input  wire [  `RK_FAB_TXN_W-1:0] s_fab_req_txn,
    input  wire [`RK_LINE_ADDR_W-1:0] s_fab_req_line,
    input  wire [     `RK_MASK_W-1:0] s_fab_req_mask,
    output wire                       s_fab_req_credit,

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
  // in reset, and a transfer or credit at that edge would land in logic being
  // reset.
  wire                                     ports_open = rst_n && active_reg;

  wire                                     link_up;
  wire                                     link_down;

  // Link port channels
  wire                                     phy_valid;
  wire                                     req_rx_valid;
  wire                                     req_rx_ready;
  wire [                   `RK_SLOT_W-1:0] req_rx_header;
  wire                                     wrt_rx_valid;
  wire                                     wrt_rx_ready;
  wire [                   `RK_SLOT_W-1:0] wrt_rx_header;
  wire [                `RK_PAYLOAD_W-1:0] wrt_rx_data;
  wire [             `RK_SLOT_COUNT_W-1:0] wrt_rx_count;
  wire                                     wrt_rx_last;
  wire                                     snp_rx_valid;
  wire                                     snp_rx_ready;
  wire [                   `RK_SLOT_W-1:0] snp_rx_header;
  wire                                     rsp_rx_valid;
  wire                                     rsp_rx_ready;
  wire [                   `RK_SLOT_W-1:0] rsp_rx_header;
  wire                                     dat_rx_valid;
  wire                                     dat_rx_ready;
  wire [                   `RK_SLOT_W-1:0] dat_rx_header;
  wire [                `RK_PAYLOAD_W-1:0] dat_rx_data;
  wire [             `RK_SLOT_COUNT_W-1:0] dat_rx_count;
  wire                                     dat_rx_last;

  wire                                     dat_tx_valid;
  wire                                     dat_tx_ready;
  wire [                   `RK_SLOT_W-1:0] dat_tx_header;
  wire [                `RK_PAYLOAD_W-1:0] dat_tx_data;
  wire [             `RK_SLOT_COUNT_W-1:0] dat_tx_count;
  wire                                     dat_tx_last;
  wire                                     rsp_tx_valid;
  wire                                     rsp_tx_ready;
  wire [                   `RK_SLOT_W-1:0] rsp_tx_header;
  wire                                     link_rsp_valid;
  wire                                     link_rsp_ready;
  wire [                   `RK_SLOT_W-1:0] link_rsp_header;
  wire                                     req_tx_valid;
  wire                                     req_tx_ready;
  wire [                   `RK_SLOT_W-1:0] req_tx_header;
  wire                                     wrt_tx_valid;
  wire                                     wrt_tx_ready;
  wire [                   `RK_SLOT_W-1:0] wrt_tx_header;
  wire [                `RK_PAYLOAD_W-1:0] wrt_tx_data;
  wire [             `RK_SLOT_COUNT_W-1:0] wrt_tx_count;
  wire                                     wrt_tx_last;
  wire                                     proxy_rsp_tx_valid;
  wire                                     proxy_rsp_tx_ready;
  wire [                   `RK_SLOT_W-1:0] proxy_rsp_tx_header;
  wire [`RK_CHANNELS*`RK_SLOT_COUNT_W-1:0] rx_headers;

  wire                                     stat_flit_tx;
  wire [                              2:0] stat_slots_tx;
  wire [                              2:0] stat_data_slots_tx;
  wire                                     stat_flit_rx;
  wire                                     stat_crc_error;
  wire [                    `RK_SEQ_W-1:0] stat_crc_seq;
  wire                                     stat_replay;
  wire                                     stat_idle_tx;
  wire [             `RK_SLOT_COUNT_W-1:0] stat_slots_rx;
  wire [             `RK_SLOT_COUNT_W-1:0] stat_data_slots_rx;
  wire                                     stat_hit;
  wire                                     stat_miss;
  wire                                     stat_snoop;
  wire                                     stat_writeback;
  wire                                     evt_poison_error;
  wire [              `RK_LINE_ADDR_W-1:0] evt_poison_line;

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
      .s_snp_valid       (1'b0),
      .s_snp_ready       (),
      .s_snp_header      ({`RK_SLOT_W{1'b0}}),
      .s_rsp_valid       (link_rsp_valid),
      .s_rsp_ready       (link_rsp_ready),
      .s_rsp_header      (link_rsp_header),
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
      .m_snp_ready       (snp_rx_ready),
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
      .stat_tx_headers   (),
      .stat_rx_headers   (rx_headers)
  );

  assign m_phy_valid = phy_valid & ports_open;

  // Link RSP: the client's ReadError and WriteDone, the proxy's RecallAck and DeviceFlushDone
  rk_header_arb u_rsp_tx_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .s0_valid (rsp_tx_valid),
      .s0_ready (rsp_tx_ready),
      .s0_header(rsp_tx_header),
      .s1_valid (proxy_rsp_tx_valid),
      .s1_ready (proxy_rsp_tx_ready),
      .s1_header(proxy_rsp_tx_header),
      .m_valid  (link_rsp_valid),
      .m_ready  (link_rsp_ready),
      .m_header (link_rsp_header)
  );

  // Client to fabric port streams
  wire                            creq_valid;
  wire                            creq_ready;
  wire [        `RK_FAB_OP_W-1:0] creq_op;
  wire [       `RK_FAB_TXN_W-1:0] creq_txn;
  wire [     `RK_LINE_ADDR_W-1:0] creq_line;
  wire [          `RK_MASK_W-1:0] creq_mask;
  wire                            crsp_out_valid;
  wire                            crsp_out_ready;
  wire [        `RK_FAB_OP_W-1:0] crsp_out_op;
  wire [       `RK_FAB_TXN_W-1:0] crsp_out_txn;
  wire [     `RK_LINE_ADDR_W-1:0] crsp_out_line;
  wire [         `RK_MOESI_W-1:0] crsp_out_state;
  wire                            crsp_out_data;
  wire [           `RK_ERR_W-1:0] crsp_out_err;
  wire                            cdat_out_valid;
  wire                            cdat_out_ready;
  wire [        `RK_FAB_OP_W-1:0] cdat_out_kind;
  wire [       `RK_FAB_TXN_W-1:0] cdat_out_txn;
  wire [     `RK_LINE_ADDR_W-1:0] cdat_out_line;
  wire                            cdat_out_half;
  wire [`RK_FAB_HALF_SECTORS-1:0] cdat_out_sectors;
  wire [`RK_FAB_HALF_SECTORS-1:0] cdat_out_dirty;
  wire [      `RK_FAB_DATA_W-1:0] cdat_out_data;
  wire                            csnp_valid;
  wire                            csnp_ready;
  wire [        `RK_FAB_OP_W-1:0] csnp_op;
  wire [       `RK_FAB_TXN_W-1:0] csnp_txn;
  wire [     `RK_LINE_ADDR_W-1:0] csnp_line;
  wire                            crsp_in_valid;
  wire                            crsp_in_ready;
  wire [        `RK_FAB_OP_W-1:0] crsp_in_op;
  wire [       `RK_FAB_TXN_W-1:0] crsp_in_txn;
  wire [         `RK_MOESI_W-1:0] crsp_in_state;
  wire [          `RK_MASK_W-1:0] crsp_in_mask;
  wire [           `RK_ERR_W-1:0] crsp_in_err;
  wire                            cdat_in_valid;
  wire                            cdat_in_ready;
  wire [        `RK_FAB_OP_W-1:0] cdat_in_kind;
  wire [       `RK_FAB_TXN_W-1:0] cdat_in_txn;
  wire [     `RK_LINE_ADDR_W-1:0] cdat_in_line;
  wire                            cdat_in_half;
  wire [`RK_FAB_HALF_SECTORS-1:0] cdat_in_sectors;
  wire [`RK_FAB_HALF_SECTORS-1:0] cdat_in_dirty;
  wire [      `RK_FAB_DATA_W-1:0] cdat_in_data;

  rk_client #(
      .CACHE_BYTES      (CACHE_BYTES),
      .MSHRS            (CLIENT_MSHRS),
      .WRITEBACK_ENTRIES(WRITEBACK_ENTRIES)
  ) u_client (
      .clk             (clk),
      .rst_n           (rst_n),
      .link_up         (link_up),
      .link_down       (link_down),
      .s_req_valid     (req_rx_valid),
      .s_req_ready     (req_rx_ready),
      .s_req_header    (req_rx_header),
      .s_wrt_valid     (wrt_rx_valid),
      .s_wrt_ready     (wrt_rx_ready),
      .s_wrt_header    (wrt_rx_header),
      .s_wrt_data      (wrt_rx_data),
      .s_wrt_count     (wrt_rx_count),
      .s_wrt_last      (wrt_rx_last),
      .m_dat_valid     (dat_tx_valid),
      .m_dat_ready     (dat_tx_ready),
      .m_dat_header    (dat_tx_header),
      .m_dat_data      (dat_tx_data),
      .m_dat_count     (dat_tx_count),
      .m_dat_last      (dat_tx_last),
      .m_rsp_valid     (rsp_tx_valid),
      .m_rsp_ready     (rsp_tx_ready),
      .m_rsp_header    (rsp_tx_header),
      .m_creq_valid    (creq_valid),
      .m_creq_ready    (creq_ready),
      .m_creq_op       (creq_op),
      .m_creq_txn      (creq_txn),
      .m_creq_line     (creq_line),
      .m_creq_mask     (creq_mask),
      .m_crsp_valid    (crsp_out_valid),
      .m_crsp_ready    (crsp_out_ready),
      .m_crsp_op       (crsp_out_op),
      .m_crsp_txn      (crsp_out_txn),
      .m_crsp_line     (crsp_out_line),
      .m_crsp_state    (crsp_out_state),
      .m_crsp_data     (crsp_out_data),
      .m_crsp_err      (crsp_out_err),
      .m_cdat_valid    (cdat_out_valid),
      .m_cdat_ready    (cdat_out_ready),
      .m_cdat_kind     (cdat_out_kind),
      .m_cdat_txn      (cdat_out_txn),
      .m_cdat_line     (cdat_out_line),
      .m_cdat_half     (cdat_out_half),
      .m_cdat_sectors  (cdat_out_sectors),
      .m_cdat_dirty    (cdat_out_dirty),
      .m_cdat_data     (cdat_out_data),
      .s_csnp_valid    (csnp_valid),
      .s_csnp_ready    (csnp_ready),
      .s_csnp_op       (csnp_op),
      .s_csnp_txn      (csnp_txn),
      .s_csnp_line     (csnp_line),
      .s_crsp_valid    (crsp_in_valid),
      .s_crsp_ready    (crsp_in_ready),
      .s_crsp_op       (crsp_in_op),
      .s_crsp_txn      (crsp_in_txn),
      .s_crsp_state    (crsp_in_state),
      .s_crsp_mask     (crsp_in_mask),
      .s_crsp_err      (crsp_in_err),
      .s_cdat_valid    (cdat_in_valid),
      .s_cdat_ready    (cdat_in_ready),
      .s_cdat_kind     (cdat_in_kind),
      .s_cdat_txn      (cdat_in_txn),
      .s_cdat_line     (cdat_in_line),
      .s_cdat_half     (cdat_in_half),
      .s_cdat_sectors  (cdat_in_sectors),
      .s_cdat_dirty    (cdat_in_dirty),
      .s_cdat_data     (cdat_in_data),
      .stat_hit        (stat_hit),
      .stat_miss       (stat_miss),
      .stat_snoop      (stat_snoop),
      .stat_writeback  (stat_writeback),
      .evt_poison_error(evt_poison_error),
      .evt_poison_line (evt_poison_line)
  );

  // Fabric port to proxy streams
  wire                            prsp_valid;
  wire                            prsp_ready;
  wire [        `RK_FAB_OP_W-1:0] prsp_op;
  wire [       `RK_FAB_TXN_W-1:0] prsp_txn;
  wire [     `RK_LINE_ADDR_W-1:0] prsp_line;
  wire [           `RK_ERR_W-1:0] prsp_err;
  wire                            pdat_valid;
  wire                            pdat_ready;
  wire [        `RK_FAB_OP_W-1:0] pdat_kind;
  wire [       `RK_FAB_TXN_W-1:0] pdat_txn;
  wire [     `RK_LINE_ADDR_W-1:0] pdat_line;
  wire                            pdat_half;
  wire [`RK_FAB_HALF_SECTORS-1:0] pdat_sectors;
  wire [`RK_FAB_HALF_SECTORS-1:0] pdat_dirty;
  wire [      `RK_FAB_DATA_W-1:0] pdat_data;
  wire                            pwdat_valid;
  wire                            pwdat_ready;
  wire [       `RK_FAB_TXN_W-1:0] pwdat_txn;
  wire                            pwdat_half;
  wire [      `RK_FAB_DATA_W-1:0] pwdat_data;
  wire                            recall_valid;
  wire                            recall_ready;
  wire [    `RK_RECALL_TAG_W-1:0] recall_tag;
  wire [     `RK_LINE_ADDR_W-1:0] recall_line;
  wire                            recall_done_valid;
  wire [    `RK_RECALL_TAG_W-1:0] recall_done_tag;
  wire [     `RK_LINE_ADDR_W-1:0] recall_done_line;
  wire [           `RK_ERR_W-1:0] recall_done_err;
  wire                            flush_done_valid;

  // Fabric valids and credit returns before gating
  wire                            fab_req_valid;
  wire                            fab_rsp_valid;
  wire                            fab_dat_valid;
  wire                            fab_snp_credit;
  wire                            fab_rsp_credit;
  wire                            fab_dat_credit;
  wire                            fab_req_credit;

  rk_fabric_port #(
      .SNP_DEPTH(FAB_SNP_DEPTH),
      .RSP_DEPTH(FAB_RSP_DEPTH),
      .DAT_DEPTH(FAB_DAT_DEPTH)
  ) u_fabric_port (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_creq_valid           (creq_valid),
      .s_creq_ready           (creq_ready),
      .s_creq_op              (creq_op),
      .s_creq_txn             (creq_txn),
      .s_creq_line            (creq_line),
      .s_creq_mask            (creq_mask),
      .s_crsp_valid           (crsp_out_valid),
      .s_crsp_ready           (crsp_out_ready),
      .s_crsp_op              (crsp_out_op),
      .s_crsp_txn             (crsp_out_txn),
      .s_crsp_line            (crsp_out_line),
      .s_crsp_state           (crsp_out_state),
      .s_crsp_data            (crsp_out_data),
      .s_crsp_err             (crsp_out_err),
      .s_cdat_valid           (cdat_out_valid),
      .s_cdat_ready           (cdat_out_ready),
      .s_cdat_kind            (cdat_out_kind),
      .s_cdat_txn             (cdat_out_txn),
      .s_cdat_line            (cdat_out_line),
      .s_cdat_half            (cdat_out_half),
      .s_cdat_sectors         (cdat_out_sectors),
      .s_cdat_dirty           (cdat_out_dirty),
      .s_cdat_data            (cdat_out_data),
      .m_csnp_valid           (csnp_valid),
      .m_csnp_ready           (csnp_ready),
      .m_csnp_op              (csnp_op),
      .m_csnp_txn             (csnp_txn),
      .m_csnp_line            (csnp_line),
      .m_crsp_valid           (crsp_in_valid),
      .m_crsp_ready           (crsp_in_ready),
      .m_crsp_op              (crsp_in_op),
      .m_crsp_txn             (crsp_in_txn),
      .m_crsp_state           (crsp_in_state),
      .m_crsp_mask            (crsp_in_mask),
      .m_crsp_err             (crsp_in_err),
      .m_cdat_valid           (cdat_in_valid),
      .m_cdat_ready           (cdat_in_ready),
      .m_cdat_kind            (cdat_in_kind),
      .m_cdat_txn             (cdat_in_txn),
      .m_cdat_line            (cdat_in_line),
      .m_cdat_half            (cdat_in_half),
      .m_cdat_sectors         (cdat_in_sectors),
      .m_cdat_dirty           (cdat_in_dirty),
      .m_cdat_data            (cdat_in_data),
      .s_prsp_valid           (prsp_valid),
      .s_prsp_ready           (prsp_ready),
      .s_prsp_op              (prsp_op),
      .s_prsp_txn             (prsp_txn),
      .s_prsp_line            (prsp_line),
      .s_prsp_err             (prsp_err),
      .s_pdat_valid           (pdat_valid),
      .s_pdat_ready           (pdat_ready),
      .s_pdat_kind            (pdat_kind),
      .s_pdat_txn             (pdat_txn),
      .s_pdat_line            (pdat_line),
      .s_pdat_half            (pdat_half),
      .s_pdat_sectors         (pdat_sectors),
      .s_pdat_dirty           (pdat_dirty),
      .s_pdat_data            (pdat_data),
      .m_pwdat_valid          (pwdat_valid),
      .m_pwdat_ready          (pwdat_ready),
      .m_pwdat_txn            (pwdat_txn),
      .m_pwdat_half           (pwdat_half),
      .m_pwdat_data           (pwdat_data),
      .s_recall_valid         (recall_valid),
      .s_recall_ready         (recall_ready),
      .s_recall_tag           (recall_tag),
      .s_recall_line          (recall_line),
      .m_recall_done_valid    (recall_done_valid),
      .m_recall_done_tag      (recall_done_tag),
      .m_recall_done_line     (recall_done_line),
      .m_recall_done_err      (recall_done_err),
      .m_flush_done_valid     (flush_done_valid),
      .m_fab_req_valid        (fab_req_valid),
      .m_fab_req_op           (m_fab_req_op),
      .m_fab_req_txn          (m_fab_req_txn),
      .m_fab_req_line         (m_fab_req_line),
      .m_fab_req_mask         (m_fab_req_mask),
      .m_fab_req_recall       (m_fab_req_recall),
      .m_fab_req_credit       (m_fab_req_credit),
      .m_fab_req_recall_credit(m_fab_req_recall_credit),
      .m_fab_rsp_valid        (fab_rsp_valid),
      .m_fab_rsp_op           (m_fab_rsp_op),
      .m_fab_rsp_txn          (m_fab_rsp_txn),
      .m_fab_rsp_line         (m_fab_rsp_line),
      .m_fab_rsp_state        (m_fab_rsp_state),
      .m_fab_rsp_data         (m_fab_rsp_data),
      .m_fab_rsp_err          (m_fab_rsp_err),
      .m_fab_rsp_credit       (m_fab_rsp_credit),
      .m_fab_dat_valid        (fab_dat_valid),
      .m_fab_dat_kind         (m_fab_dat_kind),
      .m_fab_dat_txn          (m_fab_dat_txn),
      .m_fab_dat_line         (m_fab_dat_line),
      .m_fab_dat_half         (m_fab_dat_half),
      .m_fab_dat_sectors      (m_fab_dat_sectors),
      .m_fab_dat_dirty        (m_fab_dat_dirty),
      .m_fab_dat_data         (m_fab_dat_data),
      .m_fab_dat_credit       (m_fab_dat_credit),
      .s_fab_snp_valid        (s_fab_snp_valid),
      .s_fab_snp_op           (s_fab_snp_op),
      .s_fab_snp_txn          (s_fab_snp_txn),
      .s_fab_snp_line         (s_fab_snp_line),
      .s_fab_snp_credit       (fab_snp_credit),
      .s_fab_rsp_valid        (s_fab_rsp_valid),
      .s_fab_rsp_op           (s_fab_rsp_op),
      .s_fab_rsp_txn          (s_fab_rsp_txn),
      .s_fab_rsp_state        (s_fab_rsp_state),
      .s_fab_rsp_mask         (s_fab_rsp_mask),
      .s_fab_rsp_err          (s_fab_rsp_err),
      .s_fab_rsp_credit       (fab_rsp_credit),
      .s_fab_dat_valid        (s_fab_dat_valid),
      .s_fab_dat_kind         (s_fab_dat_kind),
      .s_fab_dat_txn          (s_fab_dat_txn),
      .s_fab_dat_line         (s_fab_dat_line),
      .s_fab_dat_half         (s_fab_dat_half),
      .s_fab_dat_sectors      (s_fab_dat_sectors),
      .s_fab_dat_dirty        (s_fab_dat_dirty),
      .s_fab_dat_data         (s_fab_dat_data),
      .s_fab_dat_credit       (fab_dat_credit)
  );

  // Device-range proxy and recall path
  wire                       stat_proxy_read;
  wire                       stat_proxy_claim;
  wire                       stat_proxy_write;
  wire                       stat_recall_rx;
  wire                       stat_recall_line;
  wire [`RK_HOST_RECALL_W:0] recalls_in_flight;
  wire                       evt_memory_error;
  wire [      `RK_ERR_W-1:0] evt_memory_code;
  wire [`RK_LINE_ADDR_W-1:0] evt_memory_line;
  wire [`RK_LOG_COUNT_W-1:0] evt_protocol_count;
  wire [`RK_LINE_ADDR_W-1:0] evt_protocol_addr;

  rk_proxy u_proxy (
      .clk                (clk),
      .rst_n              (rst_n),
      .link_up            (link_up),
      .link_down          (link_down),
      .s_fab_req_valid    (s_fab_req_valid),
      .s_fab_req_op       (s_fab_req_op),
      .s_fab_req_txn      (s_fab_req_txn),
      .s_fab_req_line     (s_fab_req_line),
      .s_fab_req_mask     (s_fab_req_mask),
      .s_fab_req_credit   (fab_req_credit),
      .s_pwdat_valid      (pwdat_valid),
      .s_pwdat_ready      (pwdat_ready),
      .s_pwdat_txn        (pwdat_txn),
      .s_pwdat_half       (pwdat_half),
      .s_pwdat_data       (pwdat_data),
      .m_prsp_valid       (prsp_valid),
      .m_prsp_ready       (prsp_ready),
      .m_prsp_op          (prsp_op),
      .m_prsp_txn         (prsp_txn),
      .m_prsp_line        (prsp_line),
      .m_prsp_err         (prsp_err),
      .m_pdat_valid       (pdat_valid),
      .m_pdat_ready       (pdat_ready),
      .m_pdat_kind        (pdat_kind),
      .m_pdat_txn         (pdat_txn),
      .m_pdat_line        (pdat_line),
      .m_pdat_half        (pdat_half),
      .m_pdat_sectors     (pdat_sectors),
      .m_pdat_dirty       (pdat_dirty),
      .m_pdat_data        (pdat_data),
      .m_recall_valid     (recall_valid),
      .m_recall_ready     (recall_ready),
      .m_recall_tag       (recall_tag),
      .m_recall_line      (recall_line),
      .s_recall_done_valid(recall_done_valid),
      .s_recall_done_tag  (recall_done_tag),
      .s_recall_done_line (recall_done_line),
      .s_recall_done_err  (recall_done_err),
      .s_flush_done_valid (flush_done_valid),
      .m_req_valid        (req_tx_valid),
      .m_req_ready        (req_tx_ready),
      .m_req_header       (req_tx_header),
      .m_wrt_valid        (wrt_tx_valid),
      .m_wrt_ready        (wrt_tx_ready),
      .m_wrt_header       (wrt_tx_header),
      .m_wrt_data         (wrt_tx_data),
      .m_wrt_count        (wrt_tx_count),
      .m_wrt_last         (wrt_tx_last),
      .m_rsp_valid        (proxy_rsp_tx_valid),
      .m_rsp_ready        (proxy_rsp_tx_ready),
      .m_rsp_header       (proxy_rsp_tx_header),
      .s_snp_valid        (snp_rx_valid),
      .s_snp_ready        (snp_rx_ready),
      .s_snp_header       (snp_rx_header),
      .s_rsp_valid        (rsp_rx_valid),
      .s_rsp_ready        (rsp_rx_ready),
      .s_rsp_header       (rsp_rx_header),
      .s_dat_valid        (dat_rx_valid),
      .s_dat_ready        (dat_rx_ready),
      .s_dat_header       (dat_rx_header),
      .s_dat_data         (dat_rx_data),
      .s_dat_count        (dat_rx_count),
      .s_dat_last         (dat_rx_last),
      .rx_headers         (rx_headers),
      .stat_proxy_read    (stat_proxy_read),
      .stat_proxy_claim   (stat_proxy_claim),
      .stat_proxy_write   (stat_proxy_write),
      .stat_recall_rx     (stat_recall_rx),
      .stat_recall_line   (stat_recall_line),
      .recalls_in_flight  (recalls_in_flight),
      .evt_memory_error   (evt_memory_error),
      .evt_memory_code    (evt_memory_code),
      .evt_memory_line    (evt_memory_line),
      .evt_protocol_count (evt_protocol_count),
      .evt_protocol_addr  (evt_protocol_addr)
  );

  // Fabric outputs closed in reset
  assign m_fab_req_valid  = fab_req_valid & ports_open;
  assign m_fab_rsp_valid  = fab_rsp_valid & ports_open;
  assign m_fab_dat_valid  = fab_dat_valid & ports_open;
  assign s_fab_snp_credit = fab_snp_credit & ports_open;
  assign s_fab_rsp_credit = fab_rsp_credit & ports_open;
  assign s_fab_dat_credit = fab_dat_credit & ports_open;
  assign s_fab_req_credit = fab_req_credit & ports_open;

  // Registers
  wire apb_pready;

  rk_agent_regs #(
      .DEVICE(0)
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
      .cfg_granule           (),
      .link_up               (link_up),
      .evt_link_down         (link_down),
      .filter_trusted        (1'b0),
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
      .stat_read             (1'b0),
      .stat_read_merged      (1'b0),
      .stat_followup         (1'b0),
      .stat_read_req         (1'b0),
      .stat_sectors_req      ({(`RK_SECTOR_IDX_W + 1) {1'b0}}),
      .stat_sectors_rx       ({(`RK_SECTOR_IDX_W + 1) {1'b0}}),
      .stat_sectors_discarded({(`RK_SECTOR_IDX_W + 1) {1'b0}}),
      .stat_write            (1'b0),
      .filter_valid_count    (14'd0),
      .stat_recall           (1'b0),
      .stat_recall_done      (1'b0),
      .stat_victim_wait      (1'b0),
      .stat_host_req         (1'b0),
      .stat_parked           (1'b0),
      .stat_hit              (stat_hit),
      .stat_miss             (stat_miss),
      .stat_snoop            (stat_snoop),
      .stat_writeback        (stat_writeback),
      .stat_proxy_read       (stat_proxy_read),
      .stat_proxy_claim      (stat_proxy_claim),
      .stat_proxy_write      (stat_proxy_write),
      .stat_recall_rx        (stat_recall_rx),
      .stat_recall_line      (stat_recall_line),
      .recalls_in_flight     (recalls_in_flight),
      .evt_protocol_count    (evt_protocol_count),
      .evt_protocol_code     (`RK_ERR_PROTOCOL),
      .evt_protocol_addr     (evt_protocol_addr),
      .evt_memory_error      (evt_memory_error),
      .evt_memory_code       (evt_memory_code),
      .evt_memory_line       (evt_memory_line),
      .evt_poison_error      (evt_poison_error),
      .evt_poison_line       (evt_poison_line),
      .cfg_ring_base         (),
      .cfg_ring_log_size     (),
      .cfg_ring_tail         (),
      .cfg_ring_enable       (),
      .ring_restart          (),
      .ring_clear            (),
      .ring_head             ({`RK_RING_INDEX_W{1'b0}}),
      .ring_done             ({`RK_RING_INDEX_W{1'b0}}),
      .ring_busy             (1'b0),
      .ring_stopped          (1'b0),
      .evt_ring_complete     (1'b0),
      .evt_ring_error        (1'b0),
      .evt_ring_cause        ({`RK_RING_ERR_W{1'b0}}),
      .evt_ring_index        ({`RK_RING_INDEX_W{1'b0}})
  );

  assign s_apb_pready = apb_pready & ports_open;

endmodule
