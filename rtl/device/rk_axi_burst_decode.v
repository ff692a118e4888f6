// AXI burst check and sector footprint within one line
`include "rk_defs.vh"

module rk_axi_burst_decode (
    input  wire [`RK_LINE_OFFSET_W-1:0] offset,
    input  wire [    `RK_AXI_LEN_W-1:0] len,
    input  wire [   `RK_AXI_SIZE_W-1:0] size,
    input  wire [  `RK_AXI_BURST_W-1:0] burst,
    output wire                         reject,
    output wire [       `RK_MASK_W-1:0] sectors,
    output wire [`RK_LINE_OFFSET_W-1:0] wrap_mask
);

  localparam SPAN_W = 16;
  localparam [SPAN_W-1:0] LINE_BYTES = `RK_LINE_BYTES;

  wire [      `RK_AXI_LEN_W:0] beats;
  wire [           SPAN_W-1:0] span;
  wire [           SPAN_W-1:0] span_minus_one;
  wire [`RK_LINE_OFFSET_W-1:0] size_mask;
  wire [`RK_LINE_OFFSET_W-1:0] aligned;
  wire [`RK_LINE_OFFSET_W-1:0] wrap_base;
  wire [`RK_LINE_OFFSET_W-1:0] start;
  wire [`RK_LINE_OFFSET_W-1:0] finish;
  wire [`RK_LINE_OFFSET_W-1:0] last_byte;
  wire [ `RK_SECTOR_IDX_W-1:0] first_sector;
  wire [ `RK_SECTOR_IDX_W-1:0] last_sector;
  wire                         is_incr;
  wire                         is_wrap;
  wire                         size_ok;
  wire                         wrap_len_ok;
  wire                         wrap_aligned;
  wire                         incr_fits;
  wire                         wrap_fits;

  // Burst geometry
  assign beats = {1'b0, len} + 1'b1;
  assign span = {{(SPAN_W - `RK_AXI_LEN_W - 1) {1'b0}}, beats} << size;
  assign span_minus_one = span - 1'b1;
  assign size_mask = ~({`RK_LINE_OFFSET_W{1'b1}} << size);
  assign aligned = offset & ~size_mask;
  assign wrap_mask = span_minus_one[`RK_LINE_OFFSET_W-1:0];
  assign wrap_base = offset & ~wrap_mask;

  // Acceptance rules
  assign is_incr = (burst == `RK_AXI_BURST_INCR);
  assign is_wrap = (burst == `RK_AXI_BURST_WRAP);
  assign size_ok = (size <= `RK_AXI_MAX_SIZE);
  assign wrap_len_ok = (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15);
  assign wrap_aligned = ((offset & size_mask) == {`RK_LINE_OFFSET_W{1'b0}});
  assign incr_fits = ({{(SPAN_W - `RK_LINE_OFFSET_W) {1'b0}}, aligned} + span) <= LINE_BYTES;
  assign wrap_fits = (span <= LINE_BYTES);
  assign reject         = !size_ok || !(is_incr || is_wrap) ||
      (is_incr && !incr_fits) || (is_wrap && !(wrap_len_ok && wrap_aligned && wrap_fits));

  // Covered bytes and sectors
  assign start = is_wrap ? wrap_base : offset;
  assign finish = (is_wrap ? wrap_base : aligned) + span[`RK_LINE_OFFSET_W-1:0];
  assign last_byte = finish - 1'b1;
  assign first_sector = start[`RK_LINE_OFFSET_W-1:`RK_LINE_OFFSET_W-`RK_SECTOR_IDX_W];
  assign last_sector = last_byte[`RK_LINE_OFFSET_W-1:`RK_LINE_OFFSET_W-`RK_SECTOR_IDX_W];

  assign sectors = reject ? {`RK_MASK_W{1'b0}} :
      (({`RK_MASK_W{1'b1}} << first_sector) & ({`RK_MASK_W{1'b1}} >> (3'd7 - last_sector)));

  wire unused_ok = &{1'b0, span_minus_one[SPAN_W-1:`RK_LINE_OFFSET_W],
                     start[`RK_LINE_OFFSET_W-`RK_SECTOR_IDX_W-1:0],
                     last_byte[`RK_LINE_OFFSET_W-`RK_SECTOR_IDX_W-1:0]};

endmodule
