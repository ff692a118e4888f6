// MemReadData intake from the link and its delivery to the home
//
// Every MemRead owns a line slot in the answer RAM from the moment it is
// sent, so the link's DAT channel is always taken. A complete answer queues
// its tag, and the queue is delivered in arrival order as two MEM_READ data
// beats, which the recall path relies on when it counts answers.
`include "rk_defs.vh"

module rk_proxy_deliver #(
    parameter TAGS = `RK_PROXY_TAGS
) (
    input wire clk,
    input wire rst_n,
    input wire link_down,

    // Link DAT channel
    input  wire                        s_dat_valid,
    output wire                        s_dat_ready,
    input  wire [      `RK_SLOT_W-1:0] s_dat_header,
    input  wire [   `RK_PAYLOAD_W-1:0] s_dat_data,
    input  wire [`RK_SLOT_COUNT_W-1:0] s_dat_count,
    input  wire                        s_dat_last,

    // Tag table
    input  wire [                 TAGS-1:0] tag_busy,
    input  wire [                 TAGS-1:0] tag_sent,
    input  wire [                 TAGS-1:0] tag_answered,
    input  wire [TAGS*`RK_PROXY_KIND_W-1:0] tag_kind,
    input  wire [ TAGS*`RK_LINE_ADDR_W-1:0] tag_line,
    input  wire [   TAGS*`RK_FAB_TXN_W-1:0] tag_txn,
    output wire                             answer_valid,
    output wire [      `RK_PROXY_TAG_W-1:0] answer_tag,
    output wire                             free_valid,
    output wire [      `RK_PROXY_TAG_W-1:0] free_tag,

    // MEM_READ data to the fabric port
    output wire                            m_pdat_valid,
    input  wire                            m_pdat_ready,
    output wire [        `RK_FAB_OP_W-1:0] m_pdat_kind,
    output wire [       `RK_FAB_TXN_W-1:0] m_pdat_txn,
    output wire [     `RK_LINE_ADDR_W-1:0] m_pdat_line,
    output wire                            m_pdat_half,
    output wire [`RK_FAB_HALF_SECTORS-1:0] m_pdat_sectors,
    output wire [`RK_FAB_HALF_SECTORS-1:0] m_pdat_dirty,
    output wire [      `RK_FAB_DATA_W-1:0] m_pdat_data,

    // A last beat that completes an answer if its tag checks out
    output wire whole,

    // Counts for the recall path and the device flush
    output wire taken,
    output wire delivered,
    output wire evt_protocol_error
);

  localparam TAG_W = `RK_PROXY_TAG_W;
  localparam QUEUE_COUNT_W = $clog2(TAGS + 1);

  // Intake
  reg second_beat_reg;
  wire [`RK_TAG_W-1:0] beat_full_tag = s_dat_header[`RK_HDR_TAG];
  wire [TAG_W-1:0] beat_tag = beat_full_tag[TAG_W-1:0];
  wire beat_tag_high = |beat_full_tag[`RK_TAG_W-1:TAG_W];
  wire beat_opcode_ok = (s_dat_header[`RK_HDR_OPCODE] == `RK_OP_MEM_READ_DATA);
  wire             beat_tag_ok = !beat_tag_high && tag_busy[beat_tag] && tag_sent[beat_tag] &&
      !tag_answered[beat_tag] &&
      (tag_kind[beat_tag*`RK_PROXY_KIND_W+:`RK_PROXY_KIND_W] == `RK_PROXY_READ);
  wire beat_good = beat_opcode_ok && beat_tag_ok && (s_dat_count == `RK_SLOT_COUNT_W'd4);
  wire beat_take = s_dat_valid && s_dat_ready;
  wire beat_write = beat_take && beat_good;
  wire packet_done = beat_take && s_dat_last;

  assign s_dat_ready = 1'b1;

  wire unused_dat_fields = &{1'b0, s_dat_header[`RK_HDR_ZERO_HIGH], s_dat_header[`RK_HDR_LINE],
                             s_dat_header[`RK_HDR_PARTIAL], s_dat_header[`RK_HDR_ZERO_LOW],
                             s_dat_header[`RK_HDR_MASK], s_dat_header[`RK_HDR_ERR]};

  always @(posedge clk) begin
    if (!rst_n || link_down) begin
      second_beat_reg <= 1'b0;
    end else if (beat_take) begin
      second_beat_reg <= !s_dat_last;
    end
  end

  // An answer is good only if both beats were
  reg first_good_reg;

  always @(posedge clk) begin
    if (beat_take && !second_beat_reg) begin
      first_good_reg <= beat_good;
    end
  end

  wire answer_good = packet_done && beat_good && second_beat_reg && first_good_reg;

  assign whole = s_dat_valid && s_dat_last && beat_opcode_ok && !beat_tag_high &&
      (s_dat_count == `RK_SLOT_COUNT_W'd4) && second_beat_reg && first_good_reg;

  assign answer_valid = answer_good;
  assign answer_tag = beat_tag;
  assign taken = packet_done;
  assign evt_protocol_error = packet_done && !answer_good;

  // Answer RAM, one line slot per tag
  wire                      read_enable;
  wire [         TAG_W-1:0] read_tag;
  wire                      read_half;
  wire [`RK_FAB_DATA_W-1:0] read_data;

  rk_ram_1r1w #(
      .WIDTH(`RK_FAB_DATA_W),
      .DEPTH(2 * TAGS)
  ) u_answer_ram (
      .clk    (clk),
      .wr_en  (beat_write),
      .wr_addr({beat_tag, second_beat_reg}),
      .wr_data(s_dat_data),
      .rd_en  (read_enable),
      .rd_addr({read_tag, read_half}),
      .rd_data(read_data)
  );

  // Delivery queue
  wire                     queue_valid;
  wire                     queue_pop;
  wire                     queue_ready_unused;
  wire [QUEUE_COUNT_W-1:0] queue_count_unused;

  rk_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(TAGS)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(answer_good),
      .s_ready(queue_ready_unused),
      .s_data (beat_tag),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data (read_tag),
      .count  (queue_count_unused)
  );

  // Read stage
  reg              half_reg;
  reg              stage_valid_reg;
  reg              stage_half_reg;
  reg  [TAG_W-1:0] stage_tag_reg;
  wire             out_load;

  assign read_half   = half_reg;
  assign read_enable = queue_valid && (!stage_valid_reg || out_load);
  assign queue_pop   = read_enable && half_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      half_reg <= 1'b0;
      stage_valid_reg <= 1'b0;
    end else begin
      if (read_enable) begin
        half_reg <= !half_reg;
      end
      if (read_enable) begin
        stage_valid_reg <= 1'b1;
      end else if (out_load) begin
        stage_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (read_enable) begin
      stage_tag_reg  <= read_tag;
      stage_half_reg <= half_reg;
    end
  end

  // Output beat
  reg                       out_valid_reg;
  reg                       out_half_reg;
  reg  [         TAG_W-1:0] out_tag_reg;
  reg  [`RK_FAB_DATA_W-1:0] out_data_reg;
  wire                      out_take = out_valid_reg && m_pdat_ready;

  assign out_load = stage_valid_reg && (!out_valid_reg || out_take);

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else if (out_load) begin
      out_valid_reg <= 1'b1;
    end else if (out_take) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (out_load) begin
      out_half_reg <= stage_half_reg;
      out_tag_reg  <= stage_tag_reg;
      out_data_reg <= read_data;
    end
  end

  assign m_pdat_valid = out_valid_reg;
  assign m_pdat_kind = `RK_FAB_DAT_MEM_READ;
  assign m_pdat_txn = tag_txn[out_tag_reg*`RK_FAB_TXN_W+:`RK_FAB_TXN_W];
  assign m_pdat_line = tag_line[out_tag_reg*`RK_LINE_ADDR_W+:`RK_LINE_ADDR_W];
  assign m_pdat_half = out_half_reg;
  assign m_pdat_sectors = {`RK_FAB_HALF_SECTORS{1'b1}};
  assign m_pdat_dirty = {`RK_FAB_HALF_SECTORS{1'b0}};
  assign m_pdat_data = out_data_reg;

  assign delivered = out_take && out_half_reg;
  assign free_valid = delivered;
  assign free_tag = out_tag_reg;

endmodule
