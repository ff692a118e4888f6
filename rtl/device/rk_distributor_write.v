// B channel: ready queue, write payload and the B register
`include "rk_defs.vh"

module rk_distributor_write #(
    parameter MSHRS = `RK_MSHRS,
    parameter WAITERS = `RK_WAITERS,
    parameter AXI_ID_W = `RK_AXI_ID_W
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // Dispatched waiters
    input  wire                       push_valid,
    input  wire [$clog2(WAITERS)-1:0] push_waiter,
    // Write fields at attach
    input  wire                       attach_valid,
    input  wire [$clog2(WAITERS)-1:0] attach_waiter,
    input  wire [       AXI_ID_W-1:0] attach_id,
    input  wire [  $clog2(MSHRS)-1:0] attach_mshr,
    input  wire                       attach_error,
    // Failed sectors of the fetched waiter's MSHR
    output wire [  $clog2(MSHRS)-1:0] query_mshr,
    input  wire [     `RK_MASK_W-1:0] query_errored,
    // B channel
    output wire [       AXI_ID_W-1:0] s_axi_bid,
    output wire [ `RK_AXI_RESP_W-1:0] s_axi_bresp,
    output wire                       s_axi_bvalid,
    input  wire                       s_axi_bready,
    // Response taken
    output wire                       serve_valid,
    output wire [$clog2(WAITERS)-1:0] serve_waiter,
    output wire [  $clog2(MSHRS)-1:0] serve_mshr,
    output wire                       serve_counted
);

  localparam WAITER_W = $clog2(WAITERS);
  localparam ID_W = AXI_ID_W;
  localparam MSHR_W = $clog2(MSHRS);
  localparam MASK_W = `RK_MASK_W;
  localparam RESP_W = `RK_AXI_RESP_W;
  localparam PAYLOAD_W = ID_W + MSHR_W + 1;
  localparam ENTRY_W = WAITER_W + ID_W + MSHR_W + RESP_W + 1;
  localparam ENTRY_DEPTH = 4;
  localparam ENTRY_COUNT_W = $clog2(ENTRY_DEPTH + 1);
  localparam [ENTRY_COUNT_W:0] ENTRY_LIMIT = ENTRY_DEPTH;

  // Dispatch register, which keeps the list decisions off the queue counters
  reg                push_valid_reg;
  reg [WAITER_W-1:0] push_waiter_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      push_valid_reg <= 1'b0;
    end else begin
      push_valid_reg <= push_valid;
    end
  end

  always @(posedge clk) begin
    if (push_valid) begin
      push_waiter_reg <= push_waiter;
    end
  end

  // Ready queue, sized for every waiter so a dispatch never waits
  wire                         queue_valid;
  wire                         queue_pop;
  wire [         WAITER_W-1:0] queue_waiter;
  wire [$clog2(WAITERS+1)-1:0] queue_count;
  wire                         queue_ready;

  rk_fifo_ram #(
      .WIDTH(WAITER_W),
      .DEPTH(WAITERS)
  ) u_ready (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push_valid_reg),
      .s_ready(queue_ready),
      .s_data (push_waiter_reg),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data (queue_waiter),
      .count  (queue_count)
  );

  // Write payload
  wire [    PAYLOAD_W-1:0] payload;
  wire [         ID_W-1:0] payload_id;
  wire [       MSHR_W-1:0] payload_mshr;
  wire                     payload_error;
  wire                     payload_failed;
  reg                      fetch_valid_reg;
  reg  [     WAITER_W-1:0] fetch_waiter_reg;
  wire [ENTRY_COUNT_W-1:0] entry_count;

  assign queue_pop = queue_valid &&
      ({1'b0, entry_count} + {{ENTRY_COUNT_W{1'b0}}, fetch_valid_reg} < ENTRY_LIMIT);

  rk_ram_1r1w #(
      .WIDTH(PAYLOAD_W),
      .DEPTH(WAITERS)
  ) u_payload (
      .clk    (clk),
      .wr_en  (attach_valid),
      .wr_addr(attach_waiter),
      .wr_data({attach_id, attach_mshr, attach_error}),
      .rd_en  (queue_pop),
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

  assign {payload_id, payload_mshr, payload_error} = payload;
  assign query_mshr = payload_mshr;
  assign payload_failed = payload_error || (query_errored != {MASK_W{1'b0}});

  // Response queue
  wire                entry_valid;
  wire                entry_pop;
  wire                entry_ready;
  wire [WAITER_W-1:0] entry_waiter;
  wire [    ID_W-1:0] entry_id;
  wire [  MSHR_W-1:0] entry_mshr;
  wire [  RESP_W-1:0] entry_resp;
  wire                entry_counted;

  rk_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(ENTRY_DEPTH)
  ) u_entries (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(fetch_valid_reg),
      .s_ready(entry_ready),
      .s_data({
        fetch_waiter_reg,
        payload_id,
        payload_mshr,
        payload_failed ? `RK_AXI_RESP_SLVERR : `RK_AXI_RESP_OKAY,
        !payload_error
      }),
      .m_valid(entry_valid),
      .m_ready(entry_pop),
      .m_data({entry_waiter, entry_id, entry_mshr, entry_resp, entry_counted}),
      .count(entry_count)
  );

  // B register
  reg                bvalid_reg;
  reg [    ID_W-1:0] bid_reg;
  reg [  RESP_W-1:0] bresp_reg;
  reg [WAITER_W-1:0] waiter_reg;
  reg [  MSHR_W-1:0] mshr_reg;
  reg                counted_reg;

  assign entry_pop = entry_valid && (!bvalid_reg || s_axi_bready);

  always @(posedge clk) begin
    if (!rst_n) begin
      bvalid_reg <= 1'b0;
    end else if (entry_pop) begin
      bvalid_reg <= 1'b1;
    end else if (s_axi_bready) begin
      bvalid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (entry_pop) begin
      bid_reg     <= entry_id;
      bresp_reg   <= entry_resp;
      waiter_reg  <= entry_waiter;
      mshr_reg    <= entry_mshr;
      counted_reg <= entry_counted;
    end
  end

  assign s_axi_bvalid  = bvalid_reg;
  assign s_axi_bid     = bid_reg;
  assign s_axi_bresp   = bresp_reg;
  assign serve_valid   = bvalid_reg && s_axi_bready;
  assign serve_waiter  = waiter_reg;
  assign serve_mshr    = mshr_reg;
  assign serve_counted = counted_reg;

  // Checked by the bound checker
  wire unused_ready = &{1'b0, queue_ready, queue_count, entry_ready};

endmodule
