// Top of the m053 proof: unchanged and mutated arbiter under one miter
`include "rk_defs.vh"

module rk_mem_arb_reset_miter (
    input wire clk,
    input wire rst_n,
    input wire [`RK_MEM_ID_W-1:0] s_handler_axi_awid,
    input wire [`RK_AXI_ADDR_W-1:0] s_handler_axi_awaddr,
    input wire [`RK_AXI_LEN_W-1:0] s_handler_axi_awlen,
    input wire [`RK_AXI_SIZE_W-1:0] s_handler_axi_awsize,
    input wire [`RK_AXI_BURST_W-1:0] s_handler_axi_awburst,
    input wire s_handler_axi_awvalid,
    input wire [`RK_AXI_DATA_W-1:0] s_handler_axi_wdata,
    input wire [`RK_AXI_STRB_W-1:0] s_handler_axi_wstrb,
    input wire s_handler_axi_wlast,
    input wire s_handler_axi_wvalid,
    input wire s_handler_axi_bready,
    input wire [`RK_MEM_ID_W-1:0] s_handler_axi_arid,
    input wire [`RK_AXI_ADDR_W-1:0] s_handler_axi_araddr,
    input wire [`RK_AXI_LEN_W-1:0] s_handler_axi_arlen,
    input wire [`RK_AXI_SIZE_W-1:0] s_handler_axi_arsize,
    input wire [`RK_AXI_BURST_W-1:0] s_handler_axi_arburst,
    input wire s_handler_axi_arvalid,
    input wire s_handler_axi_rready,
    input wire [`RK_MEM_ID_W-1:0] s_maint_axi_arid,
    input wire [`RK_AXI_ADDR_W-1:0] s_maint_axi_araddr,
    input wire [`RK_AXI_LEN_W-1:0] s_maint_axi_arlen,
    input wire [`RK_AXI_SIZE_W-1:0] s_maint_axi_arsize,
    input wire [`RK_AXI_BURST_W-1:0] s_maint_axi_arburst,
    input wire s_maint_axi_arvalid,
    input wire s_maint_axi_rready,
    input wire s_handler_inval_valid,
    input wire [`RK_LINE_ADDR_W-1:0] s_handler_inval_line,
    input wire [`RK_INVAL_SIZE_W-1:0] s_handler_inval_size,
    input wire s_maint_inval_valid,
    input wire [`RK_LINE_ADDR_W-1:0] s_maint_inval_line,
    input wire [`RK_INVAL_SIZE_W-1:0] s_maint_inval_size,
    input wire m_axi_awready,
    input wire m_axi_wready,
    input wire [`RK_MEM_ID_W-1:0] m_axi_bid,
    input wire [`RK_AXI_RESP_W-1:0] m_axi_bresp,
    input wire m_axi_bvalid,
    input wire m_axi_arready,
    input wire [`RK_MEM_ID_W-1:0] m_axi_rid,
    input wire [`RK_AXI_DATA_W-1:0] m_axi_rdata,
    input wire [`RK_AXI_RESP_W-1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire m_axi_rvalid,
    input wire m_inval_ready,
    input wire s_inval_ack
);

  wire trigger;

  miter u_miter (
      .in_clk(clk),
      .in_rst_n(rst_n),
      .in_s_handler_axi_awid(s_handler_axi_awid),
      .in_s_handler_axi_awaddr(s_handler_axi_awaddr),
      .in_s_handler_axi_awlen(s_handler_axi_awlen),
      .in_s_handler_axi_awsize(s_handler_axi_awsize),
      .in_s_handler_axi_awburst(s_handler_axi_awburst),
      .in_s_handler_axi_awvalid(s_handler_axi_awvalid),
      .in_s_handler_axi_wdata(s_handler_axi_wdata),
      .in_s_handler_axi_wstrb(s_handler_axi_wstrb),
      .in_s_handler_axi_wlast(s_handler_axi_wlast),
      .in_s_handler_axi_wvalid(s_handler_axi_wvalid),
      .in_s_handler_axi_bready(s_handler_axi_bready),
      .in_s_handler_axi_arid(s_handler_axi_arid),
      .in_s_handler_axi_araddr(s_handler_axi_araddr),
      .in_s_handler_axi_arlen(s_handler_axi_arlen),
      .in_s_handler_axi_arsize(s_handler_axi_arsize),
      .in_s_handler_axi_arburst(s_handler_axi_arburst),
      .in_s_handler_axi_arvalid(s_handler_axi_arvalid),
      .in_s_handler_axi_rready(s_handler_axi_rready),
      .in_s_maint_axi_arid(s_maint_axi_arid),
      .in_s_maint_axi_araddr(s_maint_axi_araddr),
      .in_s_maint_axi_arlen(s_maint_axi_arlen),
      .in_s_maint_axi_arsize(s_maint_axi_arsize),
      .in_s_maint_axi_arburst(s_maint_axi_arburst),
      .in_s_maint_axi_arvalid(s_maint_axi_arvalid),
      .in_s_maint_axi_rready(s_maint_axi_rready),
      .in_s_handler_inval_valid(s_handler_inval_valid),
      .in_s_handler_inval_line(s_handler_inval_line),
      .in_s_handler_inval_size(s_handler_inval_size),
      .in_s_maint_inval_valid(s_maint_inval_valid),
      .in_s_maint_inval_line(s_maint_inval_line),
      .in_s_maint_inval_size(s_maint_inval_size),
      .in_m_axi_awready(m_axi_awready),
      .in_m_axi_wready(m_axi_wready),
      .in_m_axi_bid(m_axi_bid),
      .in_m_axi_bresp(m_axi_bresp),
      .in_m_axi_bvalid(m_axi_bvalid),
      .in_m_axi_arready(m_axi_arready),
      .in_m_axi_rid(m_axi_rid),
      .in_m_axi_rdata(m_axi_rdata),
      .in_m_axi_rresp(m_axi_rresp),
      .in_m_axi_rlast(m_axi_rlast),
      .in_m_axi_rvalid(m_axi_rvalid),
      .in_m_inval_ready(m_inval_ready),
      .in_s_inval_ack(s_inval_ack),
      .trigger(trigger)
  );

  // Reset sequence
  reg started_reg = 1'b0;
  reg after_reset_reg = 1'b0;

  always @(posedge clk) begin
    started_reg     <= 1'b1;
    after_reset_reg <= !rst_n;
  end

  // The engine's invalidation valid is its state register's decode, and that
  // register is reset with the arbiter, so it is low in every cycle after a
  // reset cycle. The proof holds only with this rule.
  always @* begin
    if (!started_reg) assume (!rst_n);
    if (after_reset_reg) assume (!s_maint_inval_valid);
    if (started_reg) assert (!trigger);
  end

endmodule
