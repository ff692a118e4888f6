// Link transmitter: sequencing, replay buffer, credit returns and INIT flits
//
// A new sequenced flit (a packer flit or a credit-only flit) takes the next
// sequence number and replay slot, waits one cycle in the stage register
// while it is written to the replay RAM, and is then sealed with the
// acknowledgement, replay request and CRC in the output register. A replay
// reads the RAM one entry per cycle into the same stage register, so it runs
// at full rate. While the link is not up, INIT flits are sent instead.
`include "rk_defs.vh"

module rk_link_tx #(
    parameter REQ_RX_DEPTH = `RK_RX_DEPTH_REQ,
    parameter WRT_RX_DEPTH = `RK_RX_DEPTH_WRT,
    parameter SNP_RX_DEPTH = `RK_RX_DEPTH_SNP,
    parameter RSP_RX_DEPTH = `RK_RX_DEPTH_RSP,
    parameter DAT_RX_DEPTH = `RK_RX_DEPTH_DAT,
    parameter REPLAY_DEPTH = `RK_REPLAY_DEPTH
) (
    input wire clk,
    input wire rst_n,

    // Packer
    input  wire                     s_flit_valid,
    output wire                     s_flit_ready,
    input  wire [`RK_PAYLOAD_W-1:0] s_flit_payload,
    input  wire [  `RK_KINDS_W-1:0] s_flit_kinds,

    // Receive-buffer releases per channel
    input wire [`RK_CHANNELS*`RK_SLOT_COUNT_W-1:0] rx_release,

    // Receiver
    input wire                 link_up,
    input wire                 just_reset,
    input wire                 ack_valid,
    input wire [`RK_SEQ_W-1:0] ack_seq,
    input wire                 replay_request,
    input wire [`RK_SEQ_W-1:0] replay_seq,
    input wire                 peer_ack_valid,
    input wire [`RK_SEQ_W-1:0] peer_ack_seq,
    input wire                 peer_replay_valid,
    input wire [`RK_SEQ_W-1:0] peer_replay_seq,

    // PHY
    output wire [`RK_FLIT_W-1:0] m_phy_flit,
    output wire                  m_phy_valid,

    // Statistics
    output wire                        stat_flit_tx,
    output wire [`RK_SLOT_COUNT_W-1:0] stat_slots_tx,
    output wire [`RK_SLOT_COUNT_W-1:0] stat_data_slots_tx,
    output wire                        stat_replay
);

  localparam SEQ_W = `RK_SEQ_W;
  localparam SLOT_W = $clog2(REPLAY_DEPTH);
  localparam WORD_W = `RK_LW_SEQUENCED_W;
  localparam ENTRY_W = `RK_REPLAY_ENTRY_W;
  localparam CREDITS_W = `RK_CHANNELS * `RK_CRD_RETURN_W;
  localparam RELEASE_W = `RK_SLOT_COUNT_W;
  localparam MAX_RX_DEPTH_A = REQ_RX_DEPTH > WRT_RX_DEPTH ? REQ_RX_DEPTH : WRT_RX_DEPTH;
  localparam MAX_RX_DEPTH_B = SNP_RX_DEPTH > RSP_RX_DEPTH ? SNP_RX_DEPTH : RSP_RX_DEPTH;
  localparam MAX_RX_DEPTH_C = MAX_RX_DEPTH_A > MAX_RX_DEPTH_B ? MAX_RX_DEPTH_A : MAX_RX_DEPTH_B;
  localparam MAX_RX_DEPTH = MAX_RX_DEPTH_C > DAT_RX_DEPTH ? MAX_RX_DEPTH_C : DAT_RX_DEPTH;
  localparam COUNT_W = $clog2(MAX_RX_DEPTH + 1);
  localparam [SEQ_W-1:0] DEPTH_SEQ = REPLAY_DEPTH;
  localparam [SLOT_W:0] DEPTH_SLOT = REPLAY_DEPTH;
  localparam [SLOT_W-1:0] LAST_SLOT = REPLAY_DEPTH - 1;
  localparam [`RK_INIT_CRD_W-1:0] INIT_REQ = REQ_RX_DEPTH;
  localparam [`RK_INIT_CRD_W-1:0] INIT_WRT = WRT_RX_DEPTH;
  localparam [`RK_INIT_CRD_W-1:0] INIT_SNP = SNP_RX_DEPTH;
  localparam [`RK_INIT_CRD_W-1:0] INIT_RSP = RSP_RX_DEPTH;
  localparam [`RK_INIT_CRD_W-1:0] INIT_DAT = DAT_RX_DEPTH;
  localparam [`RK_CRD_RETURN_W-1:0] RETURN_MAX = `RK_CRD_RETURN_MAX;
  localparam [COUNT_W-1:0] RETURN_LIMIT = `RK_CRD_RETURN_MAX;

  // Sequencing state
  reg  [        SEQ_W-1:0] next_seq_reg;
  reg  [       SLOT_W-1:0] write_slot_reg;
  reg  [        SEQ_W-1:0] tail_seq_reg;
  reg  [        SEQ_W-1:0] occupancy_reg;
  reg                      ready_reg;

  // Replay state
  reg                      replay_active_reg;
  reg  [        SEQ_W-1:0] replay_seq_reg;
  reg  [       SLOT_W-1:0] replay_slot_reg;
  reg                      read_valid_reg;

  // Stage register
  reg                      stage_valid_reg;
  reg                      stage_new_reg;
  reg  [       SLOT_W-1:0] stage_slot_reg;
  reg  [       WORD_W-1:0] stage_word_reg;
  reg  [`RK_PAYLOAD_W-1:0] stage_payload_reg;

  // Credit returns per channel
  wire [    CREDITS_W-1:0] credit_take;
  wire [ `RK_CHANNELS-1:0] credit_nonzero;
  wire                     credits_waiting = |credit_nonzero;

  // New flit intake
  assign s_flit_ready = ready_reg && link_up;

  wire take_packer = s_flit_valid && s_flit_ready;
  wire take_credit_only = !s_flit_valid && s_flit_ready && credits_waiting;
  wire accept_new = take_packer || take_credit_only;

  genvar channel;
  generate
    for (channel = 0; channel < `RK_CHANNELS; channel = channel + 1) begin : g_channel
      reg [COUNT_W-1:0] count_reg;
      reg [COUNT_W-1:0] count_next;
      wire [RELEASE_W-1:0] released = rx_release[RELEASE_W*channel+:RELEASE_W];
      wire [`RK_CRD_RETURN_W-1:0] take = count_reg > RETURN_LIMIT ? RETURN_MAX : count_reg[`RK_CRD_RETURN_W-1:0];

      always @(*) begin
        count_next = count_reg + {{(COUNT_W - RELEASE_W) {1'b0}}, released};
        if (accept_new) begin
          count_next = count_next - {{(COUNT_W - `RK_CRD_RETURN_W) {1'b0}}, take};
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg <= {COUNT_W{1'b0}};
        end else if (!link_up) begin
          count_reg <= {COUNT_W{1'b0}};
        end else begin
          count_reg <= count_next;
        end
      end

      assign credit_take[`RK_CRD_RETURN_W*channel+:`RK_CRD_RETURN_W] = take;
      assign credit_nonzero[channel] = |count_reg;
    end
  endgenerate

  // Sequenced part of a new flit
  reg [WORD_W-1:0] new_word;

  always @(*) begin
    new_word = {WORD_W{1'b0}};
    new_word[`RK_LW_SEQ] = next_seq_reg;
    new_word[`RK_LW_KINDS] = take_packer ? s_flit_kinds : {`RK_KINDS_W{1'b0}};
    new_word[`RK_LW_CRD] = credit_take;
  end

  wire [`RK_PAYLOAD_W-1:0] new_payload = take_packer ? s_flit_payload : {`RK_PAYLOAD_W{1'b0}};

  // Peer acknowledgement and replay request, checked against the window
  wire [SEQ_W-1:0] ack_advance = peer_ack_seq + 1'b1 - tail_seq_reg;
  wire [SEQ_W-1:0] replay_advance = peer_replay_seq - tail_seq_reg;
  wire ack_in_window = peer_ack_valid && ack_advance <= occupancy_reg;
  wire replay_in_window = peer_replay_valid && replay_advance <= occupancy_reg;
  wire replay_start = link_up && replay_in_window && peer_replay_seq != next_seq_reg;
  wire use_replay_tail = replay_in_window && (!ack_in_window || replay_advance >= ack_advance);

  reg [SEQ_W-1:0] tail_seq_next;

  always @(*) begin
    tail_seq_next = tail_seq_reg;
    if (use_replay_tail) begin
      tail_seq_next = peer_replay_seq;
    end else if (ack_in_window) begin
      tail_seq_next = peer_ack_seq + 1'b1;
    end
  end

  // Replay slot of the requested sequence number
  wire [SEQ_W-1:0] replay_back = next_seq_reg - peer_replay_seq;
  wire [SLOT_W:0] slot_below = {1'b0, write_slot_reg} - {1'b0, replay_back};
  wire [SLOT_W-1:0] slot_wrapped = slot_below[SLOT_W-1:0] + DEPTH_SLOT[SLOT_W-1:0];
  wire [SLOT_W-1:0] replay_first_slot = slot_below[SLOT_W] ? slot_wrapped : slot_below[SLOT_W-1:0];

  // The single RAM port writes the stage register's new flit or reads for a
  // replay. Intake stops while a replay runs, so only the flit taken in the
  // cycle a replay request arrives can hold the port, for one cycle.
  wire read_issue = replay_active_reg && !stage_new_reg;
  wire [SEQ_W-1:0] replay_seq_step = replay_seq_reg + 1'b1;
  wire [SLOT_W-1:0] replay_slot_step = replay_slot_reg == LAST_SLOT ? {SLOT_W{1'b0}} : replay_slot_reg + 1'b1;
  wire replay_last_read = read_issue && replay_seq_step == next_seq_reg;

  reg replay_active_next;
  reg read_valid_next;

  always @(*) begin
    replay_active_next = replay_active_reg;
    read_valid_next = read_issue;
    if (replay_start) begin
      replay_active_next = 1'b1;
      read_valid_next = 1'b0;
    end else if (replay_last_read) begin
      replay_active_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      replay_active_reg <= 1'b0;
      read_valid_reg <= 1'b0;
      replay_seq_reg <= {SEQ_W{1'b0}};
      replay_slot_reg <= {SLOT_W{1'b0}};
    end else if (!link_up) begin
      replay_active_reg <= 1'b0;
      read_valid_reg <= 1'b0;
      replay_seq_reg <= {SEQ_W{1'b0}};
      replay_slot_reg <= {SLOT_W{1'b0}};
    end else begin
      replay_active_reg <= replay_active_next;
      read_valid_reg <= read_valid_next;
      if (replay_start) begin
        replay_seq_reg  <= peer_replay_seq;
        replay_slot_reg <= replay_first_slot;
      end else if (read_issue) begin
        replay_seq_reg  <= replay_seq_step;
        replay_slot_reg <= replay_slot_step;
      end
    end
  end

  // Sequence numbers, slots and occupancy
  wire [SEQ_W-1:0] next_seq_next = next_seq_reg + accept_new;
  wire [SEQ_W-1:0] occupancy_next = next_seq_next - tail_seq_next;
  wire [SLOT_W-1:0] write_slot_step = write_slot_reg == LAST_SLOT ? {SLOT_W{1'b0}} : write_slot_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      next_seq_reg <= {SEQ_W{1'b0}};
      write_slot_reg <= {SLOT_W{1'b0}};
      tail_seq_reg <= {SEQ_W{1'b0}};
      occupancy_reg <= {SEQ_W{1'b0}};
      ready_reg <= 1'b0;
    end else if (!link_up) begin
      next_seq_reg <= {SEQ_W{1'b0}};
      write_slot_reg <= {SLOT_W{1'b0}};
      tail_seq_reg <= {SEQ_W{1'b0}};
      occupancy_reg <= {SEQ_W{1'b0}};
      ready_reg <= 1'b0;
    end else begin
      next_seq_reg <= next_seq_next;
      if (accept_new) begin
        write_slot_reg <= write_slot_step;
      end
      tail_seq_reg <= tail_seq_next;
      occupancy_reg <= occupancy_next;
      ready_reg <= !replay_active_next && !read_valid_next && occupancy_next != DEPTH_SEQ;
    end
  end

  // Replay RAM
  wire [ENTRY_W-1:0] ram_rdata;

  rk_ram_sp #(
      .WIDTH(ENTRY_W),
      .DEPTH(REPLAY_DEPTH)
  ) u_replay_ram (
      .clk  (clk),
      .en   (stage_new_reg || read_issue),
      .we   (stage_new_reg),
      .addr (stage_new_reg ? stage_slot_reg : replay_slot_reg),
      .wdata({stage_word_reg, stage_payload_reg}),
      .rdata(ram_rdata)
  );

  // Stage register
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= 1'b0;
      stage_new_reg   <= 1'b0;
    end else if (!link_up) begin
      stage_valid_reg <= 1'b0;
      stage_new_reg   <= 1'b0;
    end else begin
      stage_valid_reg <= read_valid_reg || accept_new;
      stage_new_reg   <= !read_valid_reg && accept_new;
    end
  end

  always @(posedge clk) begin
    if (read_valid_reg) begin
      stage_word_reg <= ram_rdata[ENTRY_W-1:`RK_PAYLOAD_W];
      stage_payload_reg <= ram_rdata[`RK_PAYLOAD_W-1:0];
    end else if (accept_new) begin
      stage_word_reg <= new_word;
      stage_payload_reg <= new_payload;
      stage_slot_reg <= write_slot_reg;
    end
  end

  // Output flit: INIT, sequenced or idle
  reg [`RK_LINK_WORD_W-1:0] out_word;
  reg [  `RK_PAYLOAD_W-1:0] out_payload;

  always @(*) begin
    out_word = {`RK_LINK_WORD_W{1'b0}};
    out_payload = {`RK_PAYLOAD_W{1'b0}};
    if (!link_up) begin
      out_word[`RK_LW_INIT] = 1'b1;
      out_word[`RK_LW_JUST_RESET] = just_reset;
      out_payload[`RK_INIT_CRD_REQ] = INIT_REQ;
      out_payload[`RK_INIT_CRD_WRT] = INIT_WRT;
      out_payload[`RK_INIT_CRD_SNP] = INIT_SNP;
      out_payload[`RK_INIT_CRD_RSP] = INIT_RSP;
      out_payload[`RK_INIT_CRD_DAT] = INIT_DAT;
    end else begin
      if (stage_valid_reg) begin
        out_word[WORD_W-1:0] = stage_word_reg;
        out_word[`RK_LW_SEQUENCED] = 1'b1;
        out_payload = stage_payload_reg;
      end else begin
        out_word[`RK_LW_SEQ] = next_seq_reg;
      end
      out_word[`RK_LW_ACK_VALID] = ack_valid;
      out_word[`RK_LW_ACK_SEQ] = ack_seq;
      out_word[`RK_LW_REPLAY_REQ] = replay_request;
      out_word[`RK_LW_REPLAY_SEQ] = replay_seq;
    end
  end

  wire [`RK_CRC_W-1:0] out_crc;

  rk_crc32 u_crc (
      .data({out_word, out_payload}),
      .crc (out_crc)
  );

  reg [`RK_FLIT_W-1:0] m_phy_flit_reg;
  reg                  m_phy_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_phy_valid_reg <= 1'b0;
    end else begin
      m_phy_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    m_phy_flit_reg <= {out_crc, out_word, out_payload};
  end

  // Statistics, counted at the first transmission
  reg                            stat_flit_tx_reg;
  reg     [`RK_SLOT_COUNT_W-1:0] stat_slots_tx_reg;
  reg     [`RK_SLOT_COUNT_W-1:0] stat_data_slots_tx_reg;
  reg                            stat_replay_reg;
  reg     [`RK_SLOT_COUNT_W-1:0] slots_used;
  reg     [`RK_SLOT_COUNT_W-1:0] data_slots_used;
  wire    [     `RK_KINDS_W-1:0] stage_kinds = stage_word_reg[`RK_LW_KINDS];
  integer                        slot;

  always @(*) begin
    slots_used = {`RK_SLOT_COUNT_W{1'b0}};
    data_slots_used = {`RK_SLOT_COUNT_W{1'b0}};
    for (slot = 0; slot < `RK_SLOTS; slot = slot + 1) begin
      if (stage_kinds[`RK_KIND_W*slot+:`RK_KIND_W] != `RK_KIND_EMPTY) begin
        slots_used = slots_used + 1'b1;
      end
      if (stage_kinds[`RK_KIND_W*slot+:`RK_KIND_W] == `RK_KIND_DATA) begin
        data_slots_used = data_slots_used + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stat_flit_tx_reg <= 1'b0;
      stat_slots_tx_reg <= {`RK_SLOT_COUNT_W{1'b0}};
      stat_data_slots_tx_reg <= {`RK_SLOT_COUNT_W{1'b0}};
      stat_replay_reg <= 1'b0;
    end else begin
      stat_flit_tx_reg <= stage_new_reg && link_up;
      stat_slots_tx_reg <= stage_new_reg && link_up ? slots_used : {`RK_SLOT_COUNT_W{1'b0}};
      stat_data_slots_tx_reg <= stage_new_reg && link_up ? data_slots_used : {`RK_SLOT_COUNT_W{1'b0}};
      stat_replay_reg <= replay_start;
    end
  end

  assign m_phy_flit = m_phy_flit_reg;
  assign m_phy_valid = m_phy_valid_reg;
  assign stat_flit_tx = stat_flit_tx_reg;
  assign stat_slots_tx = stat_slots_tx_reg;
  assign stat_data_slots_tx = stat_data_slots_tx_reg;
  assign stat_replay = stat_replay_reg;

endmodule
