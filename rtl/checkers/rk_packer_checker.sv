// Packer rules: input framing, flit contiguity, credits and dense packing
`include "rk_defs.vh"

module rk_packer_checker (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   link_up,
    input logic                                   advance,
    // Data channel intake
    input logic                                   wrt_valid,
    input logic                                   wrt_ready,
    input logic [                 `RK_SLOT_W-1:0] wrt_header,
    input logic [           `RK_SLOT_COUNT_W-1:0] wrt_count,
    input logic                                   wrt_last,
    input logic                                   dat_valid,
    input logic                                   dat_ready,
    input logic [                 `RK_SLOT_W-1:0] dat_header,
    input logic [           `RK_SLOT_COUNT_W-1:0] dat_count,
    input logic                                   dat_last,
    // Flit offered to the link
    input logic                                   pk_flit_valid,
    input logic                                   pk_flit_ready,
    input logic [              `RK_PAYLOAD_W-1:0] pk_flit_payload,
    input logic [                `RK_KINDS_W-1:0] pk_flit_kinds,
    // Selection of the cycle
    input logic [                `RK_KINDS_W-1:0] kinds_next,
    input logic                                   active,
    input logic                                   finished,
    input logic [           `RK_SLOT_COUNT_W-1:0] req_available,
    input logic [           `RK_SLOT_COUNT_W-1:0] snp_available,
    input logic [           `RK_SLOT_COUNT_W-1:0] rsp_available,
    input logic [           `RK_SLOT_COUNT_W-1:0] req_select,
    input logic [           `RK_SLOT_COUNT_W-1:0] snp_select,
    input logic [           `RK_SLOT_COUNT_W-1:0] rsp_select,
    input logic [                            1:0] wrt_pending,
    input logic [                            1:0] dat_pending,
    input logic [                            1:0] wrt_start_index,
    input logic [                            1:0] dat_start_index,
    input logic [                            3:0] wrt_start_length,
    input logic [                            3:0] dat_start_length,
    input logic                                   wrt_started,
    input logic                                   dat_started,
    input logic                                   wrt_is_active,
    input logic                                   dat_is_active,
    input logic [`RK_CHANNELS*`RK_INIT_CRD_W-1:0] credit_count,
    input logic [`RK_CHANNELS*`RK_INIT_CRD_W-1:0] credit_take
);

  localparam CREDIT_W = `RK_INIT_CRD_W;

  // Intake framing of the data channels
  logic [3:0] wrt_left_reg;
  logic [3:0] dat_left_reg;

  // Data slots of a packet from its header's mask and PARTIAL fields
  function automatic logic [`RK_SLOT_W-1:0] field(input logic mask_field);
    field = '0;
    if (mask_field) field[`RK_HDR_MASK] = '1;
    else field[`RK_HDR_PARTIAL] = 1'b1;
  endfunction

  localparam logic [`RK_SLOT_W-1:0] MASK_FIELD = field(1'b1);
  localparam logic [`RK_SLOT_W-1:0] PARTIAL_FIELD = field(1'b0);

  function automatic logic [3:0] data_slots(input logic [`RK_SLOT_W-1:0] header);
    data_slots = 4'($countones(header & MASK_FIELD)) + {3'd0, |(header & PARTIAL_FIELD)};
  endfunction

  function automatic logic [3:0] beat_left(input logic [3:0] left_reg,
                                           input logic [`RK_SLOT_W-1:0] header);
    beat_left = (left_reg == 4'd0) ? data_slots(header) : left_reg;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wrt_left_reg <= 4'd0;
      dat_left_reg <= 4'd0;
    end else begin
      if (wrt_valid && wrt_ready) begin
        wrt_left_reg <= beat_left(wrt_left_reg, wrt_header) - {1'b0, wrt_count};
      end
      if (dat_valid && dat_ready) begin
        dat_left_reg <= beat_left(dat_left_reg, dat_header) - {1'b0, dat_count};
      end
    end
  end

  wrt_beat_shape :
  assert property (@(posedge clk) disable iff (!rst_n) wrt_valid |->
      (wrt_count != 3'd0) && (wrt_count <= 3'd4) &&
      ({1'b0, wrt_count} <= beat_left(
      wrt_left_reg, wrt_header
  )) && (wrt_last == ({1'b0, wrt_count} == beat_left(
      wrt_left_reg, wrt_header
  ))) && (wrt_last || (wrt_count == 3'd4)))
  else $error("WRT beat does not match its header's slot count");

  dat_beat_shape :
  assert property (@(posedge clk) disable iff (!rst_n) dat_valid |->
      (dat_count != 3'd0) && (dat_count <= 3'd4) &&
      ({1'b0, dat_count} <= beat_left(
      dat_left_reg, dat_header
  )) && (dat_last == ({1'b0, dat_count} == beat_left(
      dat_left_reg, dat_header
  ))) && (dat_last || (dat_count == 3'd4)))
  else $error("DAT beat does not match its header's slot count");

  // Flit contiguity: no gap before a slot, data slots only inside a data packet
  logic [3:0] flit_left_reg;
  logic [3:0] flit_left_next;
  logic       flit_error;
  logic       flit_seen_empty;
  logic [2:0] slot_kind;

  always_comb begin
    flit_left_next  = flit_left_reg;
    flit_error      = 1'b0;
    flit_seen_empty = 1'b0;
    for (int slot = 0; slot < `RK_SLOTS; slot++) begin
      slot_kind = pk_flit_kinds[slot*3+:3];
      if (slot_kind == `RK_KIND_EMPTY) begin
        flit_seen_empty = 1'b1;
      end else begin
        if (flit_seen_empty) flit_error = 1'b1;
        if (slot_kind == `RK_KIND_DATA) begin
          if (flit_left_next == 4'd0) flit_error = 1'b1;
          else flit_left_next = flit_left_next - 4'd1;
        end else begin
          if (flit_left_next != 4'd0) flit_error = 1'b1;
          if ((slot_kind == `RK_KIND_WRT) || (slot_kind == `RK_KIND_DAT)) begin
            flit_left_next = data_slots(pk_flit_payload[slot*`RK_SLOT_W+:`RK_SLOT_W]);
          end else if (slot_kind > `RK_KIND_DATA) begin
            flit_error = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !link_up) begin
      flit_left_reg <= 4'd0;
    end else if (pk_flit_valid && pk_flit_ready) begin
      flit_left_reg <= flit_left_next;
    end
  end

  packet_contiguity :
  assert property (@(posedge clk) disable iff (!rst_n || !link_up)
      pk_flit_valid && pk_flit_ready |-> !flit_error)
  else $error("flit breaks packet contiguity (kinds %03x)", pk_flit_kinds);

  flit_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !link_up)
      pk_flit_valid |-> (pk_flit_kinds != {`RK_KINDS_W{1'b0}}))
  else $error("empty flit offered");

  flit_held :
  assert property (@(posedge clk) disable iff (!rst_n || !link_up)
      pk_flit_valid && !pk_flit_ready |=> pk_flit_valid && $stable(
      pk_flit_kinds
  ) && $stable(
      pk_flit_payload
  ))
  else $error("offered flit changed before the link took it");

  // Credits cover every packet start
  for (genvar channel = 0; channel < `RK_CHANNELS; channel++) begin : g_credit
    credit_covers_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        advance |-> credit_take[channel*CREDIT_W+:CREDIT_W] <=
            credit_count[channel*CREDIT_W+:CREDIT_W])
    else $error("channel %0d starts a packet without credits", channel);
  end

  // No empty slot while a packet with credits waits
  logic empty_slot;
  logic starts_open;
  logic header_waits;
  logic data_waits;

  always_comb begin
    empty_slot = 1'b0;
    for (int slot = 0; slot < `RK_SLOTS; slot++) begin
      if (kinds_next[slot*3+:3] == `RK_KIND_EMPTY) empty_slot = 1'b1;
    end
    starts_open = !active || finished;
    header_waits =
        ((req_available > req_select) && (credit_count[0*CREDIT_W+:CREDIT_W] > CREDIT_W'(req_select))) ||
        ((snp_available > snp_select) && (credit_count[2*CREDIT_W+:CREDIT_W] > CREDIT_W'(snp_select))) ||
        ((rsp_available > rsp_select) && (credit_count[3*CREDIT_W+:CREDIT_W] > CREDIT_W'(rsp_select)));
    data_waits =
        (!wrt_started && (!wrt_is_active || finished) && (wrt_pending > wrt_start_index) &&
         (credit_count[1*CREDIT_W+:CREDIT_W] >= CREDIT_W'(wrt_start_length))) ||
        (!dat_started && (!dat_is_active || finished) && (dat_pending > dat_start_index) &&
         (credit_count[4*CREDIT_W+:CREDIT_W] >= CREDIT_W'(dat_start_length)));
  end

  dense_packing :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance && empty_slot && starts_open |-> !header_waits && !data_waits)
  else $error("flit left with an empty slot while a packet with credits waited");

  // Intake handshakes
  rk_valid_ready_checker #(
      .WIDTH(`RK_SLOT_W + `RK_SLOT_COUNT_W + 1)
  ) u_wrt_intake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(wrt_valid),
      .ready(wrt_ready),
      .data ({wrt_header, wrt_count, wrt_last})
  );

  rk_valid_ready_checker #(
      .WIDTH(`RK_SLOT_W + `RK_SLOT_COUNT_W + 1)
  ) u_dat_intake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(dat_valid),
      .ready(dat_ready),
      .data ({dat_header, dat_count, dat_last})
  );

endmodule
