// Write data of the host-request handler: one line and its strobes per
// tracker, sent on W in the order of the AW bursts
`include "rk_defs.vh"

module rk_host_handler_write #(
    parameter TRACKERS = `RK_HOST_TRACKERS
) (
    input wire clk,
    input wire rst_n,

    // Line store at allocation
    input wire                          store_valid,
    input wire [`RK_HOST_TRACKER_W-1:0] store_index,
    input wire [        `RK_LINE_W-1:0] store_data,
    input wire [    `RK_LINE_BYTES-1:0] store_strobe,

    // AW order
    input  wire                          order_valid,
    output wire                          order_ready,
    input  wire [`RK_HOST_TRACKER_W-1:0] order_index,

    // W channel
    output wire [`RK_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`RK_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                      m_axi_wlast,
    output wire                      m_axi_wvalid,
    input  wire                      m_axi_wready
);

  localparam INDEX_W = `RK_HOST_TRACKER_W;
  localparam ENTRY_W = `RK_LINE_W + `RK_LINE_BYTES;
  localparam ORDER_DEPTH = 4;
  localparam BEAT_W = `RK_AXI_DATA_W;
  localparam STRB_W = `RK_AXI_STRB_W;

  wire               head_valid;
  wire [INDEX_W-1:0] head_index;
  wire [ENTRY_W-1:0] entry_data;
  reg                fetched_reg;
  reg                beat_valid_reg;
  reg                beat_reg;
  reg  [ENTRY_W-1:0] line_reg;
  wire               fetch;
  wire               load;

  // Bursts whose AW has been picked
  rk_fifo #(
      .WIDTH(INDEX_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(order_valid),
      .s_ready(order_ready),
      .s_data (order_index),
      .m_valid(head_valid),
      .m_ready(fetch),
      .m_data (head_index),
      .count  ()
  );

  // Line store, written at allocation and read one burst ahead of W
  rk_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(TRACKERS)
  ) u_lines (
      .clk    (clk),
      .wr_en  (store_valid),
      .wr_addr(store_index),
      .wr_data({store_strobe, store_data}),
      .rd_en  (fetch),
      .rd_addr(head_index),
      .rd_data(entry_data)
  );

  wire beat_taken = beat_valid_reg && m_axi_wready;
  wire line_done = beat_taken && beat_reg;
  assign load  = fetched_reg && (!beat_valid_reg || line_done);
  assign fetch = head_valid && (!fetched_reg || load);

  always @(posedge clk) begin
    if (!rst_n) begin
      fetched_reg <= 1'b0;
      beat_valid_reg <= 1'b0;
      beat_reg <= 1'b0;
    end else begin
      if (fetch) begin
        fetched_reg <= 1'b1;
      end else if (load) begin
        fetched_reg <= 1'b0;
      end
      if (load) begin
        beat_valid_reg <= 1'b1;
        beat_reg <= 1'b0;
      end else if (line_done) begin
        beat_valid_reg <= 1'b0;
      end else if (beat_taken) begin
        beat_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      line_reg <= entry_data;
    end
  end

  // Beat 0 carries line bytes 0 to 63
  assign m_axi_wvalid = beat_valid_reg;
  assign m_axi_wlast = beat_reg;
  assign m_axi_wdata = beat_reg ? line_reg[BEAT_W+:BEAT_W] : line_reg[0+:BEAT_W];
  assign m_axi_wstrb = beat_reg ? line_reg[`RK_LINE_W+STRB_W+:STRB_W] : line_reg[`RK_LINE_W+:STRB_W];

endmodule
