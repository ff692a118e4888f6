// Replay of the link layer between two link ports over a channel that
// corrupts flits
`include "rk_defs.vh"

module rk_link_formal #(
    parameter REPLAY_DEPTH   = 4,
    parameter REPLAY_TIMEOUT = 4,
    parameter QUIET          = 1,
    parameter DATA_W         = 3
) (
    input logic              clk,
    input logic              rst_n,
    input logic              s_valid,
    input logic [DATA_W-1:0] s_data,
    input logic              corrupt_forward,
    input logic [       9:0] corrupt_forward_bit,
    input logic              corrupt_back,
    input logic [       9:0] corrupt_back_bit,
    input logic              mark
);

  localparam RELEASE_W = `RK_CHANNELS * `RK_SLOT_COUNT_W;

  logic [   `RK_FLIT_W-1:0] forward_flit;
  logic                     forward_valid;
  logic [   `RK_FLIT_W-1:0] back_flit;
  logic                     back_valid;
  logic                     s_ready;
  logic                     delivered;
  logic [`RK_PAYLOAD_W-1:0] delivered_payload;

  rk_link #(
      .REPLAY_DEPTH(REPLAY_DEPTH)
  ) u_sender (
      .clk                 (clk),
      .rst_n               (rst_n),
      .m_phy_flit          (forward_flit),
      .m_phy_valid         (forward_valid),
      .s_phy_flit          (back_flit ^ (`RK_FLIT_W'(corrupt_back) << corrupt_back_bit)),
      .s_phy_valid         (back_valid),
      .s_flit_valid        (s_valid),
      .s_flit_ready        (s_ready),
      .s_flit_payload      (`RK_PAYLOAD_W'(s_data)),
      .s_flit_kinds        ('0),
      .rx_flit_valid       (),
      .rx_flit_payload     (),
      .rx_flit_kinds       (),
      .rx_credit_valid     (),
      .rx_credit_return    (),
      .rx_credit_init      (),
      .rx_credit_init_value(),
      .rx_release          (RELEASE_W'(0)),
      .link_up             (),
      .link_down           (),
      .stat_flit_tx        (),
      .stat_slots_tx       (),
      .stat_data_slots_tx  (),
      .stat_flit_rx        (),
      .stat_crc_error      (),
      .stat_replay         ()
  );

  rk_link #(
      .REPLAY_DEPTH(REPLAY_DEPTH)
  ) u_receiver (
      .clk                 (clk),
      .rst_n               (rst_n),
      .m_phy_flit          (back_flit),
      .m_phy_valid         (back_valid),
      .s_phy_flit          (forward_flit ^ (`RK_FLIT_W'(corrupt_forward) << corrupt_forward_bit)),
      .s_phy_valid         (forward_valid),
      .s_flit_valid        (1'b0),
      .s_flit_ready        (),
      .s_flit_payload      ('0),
      .s_flit_kinds        ('0),
      .rx_flit_valid       (delivered),
      .rx_flit_payload     (delivered_payload),
      .rx_flit_kinds       (),
      .rx_credit_valid     (),
      .rx_credit_return    (),
      .rx_credit_init      (),
      .rx_credit_init_value(),
      .rx_release          (RELEASE_W'(0)),
      .link_up             (),
      .link_down           (),
      .stat_flit_tx        (),
      .stat_slots_tx       (),
      .stat_data_slots_tx  (),
      .stat_flit_rx        (),
      .stat_crc_error      (),
      .stat_replay         ()
  );

  // The timeout and the quiet time after reset are cut so that a repeated
  // replay request falls inside the bounded depth.
  defparam u_sender.u_rx.REPLAY_TIMEOUT = REPLAY_TIMEOUT;
  defparam u_receiver.u_rx.REPLAY_TIMEOUT = REPLAY_TIMEOUT;
  defparam u_sender.u_rx.QUIET = QUIET;
  defparam u_receiver.u_rx.QUIET = QUIET;

  // Reset in the first cycle only, and one flipped bit at most per flit
  logic started_reg = 1'b0;

  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_reg);
    assume (corrupt_forward_bit < `RK_FLIT_W);
    assume (corrupt_back_bit < `RK_FLIT_W);
  end

  // Flits taken and delivered, and one tracked flit
  logic [       7:0] taken_reg;
  logic [       7:0] delivered_reg;
  logic              tracking_reg;
  logic [       7:0] token_index_reg;
  logic [DATA_W-1:0] token_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_reg     <= '0;
      delivered_reg <= '0;
      tracking_reg  <= 1'b0;
    end else begin
      taken_reg     <= taken_reg + (s_valid && s_ready);
      delivered_reg <= delivered_reg + delivered;
      if (!tracking_reg && s_valid && s_ready && mark) begin
        tracking_reg    <= 1'b1;
        token_index_reg <= taken_reg;
        token_reg       <= s_data;
      end
    end
  end

  always_comb begin
    if (started_reg && rst_n) begin
      nothing_extra : assert (delivered_reg <= taken_reg);
      token_in_order :
      assert (!(tracking_reg && delivered && delivered_reg == token_index_reg) ||
              delivered_payload == `RK_PAYLOAD_W'(token_reg));
    end
  end

`ifdef COVER
  // Replay requests by origin, and replays started. A replay needs a request
  // of its own, so more replays than error requests means the timer started
  // one.
  logic       timer_origin_reg;
  logic [3:0] error_requests_reg;
  logic [3:0] replays_reg;
  logic [1:0] token_errors_reg;
  logic       lost_before_token_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timer_origin_reg      <= 1'b0;
      error_requests_reg    <= '0;
      replays_reg           <= '0;
      token_errors_reg      <= '0;
      lost_before_token_reg <= 1'b0;
    end else begin
      if (u_receiver.u_rx.timer_expired) begin
        timer_origin_reg <= 1'b1;
      end else if (u_receiver.u_rx.error_found) begin
        timer_origin_reg <= 1'b0;
      end
      if (u_receiver.u_rx.request_sent && !timer_origin_reg) begin
        error_requests_reg <= error_requests_reg + 1'b1;
      end
      if (u_sender.u_tx.replay_start) begin
        replays_reg <= replays_reg + 1'b1;
      end
      if (u_receiver.u_rx.error_found && tracking_reg && delivered_reg <= token_index_reg &&
          token_errors_reg != 2'd3) begin
        token_errors_reg <= token_errors_reg + 1'b1;
      end
      if (tracking_reg && corrupt_forward && forward_valid &&
          delivered_reg <= token_index_reg) begin
        lost_before_token_reg <= 1'b1;
      end
    end
  end

  // The tracked flit delivered in its place after a forward flit corrupted
  // while it waits, after a replay started by the timer, and after two errors
  // found while it waits, the second once the first was recovered
  always_comb begin
    if (started_reg && rst_n) begin
      flit_delivered : cover (delivered);
      token_delivered_after_loss :
      cover (lost_before_token_reg && delivered && delivered_reg == token_index_reg);
      timer_replay : cover (replays_reg > error_requests_reg);
      token_delivered_after_timer_replay :
      cover (replays_reg > error_requests_reg && delivered && delivered_reg == token_index_reg);
      token_delivered_after_two_errors :
      cover (token_errors_reg >= 2'd2 && delivered && delivered_reg == token_index_reg);
    end
  end
`endif

endmodule
