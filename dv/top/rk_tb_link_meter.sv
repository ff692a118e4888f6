// Slot and flit counters of one link direction
`include "rk_defs.vh"

module rk_tb_link_meter (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  enable,
    input  logic [`RK_FLIT_W-1:0] flit,
    input  logic                  valid,
    output logic [          31:0] cycles,
    output logic [          31:0] busy_flits,
    output logic [          31:0] header_slots,
    output logic [          31:0] data_slots,
    output logic [          31:0] empty_slots,
    output logic [          31:0] stalls_in_packet,
    output logic [          31:0] replayed_flits
);

  logic [2:0] kind[`RK_SLOTS];
  logic [3:0] remaining[`RK_SLOTS+1];
  logic [3:0] remaining_reg;
  logic [2:0] headers;
  logic [2:0] datas;
  logic [2:0] empties;
  logic busy;
  logic stall;
  logic [7:0] seq;
  logic [7:0] next_seq_reg;
  logic seen_seq_reg;
  logic [127:0] slot;

  // remaining slots of the packet in progress, slot by slot
  always_comb begin
    headers = '0;
    datas = '0;
    empties = '0;
    remaining[0] = remaining_reg;
    stall = 1'b0;
    for (int i = 0; i < `RK_SLOTS; i++) begin
      kind[i] = flit[512+8+3*i+:3];
      slot = flit[128*i+:128];
      remaining[i+1] = remaining[i];
      if (kind[i] == `RK_KIND_DATA) begin
        datas = datas + 3'd1;
        if (remaining[i] != 4'd0) remaining[i+1] = remaining[i] - 4'd1;
      end else if (kind[i] == `RK_KIND_EMPTY) begin
        empties = empties + 3'd1;
        if (remaining[i] != 4'd0) stall = 1'b1;
      end else begin
        headers = headers + 3'd1;
        if (kind[i] == `RK_KIND_DAT || kind[i] == `RK_KIND_WRT) begin
          remaining[i+1] = 4'($countones(slot[15:8])) + 4'(slot[`RK_HDR_PARTIAL]);
        end
      end
    end
    busy = (headers != 3'd0) || (datas != 3'd0);
    seq  = flit[512+7:512];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles <= '0;
      busy_flits <= '0;
      header_slots <= '0;
      data_slots <= '0;
      empty_slots <= '0;
      stalls_in_packet <= '0;
      replayed_flits <= '0;
      remaining_reg <= '0;
      next_seq_reg <= '0;
      seen_seq_reg <= 1'b0;
    end else if (valid) begin
      if (flit[512+`RK_LW_INIT]) begin
        remaining_reg <= '0;
        seen_seq_reg  <= 1'b0;
      end else if (flit[512+`RK_LW_SEQUENCED]) begin
        if (!seen_seq_reg || seq == next_seq_reg) begin
          remaining_reg <= remaining[`RK_SLOTS];
          next_seq_reg  <= seq + 8'd1;
          seen_seq_reg  <= 1'b1;
        end
      end
      if (enable) begin
        cycles <= cycles + 32'd1;
        if (flit[512+`RK_LW_SEQUENCED] && seen_seq_reg && seq != next_seq_reg) begin
          replayed_flits <= replayed_flits + 32'd1;
        end else begin
          if (busy) begin
            busy_flits  <= busy_flits + 32'd1;
            empty_slots <= empty_slots + 32'(empties);
          end
          header_slots <= header_slots + 32'(headers);
          data_slots   <= data_slots + 32'(datas);
          if (stall || (!busy && remaining_reg != 4'd0))
            stalls_in_packet <= stalls_in_packet + 32'd1;
        end
      end
    end
  end

endmodule
