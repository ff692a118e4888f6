// Flit packer
//
// The packer fills the four slots of each flit with packets from the five
// transmit channels, densely and without gaps between packets. A select stage
// finishes the data packet in progress and then starts packets of the other
// channels in round-robin order, each only when its credits cover its whole
// length. The next cycle reads the chosen slots out of the input queues and
// offers them as a flit. The round-robin pointer moves to the channel after the
// last channel that started a packet in a flit.
`include "rk_defs.vh"

module rk_packer (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire                                     link_up,
    // Transmit header channels
    input  wire                                     s_req_valid,
    output wire                                     s_req_ready,
    input  wire [                   `RK_SLOT_W-1:0] s_req_header,
    input  wire                                     s_snp_valid,
    output wire                                     s_snp_ready,
    input  wire [                   `RK_SLOT_W-1:0] s_snp_header,
    input  wire                                     s_rsp_valid,
    output wire                                     s_rsp_ready,
    input  wire [                   `RK_SLOT_W-1:0] s_rsp_header,
    // Transmit data channels
    input  wire                                     s_wrt_valid,
    output wire                                     s_wrt_ready,
    input  wire [                   `RK_SLOT_W-1:0] s_wrt_header,
    input  wire [                `RK_PAYLOAD_W-1:0] s_wrt_data,
    input  wire [             `RK_SLOT_COUNT_W-1:0] s_wrt_count,
    input  wire                                     s_wrt_last,
    input  wire                                     s_dat_valid,
    output wire                                     s_dat_ready,
    input  wire [                   `RK_SLOT_W-1:0] s_dat_header,
    input  wire [                `RK_PAYLOAD_W-1:0] s_dat_data,
    input  wire [             `RK_SLOT_COUNT_W-1:0] s_dat_count,
    input  wire                                     s_dat_last,
    // Credits from the link
    input  wire                                     rx_credit_valid,
    input  wire [`RK_CHANNELS*`RK_CRD_RETURN_W-1:0] rx_credit_return,
    input  wire                                     rx_credit_init,
    input  wire [  `RK_CHANNELS*`RK_INIT_CRD_W-1:0] rx_credit_init_value,
    // Flits to the link
    output wire                                     m_flit_valid,
    input  wire                                     m_flit_ready,
    output wire [                `RK_PAYLOAD_W-1:0] m_flit_payload,
    output wire [                  `RK_KINDS_W-1:0] m_flit_kinds
);

  localparam CHANNELS = `RK_CHANNELS;
  localparam CREDIT_W = `RK_INIT_CRD_W;
  localparam [`RK_CH_W-1:0] CHANNEL_COUNT = `RK_CHANNELS;
  localparam [`RK_CH_W-1:0] LAST_CHANNEL = `RK_CHANNELS - 1;
  localparam BEAT_W = `RK_SLOT_W + `RK_PAYLOAD_W;
  localparam HEADER_QUEUE_DEPTH = 8;
  localparam DATA_QUEUE_DEPTH = 4;
  localparam ISSUE_BEATS = 3;

  // Slot sources: REQ, SNP, RSP words, then the issued beats of WRT and of
  // DAT, each a header slot and the payload slots
  localparam SOURCE_REQ = 0;
  localparam SOURCE_SNP = SOURCE_REQ + `RK_SLOTS;
  localparam SOURCE_RSP = SOURCE_SNP + `RK_SLOTS;
  localparam SOURCE_WRT = SOURCE_RSP + `RK_SLOTS;
  localparam SOURCE_BEAT_STRIDE = 1 + `RK_SLOTS;
  localparam SOURCE_DAT = SOURCE_WRT + ISSUE_BEATS * SOURCE_BEAT_STRIDE;
  localparam SOURCES = SOURCE_DAT + ISSUE_BEATS * SOURCE_BEAT_STRIDE;

  // Data channel numbers within the packer
  localparam DATA_WRT = 0;
  localparam DATA_DAT = 1;

  reg                                     running_reg;
  wire                                    flush;
  wire                                    advance;

  // Continuation state
  reg                                     active_reg;
  reg                                     active_data_reg;
  reg  [                             3:0] remaining_reg;
  reg  [                             1:0] offset_reg;
  reg                                     active_next;
  reg                                     active_data_next;
  reg  [                             3:0] remaining_next;
  reg  [                             1:0] offset_next;
  reg  [                    `RK_CH_W-1:0] pointer_reg;
  reg  [                    `RK_CH_W-1:0] pointer_next;

  // Flit stage
  reg                                     flit_valid_reg;
  reg  [                 `RK_KINDS_W-1:0] flit_kinds_reg;
  reg  [           `RK_SLOTS*SOURCES-1:0] flit_source_reg;
  reg                                     flit_valid_next;
  reg  [                 `RK_KINDS_W-1:0] flit_kinds_next;
  reg  [           `RK_SLOTS*SOURCES-1:0] flit_source_next;

  // Queue views
  wire [            `RK_SLOT_COUNT_W-1:0] req_available;
  wire [            `RK_SLOT_COUNT_W-1:0] snp_available;
  wire [            `RK_SLOT_COUNT_W-1:0] rsp_available;
  wire [                             1:0] data_pending     [0:1];
  wire [ISSUE_BEATS*`RK_SLOT_COUNT_W-1:0] data_beat_count  [0:1];
  wire [                            11:0] data_beat_length [0:1];
  wire [        `RK_SLOTS*`RK_SLOT_W-1:0] req_issue;
  wire [        `RK_SLOTS*`RK_SLOT_W-1:0] snp_issue;
  wire [        `RK_SLOTS*`RK_SLOT_W-1:0] rsp_issue;
  wire [          ISSUE_BEATS*BEAT_W-1:0] wrt_issue;
  wire [          ISSUE_BEATS*BEAT_W-1:0] dat_issue;

  // Selection results
  reg  [            `RK_SLOT_COUNT_W-1:0] req_select;
  reg  [            `RK_SLOT_COUNT_W-1:0] snp_select;
  reg  [            `RK_SLOT_COUNT_W-1:0] rsp_select;
  reg  [                             1:0] data_pop         [0:1];
  reg  [           CHANNELS*CREDIT_W-1:0] credit_take;
  wire [           CHANNELS*CREDIT_W-1:0] credit_count;

  // Out of reset one cycle after rst_n rises
  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg <= 1'b0;
    end else begin
      running_reg <= 1'b1;
    end
  end

  assign flush   = !link_up;
  assign advance = link_up && (!flit_valid_reg || m_flit_ready);

  // Input queues
  rk_packer_header_queue #(
      .DEPTH(HEADER_QUEUE_DEPTH)
  ) u_req_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .running      (running_reg),
      .flush        (flush),
      .s_valid      (s_req_valid),
      .s_ready      (s_req_ready),
      .s_header     (s_req_header),
      .available    (req_available),
      .advance      (advance),
      .select_count (req_select),
      .issue_headers(req_issue)
  );

  rk_packer_header_queue #(
      .DEPTH(HEADER_QUEUE_DEPTH)
  ) u_snp_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .running      (running_reg),
      .flush        (flush),
      .s_valid      (s_snp_valid),
      .s_ready      (s_snp_ready),
      .s_header     (s_snp_header),
      .available    (snp_available),
      .advance      (advance),
      .select_count (snp_select),
      .issue_headers(snp_issue)
  );

  rk_packer_header_queue #(
      .DEPTH(HEADER_QUEUE_DEPTH)
  ) u_rsp_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .running      (running_reg),
      .flush        (flush),
      .s_valid      (s_rsp_valid),
      .s_ready      (s_rsp_ready),
      .s_header     (s_rsp_header),
      .available    (rsp_available),
      .advance      (advance),
      .select_count (rsp_select),
      .issue_headers(rsp_issue)
  );

  rk_packer_data_queue #(
      .DEPTH(DATA_QUEUE_DEPTH)
  ) u_wrt_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .running    (running_reg),
      .flush      (flush),
      .s_valid    (s_wrt_valid),
      .s_ready    (s_wrt_ready),
      .s_header   (s_wrt_header),
      .s_data     (s_wrt_data),
      .s_count    (s_wrt_count),
      .s_last     (s_wrt_last),
      .pending    (data_pending[DATA_WRT]),
      .beat_count (data_beat_count[DATA_WRT]),
      .beat_length(data_beat_length[DATA_WRT]),
      .advance    (advance),
      .pop_count  (data_pop[DATA_WRT]),
      .issue_beats(wrt_issue)
  );

  rk_packer_data_queue #(
      .DEPTH(DATA_QUEUE_DEPTH)
  ) u_dat_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .running    (running_reg),
      .flush      (flush),
      .s_valid    (s_dat_valid),
      .s_ready    (s_dat_ready),
      .s_header   (s_dat_header),
      .s_data     (s_dat_data),
      .s_count    (s_dat_count),
      .s_last     (s_dat_last),
      .pending    (data_pending[DATA_DAT]),
      .beat_count (data_beat_count[DATA_DAT]),
      .beat_length(data_beat_length[DATA_DAT]),
      .advance    (advance),
      .pop_count  (data_pop[DATA_DAT]),
      .issue_beats(dat_issue)
  );

  // Credit counters
  genvar channel;
  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_credit
      wire [CREDIT_W-1:0] returned;
      assign returned = rx_credit_valid ?
          {{(CREDIT_W - `RK_CRD_RETURN_W) {1'b0}}, rx_credit_return[channel*`RK_CRD_RETURN_W+:`RK_CRD_RETURN_W]} :
          {CREDIT_W{1'b0}};

      rk_credit_counter #(
          .WIDTH(CREDIT_W)
      ) u_counter (
          .clk       (clk),
          .rst_n     (rst_n),
          .load      (rx_credit_init),
          .load_value(rx_credit_init_value[channel*CREDIT_W+:CREDIT_W]),
          .add       (returned),
          .sub       (advance ? credit_take[channel*CREDIT_W+:CREDIT_W] : {CREDIT_W{1'b0}}),
          .count     (credit_count[channel*CREDIT_W+:CREDIT_W])
      );
    end
  endgenerate

  // Select stage
  reg     [                 2:0] want           [0:CHANNELS-1];
  reg     [                 5:0] slot_offset    [0:CHANNELS-1];
  reg     [`RK_SLOT_COUNT_W-1:0] take           [0:CHANNELS-1];
  reg                            selected       [0:CHANNELS-1];
  reg     [        `RK_CH_W-1:0] position       [0:CHANNELS-1];
  reg     [                 4:0] credit_level   [0:CHANNELS-1];
  reg     [                 1:0] start_index    [         0:1];
  reg     [                 3:0] start_length   [         0:1];
  reg     [                 3:0] second_length  [         0:1];
  reg                            first_ready    [         0:1];
  reg                            second_ready   [         0:1];
  reg     [                 4:0] run_length     [         0:1];
  reg     [                 4:0] first_end      [         0:1];
  reg                            start_complete [         0:1];
  reg                            second_selected[         0:1];
  reg                            second_complete[         0:1];
  reg     [                 2:0] second_take    [         0:1];

  reg     [                 1:0] active_pending;
  reg     [                 2:0] head_count;
  reg     [                 2:0] next_count;
  reg     [                 2:0] head_left;
  reg                            has_head;
  reg                            has_next;
  reg     [                 2:0] first_part;
  reg     [                 2:0] second_part;
  reg     [                 3:0] after_head;
  reg     [                 2:0] room;
  reg     [                 2:0] continued;
  reg                            next_exhausted;
  reg                            finished;
  reg     [                 5:0] base;
  reg     [        `RK_CH_W-1:0] last_position;
  reg     [        `RK_CH_W-1:0] last_channel;
  reg                            any_selected;
  reg                            own_active;
  reg     [                 1:0] second_index;
  reg     [                 1:0] run_beat;
  reg     [                 2:0] run_word;

  integer                        index;
  integer                        other;
  integer                        data;
  integer                        slot;
  integer                        relative;
  integer                        source_base;

  // Packer channel number of a data channel
  function [`RK_CH_W-1:0] data_channel(input integer data_index);
    data_channel = (data_index == DATA_WRT) ? `RK_CH_WRT : `RK_CH_DAT;
  endfunction

  // Credit count saturated at 31, enough for two packets
  function [4:0] credit_saturate(input [CREDIT_W-1:0] count);
    credit_saturate = (count[CREDIT_W-1:5] != {(CREDIT_W - 5) {1'b0}}) ? 5'd31 : count[4:0];
  endfunction

  // Smaller of a header count and a credit level, up to one flit
  function [2:0] header_want(input [`RK_SLOT_COUNT_W-1:0] available, input [4:0] level);
    reg [2:0] cap;
    begin
      cap = (level >= 5'd4) ? 3'd4 : level[2:0];
      header_want = (available < cap) ? available : cap;
    end
  endfunction

  always @(*) begin
    // Continuation of the packet in progress
    active_pending = data_pending[active_data_reg];
    head_count     = data_beat_count[active_data_reg][2:0];
    next_count     = data_beat_count[active_data_reg][5:3];
    head_left      = head_count - {1'b0, offset_reg};
    has_head       = active_reg && (active_pending != 2'd0);
    has_next       = active_reg && active_pending[1];
    first_part     = has_head ? head_left : 3'd0;
    after_head     = remaining_reg - {1'b0, first_part};
    room           = 3'd4 - first_part;
    second_part    = 3'd0;
    if (has_head && has_next && (after_head != 4'd0)) begin
      second_part = (next_count < room) ? next_count : room;
    end
    continued = first_part + second_part;
    next_exhausted = (second_part != 3'd0) && (second_part == next_count);
    finished = has_head && (after_head == {1'b0, second_part});

    if (!active_reg) begin
      base = 6'd0;
    end else if (finished) begin
      base = {3'd0, continued};
    end else begin
      base = 6'd4;
    end

    // Round-robin order
    for (index = 0; index < CHANNELS; index = index + 1) begin
      if (index >= pointer_reg) begin
        position[index] = index[`RK_CH_W-1:0] - pointer_reg;
      end else begin
        position[index] = index[`RK_CH_W-1:0] + CHANNEL_COUNT - pointer_reg;
      end
      credit_level[index] = credit_saturate(credit_count[index*CREDIT_W+:CREDIT_W]);
    end

    // What each channel could place
    want[`RK_CH_REQ] = header_want(req_available, credit_level[`RK_CH_REQ]);
    want[`RK_CH_SNP] = header_want(snp_available, credit_level[`RK_CH_SNP]);
    want[`RK_CH_RSP] = header_want(rsp_available, credit_level[`RK_CH_RSP]);

    // A data channel offers a run of up to two packets, the second only
    // behind a first that can end inside the flit
    for (data = 0; data < 2; data = data + 1) begin
      own_active = active_reg && (active_data_reg == data[0]);
      if (own_active) begin
        start_index[data] = next_exhausted ? 2'd2 : 2'd1;
      end else begin
        start_index[data] = 2'd0;
      end
      start_length[data] = data_beat_length[data][start_index[data]*4+:4];
      second_index = (start_index[data] == 2'd0) ? 2'd1 : 2'd2;
      second_length[data] = (start_index[data] == 2'd0) ? data_beat_length[data][7:4] :
          data_beat_length[data][11:8];
      first_ready[data] = (!own_active || finished) &&
          (data_pending[data] > start_index[data]) &&
          (credit_level[data_channel(data)] >= {1'b0, start_length[data]});
      run_length[data] = {1'b0, start_length[data]} + {1'b0, second_length[data]};
      second_ready[data] = first_ready[data] && (start_index[data] != 2'd2) &&
          (start_length[data] < 4'd4) &&
          (data_pending[data] > second_index) &&
          (credit_level[data_channel(data)] >= run_length[data]);
      if (!second_ready[data]) begin
        run_length[data] = {1'b0, start_length[data]};
      end
      want[data_channel(data)] = !first_ready[data] ?
          3'd0 : (run_length[data] >= 5'd4) ? 3'd4 : run_length[data][2:0];
    end

    // Slot offsets in round-robin order
    for (index = 0; index < CHANNELS; index = index + 1) begin
      slot_offset[index] = base;
      for (other = 0; other < CHANNELS; other = other + 1) begin
        if (position[other] < position[index]) begin
          slot_offset[index] = slot_offset[index] + {3'd0, want[other]};
        end
      end
      selected[index] = (want[index] != 3'd0) && (slot_offset[index] < 6'd4);
      take[index] = 3'd0;
      if (selected[index]) begin
        take[index] = ((slot_offset[index][2:0] + want[index]) > 3'd4) ?
            3'd4 - slot_offset[index][2:0] : want[index];
      end
    end

    // Queue pops and credits
    req_select = take[`RK_CH_REQ];
    snp_select = take[`RK_CH_SNP];
    rsp_select = take[`RK_CH_RSP];
    credit_take = {CHANNELS * CREDIT_W{1'b0}};
    credit_take[`RK_CH_REQ*CREDIT_W+:CREDIT_W] = {
      {(CREDIT_W - `RK_SLOT_COUNT_W) {1'b0}}, take[`RK_CH_REQ]
    };
    credit_take[`RK_CH_SNP*CREDIT_W+:CREDIT_W] = {
      {(CREDIT_W - `RK_SLOT_COUNT_W) {1'b0}}, take[`RK_CH_SNP]
    };
    credit_take[`RK_CH_RSP*CREDIT_W+:CREDIT_W] = {
      {(CREDIT_W - `RK_SLOT_COUNT_W) {1'b0}}, take[`RK_CH_RSP]
    };
    for (data = 0; data < 2; data = data + 1) begin
      first_end[data] = {2'd0, slot_offset[data_channel(data)][2:0]} + {1'b0, start_length[data]};
      start_complete[data] = selected[data_channel(data)] && (first_end[data] <= 5'd4);
      second_selected[data] = selected[data_channel(data)] && second_ready[data] &&
          (first_end[data] < 5'd4);
      second_take[data] = 3'd4 - first_end[data][2:0];
      second_complete[data] = second_selected[data] &&
          ({1'b0, second_take[data]} >= second_length[data]);
      if (second_complete[data]) begin
        second_take[data] = second_length[data][2:0];
      end
      data_pop[data] = 2'd0;
      if (has_head && (active_data_reg == data[0])) begin
        data_pop[data] = next_exhausted ? 2'd2 : 2'd1;
      end
      if (start_complete[data]) begin
        data_pop[data] = data_pop[data] + 2'd1;
      end
      if (second_complete[data]) begin
        data_pop[data] = data_pop[data] + 2'd1;
      end
      if (second_selected[data]) begin
        credit_take[data_channel(data)*CREDIT_W+:CREDIT_W] = {{(CREDIT_W - 5) {1'b0}},
                                                              run_length[data]};
      end else if (selected[data_channel(data)]) begin
        credit_take[data_channel(data)*CREDIT_W+:CREDIT_W] = {{(CREDIT_W - 4) {1'b0}},
                                                              start_length[data]};
      end
    end

    // Next packet in progress
    active_next      = 1'b0;
    active_data_next = active_data_reg;
    remaining_next   = remaining_reg;
    offset_next      = offset_reg;
    if (active_reg && !finished) begin
      active_next = 1'b1;
      if (has_head) begin
        remaining_next = remaining_reg - {1'b0, continued};
        offset_next = (second_part != 3'd0) ? second_part[1:0] : 2'd0;
      end
    end
    for (data = 0; data < 2; data = data + 1) begin
      if (selected[data_channel(data)] && !start_complete[data]) begin
        active_next      = 1'b1;
        active_data_next = data[0];
        remaining_next   = start_length[data] - {1'b0, take[data_channel(data)]};
        offset_next      = take[data_channel(data)][1:0] - 2'd1;
      end
      if (second_selected[data] && !second_complete[data]) begin
        active_next      = 1'b1;
        active_data_next = data[0];
        remaining_next   = second_length[data] - {1'b0, second_take[data]};
        offset_next      = second_take[data][1:0] - 2'd1;
      end
    end

    // Round-robin pointer after the last channel that started
    any_selected  = 1'b0;
    last_position = {`RK_CH_W{1'b0}};
    last_channel  = `RK_CH_REQ;
    for (index = 0; index < CHANNELS; index = index + 1) begin
      if (selected[index] && (!any_selected || (position[index] > last_position))) begin
        any_selected  = 1'b1;
        last_position = position[index];
        last_channel  = index[`RK_CH_W-1:0];
      end
    end
    pointer_next = pointer_reg;
    if (any_selected) begin
      pointer_next = (last_channel == LAST_CHANNEL) ? `RK_CH_REQ : last_channel + 1'b1;
    end

    // Slot kinds and sources
    flit_kinds_next  = {`RK_KINDS_W{1'b0}};
    flit_source_next = {`RK_SLOTS * SOURCES{1'b0}};
    source_base      = (active_data_reg == DATA_WRT) ? SOURCE_WRT : SOURCE_DAT;
    run_beat         = 2'd0;
    run_word         = 3'd0;
    for (slot = 0; slot < `RK_SLOTS; slot = slot + 1) begin
      if (slot < first_part) begin
        flit_kinds_next[slot*`RK_KIND_W+:`RK_KIND_W] = `RK_KIND_DATA;
        flit_source_next[slot*SOURCES+source_base+1+{30'd0, offset_reg}+slot] = 1'b1;
      end else if (slot < continued) begin
        flit_kinds_next[slot*`RK_KIND_W+:`RK_KIND_W] = `RK_KIND_DATA;
        flit_source_next[slot*SOURCES+source_base+SOURCE_BEAT_STRIDE+1+slot-{29'd0, first_part}] = 1'b1;
      end
      for (index = 0; index < CHANNELS; index = index + 1) begin
        relative = slot - {26'd0, slot_offset[index]};
        if (selected[index] && (relative >= 0) && (relative < take[index])) begin
          if (index[`RK_CH_W-1:0] == `RK_CH_REQ) begin
            flit_kinds_next[slot*`RK_KIND_W+:`RK_KIND_W] = `RK_KIND_REQ;
            flit_source_next[slot*SOURCES+SOURCE_REQ+relative] = 1'b1;
          end else if (index[`RK_CH_W-1:0] == `RK_CH_SNP) begin
            flit_kinds_next[slot*`RK_KIND_W+:`RK_KIND_W] = `RK_KIND_SNP;
            flit_source_next[slot*SOURCES+SOURCE_SNP+relative] = 1'b1;
          end else if (index[`RK_CH_W-1:0] == `RK_CH_RSP) begin
            flit_kinds_next[slot*`RK_KIND_W+:`RK_KIND_W] = `RK_KIND_RSP;
            flit_source_next[slot*SOURCES+SOURCE_RSP+relative] = 1'b1;
          end else begin
            // Beat and word of the run: the first packet, then the second
            data = (index[`RK_CH_W-1:0] == `RK_CH_WRT) ? DATA_WRT : DATA_DAT;
            if (relative < start_length[data]) begin
              run_beat = start_index[data];
              run_word = relative[2:0];
            end else begin
              run_beat = start_index[data] + 2'd1;
              run_word = relative[2:0] - start_length[data][2:0];
            end
            flit_kinds_next[slot*`RK_KIND_W+:`RK_KIND_W] = (run_word != 3'd0) ? `RK_KIND_DATA :
                ((index[`RK_CH_W-1:0] == `RK_CH_WRT) ? `RK_KIND_WRT : `RK_KIND_DAT);
            flit_source_next[slot*SOURCES+((index[`RK_CH_W-1:0] == `RK_CH_WRT) ? SOURCE_WRT : SOURCE_DAT)+
                SOURCE_BEAT_STRIDE*run_beat+{29'd0, run_word}] = 1'b1;
          end
        end
      end
    end
    flit_valid_next = (flit_kinds_next != {`RK_KINDS_W{1'b0}});
  end

  // Registers
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      active_reg      <= 1'b0;
      active_data_reg <= 1'b0;
      remaining_reg   <= 4'd0;
      offset_reg      <= 2'd0;
      pointer_reg     <= `RK_CH_REQ;
      flit_valid_reg  <= 1'b0;
      flit_kinds_reg  <= {`RK_KINDS_W{1'b0}};
      flit_source_reg <= {`RK_SLOTS * SOURCES{1'b0}};
    end else if (advance) begin
      active_reg      <= active_next;
      active_data_reg <= active_data_next;
      remaining_reg   <= remaining_next;
      offset_reg      <= offset_next;
      pointer_reg     <= pointer_next;
      flit_valid_reg  <= flit_valid_next;
      flit_kinds_reg  <= flit_kinds_next;
      flit_source_reg <= flit_source_next;
    end
  end

  // Flit stage: read the selected slots out of the queues
  wire [SOURCES*`RK_SLOT_W-1:0] source_slots;

  assign source_slots[SOURCE_REQ*`RK_SLOT_W+:`RK_SLOTS*`RK_SLOT_W] = req_issue;
  assign source_slots[SOURCE_SNP*`RK_SLOT_W+:`RK_SLOTS*`RK_SLOT_W] = snp_issue;
  assign source_slots[SOURCE_RSP*`RK_SLOT_W+:`RK_SLOTS*`RK_SLOT_W] = rsp_issue;

  genvar beat;
  generate
    for (beat = 0; beat < ISSUE_BEATS; beat = beat + 1) begin : g_beat_sources
      assign source_slots[(SOURCE_WRT+SOURCE_BEAT_STRIDE*beat)*`RK_SLOT_W+:SOURCE_BEAT_STRIDE*`RK_SLOT_W] =
          {
        wrt_issue[beat*BEAT_W+:`RK_PAYLOAD_W], wrt_issue[beat*BEAT_W+`RK_PAYLOAD_W+:`RK_SLOT_W]
      };
      assign source_slots[(SOURCE_DAT+SOURCE_BEAT_STRIDE*beat)*`RK_SLOT_W+:SOURCE_BEAT_STRIDE*`RK_SLOT_W] =
          {
        dat_issue[beat*BEAT_W+:`RK_PAYLOAD_W], dat_issue[beat*BEAT_W+`RK_PAYLOAD_W+:`RK_SLOT_W]
      };
    end
  endgenerate

  genvar out_slot;
  generate
    for (out_slot = 0; out_slot < `RK_SLOTS; out_slot = out_slot + 1) begin : g_flit_slot
      reg [`RK_SLOT_W-1:0] slot_data;
      integer source;
      always @(*) begin
        slot_data = {`RK_SLOT_W{1'b0}};
        for (source = 0; source < SOURCES; source = source + 1) begin
          slot_data = slot_data | ({`RK_SLOT_W{flit_source_reg[out_slot*SOURCES+source]}} &
              source_slots[source*`RK_SLOT_W+:`RK_SLOT_W]);
        end
      end
      assign m_flit_payload[out_slot*`RK_SLOT_W+:`RK_SLOT_W] = slot_data;
    end
  endgenerate

  assign m_flit_valid = flit_valid_reg;
  assign m_flit_kinds = flit_kinds_reg;

endmodule
