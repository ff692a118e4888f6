// Loopback testbench: device agent and host agent joined through a PHY model
`include "rk_defs.vh"

// The file lists set these to cut tables: the filter to 64 entries, so recalls
// never stop, and the sizes of the layout builds
`ifndef RK_TB_FILTER_ENTRIES
`define RK_TB_FILTER_ENTRIES 8192
`endif
`ifndef RK_TB_RECALL_TRACKERS
`define RK_TB_RECALL_TRACKERS `RK_RECALL_TRACKERS
`endif
`ifndef RK_TB_MSHRS
`define RK_TB_MSHRS `RK_MSHRS
`endif
`ifndef RK_TB_WAITERS
`define RK_TB_WAITERS `RK_WAITERS
`endif
`ifndef RK_TB_HOST_TRACKERS
`define RK_TB_HOST_TRACKERS `RK_HOST_TRACKERS
`endif
`ifndef RK_TB_CACHE_BYTES
`define RK_TB_CACHE_BYTES 524288
`endif
`ifndef RK_TB_CLIENT_MSHRS
`define RK_TB_CLIENT_MSHRS `RK_CLIENT_MSHRS
`endif
`ifndef RK_TB_WRITEBACK_ENTRIES
`define RK_TB_WRITEBACK_ENTRIES `RK_WRITEBACK_ENTRIES
`endif

module tb_loopback #(
    parameter int FILTER_ENTRIES = `RK_TB_FILTER_ENTRIES,
    parameter int RECALL_TRACKERS = `RK_TB_RECALL_TRACKERS,
    parameter int MSHRS = `RK_TB_MSHRS,
    parameter int WAITERS = `RK_TB_WAITERS,
    parameter int HOST_TRACKERS = `RK_TB_HOST_TRACKERS,
    parameter int CACHE_BYTES = `RK_TB_CACHE_BYTES,
    parameter int CLIENT_MSHRS = `RK_TB_CLIENT_MSHRS,
    parameter int WRITEBACK_ENTRIES = `RK_TB_WRITEBACK_ENTRIES
) (
    input logic clk,
    input logic dev_rst_n,
    input logic host_rst_n,
    input logic phy_rst_n,

    // GPU AXI4 slave
    input  logic [   `RK_AXI_ID_W-1:0] s_axi_awid,
    input  logic [ `RK_AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [  `RK_AXI_LEN_W-1:0] s_axi_awlen,
    input  logic [ `RK_AXI_SIZE_W-1:0] s_axi_awsize,
    input  logic [`RK_AXI_BURST_W-1:0] s_axi_awburst,
    input  logic                       s_axi_awlock,
    input  logic [                3:0] s_axi_awcache,
    input  logic [                2:0] s_axi_awprot,
    input  logic                       s_axi_awvalid,
    output logic                       s_axi_awready,
    input  logic [ `RK_AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [ `RK_AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                       s_axi_wlast,
    input  logic                       s_axi_wvalid,
    output logic                       s_axi_wready,
    output logic [   `RK_AXI_ID_W-1:0] s_axi_bid,
    output logic [ `RK_AXI_RESP_W-1:0] s_axi_bresp,
    output logic                       s_axi_bvalid,
    input  logic                       s_axi_bready,
    input  logic [   `RK_AXI_ID_W-1:0] s_axi_arid,
    input  logic [ `RK_AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [  `RK_AXI_LEN_W-1:0] s_axi_arlen,
    input  logic [ `RK_AXI_SIZE_W-1:0] s_axi_arsize,
    input  logic [`RK_AXI_BURST_W-1:0] s_axi_arburst,
    input  logic                       s_axi_arlock,
    input  logic [                3:0] s_axi_arcache,
    input  logic [                2:0] s_axi_arprot,
    input  logic                       s_axi_arvalid,
    output logic                       s_axi_arready,
    output logic [   `RK_AXI_ID_W-1:0] s_axi_rid,
    output logic [ `RK_AXI_DATA_W-1:0] s_axi_rdata,
    output logic [ `RK_AXI_RESP_W-1:0] s_axi_rresp,
    output logic                       s_axi_rlast,
    output logic                       s_axi_rvalid,
    input  logic                       s_axi_rready,

    // GPU memory AXI4 master
    output logic [   `RK_MEM_ID_W-1:0] m_axi_awid,
    output logic [ `RK_AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [  `RK_AXI_LEN_W-1:0] m_axi_awlen,
    output logic [ `RK_AXI_SIZE_W-1:0] m_axi_awsize,
    output logic [`RK_AXI_BURST_W-1:0] m_axi_awburst,
    output logic                       m_axi_awvalid,
    input  logic                       m_axi_awready,
    output logic [ `RK_AXI_DATA_W-1:0] m_axi_wdata,
    output logic [ `RK_AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                       m_axi_wlast,
    output logic                       m_axi_wvalid,
    input  logic                       m_axi_wready,
    input  logic [   `RK_MEM_ID_W-1:0] m_axi_bid,
    input  logic [ `RK_AXI_RESP_W-1:0] m_axi_bresp,
    input  logic                       m_axi_bvalid,
    output logic                       m_axi_bready,
    output logic [   `RK_MEM_ID_W-1:0] m_axi_arid,
    output logic [ `RK_AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [  `RK_AXI_LEN_W-1:0] m_axi_arlen,
    output logic [ `RK_AXI_SIZE_W-1:0] m_axi_arsize,
    output logic [`RK_AXI_BURST_W-1:0] m_axi_arburst,
    output logic                       m_axi_arvalid,
    input  logic                       m_axi_arready,
    input  logic [   `RK_MEM_ID_W-1:0] m_axi_rid,
    input  logic [ `RK_AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [ `RK_AXI_RESP_W-1:0] m_axi_rresp,
    input  logic                       m_axi_rlast,
    input  logic                       m_axi_rvalid,
    output logic                       m_axi_rready,

    // filter lookup and L1 invalidation
    input  logic                       s_lookup_valid,
    output logic                       s_lookup_ready,
    input  logic [`RK_LINE_ADDR_W-1:0] s_lookup_line,
    input  logic [                7:0] s_lookup_id,
    output logic                       m_lookup_valid,
    output logic [                7:0] m_lookup_id,
    output logic                       m_lookup_host_held,
    output logic                       m_inval_valid,
    input  logic                       m_inval_ready,
    output logic [`RK_LINE_ADDR_W-1:0] m_inval_line,
    output logic [                1:0] m_inval_size,
    input  logic                       s_inval_ack,

    // device registers
    input  logic                      dev_apb_psel,
    input  logic                      dev_apb_penable,
    input  logic                      dev_apb_pwrite,
    input  logic [`RK_APB_ADDR_W-1:0] dev_apb_paddr,
    input  logic [`RK_APB_DATA_W-1:0] dev_apb_pwdata,
    output logic [`RK_APB_DATA_W-1:0] dev_apb_prdata,
    output logic                      dev_apb_pready,
    output logic                      dev_apb_pslverr,
    output logic                      dev_irq,

    // host fabric
    output logic                       m_fab_req_valid,
    output logic [   `RK_FAB_OP_W-1:0] m_fab_req_op,
    output logic [  `RK_FAB_TXN_W-1:0] m_fab_req_txn,
    output logic [`RK_LINE_ADDR_W-1:0] m_fab_req_line,
    output logic [     `RK_MASK_W-1:0] m_fab_req_mask,
    output logic                       m_fab_req_recall,
    input  logic                       m_fab_req_credit,
    input  logic                       m_fab_req_recall_credit,
    output logic                       m_fab_rsp_valid,
    output logic [   `RK_FAB_OP_W-1:0] m_fab_rsp_op,
    output logic [  `RK_FAB_TXN_W-1:0] m_fab_rsp_txn,
    output logic [`RK_LINE_ADDR_W-1:0] m_fab_rsp_line,
    output logic [    `RK_MOESI_W-1:0] m_fab_rsp_state,
    output logic                       m_fab_rsp_data,
    output logic [      `RK_ERR_W-1:0] m_fab_rsp_err,
    input  logic                       m_fab_rsp_credit,
    output logic                       m_fab_dat_valid,
    output logic [                3:0] m_fab_dat_kind,
    output logic [  `RK_FAB_TXN_W-1:0] m_fab_dat_txn,
    output logic [`RK_LINE_ADDR_W-1:0] m_fab_dat_line,
    output logic                       m_fab_dat_half,
    output logic [                3:0] m_fab_dat_sectors,
    output logic [                3:0] m_fab_dat_dirty,
    output logic [ `RK_FAB_DATA_W-1:0] m_fab_dat_data,
    input  logic                       m_fab_dat_credit,
    input  logic                       s_fab_snp_valid,
    input  logic [   `RK_FAB_OP_W-1:0] s_fab_snp_op,
    input  logic [  `RK_FAB_TXN_W-1:0] s_fab_snp_txn,
    input  logic [`RK_LINE_ADDR_W-1:0] s_fab_snp_line,
    output logic                       s_fab_snp_credit,
    input  logic                       s_fab_rsp_valid,
    input  logic [   `RK_FAB_OP_W-1:0] s_fab_rsp_op,
    input  logic [  `RK_FAB_TXN_W-1:0] s_fab_rsp_txn,
    input  logic [    `RK_MOESI_W-1:0] s_fab_rsp_state,
    input  logic [     `RK_MASK_W-1:0] s_fab_rsp_mask,
    input  logic [      `RK_ERR_W-1:0] s_fab_rsp_err,
    output logic                       s_fab_rsp_credit,
    input  logic                       s_fab_dat_valid,
    input  logic [                3:0] s_fab_dat_kind,
    input  logic [  `RK_FAB_TXN_W-1:0] s_fab_dat_txn,
    input  logic [`RK_LINE_ADDR_W-1:0] s_fab_dat_line,
    input  logic                       s_fab_dat_half,
    input  logic [                3:0] s_fab_dat_sectors,
    input  logic [                3:0] s_fab_dat_dirty,
    input  logic [ `RK_FAB_DATA_W-1:0] s_fab_dat_data,
    output logic                       s_fab_dat_credit,
    input  logic                       s_fab_req_valid,
    input  logic [   `RK_FAB_OP_W-1:0] s_fab_req_op,
    input  logic [  `RK_FAB_TXN_W-1:0] s_fab_req_txn,
    input  logic [`RK_LINE_ADDR_W-1:0] s_fab_req_line,
    input  logic [     `RK_MASK_W-1:0] s_fab_req_mask,
    output logic                       s_fab_req_credit,

    // host registers
    input  logic                      host_apb_psel,
    input  logic                      host_apb_penable,
    input  logic                      host_apb_pwrite,
    input  logic [`RK_APB_ADDR_W-1:0] host_apb_paddr,
    input  logic [`RK_APB_DATA_W-1:0] host_apb_pwdata,
    output logic [`RK_APB_DATA_W-1:0] host_apb_prdata,
    output logic                      host_apb_pready,
    output logic                      host_apb_pslverr,
    output logic                      host_irq,

    // PHY model controls, per direction (to_host: device to host)
    input logic [ 4:0] to_host_delay,
    input logic [ 2:0] to_host_inject_mode,
    input logic [31:0] to_host_inject_index,
    input logic [15:0] to_host_inject_rate,
    input logic [31:0] to_host_inject_seed,
    input logic [ 2:0] to_host_inject_predicate,
    input logic [15:0] to_host_inject_limit,
    input logic [ 9:0] to_host_inject_bit,
    input logic [ 4:0] to_device_delay,
    input logic [ 2:0] to_device_inject_mode,
    input logic [31:0] to_device_inject_index,
    input logic [15:0] to_device_inject_rate,
    input logic [31:0] to_device_inject_seed,
    input logic [ 2:0] to_device_inject_predicate,
    input logic [15:0] to_device_inject_limit,
    input logic [ 9:0] to_device_inject_bit,

    // taps and meters
    output logic [`RK_FLIT_W-1:0] device_tx_flit,
    output logic                  device_tx_valid,
    output logic [`RK_FLIT_W-1:0] device_rx_flit,
    output logic                  device_rx_valid,
    output logic                  device_rx_corrupted,
    output logic [`RK_FLIT_W-1:0] host_tx_flit,
    output logic                  host_tx_valid,
    output logic [`RK_FLIT_W-1:0] host_rx_flit,
    output logic                  host_rx_valid,
    output logic                  host_rx_corrupted,
    output logic [          15:0] to_host_corrupted_count,
    output logic [          15:0] to_device_corrupted_count,
    output logic [          15:0] to_host_sequenced_corrupted_count,
    output logic [          15:0] to_device_sequenced_corrupted_count,
    output logic [          15:0] to_device_three_packet_count,
    input  logic                  meter_enable,
    input  logic                  wstrb_clear,
    output logic [          31:0] to_device_cycles,
    output logic [          31:0] to_device_busy_flits,
    output logic [          31:0] to_device_header_slots,
    output logic [          31:0] to_device_data_slots,
    output logic [          31:0] to_device_empty_slots,
    output logic [          31:0] to_device_stalls,
    output logic [          31:0] to_device_replayed,
    output logic [          31:0] to_host_cycles,
    output logic [          31:0] to_host_busy_flits,
    output logic [          31:0] to_host_data_slots,
    input  logic                  rtt_arm,
    output logic                  rtt_done,
    output logic [          31:0] rtt_cycles
);

  logic [31:0] to_host_flit_count;
  logic [31:0] to_device_flit_count;

  rk_device_agent #(
      .FILTER_ENTRIES(FILTER_ENTRIES),
      .HOST_TRACKERS(HOST_TRACKERS),
      .MSHRS(MSHRS),
      .WAITERS(WAITERS),
      .RECALL_TRACKERS(RECALL_TRACKERS)
  ) u_device (
      .clk(clk),
      .rst_n(dev_rst_n),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock(s_axi_awlock),
      .s_axi_awcache(s_axi_awcache),
      .s_axi_awprot(s_axi_awprot),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(wstrb_clear ? '0 : s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock(s_axi_arlock),
      .s_axi_arcache(s_axi_arcache),
      .s_axi_arprot(s_axi_arprot),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .s_lookup_valid(s_lookup_valid),
      .s_lookup_ready(s_lookup_ready),
      .s_lookup_line(s_lookup_line),
      .s_lookup_id(s_lookup_id),
      .m_lookup_valid(m_lookup_valid),
      .m_lookup_id(m_lookup_id),
      .m_lookup_host_held(m_lookup_host_held),
      .m_inval_valid(m_inval_valid),
      .m_inval_ready(m_inval_ready),
      .m_inval_line(m_inval_line),
      .m_inval_size(m_inval_size),
      .s_inval_ack(s_inval_ack),
      .m_phy_flit(device_tx_flit),
      .m_phy_valid(device_tx_valid),
      .s_phy_flit(device_rx_flit),
      .s_phy_valid(device_rx_valid),
      .s_apb_psel(dev_apb_psel),
      .s_apb_penable(dev_apb_penable),
      .s_apb_pwrite(dev_apb_pwrite),
      .s_apb_paddr(dev_apb_paddr),
      .s_apb_pwdata(dev_apb_pwdata),
      .s_apb_prdata(dev_apb_prdata),
      .s_apb_pready(dev_apb_pready),
      .s_apb_pslverr(dev_apb_pslverr),
      .irq(dev_irq)
  );

  rk_host_agent #(
      .CACHE_BYTES(CACHE_BYTES),
      .CLIENT_MSHRS(CLIENT_MSHRS),
      .WRITEBACK_ENTRIES(WRITEBACK_ENTRIES)
  ) u_host (
      .clk(clk),
      .rst_n(host_rst_n),
      .m_fab_req_valid(m_fab_req_valid),
      .m_fab_req_op(m_fab_req_op),
      .m_fab_req_txn(m_fab_req_txn),
      .m_fab_req_line(m_fab_req_line),
      .m_fab_req_mask(m_fab_req_mask),
      .m_fab_req_recall(m_fab_req_recall),
      .m_fab_req_credit(m_fab_req_credit),
      .m_fab_req_recall_credit(m_fab_req_recall_credit),
      .m_fab_rsp_valid(m_fab_rsp_valid),
      .m_fab_rsp_op(m_fab_rsp_op),
      .m_fab_rsp_txn(m_fab_rsp_txn),
      .m_fab_rsp_line(m_fab_rsp_line),
      .m_fab_rsp_state(m_fab_rsp_state),
      .m_fab_rsp_data(m_fab_rsp_data),
      .m_fab_rsp_err(m_fab_rsp_err),
      .m_fab_rsp_credit(m_fab_rsp_credit),
      .m_fab_dat_valid(m_fab_dat_valid),
      .m_fab_dat_kind(m_fab_dat_kind),
      .m_fab_dat_txn(m_fab_dat_txn),
      .m_fab_dat_line(m_fab_dat_line),
      .m_fab_dat_half(m_fab_dat_half),
      .m_fab_dat_sectors(m_fab_dat_sectors),
      .m_fab_dat_dirty(m_fab_dat_dirty),
      .m_fab_dat_data(m_fab_dat_data),
      .m_fab_dat_credit(m_fab_dat_credit),
      .s_fab_snp_valid(s_fab_snp_valid),
      .s_fab_snp_op(s_fab_snp_op),
      .s_fab_snp_txn(s_fab_snp_txn),
      .s_fab_snp_line(s_fab_snp_line),
      .s_fab_snp_credit(s_fab_snp_credit),
      .s_fab_rsp_valid(s_fab_rsp_valid),
      .s_fab_rsp_op(s_fab_rsp_op),
      .s_fab_rsp_txn(s_fab_rsp_txn),
      .s_fab_rsp_state(s_fab_rsp_state),
      .s_fab_rsp_mask(s_fab_rsp_mask),
      .s_fab_rsp_err(s_fab_rsp_err),
      .s_fab_rsp_credit(s_fab_rsp_credit),
      .s_fab_dat_valid(s_fab_dat_valid),
      .s_fab_dat_kind(s_fab_dat_kind),
      .s_fab_dat_txn(s_fab_dat_txn),
      .s_fab_dat_line(s_fab_dat_line),
      .s_fab_dat_half(s_fab_dat_half),
      .s_fab_dat_sectors(s_fab_dat_sectors),
      .s_fab_dat_dirty(s_fab_dat_dirty),
      .s_fab_dat_data(s_fab_dat_data),
      .s_fab_dat_credit(s_fab_dat_credit),
      .s_fab_req_valid(s_fab_req_valid),
      .s_fab_req_op(s_fab_req_op),
      .s_fab_req_txn(s_fab_req_txn),
      .s_fab_req_line(s_fab_req_line),
      .s_fab_req_mask(s_fab_req_mask),
      .s_fab_req_credit(s_fab_req_credit),
      .m_phy_flit(host_tx_flit),
      .m_phy_valid(host_tx_valid),
      .s_phy_flit(host_rx_flit),
      .s_phy_valid(host_rx_valid),
      .s_apb_psel(host_apb_psel),
      .s_apb_penable(host_apb_penable),
      .s_apb_pwrite(host_apb_pwrite),
      .s_apb_paddr(host_apb_paddr),
      .s_apb_pwdata(host_apb_pwdata),
      .s_apb_prdata(host_apb_prdata),
      .s_apb_pready(host_apb_pready),
      .s_apb_pslverr(host_apb_pslverr),
      .irq(host_irq)
  );

  // PHY lanes
  rk_tb_phy u_to_host (
      .clk(clk),
      .rst_n(phy_rst_n),
      .delay(to_host_delay),
      .inject_mode(to_host_inject_mode),
      .inject_index(to_host_inject_index),
      .inject_rate(to_host_inject_rate),
      .inject_seed(to_host_inject_seed),
      .inject_predicate(to_host_inject_predicate),
      .inject_limit(to_host_inject_limit),
      .inject_bit(to_host_inject_bit),
      .s_flit(device_tx_flit),
      .s_valid(device_tx_valid),
      .m_flit(host_rx_flit),
      .m_valid(host_rx_valid),
      .m_corrupted(host_rx_corrupted),
      .flit_count(to_host_flit_count),
      .corrupted_count(to_host_corrupted_count),
      .sequenced_corrupted_count(to_host_sequenced_corrupted_count),
      .three_packet_count()
  );

  rk_tb_phy u_to_device (
      .clk(clk),
      .rst_n(phy_rst_n),
      .delay(to_device_delay),
      .inject_mode(to_device_inject_mode),
      .inject_index(to_device_inject_index),
      .inject_rate(to_device_inject_rate),
      .inject_seed(to_device_inject_seed),
      .inject_predicate(to_device_inject_predicate),
      .inject_limit(to_device_inject_limit),
      .inject_bit(to_device_inject_bit),
      .s_flit(host_tx_flit),
      .s_valid(host_tx_valid),
      .m_flit(device_rx_flit),
      .m_valid(device_rx_valid),
      .m_corrupted(device_rx_corrupted),
      .flit_count(to_device_flit_count),
      .corrupted_count(to_device_corrupted_count),
      .sequenced_corrupted_count(to_device_sequenced_corrupted_count),
      .three_packet_count(to_device_three_packet_count)
  );

  // device-bound traffic, counted where the host sends it
  rk_tb_link_meter u_to_device_meter (
      .clk(clk),
      .rst_n(phy_rst_n),
      .enable(meter_enable),
      .flit(host_tx_flit),
      .valid(host_tx_valid),
      .cycles(to_device_cycles),
      .busy_flits(to_device_busy_flits),
      .header_slots(to_device_header_slots),
      .data_slots(to_device_data_slots),
      .empty_slots(to_device_empty_slots),
      .stalls_in_packet(to_device_stalls),
      .replayed_flits(to_device_replayed)
  );

  // host-bound traffic, counted where the device sends it
  rk_tb_link_meter u_to_host_meter (
      .clk(clk),
      .rst_n(phy_rst_n),
      .enable(meter_enable),
      .flit(device_tx_flit),
      .valid(device_tx_valid),
      .cycles(to_host_cycles),
      .busy_flits(to_host_busy_flits),
      .header_slots(),
      .data_slots(to_host_data_slots),
      .empty_slots(),
      .stalls_in_packet(),
      .replayed_flits()
  );

  // round trip at the device: request flit out to first answer flit in
  logic rtt_running_reg;
  logic tx_has_request;
  logic rx_has_answer;

  always_comb begin
    tx_has_request = 1'b0;
    rx_has_answer  = 1'b0;
    for (int i = 0; i < `RK_SLOTS; i++) begin
      if (device_tx_flit[512+8+3*i+:3] == `RK_KIND_REQ) tx_has_request = device_tx_valid;
      if (device_rx_flit[512+8+3*i+:3] == `RK_KIND_DAT)
        rx_has_answer = device_rx_valid && !device_rx_corrupted;
    end
  end

  always_ff @(posedge clk) begin
    if (!phy_rst_n || !rtt_arm) begin
      rtt_running_reg <= 1'b0;
      rtt_done <= 1'b0;
      rtt_cycles <= '0;
    end else if (!rtt_done) begin
      if (rtt_running_reg) begin
        rtt_cycles <= rtt_cycles + 32'd1;
        if (rx_has_answer) rtt_done <= 1'b1;
      end else if (tx_has_request) begin
        rtt_running_reg <= 1'b1;
      end
    end
  end

endmodule
