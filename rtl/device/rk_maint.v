// Maintenance engine: command ring, page flush, filter drain and fence
`include "rk_defs.vh"

module rk_maint (
    input wire clk,
    input wire rst_n,
    input wire link_up,

    // Ring registers
    input  wire [         `RK_ADDR_W-1:0] cfg_ring_base,
    input  wire [`RK_RING_LOG_SIZE_W-1:0] cfg_ring_log_size,
    input  wire [   `RK_RING_INDEX_W-1:0] cfg_ring_tail,
    input  wire                           cfg_ring_enable,
    input  wire                           ring_restart,
    input  wire                           ring_clear,
    output wire [   `RK_RING_INDEX_W-1:0] ring_head,
    output wire [   `RK_RING_INDEX_W-1:0] ring_done,
    output wire                           ring_busy,
    output wire                           ring_stopped,
    output wire                           evt_ring_complete,
    output wire                           evt_ring_error,
    output wire [     `RK_RING_ERR_W-1:0] evt_ring_cause,
    output wire [   `RK_RING_INDEX_W-1:0] evt_ring_index,

    // Ring fetch, AR and R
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

    // Page invalidation
    output wire                        m_inval_valid,
    input  wire                        m_inval_ready,
    output wire [ `RK_LINE_ADDR_W-1:0] m_inval_line,
    output wire [`RK_INVAL_SIZE_W-1:0] m_inval_size,
    input  wire                        s_inval_ack,

    // Filter drain
    output wire                         m_drain_valid,
    input  wire                         m_drain_ready,
    output wire [`RK_REGION_ADDR_W-1:0] m_drain_first,
    output wire [  `RK_REGION_ADDR_W:0] m_drain_limit,
    input  wire                         s_drain_done,
    input  wire                         filter_trusted,

    // Page flush of the GPU port
    output wire                       m_flush_valid,
    input  wire                       m_flush_ready,
    output wire [`RK_LINE_ADDR_W-1:0] m_flush_line,
    output wire                       m_flush_size,
    input  wire                       s_flush_drained,
    output wire                       m_flush_release
);

  assign ring_head         = {`RK_RING_INDEX_W{1'b0}};
  assign ring_done         = {`RK_RING_INDEX_W{1'b0}};
  assign ring_busy         = 1'b0;
  assign ring_stopped      = 1'b0;
  assign evt_ring_complete = 1'b0;
  assign evt_ring_error    = 1'b0;
  assign evt_ring_cause    = {`RK_RING_ERR_W{1'b0}};
  assign evt_ring_index    = {`RK_RING_INDEX_W{1'b0}};
  assign m_axi_arid        = `RK_MEM_ID_MAINT;
  assign m_axi_araddr      = {`RK_AXI_ADDR_W{1'b0}};
  assign m_axi_arlen       = {`RK_AXI_LEN_W{1'b0}};
  assign m_axi_arsize      = `RK_AXI_MAX_SIZE;
  assign m_axi_arburst     = `RK_AXI_BURST_INCR;
  assign m_axi_arvalid     = 1'b0;
  assign m_axi_rready      = rst_n;
  assign m_inval_valid     = 1'b0;
  assign m_inval_line      = {`RK_LINE_ADDR_W{1'b0}};
  assign m_inval_size      = `RK_INVAL_PAGE_4K;
  assign m_drain_valid     = 1'b0;
  assign m_drain_first     = {`RK_REGION_ADDR_W{1'b0}};
  assign m_drain_limit     = {(`RK_REGION_ADDR_W + 1) {1'b0}};
  assign m_flush_valid     = 1'b0;
  assign m_flush_line      = {`RK_LINE_ADDR_W{1'b0}};
  assign m_flush_size      = 1'b0;
  assign m_flush_release   = 1'b0;

  wire unused_ok = &{1'b0, clk, link_up, cfg_ring_base, cfg_ring_log_size, cfg_ring_tail,
      cfg_ring_enable, ring_restart, ring_clear, m_axi_arready, m_axi_rid, m_axi_rdata,
      m_axi_rresp, m_axi_rlast, m_axi_rvalid, m_inval_ready, s_inval_ack, m_drain_ready,
      s_drain_done, filter_trusted, m_flush_ready, s_flush_drained};

endmodule
