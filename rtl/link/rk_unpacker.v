// Flit unpacker
//
// Each slot of a received flit goes to the receive buffer of its kind, and a
// data slot goes to the data channel of the last WRT or DAT header, which may
// have come in an earlier flit. The slots of each channel are packed to the
// low positions in flit order, so a buffer takes them as a run.
`include "rk_defs.vh"

module rk_unpacker (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire                                     flush,
    input  wire                                     rx_flit_valid,
    input  wire [                `RK_PAYLOAD_W-1:0] rx_flit_payload,
    input  wire [                  `RK_KINDS_W-1:0] rx_flit_kinds,
    output reg  [`RK_CHANNELS*`RK_SLOT_COUNT_W-1:0] channel_count,
    output reg  [   `RK_CHANNELS*`RK_PAYLOAD_W-1:0] channel_slots
);

  reg           data_dat_reg;
  reg           data_dat_next;
  reg           routed        [0:`RK_SLOTS-1];
  reg     [2:0] route         [0:`RK_SLOTS-1];
  reg     [2:0] kind;
  reg     [2:0] position;

  integer       slot;
  integer       channel;

  always @(*) begin
    // Destination of each slot
    data_dat_next = data_dat_reg;
    for (slot = 0; slot < `RK_SLOTS; slot = slot + 1) begin
      kind         = rx_flit_kinds[slot*`RK_KIND_W+:`RK_KIND_W];
      routed[slot] = rx_flit_valid;
      route[slot]  = `RK_CH_REQ;
      case (kind)
        `RK_KIND_REQ: route[slot] = `RK_CH_REQ;
        `RK_KIND_SNP: route[slot] = `RK_CH_SNP;
        `RK_KIND_RSP: route[slot] = `RK_CH_RSP;
        `RK_KIND_WRT: begin
          route[slot]   = `RK_CH_WRT;
          data_dat_next = 1'b0;
        end
        `RK_KIND_DAT: begin
          route[slot]   = `RK_CH_DAT;
          data_dat_next = 1'b1;
        end
        `RK_KIND_DATA: route[slot] = data_dat_next ? `RK_CH_DAT : `RK_CH_WRT;
        default: routed[slot] = 1'b0;
      endcase
    end

    // Pack each channel's slots to the low positions
    channel_count = {`RK_CHANNELS * `RK_SLOT_COUNT_W{1'b0}};
    channel_slots = {`RK_CHANNELS * `RK_PAYLOAD_W{1'b0}};
    for (channel = 0; channel < `RK_CHANNELS; channel = channel + 1) begin
      position = 3'd0;
      for (slot = 0; slot < `RK_SLOTS; slot = slot + 1) begin
        if (routed[slot] && (route[slot] == channel[2:0])) begin
          channel_slots[channel*`RK_PAYLOAD_W+position[1:0]*`RK_SLOT_W+:`RK_SLOT_W] =
              rx_flit_payload[slot*`RK_SLOT_W+:`RK_SLOT_W];
          position = position + 3'd1;
        end
      end
      channel_count[channel*`RK_SLOT_COUNT_W+:`RK_SLOT_COUNT_W] = position;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      data_dat_reg <= 1'b0;
    end else if (rx_flit_valid) begin
      data_dat_reg <= data_dat_next;
    end
  end

endmodule
