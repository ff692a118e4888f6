// Link receiver: CRC and sequence checks, replay requests and bring-up
//
// A flit from the PHY is registered, checked against its CRC and its sequence
// number in the next cycle, and a good in-order flit is delivered from a
// register, two cycles after it arrived. Acknowledgements and replay requests
// of the peer are taken from every good flit once an INIT has been seen, even
// when the flit itself is dropped. The bring-up state machine follows INIT
// flits and takes the link down when the peer says it has just been reset.
// For RK_LINK_QUIET cycles after reset every received flit is ignored, so a
// flit the peer sent before it saw our first INIT cannot bring us up.
`include "rk_defs.vh"

module rk_link_rx #(
    parameter REPLAY_TIMEOUT = `RK_REPLAY_TIMEOUT,
    parameter QUIET          = `RK_LINK_QUIET
) (
    input wire clk,
    input wire rst_n,

    // PHY
    input wire [`RK_FLIT_W-1:0] s_phy_flit,
    input wire                  s_phy_valid,

    // Unpacker
    output wire                                     rx_flit_valid,
    output wire [                `RK_PAYLOAD_W-1:0] rx_flit_payload,
    output wire [                  `RK_KINDS_W-1:0] rx_flit_kinds,
    output wire                                     rx_credit_valid,
    output wire [`RK_CHANNELS*`RK_CRD_RETURN_W-1:0] rx_credit_return,
    output wire                                     rx_credit_init,
    output wire [  `RK_CHANNELS*`RK_INIT_CRD_W-1:0] rx_credit_init_value,

    // Link state
    output wire                        link_up,
    output wire                        link_down,
    output wire [`RK_LINK_STATE_W-1:0] link_state,

    // Fields for our own transmitted flits
    output wire                 ack_valid,
    output wire [`RK_SEQ_W-1:0] ack_seq,
    output wire                 replay_request,
    output wire [`RK_SEQ_W-1:0] replay_seq,

    // Fields taken from the peer's flits
    output wire                 peer_ack_valid,
    output wire [`RK_SEQ_W-1:0] peer_ack_seq,
    output wire                 peer_replay_valid,
    output wire [`RK_SEQ_W-1:0] peer_replay_seq,

    // Statistics
    output wire stat_flit_rx,
    output wire stat_crc_error
);

  localparam COVERED_W = `RK_PAYLOAD_W + `RK_LINK_WORD_W;
  localparam WORD_USED_W = `RK_LW_REPLAY_REQ + 1 + `RK_SEQ_W;
  localparam CREDITS_W = `RK_CHANNELS * `RK_CRD_RETURN_W;
  localparam INIT_VALUE_W = `RK_CHANNELS * `RK_INIT_CRD_W;
  localparam TIMER_W = $clog2(REPLAY_TIMEOUT);
  localparam integer TIMER_LAST_VALUE = REPLAY_TIMEOUT - 1;
  localparam [TIMER_W-1:0] TIMER_LAST = TIMER_LAST_VALUE[TIMER_W-1:0];
  localparam [TIMER_W-1:0] TIMER_FIRST = 1;
  localparam QUIET_W = $clog2(QUIET + 1);
  localparam [QUIET_W-1:0] QUIET_COUNT = QUIET;

  // Quiet time after reset
  reg [QUIET_W-1:0] quiet_count_reg;
  wire quiet = quiet_count_reg != {QUIET_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_count_reg <= QUIET_COUNT;
    end else if (quiet) begin
      quiet_count_reg <= quiet_count_reg - 1'b1;
    end
  end

  // Input register
  reg [`RK_FLIT_W-1:0] flit_reg;
  reg                  flit_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      flit_valid_reg <= 1'b0;
    end else begin
      flit_valid_reg <= s_phy_valid && !quiet;
    end
  end

  always @(posedge clk) begin
    if (s_phy_valid) begin
      flit_reg <= s_phy_flit;
    end
  end

  // CRC check
  wire [`RK_CRC_W-1:0] crc_computed;

  rk_crc32 u_crc (
      .data(flit_reg[COVERED_W-1:0]),
      .crc (crc_computed)
  );

  wire crc_match = crc_computed == flit_reg[`RK_FLIT_CRC];
  wire flit_good = flit_valid_reg && crc_match;
  wire flit_bad = flit_valid_reg && !crc_match;

  // Link word fields, reserved bits above REPLAY_SEQ ignored
  wire [WORD_USED_W-1:0] word = flit_reg[`RK_PAYLOAD_W+:WORD_USED_W];
  wire [`RK_PAYLOAD_W-1:0] payload = flit_reg[`RK_FLIT_PAYLOAD];
  wire word_init = word[`RK_LW_INIT];
  wire word_just_reset = word[`RK_LW_JUST_RESET];
  wire word_sequenced = word[`RK_LW_SEQUENCED];
  wire [`RK_SEQ_W-1:0] word_seq = word[`RK_LW_SEQ];

  // State registers
  reg [`RK_LINK_STATE_W-1:0] state_reg;
  reg [`RK_LINK_STATE_W-1:0] state_next;
  reg [`RK_SEQ_W-1:0] expected_reg;
  reg ack_valid_reg;
  reg [`RK_SEQ_W-1:0] ack_seq_reg;
  reg error_pending_reg;
  reg request_pending_reg;
  reg [TIMER_W-1:0] timer_reg;
  reg start_reg;
  reg link_down_reg;
  reg init_after_down_reg;

  // Flit classification
  wire state_up = state_reg == `RK_LINK_UP;
  wire state_train = state_reg == `RK_LINK_TRAIN;
  wire init_good = flit_good && word_init;
  wire init_load = init_good && !state_up;
  wire init_credits = init_load && (state_train || word_just_reset);
  wire going_down = init_good && word_just_reset && state_up;
  wire counters_clear = init_load || going_down;
  wire flit_taken = flit_good && !word_init && !state_train;
  wire seq_expected = word_seq == expected_reg;
  wire deliver = flit_taken && word_sequenced && seq_expected;
  wire idle_expected = flit_taken && !word_sequenced && seq_expected;
  wire wait_over = deliver || idle_expected;
  wire error_found = flit_bad && !state_train && !error_pending_reg;
  wire request_sent = request_pending_reg && state_up;
  wire timer_expired = error_pending_reg && !request_pending_reg && timer_reg == TIMER_LAST;

  // Bring-up
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      `RK_LINK_TRAIN: begin
        if (init_good) begin
          state_next = word_just_reset ? `RK_LINK_INIT_SEEN : `RK_LINK_UP;
        end
      end
      `RK_LINK_INIT_SEEN: begin
        if (flit_good && (!word_init || !word_just_reset)) begin
          state_next = `RK_LINK_UP;
        end
      end
      `RK_LINK_UP: begin
        if (going_down) begin
          state_next = `RK_LINK_INIT_SEEN;
        end
      end
      default: begin
        state_next = `RK_LINK_TRAIN;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= `RK_LINK_TRAIN;
      start_reg <= 1'b1;
      link_down_reg <= 1'b0;
      init_after_down_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      start_reg <= 1'b0;
      link_down_reg <= start_reg || going_down;
      init_after_down_reg <= going_down;
    end
  end

  // Sequence and acknowledgement
  always @(posedge clk) begin
    if (!rst_n) begin
      expected_reg  <= {`RK_SEQ_W{1'b0}};
      ack_valid_reg <= 1'b0;
      ack_seq_reg   <= {`RK_SEQ_W{1'b0}};
    end else if (counters_clear) begin
      expected_reg  <= {`RK_SEQ_W{1'b0}};
      ack_valid_reg <= 1'b0;
      ack_seq_reg   <= {`RK_SEQ_W{1'b0}};
    end else if (deliver) begin
      expected_reg  <= expected_reg + 1'b1;
      ack_valid_reg <= 1'b1;
      ack_seq_reg   <= word_seq;
    end
  end

  // Error wait and replay requests
  always @(posedge clk) begin
    if (!rst_n) begin
      error_pending_reg   <= 1'b0;
      request_pending_reg <= 1'b0;
    end else if (counters_clear || wait_over) begin
      error_pending_reg   <= 1'b0;
      request_pending_reg <= 1'b0;
    end else if (error_found || timer_expired) begin
      error_pending_reg   <= 1'b1;
      request_pending_reg <= 1'b1;
    end else if (request_sent) begin
      request_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      timer_reg <= {TIMER_W{1'b0}};
    end else if (request_sent) begin
      timer_reg <= TIMER_FIRST;
    end else if (error_pending_reg && !request_pending_reg) begin
      timer_reg <= timer_reg + 1'b1;
    end
  end

  // Peer acknowledgement and replay request
  reg                 peer_ack_valid_reg;
  reg [`RK_SEQ_W-1:0] peer_ack_seq_reg;
  reg                 peer_replay_valid_reg;
  reg [`RK_SEQ_W-1:0] peer_replay_seq_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      peer_ack_valid_reg <= 1'b0;
      peer_replay_valid_reg <= 1'b0;
    end else begin
      peer_ack_valid_reg <= flit_taken && word[`RK_LW_ACK_VALID];
      peer_replay_valid_reg <= flit_taken && word[`RK_LW_REPLAY_REQ];
    end
  end

  always @(posedge clk) begin
    if (flit_taken) begin
      peer_ack_seq_reg <= word[`RK_LW_ACK_SEQ];
      peer_replay_seq_reg <= word[`RK_LW_REPLAY_SEQ];
    end
  end

  // Delivery to the unpacker
  reg                     rx_flit_valid_reg;
  reg [`RK_PAYLOAD_W-1:0] rx_flit_payload_reg;
  reg [  `RK_KINDS_W-1:0] rx_flit_kinds_reg;
  reg                     rx_credit_valid_reg;
  reg [    CREDITS_W-1:0] rx_credit_return_reg;
  reg                     rx_credit_init_reg;
  reg [ INIT_VALUE_W-1:0] rx_credit_init_value_reg;
  reg                     stat_flit_rx_reg;
  reg                     stat_crc_error_reg;

  // The credits of the INIT that took the link down are handed over a cycle
  // after link_down, so a unit that clears on link_down cannot lose them. An
  // INIT that brings the link up from INIT_SEEN hands over none, because the
  // load would land in the first up cycle and overwrite the credits the packer
  // takes in it. The INIT that led to INIT_SEEN has loaded the same values.
  always @(posedge clk) begin
    if (!rst_n) begin
      rx_flit_valid_reg <= 1'b0;
      rx_credit_valid_reg <= 1'b0;
      rx_credit_init_reg <= 1'b0;
      stat_flit_rx_reg <= 1'b0;
      stat_crc_error_reg <= 1'b0;
    end else begin
      rx_flit_valid_reg <= deliver;
      rx_credit_valid_reg <= deliver && |word[`RK_LW_CRD];
      rx_credit_init_reg <= init_credits || init_after_down_reg;
      stat_flit_rx_reg <= deliver;
      stat_crc_error_reg <= flit_bad;
    end
  end

  always @(posedge clk) begin
    if (flit_valid_reg) begin
      rx_flit_payload_reg <= payload;
      rx_flit_kinds_reg <= word[`RK_LW_KINDS];
      rx_credit_return_reg <= word[`RK_LW_CRD];
    end
  end

  always @(posedge clk) begin
    if (counters_clear) begin
      rx_credit_init_value_reg <= payload[INIT_VALUE_W-1:0];
    end
  end

  // Outputs
  assign rx_flit_valid = rx_flit_valid_reg;
  assign rx_flit_payload = rx_flit_payload_reg;
  assign rx_flit_kinds = rx_flit_kinds_reg;
  assign rx_credit_valid = rx_credit_valid_reg;
  assign rx_credit_return = rx_credit_return_reg;
  assign rx_credit_init = rx_credit_init_reg;
  assign rx_credit_init_value = rx_credit_init_value_reg;

  assign link_up = state_up;
  assign link_down = link_down_reg;
  assign link_state = state_reg;

  assign ack_valid = ack_valid_reg;
  assign ack_seq = ack_seq_reg;
  assign replay_request = request_pending_reg;
  assign replay_seq = expected_reg;

  assign peer_ack_valid = peer_ack_valid_reg;
  assign peer_ack_seq = peer_ack_seq_reg;
  assign peer_replay_valid = peer_replay_valid_reg;
  assign peer_replay_seq = peer_replay_seq_reg;

  assign stat_flit_rx = stat_flit_rx_reg;
  assign stat_crc_error = stat_crc_error_reg;

endmodule
