// Client line ownership rules, bound into rk_client
`include "rk_defs.vh"

module rk_client_owner_checker #(
    parameter ENTRIES = `RK_CLIENT_MSHRS
) (
    input logic clk,
    input logic rst_n,

    // Stage 2 view of one line
    input logic                       s2_lookup,
    input logic                       s2_hit,
    input logic [               19:0] s2_entry,
    input logic                       s2_snoop,
    input logic                       s2_snoop_invalid,
    input logic                       mshr_match_any,
    input logic                       wb_match_any,
    input logic                       mshr_alloc,
    input logic                       wb_alloc,
    input logic [`RK_LINE_ADDR_W-1:0] wb_alloc_line,
    input logic                       snoop_update,
    input logic                       snoop_update_invalid,

    // Stage 3 response
    input logic                    crsp_push,
    input logic [`RK_FAB_OP_W-1:0] crsp_op,
    input logic [ `RK_MOESI_W-1:0] crsp_state,
    input logic                    crsp_data,

    // Miss entries
    input logic [        ENTRIES-1:0] mshr_valid,
    input logic [        ENTRIES-1:0] mshr_parked,
    input logic [`RK_LINE_ADDR_W-1:0] mshr_lines     [0:ENTRIES-1],
    input logic [     `RK_MASK_W-1:0] mshr_held_valid[0:ENTRIES-1],
    input logic [     `RK_MASK_W-1:0] mshr_written   [0:ENTRIES-1]
);

  // State entry fields
  localparam STATE_HI = 18;
  localparam STATE_LO = 16;
  localparam VALID_HI = 15;
  localparam VALID_LO = 8;
  localparam DIRTY_HI = 7;
  localparam DIRTY_LO = 0;

  logic [`RK_MOESI_W-1:0] state;
  logic [ `RK_MASK_W-1:0] dirty;
  logic                   present;
  logic [    ENTRIES-1:0] victim_in_miss;
  logic [    ENTRIES-1:0] valid_and_written;

  assign state   = s2_entry[STATE_HI:STATE_LO];
  assign dirty   = s2_entry[VALID_HI:VALID_LO] & s2_entry[DIRTY_HI:DIRTY_LO];
  assign present = s2_hit && (state != `RK_MOESI_I);

  // The entry's top bit plays no part in ownership
  logic unused_ok;
  assign unused_ok = &{1'b0, s2_entry[19]};

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      victim_in_miss[entry] = mshr_valid[entry] && !mshr_parked[entry] &&
          (mshr_lines[entry] == wb_alloc_line);
      valid_and_written[entry] = mshr_valid[entry] && !mshr_parked[entry] &&
          ((mshr_held_valid[entry] & mshr_written[entry]) != '0);
    end
  end

  // One owner of a line's dirty sectors: the cache, a miss entry or the
  // writeback buffer
  dirty_not_in_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_lookup && present && (dirty != '0) |-> !wb_match_any)
  else $error("dirty line both in the cache and the writeback buffer");

  miss_not_in_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_alloc |-> !wb_match_any)
  else $error("miss entry opened for a line in the writeback buffer");

  victim_not_in_miss :
  assert property (@(posedge clk) disable iff (!rst_n) wb_alloc |-> victim_in_miss == '0)
  else $error("victim %h moved to the writeback buffer with a miss in flight", wb_alloc_line);

  // No sector of a miss entry's line both held valid and written by its fill
  held_not_filled :
  assert property (@(posedge clk) disable iff (!rst_n) valid_and_written == '0)
  else $error("sector held valid and written by a fill: entries %b", valid_and_written);

  // Snoop of a line with a miss in flight, answered as specified
  logic                   expect_reg;
  logic [`RK_MOESI_W-1:0] expect_state_reg;
  logic                   expect_data_reg;
  logic [`RK_MOESI_W-1:0] state_after;

  always_comb begin
    if (!present || s2_snoop_invalid) begin
      state_after = `RK_MOESI_I;
    end else if (state == `RK_MOESI_M) begin
      state_after = `RK_MOESI_O;
    end else if (state == `RK_MOESI_E) begin
      state_after = `RK_MOESI_S;
    end else begin
      state_after = state;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_reg <= 1'b0;
    end else begin
      expect_reg <= s2_snoop && mshr_match_any;
    end
    expect_state_reg <= state_after;
    expect_data_reg  <= present && (dirty != '0);
  end

  snoop_on_miss_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_snoop && mshr_match_any |-> snoop_update && (snoop_update_invalid == s2_snoop_invalid))
  else $error("snoop of a line with a miss in flight left the miss entries alone");

  snoop_on_miss_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      expect_reg |-> crsp_push && (crsp_op == `RK_FAB_SNP_RESP) &&
      (crsp_state == expect_state_reg) && (crsp_data == expect_data_reg))
  else $error("snoop of a line with a miss in flight answered %0d, data %b", crsp_state, crsp_data);

endmodule
