// Receive buffer of a header channel (REQ, SNP, RSP)
`include "rk_defs.vh"

module rk_rx_header_buffer #(
    parameter DEPTH   = 256,
    parameter FIELD_W = `RK_SLOT_W
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        flush,
    input  wire [`RK_SLOT_COUNT_W-1:0] in_count,
    input  wire [   `RK_PAYLOAD_W-1:0] in_slots,
    output wire                        m_valid,
    input  wire                        m_ready,
    output wire [      `RK_SLOT_W-1:0] m_header,
    output wire [`RK_SLOT_COUNT_W-1:0] release_count
);

  localparam STAGE_DEPTH = 8;

  wire [$clog2(STAGE_DEPTH+1)-1:0] stage_count;
  wire [              FIELD_W-1:0] fields;
  wire                             pop;

  rk_rx_slot_queue #(
      .DEPTH      (DEPTH),
      .STAGE_DEPTH(STAGE_DEPTH),
      .WINDOW     (1),
      .SLOT_W     (FIELD_W)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .in_count   (in_count),
      .in_slots   (in_slots),
      .stage_count(stage_count),
      .window     (fields),
      .pop_count  ({2'd0, pop})
  );

  // Header bits above FIELD_W are not kept and read as zero
  generate
    if (FIELD_W < `RK_SLOT_W) begin : g_narrow
      assign m_header = {{(`RK_SLOT_W - FIELD_W) {1'b0}}, fields};
    end else begin : g_whole
      assign m_header = fields;
    end
  endgenerate

  assign m_valid = (stage_count != {$clog2(STAGE_DEPTH + 1) {1'b0}});
  assign pop = m_valid && m_ready;
  assign release_count = {2'd0, pop};

endmodule
