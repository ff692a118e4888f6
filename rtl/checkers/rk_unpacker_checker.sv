// Unpacker rules: received flits keep packets contiguous
`include "rk_defs.vh"

module rk_unpacker_checker (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     flush,
    input logic                     rx_flit_valid,
    input logic [`RK_PAYLOAD_W-1:0] rx_flit_payload,
    input logic [  `RK_KINDS_W-1:0] rx_flit_kinds
);

  // Header fields that give a data packet's slot count
  function automatic logic [`RK_SLOT_W-1:0] field(input logic mask_field);
    field = '0;
    if (mask_field) field[`RK_HDR_MASK] = '1;
    else field[`RK_HDR_PARTIAL] = 1'b1;
  endfunction

  localparam logic [`RK_SLOT_W-1:0] MASK_FIELD = field(1'b1);
  localparam logic [`RK_SLOT_W-1:0] PARTIAL_FIELD = field(1'b0);

  logic [           3:0] left_reg;
  logic [           3:0] left_next;
  logic                  error;
  logic [           2:0] kind;
  logic [`RK_SLOT_W-1:0] header;

  always_comb begin
    left_next = left_reg;
    error     = 1'b0;
    for (int slot = 0; slot < `RK_SLOTS; slot++) begin
      kind   = rx_flit_kinds[slot*`RK_KIND_W+:`RK_KIND_W];
      header = rx_flit_payload[slot*`RK_SLOT_W+:`RK_SLOT_W];
      if (kind == `RK_KIND_DATA) begin
        if (left_next == 4'd0) error = 1'b1;
        else left_next = left_next - 4'd1;
      end else if (kind != `RK_KIND_EMPTY) begin
        if (left_next != 4'd0) error = 1'b1;
        if ((kind == `RK_KIND_WRT) || (kind == `RK_KIND_DAT)) begin
          left_next = 4'($countones(header & MASK_FIELD)) + {3'd0, |(header & PARTIAL_FIELD)};
          if (left_next == 4'd0) error = 1'b1;
        end else if (kind > `RK_KIND_DATA) begin
          error = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      left_reg <= 4'd0;
    end else if (rx_flit_valid) begin
      left_reg <= left_next;
    end
  end

  received_contiguity :
  assert property (@(posedge clk) disable iff (!rst_n || flush) rx_flit_valid |-> !error)
  else $error("received flit breaks packet contiguity (kinds %03x)", rx_flit_kinds);

endmodule
