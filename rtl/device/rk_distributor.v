// Response distributor: the answer side of the GPU port
//
// ReadData sectors are written into a per-MSHR line slot, and ReadError,
// WriteDone and abort mark the MSHR's sectors as answered. Waiters attached
// by the coalescer become ready as their answers land and leave in per-ID
// order, reads as R bursts at one beat per cycle and writes as B responses.
// Every served waiter is reported back so the coalescer can free its slot.
`include "rk_defs.vh"

module rk_distributor #(
    parameter MSHRS = `RK_MSHRS,
    parameter WAITERS = `RK_WAITERS,
    parameter AXI_ID_W = `RK_AXI_ID_W
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // GPU AXI4 slave, R and B
    output wire [         AXI_ID_W-1:0] s_axi_rid,
    output wire [   `RK_AXI_DATA_W-1:0] s_axi_rdata,
    output wire [   `RK_AXI_RESP_W-1:0] s_axi_rresp,
    output wire                         s_axi_rlast,
    output wire                         s_axi_rvalid,
    input  wire                         s_axi_rready,
    output wire [         AXI_ID_W-1:0] s_axi_bid,
    output wire [   `RK_AXI_RESP_W-1:0] s_axi_bresp,
    output wire                         s_axi_bvalid,
    input  wire                         s_axi_bready,
    // ReadData in
    input  wire                         s_dat_valid,
    output wire                         s_dat_ready,
    input  wire [       `RK_SLOT_W-1:0] s_dat_header,
    input  wire [    `RK_PAYLOAD_W-1:0] s_dat_data,
    input  wire [ `RK_SLOT_COUNT_W-1:0] s_dat_count,
    input  wire                         s_dat_last,
    // ReadError and WriteDone in
    input  wire                         s_rsp_valid,
    output wire                         s_rsp_ready,
    input  wire [       `RK_SLOT_W-1:0] s_rsp_header,
    // Link state
    input  wire                         link_up,
    input  wire                         link_down,
    // Waiters from the coalescer
    input  wire                         wt_valid,
    input  wire [  $clog2(WAITERS)-1:0] wt_waiter,
    input  wire                         wt_write,
    input  wire [    $clog2(MSHRS)-1:0] wt_mshr,
    input  wire [         AXI_ID_W-1:0] wt_id,
    input  wire [       `RK_MASK_W-1:0] wt_sectors,
    input  wire [`RK_LINE_OFFSET_W-1:0] wt_addr,
    input  wire [    `RK_AXI_LEN_W-1:0] wt_len,
    input  wire [   `RK_AXI_SIZE_W-1:0] wt_size,
    input  wire [  `RK_AXI_BURST_W-1:0] wt_burst,
    input  wire                         wt_error,
    input  wire                         abort_valid,
    input  wire [    $clog2(MSHRS)-1:0] abort_mshr,
    // Answers and served waiters to the coalescer
    output wire                         ans_valid,
    output wire [    $clog2(MSHRS)-1:0] ans_mshr,
    output wire [       `RK_MASK_W-1:0] ans_mask,
    output wire                         ans_error,
    output wire                         err_valid,
    output wire [    $clog2(MSHRS)-1:0] err_mshr,
    output wire [       `RK_MASK_W-1:0] err_mask,
    output wire                         wdone_valid,
    output wire [    $clog2(MSHRS)-1:0] wdone_mshr,
    output wire                         wdone_error,
    output wire                         srv_read_valid,
    output wire [  $clog2(WAITERS)-1:0] srv_read_waiter,
    output wire [    $clog2(MSHRS)-1:0] srv_read_mshr,
    output wire                         srv_write_valid,
    output wire [  $clog2(WAITERS)-1:0] srv_write_waiter,
    output wire [    $clog2(MSHRS)-1:0] srv_write_mshr
);

  localparam WAITER_W = $clog2(WAITERS);
  localparam MSHR_W = $clog2(MSHRS);
  localparam MASK_W = `RK_MASK_W;
  localparam SECTORS = `RK_SECTORS;
  localparam SECTOR_W = `RK_SECTOR_W;
  localparam ID_W = AXI_ID_W;
  localparam ADDR_W = `RK_LINE_OFFSET_W;
  localparam LEN_W = `RK_AXI_LEN_W;
  localparam SIZE_W = `RK_AXI_SIZE_W;
  localparam BURST_W = `RK_AXI_BURST_W;

  // Buffer to arrival state
  wire                        beat_valid;
  wire [          MSHR_W-1:0] beat_mshr;
  wire [          MASK_W-1:0] beat_sectors;
  wire [          MASK_W-1:0] beat_mask;
  wire                        beat_error;
  wire                        beat_last;
  wire [         SECTORS-1:0] bank_read_enable;
  wire [          MSHR_W-1:0] bank_read_mshr;
  wire [SECTORS*SECTOR_W-1:0] bank_read_data;

  // Arrival state lookups and walks
  wire [          MASK_W-1:0] attach_arrived;
  wire                        walk_valid;
  wire [          MSHR_W-1:0] walk_mshr;
  wire                        walk_ready;
  wire                        lane_valid;
  wire [          MSHR_W-1:0] lane_mshr;
  wire                        lane_complete;
  wire                        lane_ready;
  wire [          MSHR_W-1:0] check_mshr;
  wire [          MASK_W-1:0] check_arrived;
  wire [          MSHR_W-1:0] read_query_mshr;
  wire [          MASK_W-1:0] read_query_errored;
  wire [          MSHR_W-1:0] write_query_mshr;
  wire [          MASK_W-1:0] write_query_errored;

  // Dispatch and service
  wire                        read_push_valid;
  wire [        WAITER_W-1:0] read_push_waiter;
  wire                        read_check_valid;
  wire [        WAITER_W-1:0] read_check_waiter;
  wire                        write_push_valid;
  wire [        WAITER_W-1:0] write_push_waiter;
  wire                        read_serve_valid;
  wire [        WAITER_W-1:0] read_serve_waiter;
  wire [          MSHR_W-1:0] read_serve_mshr;
  wire                        read_serve_counted;
  wire                        write_serve_valid;
  wire [        WAITER_W-1:0] write_serve_waiter;
  wire [          MSHR_W-1:0] write_serve_mshr;
  wire                        write_serve_counted;

  // Attach and abort stage
  //
  // The waiter fields fan out to every list and table decoder, so we take
  // them from flops. Delaying an attach by a cycle is safe, because it then
  // only sees a newer arrived mask, and an answer never comes this soon.
  reg                         attach_valid_reg;
  reg  [        WAITER_W-1:0] attach_waiter_reg;
  reg                         attach_write_reg;
  reg  [          MSHR_W-1:0] attach_mshr_reg;
  reg  [            ID_W-1:0] attach_id_reg;
  reg  [          MASK_W-1:0] attach_sectors_reg;
  reg  [          ADDR_W-1:0] attach_addr_reg;
  reg  [           LEN_W-1:0] attach_len_reg;
  reg  [          SIZE_W-1:0] attach_size_reg;
  reg  [         BURST_W-1:0] attach_burst_reg;
  reg                         attach_error_reg;
  reg                         abort_valid_reg;
  reg  [          MSHR_W-1:0] abort_mshr_reg;

  // Every field that the read and write units store drives all tiles of
  // their waiter RAMs, so those units take their own copies of the stage,
  // and the order unit its own MSHR number for its 256-row decoders.
  (* keep *)reg  [          MSHR_W-1:0] attach_order_mshr_reg;
  reg                         attach_read_valid_reg;
  (* keep *)reg  [        WAITER_W-1:0] attach_read_waiter_reg;
  (* keep *)reg  [            ID_W-1:0] attach_read_id_reg;
  (* keep *)reg  [          MSHR_W-1:0] attach_read_mshr_reg;
  (* keep *)reg  [          MASK_W-1:0] attach_read_sectors_reg;
  (* keep *)reg                         attach_read_error_reg;
  reg                         attach_write_valid_reg;
  (* keep *)reg  [        WAITER_W-1:0] attach_write_waiter_reg;
  (* keep *)reg  [            ID_W-1:0] attach_write_id_reg;
  (* keep *)reg  [          MSHR_W-1:0] attach_write_mshr_reg;
  (* keep *)reg                         attach_write_error_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      attach_valid_reg       <= 1'b0;
      attach_read_valid_reg  <= 1'b0;
      attach_write_valid_reg <= 1'b0;
      abort_valid_reg        <= 1'b0;
    end else begin
      attach_valid_reg       <= wt_valid;
      attach_read_valid_reg  <= wt_valid && !wt_write;
      attach_write_valid_reg <= wt_valid && wt_write;
      abort_valid_reg        <= abort_valid;
    end
  end

  always @(posedge clk) begin
    if (wt_valid) begin
      attach_waiter_reg     <= wt_waiter;
      attach_write_reg      <= wt_write;
      attach_mshr_reg       <= wt_mshr;
      attach_id_reg         <= wt_id;
      attach_sectors_reg    <= wt_sectors;
      attach_addr_reg       <= wt_addr;
      attach_len_reg        <= wt_len;
      attach_size_reg       <= wt_size;
      attach_burst_reg      <= wt_burst;
      attach_error_reg      <= wt_error;
      attach_order_mshr_reg <= wt_mshr;
    end
    if (abort_valid) begin
      abort_mshr_reg <= abort_mshr;
    end
  end

  // Unit copies
  always @(posedge clk) begin
    if (wt_valid) begin
      attach_read_waiter_reg  <= wt_waiter;
      attach_read_id_reg      <= wt_id;
      attach_read_mshr_reg    <= wt_mshr;
      attach_read_sectors_reg <= wt_sectors;
      attach_read_error_reg   <= wt_error;
      attach_write_waiter_reg <= wt_waiter;
      attach_write_id_reg     <= wt_id;
      attach_write_mshr_reg   <= wt_mshr;
      attach_write_error_reg  <= wt_error;
    end
  end

  rk_distributor_buffer #(
      .MSHRS(MSHRS)
  ) u_buffer (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_up     (link_up),
      .link_down   (link_down),
      .s_dat_valid (s_dat_valid),
      .s_dat_ready (s_dat_ready),
      .s_dat_header(s_dat_header),
      .s_dat_data  (s_dat_data),
      .s_dat_count (s_dat_count),
      .s_dat_last  (s_dat_last),
      .beat_valid  (beat_valid),
      .beat_mshr   (beat_mshr),
      .beat_sectors(beat_sectors),
      .beat_mask   (beat_mask),
      .beat_error  (beat_error),
      .beat_last   (beat_last),
      .read_enable (bank_read_enable),
      .read_mshr   (bank_read_mshr),
      .read_data   (bank_read_data)
  );

  rk_distributor_arrival #(
      .MSHRS  (MSHRS),
      .WAITERS(WAITERS)
  ) u_arrival (
      .clk                (clk),
      .rst_n              (rst_n),
      .beat_valid         (beat_valid),
      .beat_mshr          (beat_mshr),
      .beat_sectors       (beat_sectors),
      .beat_mask          (beat_mask),
      .beat_error         (beat_error),
      .beat_last          (beat_last),
      .s_rsp_valid        (s_rsp_valid),
      .s_rsp_ready        (s_rsp_ready),
      .s_rsp_header       (s_rsp_header),
      .abort_valid        (abort_valid_reg),
      .abort_mshr         (abort_mshr_reg),
      .ans_valid          (ans_valid),
      .ans_mshr           (ans_mshr),
      .ans_mask           (ans_mask),
      .ans_error          (ans_error),
      .err_valid          (err_valid),
      .err_mshr           (err_mshr),
      .err_mask           (err_mask),
      .wdone_valid        (wdone_valid),
      .wdone_mshr         (wdone_mshr),
      .wdone_error        (wdone_error),
      .lookup_mshr        (wt_mshr),
      .attach_valid       (attach_valid_reg && !attach_error_reg),
      .attach_mshr        (attach_mshr_reg),
      .attach_arrived     (attach_arrived),
      .serve_read_valid   (read_serve_valid && read_serve_counted),
      .serve_read_mshr    (read_serve_mshr),
      .serve_write_valid  (write_serve_valid && write_serve_counted),
      .serve_write_mshr   (write_serve_mshr),
      .walk_valid         (walk_valid),
      .walk_mshr          (walk_mshr),
      .walk_ready         (walk_ready),
      .lane_valid         (lane_valid),
      .lane_mshr          (lane_mshr),
      .lane_complete      (lane_complete),
      .lane_ready         (lane_ready),
      .check_mshr         (check_mshr),
      .check_arrived      (check_arrived),
      .read_query_mshr    (read_query_mshr),
      .read_query_errored (read_query_errored),
      .write_query_mshr   (write_query_mshr),
      .write_query_errored(write_query_errored)
  );

  rk_distributor_order #(
      .MSHRS(MSHRS),
      .WAITERS(WAITERS),
      .AXI_ID_W(AXI_ID_W)
  ) u_order (
      .clk              (clk),
      .rst_n            (rst_n),
      .wt_valid         (attach_valid_reg),
      .wt_waiter        (attach_waiter_reg),
      .wt_write         (attach_write_reg),
      .wt_mshr          (attach_order_mshr_reg),
      .wt_id            (attach_id_reg),
      .wt_sectors       (attach_sectors_reg),
      .wt_error         (attach_error_reg),
      .attach_arrived   (attach_arrived),
      .lookup_write     (wt_write),
      .lookup_id        (wt_id),
      .lookup_mshr      (wt_mshr),
      .lookup_sectors   (wt_sectors),
      .walk_valid       (walk_valid),
      .walk_mshr        (walk_mshr),
      .walk_ready       (walk_ready),
      .check_mshr       (check_mshr),
      .check_arrived    (check_arrived),
      .lane_valid       (lane_valid),
      .lane_mshr        (lane_mshr),
      .lane_complete    (lane_complete),
      .lane_ready       (lane_ready),
      .read_push_valid  (read_push_valid),
      .read_push_waiter (read_push_waiter),
      .read_check_valid (read_check_valid),
      .read_check_waiter(read_check_waiter),
      .write_push_valid (write_push_valid),
      .write_push_waiter(write_push_waiter)
  );

  rk_distributor_read #(
      .MSHRS(MSHRS),
      .WAITERS(WAITERS),
      .AXI_ID_W(AXI_ID_W)
  ) u_read (
      .clk             (clk),
      .rst_n           (rst_n),
      .push_valid      (read_push_valid),
      .push_waiter     (read_push_waiter),
      .check_valid     (read_check_valid),
      .check_waiter    (read_check_waiter),
      .attach_valid    (attach_read_valid_reg),
      .attach_waiter   (attach_read_waiter_reg),
      .attach_id       (attach_read_id_reg),
      .attach_mshr     (attach_read_mshr_reg),
      .attach_sectors  (attach_read_sectors_reg),
      .attach_addr     (attach_addr_reg),
      .attach_len      (attach_len_reg),
      .attach_size     (attach_size_reg),
      .attach_burst    (attach_burst_reg),
      .attach_error    (attach_read_error_reg),
      .query_mshr      (read_query_mshr),
      .query_errored   (read_query_errored),
      .bank_read_enable(bank_read_enable),
      .bank_read_mshr  (bank_read_mshr),
      .bank_read_data  (bank_read_data),
      .s_axi_rid       (s_axi_rid),
      .s_axi_rdata     (s_axi_rdata),
      .s_axi_rresp     (s_axi_rresp),
      .s_axi_rlast     (s_axi_rlast),
      .s_axi_rvalid    (s_axi_rvalid),
      .s_axi_rready    (s_axi_rready),
      .serve_valid     (read_serve_valid),
      .serve_waiter    (read_serve_waiter),
      .serve_mshr      (read_serve_mshr),
      .serve_counted   (read_serve_counted)
  );

  rk_distributor_write #(
      .MSHRS(MSHRS),
      .WAITERS(WAITERS),
      .AXI_ID_W(AXI_ID_W)
  ) u_write (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (write_push_valid),
      .push_waiter  (write_push_waiter),
      .attach_valid (attach_write_valid_reg),
      .attach_waiter(attach_write_waiter_reg),
      .attach_id    (attach_write_id_reg),
      .attach_mshr  (attach_write_mshr_reg),
      .attach_error (attach_write_error_reg),
      .query_mshr   (write_query_mshr),
      .query_errored(write_query_errored),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .serve_valid  (write_serve_valid),
      .serve_waiter (write_serve_waiter),
      .serve_mshr   (write_serve_mshr),
      .serve_counted(write_serve_counted)
  );

  // Served waiters
  //
  // A read and a write can be served in one cycle, and the coalescer takes
  // both. They are reported from flops, which keeps R and B ready off the
  // coalescer's free list and MSHR table.
  reg                srv_read_valid_reg;
  reg [WAITER_W-1:0] srv_read_waiter_reg;
  reg [  MSHR_W-1:0] srv_read_mshr_reg;
  reg                srv_write_valid_reg;
  reg [WAITER_W-1:0] srv_write_waiter_reg;
  reg [  MSHR_W-1:0] srv_write_mshr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      srv_read_valid_reg  <= 1'b0;
      srv_write_valid_reg <= 1'b0;
    end else begin
      srv_read_valid_reg  <= read_serve_valid;
      srv_write_valid_reg <= write_serve_valid;
    end
  end

  always @(posedge clk) begin
    srv_read_waiter_reg  <= read_serve_waiter;
    srv_read_mshr_reg    <= read_serve_mshr;
    srv_write_waiter_reg <= write_serve_waiter;
    srv_write_mshr_reg   <= write_serve_mshr;
  end

  assign srv_read_valid   = srv_read_valid_reg;
  assign srv_read_waiter  = srv_read_waiter_reg;
  assign srv_read_mshr    = srv_read_mshr_reg;
  assign srv_write_valid  = srv_write_valid_reg;
  assign srv_write_waiter = srv_write_waiter_reg;
  assign srv_write_mshr   = srv_write_mshr_reg;

endmodule
