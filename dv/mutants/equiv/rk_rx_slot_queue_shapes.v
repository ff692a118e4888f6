// Top of the m002 proof: one receive slot queue of each shape
`include "rk_defs.vh"

module rk_rx_slot_queue_shapes (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        flush,
    // REQ
    input  wire [`RK_SLOT_COUNT_W-1:0] header_in_count,
    input  wire [   `RK_PAYLOAD_W-1:0] header_in_slots,
    output wire [                 3:0] header_stage_count,
    output wire [      `RK_SLOT_W-1:0] header_window,
    input  wire [`RK_SLOT_COUNT_W-1:0] header_pop_count,
    // RSP, with its kept fields only
    input  wire [`RK_SLOT_COUNT_W-1:0] response_in_count,
    input  wire [   `RK_PAYLOAD_W-1:0] response_in_slots,
    output wire [                 3:0] response_stage_count,
    output wire [ `RK_RSP_FIELD_W-1:0] response_window,
    input  wire [`RK_SLOT_COUNT_W-1:0] response_pop_count,
    // SNP
    input  wire [`RK_SLOT_COUNT_W-1:0] snoop_in_count,
    input  wire [   `RK_PAYLOAD_W-1:0] snoop_in_slots,
    output wire [                 3:0] snoop_stage_count,
    output wire [      `RK_SLOT_W-1:0] snoop_window,
    input  wire [`RK_SLOT_COUNT_W-1:0] snoop_pop_count,
    // WRT and DAT
    input  wire [`RK_SLOT_COUNT_W-1:0] data_in_count,
    input  wire [   `RK_PAYLOAD_W-1:0] data_in_slots,
    output wire [                 4:0] data_stage_count,
    output wire [    5*`RK_SLOT_W-1:0] data_window,
    input  wire [`RK_SLOT_COUNT_W-1:0] data_pop_count
);

  rk_rx_slot_queue_header u_header_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .in_count   (header_in_count),
      .in_slots   (header_in_slots),
      .stage_count(header_stage_count),
      .window     (header_window),
      .pop_count  (header_pop_count)
  );

  rk_rx_slot_queue_response u_response_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .in_count   (response_in_count),
      .in_slots   (response_in_slots),
      .stage_count(response_stage_count),
      .window     (response_window),
      .pop_count  (response_pop_count)
  );

  rk_rx_slot_queue_snoop u_snoop_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .in_count   (snoop_in_count),
      .in_slots   (snoop_in_slots),
      .stage_count(snoop_stage_count),
      .window     (snoop_window),
      .pop_count  (snoop_pop_count)
  );

  rk_rx_slot_queue_data u_data_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .in_count   (data_in_count),
      .in_slots   (data_in_slots),
      .stage_count(data_stage_count),
      .window     (data_window),
      .pop_count  (data_pop_count)
  );

endmodule
