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
    input logic                                   flit_valid,
    input logic                                   flit_ready,
    input logic [              `RK_PAYLOAD_W-1:0] flit_payload,
    input logic [                `RK_KINDS_W-1:0] flit_kinds,
    // Header channel intake
    input logic                                   req_valid,
    input logic                                   req_ready,
    input logic [                 `RK_SLOT_W-1:0] req_header,
    input logic                                   snp_valid,
    input logic                                   snp_ready,
    input logic [                 `RK_SLOT_W-1:0] snp_header,
    input logic                                   rsp_valid,
    input logic                                   rsp_ready,
    input logic [                 `RK_SLOT_W-1:0] rsp_header,
    // Selection of the cycle
    input logic [                `RK_KINDS_W-1:0] kinds_next,
    input logic [`RK_CHANNELS*`RK_INIT_CRD_W-1:0] credit_count,
    input logic [`RK_CHANNELS*`RK_INIT_CRD_W-1:0] credit_take,
    input logic                                   credit_init,
    input logic [`RK_CHANNELS*`RK_INIT_CRD_W-1:0] credit_init_value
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
      slot_kind = flit_kinds[slot*`RK_KIND_W+:`RK_KIND_W];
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
            flit_left_next = data_slots(flit_payload[slot*`RK_SLOT_W+:`RK_SLOT_W]);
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
    end else if (flit_valid && flit_ready) begin
      flit_left_reg <= flit_left_next;
    end
  end

  packet_contiguity :
  assert property (@(posedge clk) disable iff (!rst_n || !link_up)
      flit_valid && flit_ready |-> !flit_error)
  else $error("flit breaks packet contiguity (kinds %03x)", flit_kinds);

  flit_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !link_up)
      flit_valid |-> (flit_kinds != {`RK_KINDS_W{1'b0}}))
  else $error("empty flit offered");

  flit_held :
  assert property (@(posedge clk) disable iff (!rst_n || !link_up)
      rst_n && link_up && flit_valid && !flit_ready |=> flit_valid && $stable(
      flit_kinds
  ) && $stable(
      flit_payload
  ))
  else $error("offered flit changed before the link took it");

  // Credits cover every packet start
  for (genvar channel = 0; channel < `RK_CHANNELS; channel++) begin : g_credit
    credit_covers_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        advance |-> credit_take[channel*CREDIT_W+:CREDIT_W] <=
            credit_count[channel*CREDIT_W+:CREDIT_W])
    else $error("channel %0d starts a packet without credits", channel);

    // Returns never lift a channel above the credits its INIT granted
    logic                initialized_reg;
    logic [CREDIT_W-1:0] granted_reg;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        initialized_reg <= 1'b0;
      end else if (credit_init) begin
        initialized_reg <= 1'b1;
        granted_reg     <= credit_init_value[channel*CREDIT_W+:CREDIT_W];
      end
    end

    credit_within_init :
    assert property (@(posedge clk) disable iff (!rst_n)
        initialized_reg |-> credit_count[channel*CREDIT_W+:CREDIT_W] <= granted_reg)
    else
      $error(
          "channel %0d holds %0d credits of the %0d granted",
          channel,
          $sampled(
              credit_count[channel*CREDIT_W+:CREDIT_W]
          ),
          $sampled(
              granted_reg
          )
      );
  end

  // Packets waiting in the packer, as seen at its inputs. Every header taken
  // and every first beat of a data packet taken while the link is up waits
  // until a slot of its kind appears in a selected flit.
  localparam WAITING = 8;

  logic [         3:0] header_count_reg [           3];
  logic [         3:0] data_length_reg  [           2] [WAITING];
  logic [         2:0] data_head_reg    [           2];
  logic [         3:0] data_count_reg   [           2];
  logic [         3:0] progress_reg;

  logic                header_in        [           3];
  logic                first_in         [           2];
  logic [         3:0] first_length     [           2];
  logic [         2:0] placed           [`RK_CHANNELS];
  logic [         3:0] progress_next;
  logic                empty_slot;
  logic                header_waits;
  logic                data_waits;
  logic [         3:0] candidate_length;
  logic [         2:0] candidate;
  logic [         3:0] seen;
  logic [CREDIT_W-1:0] credits_left;

  function automatic logic [2:0] kind_channel(input logic [2:0] kind);
    case (kind)
      `RK_KIND_REQ: kind_channel = `RK_CH_REQ;
      `RK_KIND_WRT: kind_channel = `RK_CH_WRT;
      `RK_KIND_SNP: kind_channel = `RK_CH_SNP;
      `RK_KIND_RSP: kind_channel = `RK_CH_RSP;
      default:      kind_channel = `RK_CH_DAT;
    endcase
  endfunction

  // Length of the waiting packet of data channel d at position k, the
  // first beat taken this cycle last
  function automatic logic [3:0] waiting_length(input logic d, input logic [2:0] k);
    if (4'(k) < data_count_reg[d]) waiting_length = data_length_reg[d][3'(data_head_reg[d]+k)];
    else if ((4'(k) == data_count_reg[d]) && first_in[d]) waiting_length = first_length[d];
    else waiting_length = 4'd0;
  endfunction

  always_comb begin
    header_in[0] = req_valid && req_ready && link_up;
    header_in[1] = snp_valid && snp_ready && link_up;
    header_in[2] = rsp_valid && rsp_ready && link_up;
    first_in[0] = wrt_valid && wrt_ready && link_up && (wrt_left_reg == 4'd0);
    first_in[1] = dat_valid && dat_ready && link_up && (dat_left_reg == 4'd0);
    first_length[0] = 4'd1 + data_slots(wrt_header);
    first_length[1] = 4'd1 + data_slots(dat_header);

    // Packets started by this selection, and the one left in progress
    for (int channel = 0; channel < `RK_CHANNELS; channel++) placed[channel] = '0;
    empty_slot    = 1'b0;
    progress_next = progress_reg;
    for (int slot = 0; slot < `RK_SLOTS; slot++) begin
      case (kinds_next[slot*`RK_KIND_W+:`RK_KIND_W])
        `RK_KIND_EMPTY: empty_slot = 1'b1;
        `RK_KIND_DATA:  if (progress_next != 4'd0) progress_next = progress_next - 4'd1;
        `RK_KIND_WRT: begin
          progress_next = waiting_length(1'b0, placed[`RK_CH_WRT]) - 4'd1;
          placed[`RK_CH_WRT] = placed[`RK_CH_WRT] + 3'd1;
        end
        `RK_KIND_DAT: begin
          progress_next = waiting_length(1'b1, placed[`RK_CH_DAT]) - 4'd1;
          placed[`RK_CH_DAT] = placed[`RK_CH_DAT] + 3'd1;
        end
        default: begin
          placed[kind_channel(kinds_next[slot*`RK_KIND_W+:`RK_KIND_W])] =
              placed[kind_channel(kinds_next[slot*`RK_KIND_W+:`RK_KIND_W])] + 3'd1;
        end
      endcase
    end

    // Anything left behind that the credits would have let out
    header_waits = 1'b0;
    for (int header = 0; header < 3; header++) begin
      candidate = (header == 0) ? `RK_CH_REQ : (header == 1) ? `RK_CH_SNP : `RK_CH_RSP;
      credits_left = credit_count[candidate*CREDIT_W+:CREDIT_W] -
          credit_take[candidate*CREDIT_W+:CREDIT_W];
      seen = header_count_reg[header] + 4'(header_in[header]);
      if ((seen > 4'(placed[candidate])) && (credits_left != '0)) header_waits = 1'b1;
    end
    data_waits = 1'b0;
    for (int d = 0; d < 2; d++) begin
      candidate = (d == 0) ? `RK_CH_WRT : `RK_CH_DAT;
      credits_left = credit_count[candidate*CREDIT_W+:CREDIT_W] -
          credit_take[candidate*CREDIT_W+:CREDIT_W];
      candidate_length = waiting_length(1'(d), placed[candidate]);
      if ((candidate_length != 4'd0) && (credits_left >= CREDIT_W'(candidate_length))) begin
        data_waits = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !link_up) begin
      for (int header = 0; header < 3; header++) header_count_reg[header] <= '0;
      for (int d = 0; d < 2; d++) begin
        data_head_reg[d]  <= '0;
        data_count_reg[d] <= '0;
      end
      progress_reg <= '0;
    end else begin
      for (int header = 0; header < 3; header++) begin
        header_count_reg[header] <= header_count_reg[header] + 4'(header_in[header]) -
            (advance ? 4'(placed[(header == 0) ? `RK_CH_REQ : (header == 1) ? `RK_CH_SNP : `RK_CH_RSP]) : 4'd0);
      end
      for (int d = 0; d < 2; d++) begin
        if (first_in[d]) begin
          data_length_reg[d][3'(data_head_reg[d]+3'(data_count_reg[d]))] <= first_length[d];
        end
        data_head_reg[d] <= data_head_reg[d] +
            (advance ? placed[(d == 0) ? `RK_CH_WRT : `RK_CH_DAT] : 3'd0);
        data_count_reg[d] <= data_count_reg[d] + 4'(first_in[d]) -
            (advance ? 4'(placed[(d == 0) ? `RK_CH_WRT : `RK_CH_DAT]) : 4'd0);
      end
      if (advance) progress_reg <= progress_next;
    end
  end

  waiting_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !link_up)
      (data_count_reg[0] <= 4'(WAITING - 1)) && (data_count_reg[1] <= 4'(WAITING - 1)))
  else $error("more data packets waiting than the packer can hold");

  start_has_packet :
  assert property (@(posedge clk) disable iff (!rst_n || !link_up)
      advance |-> (4'(placed[`RK_CH_WRT]) <= data_count_reg[0] + 4'(first_in[0])) &&
      (4'(placed[`RK_CH_DAT]) <= data_count_reg[1] + 4'(first_in[1])))
  else $error("data packet started that the packer had not taken");

  dense_packing :
  assert property (@(posedge clk) disable iff (!rst_n || !link_up)
      advance && empty_slot && (progress_next == 4'd0) |-> !header_waits && !data_waits)
  else $error("flit left with an empty slot while a packet with credits waited");

  // Intake handshakes
  rk_valid_ready_checker #(
      .WIDTH(`RK_SLOT_W)
  ) u_req_intake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(req_valid),
      .ready(req_ready),
      .data (req_header)
  );

  rk_valid_ready_checker #(
      .WIDTH(`RK_SLOT_W)
  ) u_snp_intake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(snp_valid),
      .ready(snp_ready),
      .data (snp_header)
  );

  rk_valid_ready_checker #(
      .WIDTH(`RK_SLOT_W)
  ) u_rsp_intake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rsp_valid),
      .ready(rsp_ready),
      .data (rsp_header)
  );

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
