// Delivery order, bring-up, quiet time and replay-request rules, bound into rk_link_rx
`include "rk_defs.vh"

module rk_link_rx_checker #(
    parameter REPLAY_TIMEOUT = `RK_REPLAY_TIMEOUT,
    parameter QUIET          = `RK_LINK_QUIET
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              s_phy_valid,
    input logic                              flit_valid_reg,
    input logic [      `RK_LINK_STATE_W-1:0] state_reg,
    input logic                              link_up,
    input logic                              link_down,
    input logic                              init_good,
    input logic                              counters_clear,
    input logic                              deliver,
    input logic [             `RK_SEQ_W-1:0] word_seq,
    input logic                              rx_flit_valid,
    input logic                              rx_credit_valid,
    input logic                              rx_credit_init,
    input logic                              peer_ack_valid,
    input logic                              peer_replay_valid,
    input logic                              stat_crc_error,
    input logic                              error_pending_reg,
    input logic                              request_pending_reg,
    input logic                              request_sent,
    input logic                              wait_over,
    input logic [$clog2(REPLAY_TIMEOUT)-1:0] timer_reg
);

  // Delivered flits count up from zero after every INIT
  logic [`RK_SEQ_W-1:0] delivered_count;

  always_ff @(posedge clk) begin
    if (!rst_n || counters_clear) begin
      delivered_count <= '0;
    end else if (deliver) begin
      delivered_count <= delivered_count + 1'b1;
    end
  end

  delivery_in_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) deliver |-> word_seq == delivered_count)
  else
    $error("flit %0d delivered where %0d was due", $sampled(word_seq), $sampled(delivered_count));

  delivery_only_up :
  assert property (@(posedge clk) disable iff (!rst_n) rx_flit_valid |-> link_up)
  else $error("flit delivered while the link is not up");

  // Bring-up states. An attempt that starts in a reset cycle may still be
  // judged in the cycle after it, so the antecedents also test rst_n.
  state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_reg inside {`RK_LINK_TRAIN, `RK_LINK_INIT_SEEN, `RK_LINK_UP})
  else $error("undefined link state %0d", $sampled(state_reg));

  train_leaves_on_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && state_reg == `RK_LINK_TRAIN && !init_good |=> state_reg == `RK_LINK_TRAIN)
  else $error("bring-up left TRAIN without an INIT");

  up_never_to_train :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && state_reg == `RK_LINK_UP |=> state_reg != `RK_LINK_TRAIN)
  else $error("link fell back to TRAIN without a reset");

  down_is_pulsed :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && $fell(link_up) |-> link_down)
  else $error("link went down without a link_down pulse");

  down_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !$past(rst_n) |=> link_down)
  else $error("no link_down pulse after reset");

  down_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && link_down |=> !link_down)
  else $error("link_down held for more than one cycle");

  init_after_down :
  assert property (@(posedge clk) disable iff (!rst_n) !(link_down && rx_credit_init))
  else $error("INIT credits handed over in the link_down cycle");

  // In an up cycle the packer may take credits, so a load then is safe only
  // on the way up from TRAIN, where no credits have been granted yet
  credit_init_up_from_train :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && $past(rst_n) && rx_credit_init && link_up |-> $past(state_reg) == `RK_LINK_TRAIN)
  else $error("INIT credits handed over in an up cycle");

  // Quiet time bound. We send our first INIT in cycle 1, and the peer's
  // flits change three cycles after it arrives, so the last flit the peer
  // sent before it reacted arrives by cycle 2 * RK_PHY_MAX_DELAY + 3. The
  // quiet time must outlast it.
  localparam QUIET_LEAST = 2 * `RK_PHY_MAX_DELAY + 4;

  if (QUIET < QUIET_LEAST) begin : g_quiet_too_short
    $fatal(1, "quiet time of %0d cycles, below the %0d needed at the largest PHY delay of %0d", QUIET,
           QUIET_LEAST, `RK_PHY_MAX_DELAY);
  end

  // Quiet time. Cycle 0 is the first after reset. A flit that arrives on
  // s_phy before cycle QUIET is ignored whole, and its earliest effect would
  // show two cycles after it arrived. Every later flit is taken.
  localparam SINCE_W = $clog2(QUIET + 3);
  localparam logic [SINCE_W-1:0] SINCE_LAST = SINCE_W'(QUIET + 2);

  logic [SINCE_W-1:0] since_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_reset <= '0;
    end else if (since_reset != SINCE_LAST) begin
      since_reset <= since_reset + 1'b1;
    end
  end

  quiet_flits_ignored :
  assert property (@(posedge clk) disable iff (!rst_n) since_reset <= QUIET |-> !flit_valid_reg)
  else $error("flit taken %0d cycles after reset", $sampled(since_reset));

  quiet_stays_train :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset <= QUIET + 1 |-> state_reg == `RK_LINK_TRAIN)
  else $error("bring-up state changed in the quiet time");

  quiet_nothing_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset <= QUIET + 1 |-> !rx_flit_valid && !rx_credit_valid && !rx_credit_init &&
          !peer_ack_valid && !peer_replay_valid && !stat_crc_error)
  else $error("flit of the quiet time delivered, counted or passed to the transmitter");

  quiet_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && since_reset >= QUIET && s_phy_valid |=> flit_valid_reg)
  else $error("flit ignored after the quiet time");

  // Replay requests
  request_needs_error :
  assert property (@(posedge clk) disable iff (!rst_n) request_pending_reg |-> error_pending_reg)
  else $error("replay request without a pending error");

  request_one_flit :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && request_sent |=> !request_pending_reg)
  else $error("replay request sent in more than one flit");

  // While the expected flit is missing, the request is repeated exactly
  // REPLAY_TIMEOUT cycles after the last one went out, and not earlier
  logic        still_waiting;
  logic        armed;
  logic [31:0] since_sent;

  assign still_waiting = error_pending_reg && !wait_over && !counters_clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed      <= 1'b0;
      since_sent <= '0;
    end else if (request_sent) begin
      armed      <= 1'b1;
      since_sent <= 1;
    end else if (armed && still_waiting) begin
      since_sent <= since_sent + 1'b1;
    end else begin
      armed <= 1'b0;
    end
  end

  request_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed && since_sent < REPLAY_TIMEOUT |-> !request_pending_reg)
  else $error("replay request repeated %0d cycles after the last one", $sampled(since_sent));

  request_repeated :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed && since_sent == REPLAY_TIMEOUT |-> request_pending_reg)
  else $error("no replay request %0d cycles after the last one", REPLAY_TIMEOUT);

  timer_running :
  assert property (@(posedge clk) disable iff (!rst_n)
      error_pending_reg && !request_pending_reg |-> timer_reg != '0)
  else $error("error wait after a request with its timer stopped");

endmodule
