// PHY lane of the link testbench: delay line and single-bit corruption
`include "rk_defs.vh"

module rk_link_tb_lane (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [           4:0] delay,
    input  logic [           1:0] inject_mode,
    input  logic [          15:0] inject_rate,
    input  logic [           7:0] inject_predicate,
    input  logic [          15:0] inject_limit,
    input  logic [          31:0] inject_seed,
    input  logic [           7:0] inject_seq,
    input  logic [`RK_FLIT_W-1:0] s_flit,
    input  logic                  s_valid,
    output logic [`RK_FLIT_W-1:0] m_flit,
    output logic                  m_valid,
    output logic                  m_corrupted,
    output logic [           7:0] m_features,
    output logic [          31:0] flit_count,
    output logic [          15:0] corrupted_count
);

  localparam int STAGES = `RK_PHY_MAX_DELAY;

  localparam logic [1:0] MODE_OFF = 2'd0;
  localparam logic [1:0] MODE_RATE = 2'd1;
  localparam logic [1:0] MODE_PREDICATE = 2'd2;
  localparam logic [1:0] MODE_SEQ = 2'd3;

  // Feature bits, also the predicate mask
  localparam int FEATURE_SEQUENCED = 0;
  localparam int FEATURE_THREE_PACKETS = 1;
  localparam int FEATURE_CREDIT = 2;
  localparam int FEATURE_ACK = 3;
  localparam int FEATURE_REPLAY_REQ = 4;
  localparam int FEATURE_INIT = 5;
  localparam int FEATURE_IDLE = 6;
  localparam int FEATURE_DATA_HEADER = 7;

  logic [`RK_FLIT_W-1:0] stage_flit[STAGES];
  logic stage_valid[STAGES];
  logic stage_corrupted[STAGES];
  logic [7:0] stage_features[STAGES];

  logic [31:0] lfsr_reg;
  logic [`RK_LINK_WORD_W-1:0] word;
  logic [`RK_KIND_W-1:0] kind[`RK_SLOTS];
  logic [2:0] data_headers;
  logic [7:0] features;
  logic hit;
  logic [9:0] flip_bit;
  logic [`RK_FLIT_W-1:0] flit_in;

  // Features of the incoming flit
  always_comb begin
    word = s_flit[`RK_FLIT_LINK_WORD];
    data_headers = '0;
    for (int i = 0; i < `RK_SLOTS; i++) begin
      kind[i] = word[8+3*i+:3];
      if (kind[i] == `RK_KIND_DAT || kind[i] == `RK_KIND_WRT) data_headers = data_headers + 3'd1;
    end
    features = '0;
    features[FEATURE_SEQUENCED] = word[`RK_LW_SEQUENCED];
    features[FEATURE_THREE_PACKETS] = (kind[0] == `RK_KIND_DATA) && (data_headers >= 3'd2);
    features[FEATURE_CREDIT] = word[`RK_LW_SEQUENCED] && (word[`RK_LW_CRD] != '0);
    features[FEATURE_ACK] = word[`RK_LW_ACK_VALID];
    features[FEATURE_REPLAY_REQ] = word[`RK_LW_REPLAY_REQ];
    features[FEATURE_INIT] = word[`RK_LW_INIT];
    features[FEATURE_IDLE] = !word[`RK_LW_SEQUENCED] && !word[`RK_LW_INIT];
    features[FEATURE_DATA_HEADER] = (data_headers != 3'd0);
  end

  // Corruption decision
  always_comb begin
    case (inject_mode)
      MODE_OFF: hit = 1'b0;
      MODE_RATE: hit = (lfsr_reg[15:0] < inject_rate);
      MODE_PREDICATE: hit = ((features & inject_predicate) != '0);
      MODE_SEQ: hit = ((features & inject_predicate) != '0) && (word[`RK_LW_SEQ] == inject_seq);
      default: hit = 1'b0;
    endcase
    hit = hit && s_valid && (corrupted_count < inject_limit);
    flip_bit = 10'(lfsr_reg[31:16] % `RK_FLIT_W);
    flit_in = s_flit;
    if (hit) flit_in[flip_bit] = !s_flit[flip_bit];
  end

  // Delay line
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lfsr_reg <= inject_seed | 32'd1;
      flit_count <= '0;
      corrupted_count <= '0;
      for (int i = 0; i < STAGES; i++) begin
        stage_valid[i] <= 1'b0;
        stage_corrupted[i] <= 1'b0;
        stage_features[i] <= '0;
        stage_flit[i] <= '0;
      end
    end else begin
      lfsr_reg <= {lfsr_reg[30:0], lfsr_reg[31] ^ lfsr_reg[21] ^ lfsr_reg[1] ^ lfsr_reg[0]};
      if (s_valid) flit_count <= flit_count + 32'd1;
      if (hit) corrupted_count <= corrupted_count + 16'd1;
      stage_flit[0] <= flit_in;
      stage_valid[0] <= s_valid;
      stage_corrupted[0] <= hit;
      stage_features[0] <= features;
      for (int i = 1; i < STAGES; i++) begin
        stage_flit[i] <= stage_flit[i-1];
        stage_valid[i] <= stage_valid[i-1];
        stage_corrupted[i] <= stage_corrupted[i-1];
        stage_features[i] <= stage_features[i-1];
      end
    end
  end

  // A delay of d cycles reads stage d-1; zero is a plain wire
  always_comb begin
    if (delay == 5'd0) begin
      m_flit = flit_in;
      m_valid = s_valid && rst_n;
      m_corrupted = hit;
      m_features = features;
    end else begin
      m_flit = stage_flit[delay-5'd1];
      m_valid = stage_valid[delay-5'd1];
      m_corrupted = stage_corrupted[delay-5'd1];
      m_features = stage_features[delay-5'd1];
    end
  end

endmodule
