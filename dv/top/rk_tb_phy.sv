// Loopback PHY lane: programmable delay and flit corruption
`include "rk_defs.vh"

module rk_tb_phy (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [           4:0] delay,
    input  logic [           2:0] inject_mode,
    input  logic [          31:0] inject_index,
    input  logic [          15:0] inject_rate,
    input  logic [          31:0] inject_seed,
    input  logic [           2:0] inject_predicate,
    input  logic [          15:0] inject_limit,
    input  logic [           9:0] inject_bit,
    input  logic [`RK_FLIT_W-1:0] s_flit,
    input  logic                  s_valid,
    output logic [`RK_FLIT_W-1:0] m_flit,
    output logic                  m_valid,
    output logic                  m_corrupted,
    output logic [          31:0] flit_count,
    output logic [          15:0] corrupted_count,
    output logic [          15:0] sequenced_corrupted_count,
    output logic [          15:0] three_packet_count
);

  localparam int STAGES = `RK_PHY_MAX_DELAY;

  localparam logic [2:0] MODE_OFF = 3'd0;
  localparam logic [2:0] MODE_INDEX = 3'd1;
  localparam logic [2:0] MODE_RATE = 3'd2;
  localparam logic [2:0] MODE_PREDICATE = 3'd3;

  localparam logic [2:0] PRED_THREE_DATA_PACKETS = 3'd1;
  localparam logic [2:0] PRED_SEQUENCED = 3'd2;
  localparam logic [2:0] PRED_INIT = 3'd3;
  localparam logic [2:0] PRED_IDLE = 3'd4;
  localparam logic [2:0] PRED_DATA_HEADER = 3'd5;
  localparam logic [2:0] PRED_THREE_OR_RATE = 3'd6;

  logic [`RK_FLIT_W-1:0] stage_flit[STAGES];
  logic stage_valid[STAGES];
  logic stage_corrupted[STAGES];

  logic [31:0] lfsr_reg;
  logic [2:0] kind[`RK_SLOTS];
  logic [2:0] data_packets;
  logic sequenced;
  logic is_init;
  logic hit;
  logic [9:0] flip_bit;
  logic [`RK_FLIT_W-1:0] flit_in;

  // slot kinds of the incoming flit
  always_comb begin
    data_packets = '0;
    for (int i = 0; i < `RK_SLOTS; i++) begin
      kind[i] = s_flit[512+8+3*i+:3];
      if (kind[i] == `RK_KIND_DAT || kind[i] == `RK_KIND_WRT) data_packets = data_packets + 3'd1;
    end
    if (kind[0] == `RK_KIND_DATA) data_packets = data_packets + 3'd1;
    sequenced = s_flit[512+`RK_LW_SEQUENCED];
    is_init   = s_flit[512+`RK_LW_INIT];
  end

  // corruption decision
  always_comb begin
    hit = 1'b0;
    flip_bit = inject_bit;
    case (inject_mode)
      MODE_INDEX: hit = (flit_count == inject_index);
      MODE_RATE: begin
        hit = (lfsr_reg[15:0] < inject_rate);
        flip_bit = 10'(lfsr_reg[31:16] % `RK_FLIT_W);
      end
      MODE_PREDICATE: begin
        case (inject_predicate)
          PRED_THREE_DATA_PACKETS: hit = (data_packets >= 3'd3);
          PRED_SEQUENCED: hit = sequenced;
          PRED_INIT: hit = is_init;
          PRED_IDLE: hit = !sequenced && !is_init;
          PRED_DATA_HEADER: hit = (data_packets != 3'd0);
          // random errors build a backlog, whose dense drain gives three-packet flits
          PRED_THREE_OR_RATE: hit = (data_packets >= 3'd3) || (lfsr_reg[15:0] < inject_rate);
          default: hit = 1'b0;
        endcase
        hit = hit && (corrupted_count < inject_limit);
      end
      default: hit = 1'b0;
    endcase
    hit = hit && s_valid && inject_mode != MODE_OFF;
    flit_in = s_flit;
    if (hit) flit_in[flip_bit] = !s_flit[flip_bit];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lfsr_reg <= inject_seed | 32'd1;
      flit_count <= '0;
      corrupted_count <= '0;
      sequenced_corrupted_count <= '0;
      three_packet_count <= '0;
      for (int i = 0; i < STAGES; i++) begin
        stage_valid[i] <= 1'b0;
        stage_corrupted[i] <= 1'b0;
        stage_flit[i] <= '0;
      end
    end else begin
      lfsr_reg <= {lfsr_reg[30:0], lfsr_reg[31] ^ lfsr_reg[21] ^ lfsr_reg[1] ^ lfsr_reg[0]};
      if (s_valid) flit_count <= flit_count + 32'd1;
      if (hit) corrupted_count <= corrupted_count + 16'd1;
      if (hit && sequenced) sequenced_corrupted_count <= sequenced_corrupted_count + 16'd1;
      if (hit && data_packets >= 3'd3) three_packet_count <= three_packet_count + 16'd1;
      stage_flit[0] <= flit_in;
      stage_valid[0] <= s_valid;
      stage_corrupted[0] <= hit;
      for (int i = 1; i < STAGES; i++) begin
        stage_flit[i] <= stage_flit[i-1];
        stage_valid[i] <= stage_valid[i-1];
        stage_corrupted[i] <= stage_corrupted[i-1];
      end
    end
  end

  // a delay of d cycles takes stage d-1; zero passes the flit straight on
  assign m_flit = (delay == 5'd0) ? flit_in : stage_flit[delay-5'd1];
  assign m_valid = (delay == 5'd0) ? s_valid : stage_valid[delay-5'd1];
  assign m_corrupted = (delay == 5'd0) ? hit : stage_corrupted[delay-5'd1];

endmodule
