// Client state banks as stage 2 last decided them, bound into rk_client_pipe
`include "rk_defs.vh"

module rk_client_lookup_checker #(
    parameter SETS = 512,
    parameter ENTRY_W = 20
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       init_active,
    input logic                       s1_valid,
    input logic                       s1_behind_snoop,
    input logic                       s1_complete,
    input logic [   $clog2(SETS)-1:0] s1_set,
    input logic [                2:0] chosen_way,
    input logic [        ENTRY_W-1:0] chosen_entry,
    input logic                       state_write,
    input logic [   $clog2(SETS)-1:0] state_write_set,
    input logic [                2:0] state_write_way,
    input logic [        ENTRY_W-1:0] state_write_entry,
    input logic [`RK_CLIENT_WAYS-1:0] hit_vector,
    input logic                       s2_decides,
    input logic [   $clog2(SETS)-1:0] s2_set,
    input logic [                2:0] s2_way,
    input logic [        ENTRY_W-1:0] s2_entry
);

  localparam WAYS = `RK_CLIENT_WAYS;

  // Our own copy of every state entry. The walk after reset clears the banks,
  // so the copy starts at zero.
  logic [ENTRY_W-1:0] shadow_reg[SETS][WAYS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int set = 0; set < SETS; set++) begin
        for (int way = 0; way < WAYS; way++) begin
          shadow_reg[set][way] <= '0;
        end
      end
    end else if (state_write) begin
      shadow_reg[state_write_set][state_write_way] <= state_write_entry;
    end
  end

  // A read right behind a snoop of its set decides on the entry from before
  // the snoop, so it is left out
  logic [ENTRY_W-1:0] expected_entry;

  assign expected_entry = shadow_reg[s1_set][chosen_way];

  lookup_sees_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid && !s1_behind_snoop && !init_active |-> chosen_entry == expected_entry)
  else
    $error(
        "stage 1 read entry %h of set %0d way %0d, last written %h",
        $sampled(
            chosen_entry
        ),
        $sampled(
            s1_set
        ),
        $sampled(
            chosen_way
        ),
        $sampled(
            expected_entry
        )
    );

  // The hit way is the OR of the hitting ways' numbers. A completion reads
  // only the tag bank it writes, so the other banks still hold the tags of an
  // earlier set and are left out.
  one_way_hits :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid && !s1_complete && !init_active |-> $onehot0(hit_vector))
  else $error("set %0d hits in ways %b", $sampled(s1_set), $sampled(hit_vector));

  // A read that hits, a write that merges and a new miss decide on the entry
  // as the operation one ahead left it, even when that one read the banks
  // too late to see it
  decision_sees_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_decides && !init_active |-> s2_entry == shadow_reg[s2_set][s2_way])
  else
    $error(
        "stage 2 decided on entry %h of set %0d way %0d, last written %h",
        $sampled(
            s2_entry
        ),
        $sampled(
            s2_set
        ),
        $sampled(
            s2_way
        ),
        $sampled(
            shadow_reg[s2_set][s2_way]
        )
    );

endmodule
