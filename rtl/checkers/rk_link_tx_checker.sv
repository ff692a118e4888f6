// Replay-buffer, intake and credit-return rules, bound into rk_link_tx
`include "rk_defs.vh"

module rk_link_tx_checker #(
    parameter REPLAY_DEPTH = `RK_REPLAY_DEPTH,
    parameter COUNT_W = 9
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     link_up,
    input logic                                     flit_ready,
    input logic                                     accept_new,
    input logic                                     replay_active_reg,
    input logic                                     read_valid_reg,
    input logic                                     stage_new_reg,
    input logic                                     read_issue,
    input logic [                    `RK_SEQ_W-1:0] next_seq_reg,
    input logic [         $clog2(REPLAY_DEPTH)-1:0] write_slot_reg,
    input logic [                    `RK_SEQ_W-1:0] replay_seq_reg,
    input logic [         $clog2(REPLAY_DEPTH)-1:0] replay_slot_reg,
    input logic [           `RK_REPLAY_ENTRY_W-1:0] ram_rdata,
    input logic [           `RK_LW_SEQUENCED_W-1:0] stage_word_reg,
    input logic [                `RK_PAYLOAD_W-1:0] stage_payload_reg,
    input logic [                    `RK_SEQ_W-1:0] tail_seq_reg,
    input logic [                    `RK_SEQ_W-1:0] occupancy_reg,
    input logic                                     m_phy_valid,
    input logic [`RK_CHANNELS*`RK_SLOT_COUNT_W-1:0] rx_release,
    input logic [`RK_CHANNELS*`RK_CRD_RETURN_W-1:0] credit_take,
    input logic [         `RK_CHANNELS*COUNT_W-1:0] credit_counts
);

  localparam TOTAL_W = 32;
  localparam SLOT_W = $clog2(REPLAY_DEPTH);
  localparam ENTRY_W = `RK_REPLAY_ENTRY_W;

  // Replay buffer occupancy
  occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy_reg <= REPLAY_DEPTH)
  else $error("replay buffer holds more than %0d flits", REPLAY_DEPTH);

  occupancy_matches_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      occupancy_reg == `RK_SEQ_W'(next_seq_reg - tail_seq_reg))
  else $error("occupancy differs from the unacknowledged window");

  ready_needs_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      flit_ready |-> link_up && occupancy_reg < REPLAY_DEPTH && !replay_active_reg)
  else $error("packer flit accepted while full, replaying or down");

  full_stops_intake :
  assert property (@(posedge clk) disable iff (!rst_n)
      occupancy_reg == REPLAY_DEPTH |-> !accept_new)
  else $error("new sequenced flit taken with a full replay buffer");

  // Stage register and RAM port
  stage_single_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_valid_reg && accept_new))
  else $error("replay data and a new flit meet at the stage register");

  port_single_use :
  assert property (@(posedge clk) disable iff (!rst_n) !(stage_new_reg && read_issue))
  else $error("replay RAM read and write in one cycle");

  // New flits carry the next sequence number
  logic [`RK_SEQ_W-1:0] staged_seq;
  assign staged_seq = stage_word_reg[`RK_LW_SEQ];

  new_flit_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && accept_new |=> staged_seq == `RK_SEQ_W'(next_seq_reg - 1'b1))
  else $error("new flit staged as %0d", $sampled(staged_seq));

  // Replay pointer: behind the next new number by at most a full buffer, and
  // its slot is the one that number was written to
  function automatic logic [SLOT_W-1:0] slot_of(input logic [`RK_SEQ_W-1:0] back,
                                                input logic [SLOT_W-1:0] write_slot);
    int slot;
    slot = int'(write_slot) - int'(back);
    if (slot < 0) slot = slot + REPLAY_DEPTH;
    slot_of = SLOT_W'(slot);
  endfunction

  logic [`RK_SEQ_W-1:0] replay_back;
  logic [   SLOT_W-1:0] pointer_slot;

  assign replay_back  = next_seq_reg - replay_seq_reg;
  assign pointer_slot = slot_of(replay_back, write_slot_reg);

  replay_pointer_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_active_reg |-> replay_back != '0 && replay_back <= REPLAY_DEPTH)
  else $error("replay pointer %0d outside the buffer", $sampled(replay_seq_reg));

  replay_slot_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_active_reg |-> replay_slot_reg == pointer_slot)
  else $error("replay slot %0d, expected %0d", $sampled(replay_slot_reg), $sampled(pointer_slot));

  logic replay_was_active;

  always_ff @(posedge clk) begin
    replay_was_active <= rst_n && replay_active_reg;
  end

  replay_ends_at_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_was_active && !replay_active_reg |-> replay_back == '0)
  else $error("replay stopped %0d short of the next number", $sampled(replay_back));

  // Resent flits: a RAM read returns the entry of the pointer's number as it
  // was first sent. The copy is kept per sequence number, and at most
  // REPLAY_DEPTH of the 256 numbers are live, so no live entry is overwritten.
  logic [           ENTRY_W-1:0] sent_entry [0:(1<<`RK_SEQ_W)-1];
  logic [         `RK_SEQ_W-1:0] read_seq;
  logic [`RK_LW_SEQUENCED_W-1:0] read_word;
  logic [         `RK_SEQ_W-1:0] resent_seq;

  assign read_word  = ram_rdata[ENTRY_W-1:`RK_PAYLOAD_W];
  assign resent_seq = read_word[`RK_LW_SEQ];

  always_ff @(posedge clk) begin
    if (stage_new_reg) begin
      sent_entry[staged_seq] <= {stage_word_reg, stage_payload_reg};
    end
    if (read_issue) begin
      read_seq <= replay_seq_reg;
    end
  end

  read_follows_issue :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid_reg |-> $past(read_issue))
  else $error("replay read data without a read");

  resent_seq_matches :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid_reg |-> resent_seq == read_seq)
  else $error("resent SEQ %0d, replay pointer %0d", $sampled(resent_seq), $sampled(read_seq));

  resent_entry_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid_reg |-> {read_word, ram_rdata[`RK_PAYLOAD_W-1:0]} == sent_entry[read_seq])
  else $error("resent flit %0d differs from its first transmission", $sampled(read_seq));

  // Idle flits keep flowing
  phy_always_valid :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> m_phy_valid)
  else $error("m_phy_valid low out of reset");

  // Credit returns: what was released and not yet sent is exactly the count
  genvar channel;
  generate
    for (channel = 0; channel < `RK_CHANNELS; channel = channel + 1) begin : g_channel
      logic [TOTAL_W-1:0] released_total;
      logic [TOTAL_W-1:0] returned_total;
      logic [COUNT_W-1:0] count;
      logic [`RK_SLOT_COUNT_W-1:0] released;
      logic [`RK_CRD_RETURN_W-1:0] taken;

      assign count = credit_counts[COUNT_W*channel+:COUNT_W];
      assign released = rx_release[`RK_SLOT_COUNT_W*channel+:`RK_SLOT_COUNT_W];
      assign taken = accept_new ? credit_take[`RK_CRD_RETURN_W*channel+:`RK_CRD_RETURN_W] : '0;

      always_ff @(posedge clk) begin
        if (!rst_n || !link_up) begin
          released_total <= '0;
          returned_total <= '0;
        end else begin
          released_total <= released_total + TOTAL_W'(released);
          returned_total <= returned_total + TOTAL_W'(taken);
        end
      end

      release_range :
      assert property (@(posedge clk) disable iff (!rst_n) released <= `RK_SLOTS)
      else $error("more than four entries released in one cycle on channel %0d", channel);

      take_within_count :
      assert property (@(posedge clk) disable iff (!rst_n) TOTAL_W'(taken) <= TOTAL_W'(count))
      else $error("credits returned beyond those released on channel %0d", channel);

      credits_accounted :
      assert property (@(posedge clk) disable iff (!rst_n)
          link_up |-> TOTAL_W'(count) == released_total - returned_total)
      else $error("credit count lost track of releases on channel %0d", channel);
    end
  endgenerate

endmodule
