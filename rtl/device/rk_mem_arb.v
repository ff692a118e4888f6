// GPU memory arbiter
//
// The host-request handler and the maintenance engine share the GPU memory
// master and the L1 invalidation port. AR and invalidations go round robin,
// and a grant that is not taken at once is held so the payload stays stable.
// R is routed by the top bit of its ID. Since the engine only reads and has at
// most one invalidation outstanding, a count of the acknowledgements due ahead
// of its invalidation is all the order queue needs.
`include "rk_defs.vh"

module rk_mem_arb #(
    parameter INVAL_COUNT_W = 9
) (
    input wire clk,
    input wire rst_n,

    // Handler AXI4 master
    input  wire [   `RK_MEM_ID_W-1:0] s_handler_axi_awid,
    input  wire [ `RK_AXI_ADDR_W-1:0] s_handler_axi_awaddr,
    input  wire [  `RK_AXI_LEN_W-1:0] s_handler_axi_awlen,
    input  wire [ `RK_AXI_SIZE_W-1:0] s_handler_axi_awsize,
    input  wire [`RK_AXI_BURST_W-1:0] s_handler_axi_awburst,
    input  wire                       s_handler_axi_awvalid,
    output wire                       s_handler_axi_awready,
    input  wire [ `RK_AXI_DATA_W-1:0] s_handler_axi_wdata,
    input  wire [ `RK_AXI_STRB_W-1:0] s_handler_axi_wstrb,
    input  wire                       s_handler_axi_wlast,
    input  wire                       s_handler_axi_wvalid,
    output wire                       s_handler_axi_wready,
    output wire [   `RK_MEM_ID_W-1:0] s_handler_axi_bid,
    output wire [ `RK_AXI_RESP_W-1:0] s_handler_axi_bresp,
    output wire                       s_handler_axi_bvalid,
    input  wire                       s_handler_axi_bready,
    input  wire [   `RK_MEM_ID_W-1:0] s_handler_axi_arid,
    input  wire [ `RK_AXI_ADDR_W-1:0] s_handler_axi_araddr,
    input  wire [  `RK_AXI_LEN_W-1:0] s_handler_axi_arlen,
    input  wire [ `RK_AXI_SIZE_W-1:0] s_handler_axi_arsize,
    input  wire [`RK_AXI_BURST_W-1:0] s_handler_axi_arburst,
    input  wire                       s_handler_axi_arvalid,
    output wire                       s_handler_axi_arready,
    output wire [   `RK_MEM_ID_W-1:0] s_handler_axi_rid,
    output wire [ `RK_AXI_DATA_W-1:0] s_handler_axi_rdata,
    output wire [ `RK_AXI_RESP_W-1:0] s_handler_axi_rresp,
    output wire                       s_handler_axi_rlast,
    output wire                       s_handler_axi_rvalid,
    input  wire                       s_handler_axi_rready,

    // Engine read master
    input  wire [   `RK_MEM_ID_W-1:0] s_maint_axi_arid,
    input  wire [ `RK_AXI_ADDR_W-1:0] s_maint_axi_araddr,
    input  wire [  `RK_AXI_LEN_W-1:0] s_maint_axi_arlen,
    input  wire [ `RK_AXI_SIZE_W-1:0] s_maint_axi_arsize,
    input  wire [`RK_AXI_BURST_W-1:0] s_maint_axi_arburst,
    input  wire                       s_maint_axi_arvalid,
    output wire                       s_maint_axi_arready,
    output wire [   `RK_MEM_ID_W-1:0] s_maint_axi_rid,
    output wire [ `RK_AXI_DATA_W-1:0] s_maint_axi_rdata,
    output wire [ `RK_AXI_RESP_W-1:0] s_maint_axi_rresp,
    output wire                       s_maint_axi_rlast,
    output wire                       s_maint_axi_rvalid,
    input  wire                       s_maint_axi_rready,

    // Handler line invalidations
    input  wire                        s_handler_inval_valid,
    output wire                        s_handler_inval_ready,
    input  wire [ `RK_LINE_ADDR_W-1:0] s_handler_inval_line,
    input  wire [`RK_INVAL_SIZE_W-1:0] s_handler_inval_size,
    output wire                        m_handler_inval_ack,

    // Engine page invalidations
    input  wire                        s_maint_inval_valid,
    output wire                        s_maint_inval_ready,
    input  wire [ `RK_LINE_ADDR_W-1:0] s_maint_inval_line,
    input  wire [`RK_INVAL_SIZE_W-1:0] s_maint_inval_size,
    output wire                        m_maint_inval_ack,

    // GPU memory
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

    // GPU L1 invalidation
    output wire                        m_inval_valid,
    input  wire                        m_inval_ready,
    output wire [ `RK_LINE_ADDR_W-1:0] m_inval_line,
    output wire [`RK_INVAL_SIZE_W-1:0] m_inval_size,
    input  wire                        s_inval_ack
);

  localparam ID_W = `RK_MEM_ID_W;
  localparam [INVAL_COUNT_W-1:0] ONE = {{(INVAL_COUNT_W - 1) {1'b0}}, 1'b1};

  // Writes belong to the handler alone
  assign m_axi_awid            = s_handler_axi_awid;
  assign m_axi_awaddr          = s_handler_axi_awaddr;
  assign m_axi_awlen           = s_handler_axi_awlen;
  assign m_axi_awsize          = s_handler_axi_awsize;
  assign m_axi_awburst         = s_handler_axi_awburst;
  assign m_axi_awvalid         = s_handler_axi_awvalid;
  assign s_handler_axi_awready = m_axi_awready;
  assign m_axi_wdata           = s_handler_axi_wdata;
  assign m_axi_wstrb           = s_handler_axi_wstrb;
  assign m_axi_wlast           = s_handler_axi_wlast;
  assign m_axi_wvalid          = s_handler_axi_wvalid;
  assign s_handler_axi_wready  = m_axi_wready;
  assign s_handler_axi_bid     = m_axi_bid;
  assign s_handler_axi_bresp   = m_axi_bresp;
  assign s_handler_axi_bvalid  = m_axi_bvalid;
  assign m_axi_bready          = s_handler_axi_bready;

  // AR grant
  reg  read_locked_reg;
  reg  read_owner_reg;
  reg  read_last_maint_reg;
  wire read_maint;

  assign read_maint = read_locked_reg ? read_owner_reg :
      (s_maint_axi_arvalid && (!s_handler_axi_arvalid || !read_last_maint_reg));

  assign m_axi_arid = read_maint ? s_maint_axi_arid : s_handler_axi_arid;
  assign m_axi_araddr = read_maint ? s_maint_axi_araddr : s_handler_axi_araddr;
  assign m_axi_arlen = read_maint ? s_maint_axi_arlen : s_handler_axi_arlen;
  assign m_axi_arsize = read_maint ? s_maint_axi_arsize : s_handler_axi_arsize;
  assign m_axi_arburst = read_maint ? s_maint_axi_arburst : s_handler_axi_arburst;
  assign m_axi_arvalid = read_maint ? s_maint_axi_arvalid : s_handler_axi_arvalid;
  assign s_maint_axi_arready = read_maint && m_axi_arready;
  assign s_handler_axi_arready = !read_maint && m_axi_arready;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_locked_reg     <= 1'b0;
      read_owner_reg      <= 1'b0;
      read_last_maint_reg <= 1'b0;
    end else begin
      read_locked_reg <= m_axi_arvalid && !m_axi_arready;
      read_owner_reg  <= read_maint;
      if (m_axi_arvalid && m_axi_arready) begin
        read_last_maint_reg <= read_maint;
      end
    end
  end

  // R by the top ID bit
  wire read_for_maint = m_axi_rid[ID_W-1];

  assign s_handler_axi_rid    = m_axi_rid;
  assign s_handler_axi_rdata  = m_axi_rdata;
  assign s_handler_axi_rresp  = m_axi_rresp;
  assign s_handler_axi_rlast  = m_axi_rlast;
  assign s_handler_axi_rvalid = m_axi_rvalid && !read_for_maint;
  assign s_maint_axi_rid      = m_axi_rid;
  assign s_maint_axi_rdata    = m_axi_rdata;
  assign s_maint_axi_rresp    = m_axi_rresp;
  assign s_maint_axi_rlast    = m_axi_rlast;
  assign s_maint_axi_rvalid   = m_axi_rvalid && read_for_maint;
  assign m_axi_rready         = read_for_maint ? s_maint_axi_rready : s_handler_axi_rready;

  // Invalidation grant
  reg                      inval_locked_reg;
  reg                      inval_owner_reg;
  reg                      inval_last_maint_reg;
  reg                      maint_pending_reg;
  reg  [INVAL_COUNT_W-1:0] maint_ahead_reg;
  reg  [INVAL_COUNT_W-1:0] outstanding_reg;
  wire                     maint_request;
  wire                     inval_maint;
  wire                     inval_take;
  wire                     maint_take;
  wire                     ack_to_maint;

  // The engine waits for its acknowledgement before the next page, so a
  // request while one is outstanding is held back.
  assign maint_request = s_maint_inval_valid && !maint_pending_reg;
  assign inval_maint = inval_locked_reg ? inval_owner_reg :
      (maint_request && (!s_handler_inval_valid || !inval_last_maint_reg));

  assign m_inval_valid = inval_maint ? maint_request : s_handler_inval_valid;
  assign m_inval_line = inval_maint ? s_maint_inval_line : s_handler_inval_line;
  assign m_inval_size = inval_maint ? s_maint_inval_size : s_handler_inval_size;
  assign s_maint_inval_ready = inval_maint && !maint_pending_reg && m_inval_ready;
  assign s_handler_inval_ready = !inval_maint && m_inval_ready;
  assign inval_take = m_inval_valid && m_inval_ready;
  assign maint_take = inval_take && inval_maint;

  // Acknowledgement order
  assign ack_to_maint = s_inval_ack && maint_pending_reg && (maint_ahead_reg == {INVAL_COUNT_W{1'b0}});
  assign m_maint_inval_ack = ack_to_maint;
  assign m_handler_inval_ack = s_inval_ack && !ack_to_maint;

  always @(posedge clk) begin
    if (!rst_n) begin
      inval_locked_reg     <= 1'b0;
      inval_owner_reg      <= 1'b0;
      inval_last_maint_reg <= 1'b0;
      maint_pending_reg    <= 1'b0;
      maint_ahead_reg      <= {INVAL_COUNT_W{1'b0}};
      outstanding_reg      <= {INVAL_COUNT_W{1'b0}};
    end else begin
      inval_locked_reg <= m_inval_valid && !m_inval_ready;
      inval_owner_reg  <= inval_maint;
      if (inval_take) begin
        inval_last_maint_reg <= inval_maint;
      end

      if (inval_take && !s_inval_ack) begin
        outstanding_reg <= outstanding_reg + ONE;
      end else if (s_inval_ack && !inval_take) begin
        outstanding_reg <= outstanding_reg - ONE;
      end

      if (maint_take) begin
        maint_pending_reg <= 1'b1;
        maint_ahead_reg   <= outstanding_reg - (s_inval_ack ? ONE : {INVAL_COUNT_W{1'b0}});
      end else if (ack_to_maint) begin
        maint_pending_reg <= 1'b0;
      end else if (s_inval_ack && maint_pending_reg) begin
        maint_ahead_reg <= maint_ahead_reg - ONE;
      end
    end
  end

endmodule
