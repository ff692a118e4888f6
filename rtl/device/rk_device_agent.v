// Device agent top
//
// The GPU port (coalescer and distributor) sends GPU reads and writes across
// the link port; answers come back to it by RSP opcode. The remote filter,
// host-request handler and maintenance engine are not in this build yet, so
// the lookup port answers host-held for every line, the invalidation port and
// the GPU memory master stay idle, and host requests are taken and logged as
// protocol errors.

`include "rk_defs.vh"

module rk_device_agent #(
    parameter FILTER_ENTRIES = 8192
) (
    input wire clk,
    input wire rst_n,

    // GPU AXI4 slave
    input  wire [   `RK_AXI_ID_W-1:0] s_axi_awid,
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
    output wire [   `RK_AXI_ID_W-1:0] s_axi_bid,
    output wire [ `RK_AXI_RESP_W-1:0] s_axi_bresp,
    output wire                       s_axi_bvalid,
    input  wire                       s_axi_bready,
    input  wire [   `RK_AXI_ID_W-1:0] s_axi_arid,
    input  wire [ `RK_AXI_ADDR_W-1:0] s_axi_araddr,
    input  wire [  `RK_AXI_LEN_W-1:0] s_axi_arlen,
    input  wire [ `RK_AXI_SIZE_W-1:0] s_axi_arsize,
    input  wire [`RK_AXI_BURST_W-1:0] s_axi_arburst,
    input  wire                       s_axi_arlock,
    input  wire [`RK_AXI_CACHE_W-1:0] s_axi_arcache,
    input  wire [ `RK_AXI_PROT_W-1:0] s_axi_arprot,
    input  wire                       s_axi_arvalid,
    output wire                       s_axi_arready,
    output wire [   `RK_AXI_ID_W-1:0] s_axi_rid,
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

  // Ports open one cycle after reset ends
  reg active_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
    end else begin
      active_reg <= 1'b1;
    end
  end

  wire                        link_up;
  wire                        link_down;
  wire [   `RK_GRANULE_W-1:0] cfg_granule;

  // Link port channels
  wire                        req_tx_valid;
  wire                        req_tx_ready;
  wire [      `RK_SLOT_W-1:0] req_tx_header;
  wire                        wrt_tx_valid;
  wire                        wrt_tx_ready;
  wire [      `RK_SLOT_W-1:0] wrt_tx_header;
  wire [   `RK_PAYLOAD_W-1:0] wrt_tx_data;
  wire [`RK_SLOT_COUNT_W-1:0] wrt_tx_count;
  wire                        wrt_tx_last;

  wire                        req_rx_valid;
  wire [      `RK_SLOT_W-1:0] req_rx_header;
  wire                        wrt_rx_valid;
  wire [      `RK_SLOT_W-1:0] wrt_rx_header;
  wire [   `RK_PAYLOAD_W-1:0] wrt_rx_data;
  wire [`RK_SLOT_COUNT_W-1:0] wrt_rx_count;
  wire                        wrt_rx_last;
  wire                        snp_rx_valid;
  wire [      `RK_SLOT_W-1:0] snp_rx_header;
  wire                        rsp_rx_valid;
  wire                        rsp_rx_ready;
  wire [      `RK_SLOT_W-1:0] rsp_rx_header;
  wire                        dat_rx_valid;
  wire                        dat_rx_ready;
  wire [      `RK_SLOT_W-1:0] dat_rx_header;
  wire [   `RK_PAYLOAD_W-1:0] dat_rx_data;
  wire [`RK_SLOT_COUNT_W-1:0] dat_rx_count;
  wire                        dat_rx_last;

  wire                        stat_flit_tx;
  wire [`RK_SLOT_COUNT_W-1:0] stat_slots_tx;
  wire [`RK_SLOT_COUNT_W-1:0] stat_data_slots_tx;
  wire                        stat_flit_rx;
  wire                        stat_crc_error;
  wire                        stat_replay;

  rk_link_port u_link_port (
      .clk               (clk),
      .rst_n             (rst_n),
      .m_phy_flit        (m_phy_flit),
      .m_phy_valid       (m_phy_valid),
      .s_phy_flit        (s_phy_flit),
      .s_phy_valid       (s_phy_valid),
      .s_req_valid       (req_tx_valid),
      .s_req_ready       (req_tx_ready),
      .s_req_header      (req_tx_header),
      .s_snp_valid       (1'b0),
      .s_snp_ready       (),
      .s_snp_header      ({`RK_SLOT_W{1'b0}}),
      .s_rsp_valid       (1'b0),
      .s_rsp_ready       (),
      .s_rsp_header      ({`RK_SLOT_W{1'b0}}),
      .s_wrt_valid       (wrt_tx_valid),
      .s_wrt_ready       (wrt_tx_ready),
      .s_wrt_header      (wrt_tx_header),
      .s_wrt_data        (wrt_tx_data),
      .s_wrt_count       (wrt_tx_count),
      .s_wrt_last        (wrt_tx_last),
      .s_dat_valid       (1'b0),
      .s_dat_ready       (),
      .s_dat_header      ({`RK_SLOT_W{1'b0}}),
      .s_dat_data        ({`RK_PAYLOAD_W{1'b0}}),
      .s_dat_count       ({`RK_SLOT_COUNT_W{1'b0}}),
      .s_dat_last        (1'b0),
      .m_req_valid       (req_rx_valid),
      .m_req_ready       (1'b1),
      .m_req_header      (req_rx_header),
      .m_snp_valid       (snp_rx_valid),
      .m_snp_ready       (1'b1),
      .m_snp_header      (snp_rx_header),
      .m_rsp_valid       (rsp_rx_valid),
      .m_rsp_ready       (rsp_rx_ready),
      .m_rsp_header      (rsp_rx_header),
      .m_wrt_valid       (wrt_rx_valid),
      .m_wrt_ready       (1'b1),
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
      .stat_replay       (stat_replay),
      .stat_idle_tx      (),
      .stat_slots_rx     (),
      .stat_data_slots_rx(),
      .stat_tx_headers   (),
      .stat_rx_headers   ()
  );

  // RSP routing: ReadError and WriteDone go to the GPU port
  wire [`RK_OPCODE_W-1:0] rsp_opcode = rsp_rx_header[`RK_HDR_OPCODE];
  wire rsp_for_gpu = (rsp_opcode == `RK_OP_READ_ERROR) || (rsp_opcode == `RK_OP_WRITE_DONE);
  wire gpu_rsp_ready;

  assign rsp_rx_ready = rsp_for_gpu ? gpu_rsp_ready : 1'b1;

  // GPU port
  wire gpu_arready;
  wire gpu_awready;
  wire gpu_wready;
  wire gpu_rvalid;
  wire gpu_bvalid;

  rk_gpu_port u_gpu_port (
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
      .stat_read             (),
      .stat_read_merged      (),
      .stat_followup         (),
      .stat_write            (),
      .stat_sectors_discarded(),
      .mshr_count            ()
  );

  assign s_axi_awready = gpu_awready & active_reg;
  assign s_axi_wready  = gpu_wready & active_reg;
  assign s_axi_arready = gpu_arready & active_reg;
  assign s_axi_rvalid  = gpu_rvalid & active_reg;
  assign s_axi_bvalid  = gpu_bvalid & active_reg;

  // Traffic for units not in this build: taken and logged
  wire stray_rsp = rsp_rx_valid & ~rsp_for_gpu;
  wire stray_packet = req_rx_valid | snp_rx_valid | (wrt_rx_valid & wrt_rx_last) | stray_rsp;

  // Filter lookup: every line is host-held until the filter is built
  reg lookup_valid_reg;
  reg [`RK_LOOKUP_ID_W-1:0] lookup_id_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid_reg <= 1'b0;
      lookup_id_reg    <= {`RK_LOOKUP_ID_W{1'b0}};
    end else begin
      lookup_valid_reg <= s_lookup_valid & active_reg;
      lookup_id_reg    <= s_lookup_id;
    end
  end

  assign s_lookup_ready     = active_reg;
  assign m_lookup_valid     = lookup_valid_reg;
  assign m_lookup_id        = lookup_id_reg;
  assign m_lookup_host_held = 1'b1;

  // Idle invalidation port and GPU memory master
  assign m_inval_valid      = 1'b0;
  assign m_inval_line       = {`RK_LINE_ADDR_W{1'b0}};
  assign m_inval_size       = {`RK_INVAL_SIZE_W{1'b0}};

  assign m_axi_awid         = {`RK_MEM_ID_W{1'b0}};
  assign m_axi_awaddr       = {`RK_AXI_ADDR_W{1'b0}};
  assign m_axi_awlen        = {`RK_AXI_LEN_W{1'b0}};
  assign m_axi_awsize       = {`RK_AXI_SIZE_W{1'b0}};
  assign m_axi_awburst      = `RK_AXI_BURST_INCR;
  assign m_axi_awvalid      = 1'b0;
  assign m_axi_wdata        = {`RK_AXI_DATA_W{1'b0}};
  assign m_axi_wstrb        = {`RK_AXI_STRB_W{1'b0}};
  assign m_axi_wlast        = 1'b0;
  assign m_axi_wvalid       = 1'b0;
  assign m_axi_bready       = active_reg;
  assign m_axi_arid         = {`RK_MEM_ID_W{1'b0}};
  assign m_axi_araddr       = {`RK_AXI_ADDR_W{1'b0}};
  assign m_axi_arlen        = {`RK_AXI_LEN_W{1'b0}};
  assign m_axi_arsize       = {`RK_AXI_SIZE_W{1'b0}};
  assign m_axi_arburst      = `RK_AXI_BURST_INCR;
  assign m_axi_arvalid      = 1'b0;
  assign m_axi_rready       = active_reg;

  // Registers
  wire apb_pready;

  rk_agent_regs #(
      .DEVICE(1)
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
      .filter_trusted        (1'b0),
      .irq                   (irq),
      .stat_flit_tx          (stat_flit_tx),
      .stat_slots_tx         (stat_slots_tx),
      .stat_data_slots_tx    (stat_data_slots_tx),
      .stat_flit_rx          (stat_flit_rx),
      .stat_crc_error        (stat_crc_error),
      .stat_crc_seq          ({`RK_SEQ_W{1'b0}}),
      .stat_replay           (stat_replay),
      .stat_idle_tx          (1'b0),
      .stat_slots_rx         ({`RK_SLOT_COUNT_W{1'b0}}),
      .stat_data_slots_rx    ({`RK_SLOT_COUNT_W{1'b0}}),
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
      .stat_hit              (1'b0),
      .stat_miss             (1'b0),
      .stat_snoop            (1'b0),
      .stat_writeback        (1'b0),
      .stat_proxy_read       (1'b0),
      .stat_proxy_claim      (1'b0),
      .stat_proxy_write      (1'b0),
      .stat_recall_rx        (1'b0),
      .stat_recall_line      (1'b0),
      .recalls_in_flight     ({(`RK_RECALL_TAG_W + 1) {1'b0}}),
      .evt_protocol_error    (stray_packet),
      .evt_protocol_code     (`RK_ERR_PROTOCOL),
      .evt_protocol_addr     ({`RK_LINE_ADDR_W{1'b0}}),
      .evt_memory_error      (1'b0),
      .evt_memory_code       (`RK_ERR_OK),
      .evt_memory_line       ({`RK_LINE_ADDR_W{1'b0}}),
      .evt_poison_error      (1'b0),
      .evt_poison_line       ({`RK_LINE_ADDR_W{1'b0}}),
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

  assign s_apb_pready = apb_pready & active_reg;

endmodule
