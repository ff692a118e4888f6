// GPU port: request coalescer and response distributor
`include "rk_defs.vh"

module rk_gpu_port #(
    parameter MSHRS = `RK_MSHRS,
    parameter WAITERS = `RK_WAITERS,
    parameter AXI_ID_W = `RK_AXI_ID_W
) (
    input wire clk,
    input wire rst_n,

    // GPU AXI4 slave
    input  wire [       AXI_ID_W-1:0] s_axi_awid,
    input  wire [ `RK_AXI_ADDR_W-1:0] s_axi_awaddr,
    input  wire [  `RK_AXI_LEN_W-1:0] s_axi_awlen,
    input  wire [ `RK_AXI_SIZE_W-1:0] s_axi_awsize,
    input  wire [`RK_AXI_BURST_W-1:0] s_axi_awburst,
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
    input  wire                       s_axi_arvalid,
    output wire                       s_axi_arready,
    output wire [       AXI_ID_W-1:0] s_axi_rid,
    output wire [ `RK_AXI_DATA_W-1:0] s_axi_rdata,
    output wire [ `RK_AXI_RESP_W-1:0] s_axi_rresp,
    output wire                       s_axi_rlast,
    output wire                       s_axi_rvalid,
    input  wire                       s_axi_rready,

    // ReadSectors out
    output wire                  m_req_valid,
    input  wire                  m_req_ready,
    output wire [`RK_SLOT_W-1:0] m_req_header,

    // WriteSectors out
    output wire                        m_wrt_valid,
    input  wire                        m_wrt_ready,
    output wire [      `RK_SLOT_W-1:0] m_wrt_header,
    output wire [   `RK_PAYLOAD_W-1:0] m_wrt_data,
    output wire [`RK_SLOT_COUNT_W-1:0] m_wrt_count,
    output wire                        m_wrt_last,

    // ReadData in
    input  wire                        s_dat_valid,
    output wire                        s_dat_ready,
    input  wire [      `RK_SLOT_W-1:0] s_dat_header,
    input  wire [   `RK_PAYLOAD_W-1:0] s_dat_data,
    input  wire [`RK_SLOT_COUNT_W-1:0] s_dat_count,
    input  wire                        s_dat_last,

    // ReadError and WriteDone in
    input  wire                  s_rsp_valid,
    output wire                  s_rsp_ready,
    input  wire [`RK_SLOT_W-1:0] s_rsp_header,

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

    // Statistics
    output wire                   stat_read,
    output wire                   stat_read_merged,
    output wire                   stat_followup,
    output wire                   stat_write,
    output wire [            3:0] stat_sectors_discarded,
    output wire [$clog2(MSHRS):0] mshr_count
);

  wire                         wt_valid;
  wire [  $clog2(WAITERS)-1:0] wt_waiter;
  wire                         wt_write;
  wire [    $clog2(MSHRS)-1:0] wt_mshr;
  wire [         AXI_ID_W-1:0] wt_id;
  wire [       `RK_MASK_W-1:0] wt_sectors;
  wire [`RK_LINE_OFFSET_W-1:0] wt_addr;
  wire [    `RK_AXI_LEN_W-1:0] wt_len;
  wire [   `RK_AXI_SIZE_W-1:0] wt_size;
  wire [  `RK_AXI_BURST_W-1:0] wt_burst;
  wire                         wt_error;
  wire                         ans_valid;
  wire [    $clog2(MSHRS)-1:0] ans_mshr;
  wire [       `RK_MASK_W-1:0] ans_mask;
  wire                         ans_error;
  wire                         err_valid;
  wire [    $clog2(MSHRS)-1:0] err_mshr;
  wire [       `RK_MASK_W-1:0] err_mask;
  wire                         wdone_valid;
  wire [    $clog2(MSHRS)-1:0] wdone_mshr;
  wire                         wdone_error;
  wire                         srv_read_valid;
  wire [  $clog2(WAITERS)-1:0] srv_read_waiter;
  wire [    $clog2(MSHRS)-1:0] srv_read_mshr;
  wire                         srv_write_valid;
  wire [  $clog2(WAITERS)-1:0] srv_write_waiter;
  wire [    $clog2(MSHRS)-1:0] srv_write_mshr;
  wire                         abort_valid;
  wire [    $clog2(MSHRS)-1:0] abort_mshr;

  rk_coalescer #(
      .MSHRS(MSHRS),
      .WAITERS(WAITERS),
      .AXI_ID_W(AXI_ID_W)
  ) u_coalescer (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_axi_arid            (s_axi_arid),
      .s_axi_araddr          (s_axi_araddr),
      .s_axi_arlen           (s_axi_arlen),
      .s_axi_arsize          (s_axi_arsize),
      .s_axi_arburst         (s_axi_arburst),
      .s_axi_arvalid         (s_axi_arvalid),
      .s_axi_arready         (s_axi_arready),
      .s_axi_awid            (s_axi_awid),
      .s_axi_awaddr          (s_axi_awaddr),
      .s_axi_awlen           (s_axi_awlen),
      .s_axi_awsize          (s_axi_awsize),
      .s_axi_awburst         (s_axi_awburst),
      .s_axi_awvalid         (s_axi_awvalid),
      .s_axi_awready         (s_axi_awready),
      .s_axi_wdata           (s_axi_wdata),
      .s_axi_wstrb           (s_axi_wstrb),
      .s_axi_wlast           (s_axi_wlast),
      .s_axi_wvalid          (s_axi_wvalid),
      .s_axi_wready          (s_axi_wready),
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

  rk_distributor #(
      .MSHRS(MSHRS),
      .WAITERS(WAITERS),
      .AXI_ID_W(AXI_ID_W)
  ) u_distributor (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axi_rid       (s_axi_rid),
      .s_axi_rdata     (s_axi_rdata),
      .s_axi_rresp     (s_axi_rresp),
      .s_axi_rlast     (s_axi_rlast),
      .s_axi_rvalid    (s_axi_rvalid),
      .s_axi_rready    (s_axi_rready),
      .s_axi_bid       (s_axi_bid),
      .s_axi_bresp     (s_axi_bresp),
      .s_axi_bvalid    (s_axi_bvalid),
      .s_axi_bready    (s_axi_bready),
      .s_dat_valid     (s_dat_valid),
      .s_dat_ready     (s_dat_ready),
      .s_dat_header    (s_dat_header),
      .s_dat_data      (s_dat_data),
      .s_dat_count     (s_dat_count),
      .s_dat_last      (s_dat_last),
      .s_rsp_valid     (s_rsp_valid),
      .s_rsp_ready     (s_rsp_ready),
      .s_rsp_header    (s_rsp_header),
      .link_up         (link_up),
      .link_down       (link_down),
      .wt_valid        (wt_valid),
      .wt_waiter       (wt_waiter),
      .wt_write        (wt_write),
      .wt_mshr         (wt_mshr),
      .wt_id           (wt_id),
      .wt_sectors      (wt_sectors),
      .wt_addr         (wt_addr),
      .wt_len          (wt_len),
      .wt_size         (wt_size),
      .wt_burst        (wt_burst),
      .wt_error        (wt_error),
      .ans_valid       (ans_valid),
      .ans_mshr        (ans_mshr),
      .ans_mask        (ans_mask),
      .ans_error       (ans_error),
      .err_valid       (err_valid),
      .err_mshr        (err_mshr),
      .err_mask        (err_mask),
      .wdone_valid     (wdone_valid),
      .wdone_mshr      (wdone_mshr),
      .wdone_error     (wdone_error),
      .srv_read_valid  (srv_read_valid),
      .srv_read_waiter (srv_read_waiter),
      .srv_read_mshr   (srv_read_mshr),
      .srv_write_valid (srv_write_valid),
      .srv_write_waiter(srv_write_waiter),
      .srv_write_mshr  (srv_write_mshr),
      .abort_valid     (abort_valid),
      .abort_mshr      (abort_mshr)
  );

endmodule
