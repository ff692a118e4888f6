// Read data buffer writes: each beat writes exactly its slots, one per bank
module rk_distributor_bank_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       beat_valid,
    input logic [7:0] beat_sectors,
    input logic [7:0] beat_mask,
    input logic [2:0] beat_count
);

  sectors_match_slots :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && beat_valid |-> $countones(
      beat_sectors
  ) == int'(beat_count))
  else $error("beat of %0d slots writes sectors %b", beat_count, beat_sectors);

  sectors_in_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && beat_valid |-> (beat_sectors & ~beat_mask) == 8'h00)
  else $error("beat writes sectors %b outside mask %b", beat_sectors, beat_mask);

endmodule
