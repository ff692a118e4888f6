// R channel: ready queue, burst fields, beat generation and output queue
//
// Dispatched read waiters leave the ready queue in order, fetch their burst
// fields from the read payload RAM and wait in a short burst queue. The beat
// generator works on the head burst, one beat per cycle, reading the four
// sector banks of the beat's half-line and keeping only the burst's byte
// lanes. Beats are issued only against free places in the output queue, so
// R back-pressure never stalls a bank read in flight.
`include "rk_defs.vh"

module rk_distributor_read #(
    parameter MSHRS = `RK_MSHRS,
    parameter WAITERS = `RK_WAITERS,
    parameter AXI_ID_W = `RK_AXI_ID_W
) (
    input  wire                                clk,
    input  wire                                rst_n,
    // Dispatched waiters, from attach or promotion and from the walker
    input  wire                                push_valid,
    input  wire [         $clog2(WAITERS)-1:0] push_waiter,
    input  wire                                check_valid,
    input  wire [         $clog2(WAITERS)-1:0] check_waiter,
    // Burst fields at attach
    input  wire                                attach_valid,
    input  wire [         $clog2(WAITERS)-1:0] attach_waiter,
    input  wire [                AXI_ID_W-1:0] attach_id,
    input  wire [           $clog2(MSHRS)-1:0] attach_mshr,
    input  wire [              `RK_MASK_W-1:0] attach_sectors,
    input  wire [       `RK_LINE_OFFSET_W-1:0] attach_addr,
    input  wire [           `RK_AXI_LEN_W-1:0] attach_len,
    input  wire [          `RK_AXI_SIZE_W-1:0] attach_size,
    input  wire [         `RK_AXI_BURST_W-1:0] attach_burst,
    input  wire                                attach_error,
    // Failed sectors of the fetched waiter's MSHR
    output wire [           $clog2(MSHRS)-1:0] query_mshr,
    input  wire [              `RK_MASK_W-1:0] query_errored,
    // Sector banks
    output wire [             `RK_SECTORS-1:0] bank_read_enable,
    output wire [           $clog2(MSHRS)-1:0] bank_read_mshr,
    input  wire [`RK_SECTORS*`RK_SECTOR_W-1:0] bank_read_data,
    // R channel
    output wire [                AXI_ID_W-1:0] s_axi_rid,
    output wire [          `RK_AXI_DATA_W-1:0] s_axi_rdata,
    output wire [          `RK_AXI_RESP_W-1:0] s_axi_rresp,
    output wire                                s_axi_rlast,
    output wire                                s_axi_rvalid,
    input  wire                                s_axi_rready,
    // Last beat taken
    output wire                                serve_valid,
    output wire [         $clog2(WAITERS)-1:0] serve_waiter,
    output wire [           $clog2(MSHRS)-1:0] serve_mshr,
    output wire                                serve_counted
);

  localparam WAITER_W = $clog2(WAITERS);
  localparam ID_W = AXI_ID_W;
  localparam MSHR_W = $clog2(MSHRS);
  localparam MASK_W = `RK_MASK_W;
  localparam ADDR_W = `RK_LINE_OFFSET_W;
  localparam LEN_W = `RK_AXI_LEN_W;
  localparam SIZE_W = `RK_AXI_SIZE_W;
  localparam BURST_W = `RK_AXI_BURST_W;
  localparam RESP_W = `RK_AXI_RESP_W;
  localparam DATA_W = `RK_AXI_DATA_W;
  localparam LANES = `RK_AXI_STRB_W;
  localparam LANE_W = $clog2(LANES);
  localparam SECTOR_W = `RK_SECTOR_W;
  localparam SECTOR_BYTES = `RK_SECTOR_BYTES;
  localparam HALF_SECTORS = `RK_SECTORS / 2;
  localparam PAYLOAD_W = ID_W + MSHR_W + MASK_W + ADDR_W + LEN_W + SIZE_W + BURST_W + 1;
  localparam BURST_ENTRY_W = WAITER_W + ID_W + MSHR_W + ADDR_W + LEN_W + SIZE_W + BURST_W + 2;
  localparam BURST_DEPTH = 4;
  localparam BURST_COUNT_W = $clog2(BURST_DEPTH + 1);
  localparam OUT_W = ID_W + DATA_W + RESP_W + 1 + WAITER_W + MSHR_W + 1;
  localparam OUT_DEPTH = 4;
  localparam OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam [BURST_COUNT_W:0] BURST_LIMIT = BURST_DEPTH;
  localparam [OUT_COUNT_W:0] OUT_LIMIT = OUT_DEPTH;

  // Dispatch registers, which keep the list decisions off the queue counters
  reg                push_valid_reg;
  reg [WAITER_W-1:0] push_waiter_reg;
  reg                check_valid_reg;
  reg [WAITER_W-1:0] check_waiter_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      push_valid_reg  <= 1'b0;
      check_valid_reg <= 1'b0;
    end else begin
      push_valid_reg  <= push_valid;
      check_valid_reg <= check_valid;
    end
  end

  always @(posedge clk) begin
    if (push_valid) begin
      push_waiter_reg <= push_waiter;
    end
    if (check_valid) begin
      check_waiter_reg <= check_waiter;
    end
  end

  // Ready queue in two banks, written and read in turn, so that two waiters
  // can enter in one cycle and leave in dispatch order
  wire                         queue_valid;
  wire                         queue_pop;
  wire [         WAITER_W-1:0] queue_waiter;
  wire                         queue_ready;
  wire [$clog2(WAITERS+1)-1:0] queue_count;

  rk_fifo_ram_pair #(
      .WIDTH(WAITER_W),
      .DEPTH(WAITERS)
  ) u_ready (
      .clk         (clk),
      .rst_n       (rst_n),
      .first_valid (push_valid_reg),
      .first_data  (push_waiter_reg),
      .second_valid(check_valid_reg),
      .second_data (check_waiter_reg),
      .s_ready     (queue_ready),
      .m_valid     (queue_valid),
      .m_ready     (queue_pop),
      .m_data      (queue_waiter),
      .count       (queue_count)
  );

  // Burst fields
  wire [    PAYLOAD_W-1:0] payload;
  wire [         ID_W-1:0] payload_id;
  wire [       MSHR_W-1:0] payload_mshr;
  wire [       MASK_W-1:0] payload_sectors;
  wire [       ADDR_W-1:0] payload_addr;
  wire [        LEN_W-1:0] payload_len;
  wire [       SIZE_W-1:0] payload_size;
  wire [      BURST_W-1:0] payload_burst;
  wire                     payload_error;
  wire                     payload_failed;
  reg                      fetch_valid_reg;
  reg  [     WAITER_W-1:0] fetch_waiter_reg;
  wire [BURST_COUNT_W-1:0] burst_count;

  assign queue_pop = queue_valid &&
      ({1'b0, burst_count} + {{BURST_COUNT_W{1'b0}}, fetch_valid_reg} < BURST_LIMIT);

  rk_ram_1r1w #(
      .WIDTH(PAYLOAD_W),
      .DEPTH(WAITERS)
  ) u_payload (
      .clk(clk),
      .wr_en(attach_valid),
      .wr_addr(attach_waiter),
      .wr_data({
        attach_id,
        attach_mshr,
        attach_sectors,
        attach_addr,
        attach_len,
        attach_size,
        attach_burst,
        attach_error
      }),
      .rd_en(queue_pop),
      .rd_addr(queue_waiter),
      .rd_data(payload)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid_reg <= 1'b0;
    end else begin
      fetch_valid_reg <= queue_pop;
    end
  end

  always @(posedge clk) begin
    if (queue_pop) begin
      fetch_waiter_reg <= queue_waiter;
    end
  end

  assign {payload_id, payload_mshr, payload_sectors, payload_addr, payload_len, payload_size,
      payload_burst, payload_error} = payload;
  assign query_mshr = payload_mshr;
  assign payload_failed = payload_error || ((payload_sectors & query_errored) != {MASK_W{1'b0}});

  // Burst queue
  wire                burst_valid;
  wire                burst_pop;
  wire [WAITER_W-1:0] burst_waiter;
  wire [    ID_W-1:0] burst_id;
  wire [  MSHR_W-1:0] burst_mshr;
  wire [  ADDR_W-1:0] burst_addr;
  wire [   LEN_W-1:0] burst_len;
  wire [  SIZE_W-1:0] burst_size;
  wire [ BURST_W-1:0] burst_type;
  wire                burst_failed;
  wire                burst_counted;
  wire                burst_ready;

  rk_fifo #(
      .WIDTH(BURST_ENTRY_W),
      .DEPTH(BURST_DEPTH)
  ) u_bursts (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(fetch_valid_reg),
      .s_ready(burst_ready),
      .s_data({
        fetch_waiter_reg,
        payload_id,
        payload_mshr,
        payload_addr,
        payload_len,
        payload_size,
        payload_burst,
        payload_failed,
        !payload_error
      }),
      .m_valid(burst_valid),
      .m_ready(burst_pop),
      .m_data({
        burst_waiter,
        burst_id,
        burst_mshr,
        burst_addr,
        burst_len,
        burst_size,
        burst_type,
        burst_failed,
        burst_counted
      }),
      .count(burst_count)
  );

  // Beat generation
  reg                    active_reg;
  reg  [     ADDR_W-1:0] next_addr_reg;
  reg  [      LEN_W-1:0] left_reg;
  reg                    out_pending_reg;
  wire [OUT_COUNT_W-1:0] out_count;
  wire [     ADDR_W-1:0] beat_addr;
  wire [      LEN_W-1:0] beat_left;
  wire                   beat_issue;
  wire                   beat_last;
  wire [     ADDR_W-1:0] size_mask;
  wire [     ADDR_W-1:0] aligned_addr;
  wire [     ADDR_W-1:0] incremented_addr;
  wire [        LEN_W:0] burst_beats;
  wire [     ADDR_W-1:0] wrap_bytes;
  wire [     ADDR_W-1:0] wrap_mask;
  wire [     ADDR_W-1:0] following_addr;
  wire [     LANE_W-1:0] lane_first;
  wire [     LANE_W-1:0] lane_final;
  wire [      LANES-1:0] beat_lanes;

  assign beat_addr = active_reg ? next_addr_reg : burst_addr;
  assign beat_left = active_reg ? left_reg : burst_len;
  assign beat_last = (beat_left == {LEN_W{1'b0}});
  assign beat_issue = burst_valid &&
      ({1'b0, out_count} + {{OUT_COUNT_W{1'b0}}, out_pending_reg} < OUT_LIMIT);
  assign burst_pop = beat_issue && beat_last;

  // Address of the following beat, within the line
  assign size_mask = ({{(ADDR_W - 1) {1'b0}}, 1'b1} << burst_size) - 1'b1;
  assign aligned_addr = beat_addr & ~size_mask;
  assign incremented_addr = aligned_addr + size_mask + 1'b1;
  // A wrap of the whole line gives a zero byte count here and a full mask
  assign burst_beats = {1'b0, burst_len} + 1'b1;
  assign wrap_bytes = burst_beats[ADDR_W-1:0] << burst_size;
  assign wrap_mask = wrap_bytes - 1'b1;
  assign following_addr = (burst_type == `RK_AXI_BURST_WRAP) ?
      ((beat_addr & ~wrap_mask) | (incremented_addr & wrap_mask)) : incremented_addr;

  // Byte lanes from the address up to the end of its size container
  assign lane_first = beat_addr[LANE_W-1:0];
  assign lane_final = beat_addr[LANE_W-1:0] | size_mask[LANE_W-1:0];
  assign beat_lanes = ({LANES{1'b1}} << lane_first) & ({LANES{1'b1}} >> (~lane_final));

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg      <= 1'b0;
      out_pending_reg <= 1'b0;
    end else begin
      out_pending_reg <= beat_issue;
      if (beat_issue) begin
        active_reg <= !beat_last;
      end
    end
  end

  always @(posedge clk) begin
    if (beat_issue) begin
      next_addr_reg <= following_addr;
      left_reg      <= beat_left - 1'b1;
    end
  end

  // Bank reads of the beat's half-line
  wire beat_half;

  assign beat_half = beat_addr[ADDR_W-1];
  assign bank_read_enable = (beat_issue && !burst_failed) ?
      (beat_half ? {{HALF_SECTORS{1'b1}}, {HALF_SECTORS{1'b0}}} :
                   {{HALF_SECTORS{1'b0}}, {HALF_SECTORS{1'b1}}}) : {`RK_SECTORS{1'b0}};
  assign bank_read_mshr = burst_mshr;

  // Beat assembly
  reg                 data_half_reg;
  reg  [   LANES-1:0] data_lanes_reg;
  reg  [    ID_W-1:0] data_id_reg;
  reg                 data_failed_reg;
  reg                 data_last_reg;
  reg  [WAITER_W-1:0] data_waiter_reg;
  reg  [  MSHR_W-1:0] data_mshr_reg;
  reg                 data_counted_reg;
  wire [  DATA_W-1:0] beat_data;
  wire [  RESP_W-1:0] beat_resp;

  always @(posedge clk) begin
    if (beat_issue) begin
      data_half_reg    <= beat_half;
      data_lanes_reg   <= burst_failed ? {LANES{1'b0}} : beat_lanes;
      data_id_reg      <= burst_id;
      data_failed_reg  <= burst_failed;
      data_last_reg    <= beat_last;
      data_waiter_reg  <= burst_waiter;
      data_mshr_reg    <= burst_mshr;
      data_counted_reg <= burst_counted;
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam GROUP = lane / SECTOR_BYTES;
      localparam BYTE = lane % SECTOR_BYTES;
      wire [7:0] low_half = bank_read_data[GROUP*SECTOR_W+BYTE*8+:8];
      wire [7:0] high_half = bank_read_data[(GROUP+HALF_SECTORS)*SECTOR_W+BYTE*8+:8];

      assign beat_data[lane*8+:8] = data_lanes_reg[lane] ? (data_half_reg ? high_half : low_half) :
          8'h00;
    end
  endgenerate

  assign beat_resp = data_failed_reg ? `RK_AXI_RESP_SLVERR : `RK_AXI_RESP_OKAY;

  // Output queue
  wire                out_valid;
  wire                out_ready;
  wire                out_last;
  wire [WAITER_W-1:0] out_waiter;
  wire [  MSHR_W-1:0] out_mshr;
  wire                out_counted;

  rk_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(out_pending_reg),
      .s_ready(out_ready),
      .s_data({
        data_id_reg,
        beat_data,
        beat_resp,
        data_last_reg,
        data_waiter_reg,
        data_mshr_reg,
        data_counted_reg
      }),
      .m_valid(out_valid),
      .m_ready(s_axi_rready),
      .m_data({s_axi_rid, s_axi_rdata, s_axi_rresp, out_last, out_waiter, out_mshr, out_counted}),
      .count(out_count)
  );

  assign s_axi_rvalid  = out_valid;
  assign s_axi_rlast   = out_last;
  assign serve_valid   = out_valid && s_axi_rready && out_last;
  assign serve_waiter  = out_waiter;
  assign serve_mshr    = out_mshr;
  assign serve_counted = out_counted;

  // Checked by the bound checker
  wire unused_ready = &{1'b0, queue_ready, queue_count, burst_ready, out_ready};

  // Only valid wrap bursts use the beat count, and they have at most 16 beats
  wire unused_beats = &{1'b0, burst_beats[LEN_W:ADDR_W]};

endmodule
