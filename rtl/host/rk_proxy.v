// Device-range proxy and recall path
//
// The home's MemRd, MemClaim and MemWr each take a proxy tag and cross the
// link as MemRead, MemClaim or MemWrite under that tag. Write data is kept
// per tag until MemWriteDone, read answers land in a line slot per tag, so
// the link's answer channels never wait, and the home hears MemWrAccept as
// soon as a write's data is in. Recalls from the device and the
// device-range flush after a reset run in rk_host_recall.
`include "rk_defs.vh"

module rk_proxy #(
    parameter TAGS          = `RK_PROXY_TAGS,
    parameter WRITE_TAGS    = `RK_PROXY_WRITE_TAGS,
    parameter REQUEST_DEPTH = 16
) (
    input wire clk,
    input wire rst_n,
    input wire link_up,
    input wire link_down,

    // Home requests for GPU memory
    input  wire                       s_fab_req_valid,
    input  wire [   `RK_FAB_OP_W-1:0] s_fab_req_op,
    input  wire [  `RK_FAB_TXN_W-1:0] s_fab_req_txn,
    input  wire [`RK_LINE_ADDR_W-1:0] s_fab_req_line,
    input  wire [     `RK_MASK_W-1:0] s_fab_req_mask,
    output wire                       s_fab_req_credit,

    // MEM_WRITE data from the fabric port
    input  wire                      s_pwdat_valid,
    output wire                      s_pwdat_ready,
    input  wire [ `RK_FAB_TXN_W-1:0] s_pwdat_txn,
    input  wire                      s_pwdat_half,
    input  wire [`RK_FAB_DATA_W-1:0] s_pwdat_data,

    // Answers to the home through the fabric port
    output wire                       m_prsp_valid,
    input  wire                       m_prsp_ready,
    output wire [   `RK_FAB_OP_W-1:0] m_prsp_op,
    output wire [  `RK_FAB_TXN_W-1:0] m_prsp_txn,
    output wire [`RK_LINE_ADDR_W-1:0] m_prsp_line,
    output wire [      `RK_ERR_W-1:0] m_prsp_err,

    output wire                            m_pdat_valid,
    input  wire                            m_pdat_ready,
    output wire [        `RK_FAB_OP_W-1:0] m_pdat_kind,
    output wire [       `RK_FAB_TXN_W-1:0] m_pdat_txn,
    output wire [     `RK_LINE_ADDR_W-1:0] m_pdat_line,
    output wire                            m_pdat_half,
    output wire [`RK_FAB_HALF_SECTORS-1:0] m_pdat_sectors,
    output wire [`RK_FAB_HALF_SECTORS-1:0] m_pdat_dirty,
    output wire [      `RK_FAB_DATA_W-1:0] m_pdat_data,

    // Fabric port recall side
    output wire                        m_recall_valid,
    input  wire                        m_recall_ready,
    output wire [`RK_RECALL_TAG_W-1:0] m_recall_tag,
    output wire [ `RK_LINE_ADDR_W-1:0] m_recall_line,
    input  wire                        s_recall_done_valid,
    input  wire [`RK_RECALL_TAG_W-1:0] s_recall_done_tag,
    input  wire [ `RK_LINE_ADDR_W-1:0] s_recall_done_line,
    input  wire [       `RK_ERR_W-1:0] s_recall_done_err,
    input  wire                        s_flush_done_valid,

    // Link port, transmit
    output wire                        m_req_valid,
    input  wire                        m_req_ready,
    output wire [      `RK_SLOT_W-1:0] m_req_header,
    output wire                        m_wrt_valid,
    input  wire                        m_wrt_ready,
    output wire [      `RK_SLOT_W-1:0] m_wrt_header,
    output wire [   `RK_PAYLOAD_W-1:0] m_wrt_data,
    output wire [`RK_SLOT_COUNT_W-1:0] m_wrt_count,
    output wire                        m_wrt_last,
    output wire                        m_rsp_valid,
    input  wire                        m_rsp_ready,
    output wire [      `RK_SLOT_W-1:0] m_rsp_header,

    // Link port, receive
    input  wire                                     s_snp_valid,
    output wire                                     s_snp_ready,
    input  wire [                   `RK_SLOT_W-1:0] s_snp_header,
    input  wire                                     s_rsp_valid,
    output wire                                     s_rsp_ready,
    input  wire [                   `RK_SLOT_W-1:0] s_rsp_header,
    input  wire                                     s_dat_valid,
    output wire                                     s_dat_ready,
    input  wire [                   `RK_SLOT_W-1:0] s_dat_header,
    input  wire [                `RK_PAYLOAD_W-1:0] s_dat_data,
    input  wire [             `RK_SLOT_COUNT_W-1:0] s_dat_count,
    input  wire                                     s_dat_last,
    input  wire [`RK_CHANNELS*`RK_SLOT_COUNT_W-1:0] rx_headers,

    // Statistics and events
    output wire                       stat_proxy_read,
    output wire                       stat_proxy_claim,
    output wire                       stat_proxy_write,
    output wire                       stat_recall_rx,
    output wire                       stat_recall_line,
    output wire [`RK_HOST_RECALL_W:0] recalls_in_flight,
    output wire                       evt_memory_error,
    output wire [      `RK_ERR_W-1:0] evt_memory_code,
    output wire [`RK_LINE_ADDR_W-1:0] evt_memory_line,
    output wire [`RK_LOG_COUNT_W-1:0] evt_protocol_count,
    output wire [`RK_LINE_ADDR_W-1:0] evt_protocol_addr
);

  localparam TAG_W = `RK_PROXY_TAG_W;
  localparam TXNS = 1 << `RK_FAB_TXN_W;
  localparam REQUEST_W = `RK_FAB_OP_W + `RK_FAB_TXN_W + `RK_LINE_ADDR_W + `RK_MASK_W;
  localparam ANSWER_W = TAG_W + `RK_FAB_OP_W + `RK_ERR_W;
  localparam QUEUE_COUNT_W = $clog2(TAGS + 1);
  localparam WAITING_DEPTH = 1 << `RK_FAB_TXN_W;
  localparam WAITING_COUNT_W = `RK_FAB_TXN_W + 1;

  // Home request buffer
  wire                               request_valid;
  wire                               request_pop;
  wire                               request_ready_unused;
  wire [              REQUEST_W-1:0] request_head;
  wire [$clog2(REQUEST_DEPTH+1)-1:0] request_count_unused;
  wire [           `RK_FAB_OP_W-1:0] request_op;
  wire [          `RK_FAB_TXN_W-1:0] request_txn;
  wire [        `RK_LINE_ADDR_W-1:0] request_line;
  wire [             `RK_MASK_W-1:0] request_mask;

  rk_fifo #(
      .WIDTH(REQUEST_W),
      .DEPTH(REQUEST_DEPTH)
  ) u_request_buffer (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_fab_req_valid),
      .s_ready(request_ready_unused),
      .s_data ({s_fab_req_op, s_fab_req_txn, s_fab_req_line, s_fab_req_mask}),
      .m_valid(request_valid),
      .m_ready(request_pop),
      .m_data (request_head),
      .count  (request_count_unused)
  );

  assign {request_op, request_txn, request_line, request_mask} = request_head;

  rk_fabric_credit_return #(
      .DEPTH(REQUEST_DEPTH)
  ) u_request_credit_return (
      .clk          (clk),
      .rst_n        (rst_n),
      .release_entry(request_pop),
      .credit       (s_fab_req_credit)
  );

  // Intake
  function [`RK_PROXY_KIND_W:0] decode;
    input [`RK_FAB_OP_W-1:0] op;
    begin
      case (op)
        `RK_FAB_MEM_RD:    decode = {1'b1, `RK_PROXY_READ};
        `RK_FAB_MEM_CLAIM: decode = {1'b1, `RK_PROXY_CLAIM};
        `RK_FAB_MEM_WR:    decode = {1'b1, `RK_PROXY_WRITE};
        default:           decode = {1'b0, `RK_PROXY_READ};
      endcase
    end
  endfunction

  wire [`RK_PROXY_KIND_W-1:0] request_kind;
  wire                        request_known;
  wire                        read_free;
  wire                        write_free;

  assign {request_known, request_kind} = decode(request_op);

  // Reads and claims that find no tag wait in a queue of their own, which
  // returns their credits, so a MemWr behind them still reaches a tag. The
  // queue holds as many requests as the home has txn numbers.
  wire waiting_valid;
  wire waiting_room;
  wire [REQUEST_W-1:0] waiting_head;
  wire [WAITING_COUNT_W-1:0] waiting_count_unused;
  wire [`RK_FAB_OP_W-1:0] waiting_op;
  wire [`RK_FAB_TXN_W-1:0] waiting_txn;
  wire [`RK_LINE_ADDR_W-1:0] waiting_line;
  wire [`RK_MASK_W-1:0] waiting_mask;
  wire [`RK_PROXY_KIND_W-1:0] waiting_kind;
  wire waiting_known_unused;
  wire head_write = request_valid && request_known && (request_kind == `RK_PROXY_WRITE);
  wire head_read = request_valid && request_known && !head_write;
  wire waiting_go = waiting_valid && read_free;
  wire                        head_go = !waiting_go &&
      (head_write ? write_free : (head_read && !waiting_valid && read_free));
  wire head_wait = head_read && !head_go && waiting_room;

  rk_fifo_ram #(
      .WIDTH(REQUEST_W),
      .DEPTH(WAITING_DEPTH)
  ) u_waiting_reads (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(head_wait),
      .s_ready(waiting_room),
      .s_data (request_head),
      .m_valid(waiting_valid),
      .m_ready(waiting_go),
      .m_data (waiting_head),
      .count  (waiting_count_unused)
  );

  assign {waiting_op, waiting_txn, waiting_line, waiting_mask} = waiting_head;
  assign {waiting_known_unused, waiting_kind} = decode(waiting_op);

  wire                        intake = waiting_go || head_go;
  wire [`RK_PROXY_KIND_W-1:0] intake_kind = waiting_go ? waiting_kind : request_kind;
  wire [ `RK_LINE_ADDR_W-1:0] intake_line = waiting_go ? waiting_line : request_line;
  wire [   `RK_FAB_TXN_W-1:0] intake_txn = waiting_go ? waiting_txn : request_txn;
  wire [      `RK_MASK_W-1:0] intake_mask = waiting_go ? waiting_mask : request_mask;
  wire                        intake_ready_unused;
  wire [           TAG_W-1:0] intake_tag;
  wire                        intake_write = head_go && head_write;
  wire                        request_dropped = request_valid && !request_known;

  assign request_pop = head_go || head_wait || request_dropped;
  assign stat_proxy_read = intake && (intake_kind == `RK_PROXY_READ);
  assign stat_proxy_claim = intake && (intake_kind == `RK_PROXY_CLAIM);
  assign stat_proxy_write = intake_write;

  // Tag table
  wire                             data_done_valid;
  wire [                TAG_W-1:0] data_done_tag;
  wire                             accept_sent_valid;
  wire [                TAG_W-1:0] accept_sent_tag;
  wire                             req_pick_enable;
  wire                             req_pick_valid;
  wire [                TAG_W-1:0] req_pick_tag;
  wire [                 TAGS-1:0] req_pick_grant;
  wire                             wrt_pick_enable;
  wire                             wrt_pick_valid;
  wire [                TAG_W-1:0] wrt_pick_tag;
  wire                             answer_rsp_valid;
  wire [                TAG_W-1:0] answer_rsp_tag;
  wire                             answer_write_done;
  wire                             answer_dat_valid;
  wire [                TAG_W-1:0] answer_dat_tag;
  wire                             free_rsp_valid;
  wire [                TAG_W-1:0] free_rsp_tag;
  wire                             free_dat_valid;
  wire [                TAG_W-1:0] free_dat_tag;
  wire [    `RK_REGION_ADDR_W-1:0] cam_region;
  wire [                 TAGS-1:0] cam_writes;
  wire [                 TAGS-1:0] pending_writes;
  wire [                 TAGS-1:0] write_done_now;
  wire [ TAGS*`RK_LINE_ADDR_W-1:0] tag_line;
  wire [   TAGS*`RK_FAB_TXN_W-1:0] tag_txn;
  wire [      TAGS*`RK_MASK_W-1:0] tag_mask;
  wire [TAGS*`RK_PROXY_KIND_W-1:0] tag_kind;
  wire [                 TAGS-1:0] tag_busy;
  wire [                 TAGS-1:0] tag_sent;
  wire [                 TAGS-1:0] tag_answered;
  wire [                  TAG_W:0] busy_count_unused;

  rk_proxy_tags #(
      .TAGS      (TAGS),
      .WRITE_TAGS(WRITE_TAGS)
  ) u_tags (
      .clk              (clk),
      .rst_n            (rst_n),
      .link_down        (link_down),
      .intake_valid     (intake),
      .intake_ready     (intake_ready_unused),
      .intake_kind      (intake_kind),
      .intake_line      (intake_line),
      .intake_txn       (intake_txn),
      .intake_mask      (intake_mask),
      .intake_tag       (intake_tag),
      .read_free        (read_free),
      .write_free       (write_free),
      .data_done_valid  (data_done_valid),
      .data_done_tag    (data_done_tag),
      .accept_sent_valid(accept_sent_valid),
      .accept_sent_tag  (accept_sent_tag),
      .req_pick_enable  (req_pick_enable),
      .req_pick_valid   (req_pick_valid),
      .req_pick_tag     (req_pick_tag),
      .req_pick_grant   (req_pick_grant),
      .wrt_pick_enable  (wrt_pick_enable),
      .wrt_pick_valid   (wrt_pick_valid),
      .wrt_pick_tag     (wrt_pick_tag),
      .answer_rsp_valid (answer_rsp_valid),
      .answer_rsp_tag   (answer_rsp_tag),
      .answer_write_done(answer_write_done),
      .answer_dat_valid (answer_dat_valid),
      .answer_dat_tag   (answer_dat_tag),
      .free_rsp_valid   (free_rsp_valid),
      .free_rsp_tag     (free_rsp_tag),
      .free_dat_valid   (free_dat_valid),
      .free_dat_tag     (free_dat_tag),
      .cam_region       (cam_region),
      .cam_writes       (cam_writes),
      .pending_writes   (pending_writes),
      .write_done_now   (write_done_now),
      .tag_line         (tag_line),
      .tag_txn          (tag_txn),
      .tag_mask         (tag_mask),
      .tag_kind         (tag_kind),
      .tag_busy         (tag_busy),
      .tag_sent         (tag_sent),
      .tag_answered     (tag_answered),
      .busy_count       (busy_count_unused)
  );

  // Write data: the home's txn finds the tag that waits for it. Beats pass a
  // two-entry buffer first, so the txn lookup stays off the fabric port's
  // data buffer pop.
  localparam BEAT_W = `RK_FAB_TXN_W + 1 + `RK_FAB_DATA_W;

  reg  [          TXNS-1:0] expect_reg;

  wire                      beat_valid;
  wire [        BEAT_W-1:0] beat_head;
  wire [ `RK_FAB_TXN_W-1:0] beat_txn;
  wire                      beat_half;
  wire [`RK_FAB_DATA_W-1:0] beat_data;
  wire [               1:0] beat_count_unused;

  rk_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(2)
  ) u_write_beats (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_pwdat_valid),
      .s_ready(s_pwdat_ready),
      .s_data ({s_pwdat_txn, s_pwdat_half, s_pwdat_data}),
      .m_valid(beat_valid),
      .m_ready(expect_reg[beat_txn]),
      .m_data (beat_head),
      .count  (beat_count_unused)
  );

  assign {beat_txn, beat_half, beat_data} = beat_head;

  reg  [        TAG_W-1:0] expect_tag_reg                                           [0:TXNS-1];
  reg  [              1:0] expect_halves_reg                                        [0:TXNS-1];
  wire [        TAG_W-1:0] beat_tag = expect_tag_reg[beat_txn];
  wire [              1:0] beat_halves = expect_halves_reg[beat_txn];
  wire [              1:0] halves_left = beat_halves & ~(beat_half ? 2'b10 : 2'b01);
  wire                     beat_take = beat_valid && expect_reg[beat_txn];
  wire                     last_half_taken = beat_take && (halves_left == 2'b00);
  wire [              1:0] write_halves = {|request_mask[7:4], |request_mask[3:0]};

  // Finished writes
  //
  // The txn of a finished write is registered and looked up again in the
  // next cycle for MemWrAccept, and the tag table hears of it one cycle
  // after that. Each step starts from a register, because the txn select of
  // the table has a large fan-out. The home reuses a txn only after its
  // MemWrAccept, so the entry is still the write's own.
  reg                      data_complete_reg;
  reg  [`RK_FAB_TXN_W-1:0] complete_txn_reg;
  reg                      data_done_valid_reg;
  reg  [        TAG_W-1:0] data_done_tag_reg;
  wire                     data_complete = data_complete_reg;
  wire [        TAG_W-1:0] complete_tag = expect_tag_reg[complete_txn_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      data_complete_reg   <= 1'b0;
      data_done_valid_reg <= 1'b0;
    end else begin
      data_complete_reg   <= last_half_taken;
      data_done_valid_reg <= data_complete;
    end
  end

  always @(posedge clk) begin
    if (last_half_taken) begin
      complete_txn_reg <= beat_txn;
    end
    if (data_complete) begin
      data_done_tag_reg <= complete_tag;
    end
  end

  assign data_done_valid = data_done_valid_reg;
  assign data_done_tag   = data_done_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      expect_reg <= {TXNS{1'b0}};
    end else begin
      if (last_half_taken) begin
        expect_reg[beat_txn] <= 1'b0;
      end
      if (intake_write) begin
        expect_reg[request_txn] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (beat_take) begin
      expect_halves_reg[beat_txn] <= halves_left;
    end
    if (intake_write) begin
      expect_tag_reg[request_txn]    <= intake_tag;
      expect_halves_reg[request_txn] <= write_halves;
    end
  end

  // MemWrAccept queue
  wire                     accept_valid;
  wire                     accept_pop;
  wire                     accept_ready_unused;
  wire [        TAG_W-1:0] accept_tag;
  wire [QUEUE_COUNT_W-1:0] accept_count_unused;

  rk_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(TAGS)
  ) u_accept_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(data_complete),
      .s_ready(accept_ready_unused),
      .s_data (complete_tag),
      .m_valid(accept_valid),
      .m_ready(accept_pop),
      .m_data (accept_tag),
      .count  (accept_count_unused)
  );

  // Senders
  rk_proxy_send #(
      .TAGS(TAGS)
  ) u_send (
      .clk             (clk),
      .rst_n           (rst_n),
      .link_up         (link_up),
      .link_down       (link_down),
      .data_write_valid(beat_take),
      .data_write_tag  (beat_tag),
      .data_write_half (beat_half),
      .data_write_data (beat_data),
      .req_pick_enable (req_pick_enable),
      .req_pick_valid  (req_pick_valid),
      .req_pick_tag    (req_pick_tag),
      .req_pick_grant  (req_pick_grant),
      .wrt_pick_enable (wrt_pick_enable),
      .wrt_pick_valid  (wrt_pick_valid),
      .wrt_pick_tag    (wrt_pick_tag),
      .tag_line        (tag_line),
      .tag_mask        (tag_mask),
      .tag_kind        (tag_kind),
      .m_req_valid     (m_req_valid),
      .m_req_ready     (m_req_ready),
      .m_req_header    (m_req_header),
      .m_wrt_valid     (m_wrt_valid),
      .m_wrt_ready     (m_wrt_ready),
      .m_wrt_header    (m_wrt_header),
      .m_wrt_data      (m_wrt_data),
      .m_wrt_count     (m_wrt_count),
      .m_wrt_last      (m_wrt_last)
  );

  // Link answer intake
  //
  // RSP and DAT beats are registered before any check against the tag
  // table. A beat in these registers still counts as the link's for the
  // recall path, and link_down drops it as it drops the receive buffers.
  reg                        rsp_in_valid_reg;
  reg [      `RK_SLOT_W-1:0] rsp_in_header_reg;
  reg                        dat_in_valid_reg;
  reg [      `RK_SLOT_W-1:0] dat_in_header_reg;
  reg [   `RK_PAYLOAD_W-1:0] dat_in_data_reg;
  reg [`RK_SLOT_COUNT_W-1:0] dat_in_count_reg;
  reg                        dat_in_last_reg;

  assign s_rsp_ready = 1'b1;
  assign s_dat_ready = 1'b1;

  always @(posedge clk) begin
    if (!rst_n || link_down) begin
      rsp_in_valid_reg <= 1'b0;
      dat_in_valid_reg <= 1'b0;
    end else begin
      rsp_in_valid_reg <= s_rsp_valid;
      dat_in_valid_reg <= s_dat_valid;
    end
  end

  // Loaded every cycle, since an enable from the valid would fan out to
  // every bit
  always @(posedge clk) begin
    rsp_in_header_reg <= s_rsp_header;
    dat_in_header_reg <= s_dat_header;
    dat_in_data_reg   <= s_dat_data;
    dat_in_count_reg  <= s_dat_count;
    dat_in_last_reg   <= s_dat_last;
  end

  // MemReadData
  wire dat_taken;
  wire dat_delivered;
  wire dat_protocol_error;
  wire dat_ready_unused;
  wire dat_whole;

  rk_proxy_deliver #(
      .TAGS(TAGS)
  ) u_deliver (
      .clk               (clk),
      .rst_n             (rst_n),
      .link_down         (link_down),
      .s_dat_valid       (dat_in_valid_reg),
      .s_dat_ready       (dat_ready_unused),
      .s_dat_header      (dat_in_header_reg),
      .s_dat_data        (dat_in_data_reg),
      .s_dat_count       (dat_in_count_reg),
      .s_dat_last        (dat_in_last_reg),
      .tag_busy          (tag_busy),
      .tag_sent          (tag_sent),
      .tag_answered      (tag_answered),
      .tag_kind          (tag_kind),
      .tag_line          (tag_line),
      .tag_txn           (tag_txn),
      .answer_valid      (answer_dat_valid),
      .answer_tag        (answer_dat_tag),
      .free_valid        (free_dat_valid),
      .free_tag          (free_dat_tag),
      .m_pdat_valid      (m_pdat_valid),
      .m_pdat_ready      (m_pdat_ready),
      .m_pdat_kind       (m_pdat_kind),
      .m_pdat_txn        (m_pdat_txn),
      .m_pdat_line       (m_pdat_line),
      .m_pdat_half       (m_pdat_half),
      .m_pdat_sectors    (m_pdat_sectors),
      .m_pdat_dirty      (m_pdat_dirty),
      .m_pdat_data       (m_pdat_data),
      .whole             (dat_whole),
      .taken             (dat_taken),
      .delivered         (dat_delivered),
      .evt_protocol_error(dat_protocol_error)
  );

  // MemClaimDone, MemWriteDone and MemError from the link
  wire [       `RK_TAG_W-1:0] rsp_full_tag = rsp_in_header_reg[`RK_HDR_TAG];
  wire [           TAG_W-1:0] rsp_tag = rsp_full_tag[TAG_W-1:0];
  wire [    `RK_OPCODE_W-1:0] rsp_opcode = rsp_in_header_reg[`RK_HDR_OPCODE];
  wire [       `RK_ERR_W-1:0] rsp_err = rsp_in_header_reg[`RK_HDR_ERR];
  wire [`RK_PROXY_KIND_W-1:0] rsp_tag_kind = tag_kind[rsp_tag*`RK_PROXY_KIND_W+:`RK_PROXY_KIND_W];
  reg  [`RK_PROXY_KIND_W-1:0] rsp_kind;
  reg  [    `RK_FAB_OP_W-1:0] rsp_fab_op;
  reg                         rsp_known;

  always @(*) begin
    rsp_known = 1'b1;
    case (rsp_opcode)
      `RK_OP_MEM_CLAIM_DONE: begin
        rsp_kind   = `RK_PROXY_CLAIM;
        rsp_fab_op = `RK_FAB_MEM_CLAIM_DONE;
      end
      `RK_OP_MEM_WRITE_DONE: begin
        rsp_kind   = `RK_PROXY_WRITE;
        rsp_fab_op = `RK_FAB_MEM_WR_RETIRED;
      end
      `RK_OP_MEM_ERROR: begin
        rsp_kind   = `RK_PROXY_READ;
        rsp_fab_op = `RK_FAB_MEM_ERROR;
      end
      default: begin
        rsp_kind   = `RK_PROXY_READ;
        rsp_fab_op = `RK_FAB_MEM_ERROR;
        rsp_known  = 1'b0;
      end
    endcase
  end

  wire rsp_take = rsp_in_valid_reg;

  // A MemReadData that completes for the same tag in this cycle is the
  // tag's answer, and a MemError is then a protocol error. The DAT side is
  // checked from its input register alone, since a good MemError means the
  // tag table checks of the MemReadData pass too.
  wire rsp_dat_same_tag = dat_whole && (dat_in_header_reg[`RK_HDR_TAG] == rsp_full_tag) &&
      (rsp_kind == `RK_PROXY_READ);
  wire rsp_good = rsp_take && rsp_known && (rsp_full_tag[`RK_TAG_W-1:TAG_W] == 0) &&
      tag_busy[rsp_tag] && tag_sent[rsp_tag] && !tag_answered[rsp_tag] &&
      (rsp_tag_kind == rsp_kind) && !rsp_dat_same_tag;

  wire unused_rsp_fields = &{1'b0, rsp_in_header_reg[`RK_HDR_ZERO_HIGH],
                             rsp_in_header_reg[`RK_HDR_LINE], rsp_in_header_reg[`RK_HDR_PARTIAL],
                             rsp_in_header_reg[`RK_HDR_ZERO_LOW], rsp_in_header_reg[`RK_HDR_MASK],
                             dat_ready_unused};
  wire unused_other_channels = &{1'b0, rx_headers[`RK_CH_RSP*`RK_SLOT_COUNT_W-1:0]};
  assign answer_rsp_valid = rsp_good;
  assign answer_rsp_tag = rsp_tag;
  assign answer_write_done = (rsp_kind == `RK_PROXY_WRITE);

  // Answer queue, delivered in arrival order
  wire                     answer_valid;
  wire                     answer_pop;
  wire                     answer_ready_unused;
  wire [     ANSWER_W-1:0] answer_head;
  wire [QUEUE_COUNT_W-1:0] answer_count_unused;

  rk_fifo #(
      .WIDTH(ANSWER_W),
      .DEPTH(TAGS)
  ) u_answer_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(rsp_good),
      .s_ready(answer_ready_unused),
      .s_data ({rsp_tag, rsp_fab_op, rsp_err}),
      .m_valid(answer_valid),
      .m_ready(answer_pop),
      .m_data (answer_head),
      .count  (answer_count_unused)
  );

  // Responses to the home
  localparam SOURCE_W = 2;
  localparam [SOURCE_W-1:0] FROM_ANSWER = 2'd0;
  localparam [SOURCE_W-1:0] FROM_ACCEPT = 2'd1;
  localparam [SOURCE_W-1:0] FROM_FLUSH = 2'd2;

  wire flush_req_valid;
  reg out_valid_reg;
  reg [SOURCE_W-1:0] out_source_reg;
  reg [TAG_W-1:0] out_tag_reg;
  reg [`RK_FAB_OP_W-1:0] out_op_reg;
  reg [`RK_ERR_W-1:0] out_err_reg;
  reg accept_turn_reg;
  wire out_take = out_valid_reg && m_prsp_ready;
  wire out_free = !out_valid_reg || out_take;
  wire pick_flush = out_free && flush_req_valid;
  wire                       pick_accept = out_free && !flush_req_valid && accept_valid &&
      (accept_turn_reg || !answer_valid);
  wire pick_answer = out_free && !flush_req_valid && answer_valid && !pick_accept;

  assign accept_pop = pick_accept;
  assign answer_pop = pick_answer;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg   <= 1'b0;
      accept_turn_reg <= 1'b0;
    end else begin
      if (pick_flush || pick_accept || pick_answer) begin
        out_valid_reg <= 1'b1;
      end else if (out_take) begin
        out_valid_reg <= 1'b0;
      end
      if (pick_accept || pick_answer) begin
        accept_turn_reg <= pick_answer;
      end
    end
  end

  always @(posedge clk) begin
    if (pick_flush) begin
      out_source_reg <= FROM_FLUSH;
      out_tag_reg    <= {TAG_W{1'b0}};
      out_op_reg     <= `RK_FAB_DEV_FLUSH_REQ;
      out_err_reg    <= `RK_ERR_OK;
    end else if (pick_accept) begin
      out_source_reg <= FROM_ACCEPT;
      out_tag_reg    <= accept_tag;
      out_op_reg     <= `RK_FAB_MEM_WR_ACCEPT;
      out_err_reg    <= `RK_ERR_OK;
    end else if (pick_answer) begin
      out_source_reg <= FROM_ANSWER;
      {out_tag_reg, out_op_reg, out_err_reg} <= answer_head;
    end
  end

  wire out_flush = (out_source_reg == FROM_FLUSH);

  assign m_prsp_valid = out_valid_reg;
  assign m_prsp_op = out_op_reg;
  assign m_prsp_txn = out_flush ? {`RK_FAB_TXN_W{1'b0}} :
      tag_txn[out_tag_reg*`RK_FAB_TXN_W+:`RK_FAB_TXN_W];
  assign m_prsp_line = out_flush ? {`RK_LINE_ADDR_W{1'b0}} :
      tag_line[out_tag_reg*`RK_LINE_ADDR_W+:`RK_LINE_ADDR_W];
  assign m_prsp_err = out_err_reg;

  wire rsp_delivered = out_take && (out_source_reg == FROM_ANSWER);

  assign accept_sent_valid = out_take && (out_source_reg == FROM_ACCEPT);
  assign accept_sent_tag = out_tag_reg;
  assign free_rsp_valid = rsp_delivered;
  assign free_rsp_tag = out_tag_reg;

  // Recall input register
  //
  // A Recall waits here a cycle before the recall path decodes its entry.
  // Answers that arrive in that cycle are counted as owed too, which only
  // makes the Recall wait for them. Nothing is taken in the link_down cycle,
  // and link_down drops a Recall held here, as the device has dropped it.
  reg                   snp_in_valid_reg;
  reg  [`RK_SLOT_W-1:0] snp_in_header_reg;
  wire                  snp_in_ready;
  wire                  snp_in_take = snp_in_valid_reg && snp_in_ready;

  assign s_snp_ready = !link_down && (!snp_in_valid_reg || snp_in_take);

  always @(posedge clk) begin
    if (!rst_n || link_down) begin
      snp_in_valid_reg <= 1'b0;
    end else if (s_snp_ready) begin
      snp_in_valid_reg <= s_snp_valid;
    end
  end

  always @(posedge clk) begin
    if (s_snp_ready) begin
      snp_in_header_reg <= s_snp_header;
    end
  end

  // Recall path
  wire recall_protocol_error;

  rk_host_recall #(
      .TAGS(TAGS)
  ) u_recall (
      .clk                (clk),
      .rst_n              (rst_n),
      .link_up            (link_up),
      .link_down          (link_down),
      .s_snp_valid        (snp_in_valid_reg),
      .s_snp_ready        (snp_in_ready),
      .s_snp_header       (snp_in_header_reg),
      .rx_dat_headers     (rx_headers[`RK_CH_DAT*`RK_SLOT_COUNT_W+:`RK_SLOT_COUNT_W]),
      .rx_rsp_headers     (rx_headers[`RK_CH_RSP*`RK_SLOT_COUNT_W+:`RK_SLOT_COUNT_W]),
      .dat_taken          (dat_taken),
      .dat_kept           (answer_dat_valid),
      .rsp_taken          (rsp_take),
      .rsp_kept           (rsp_good),
      .dat_delivered      (dat_delivered),
      .rsp_delivered      (rsp_delivered),
      .m_recall_valid     (m_recall_valid),
      .m_recall_ready     (m_recall_ready),
      .m_recall_tag       (m_recall_tag),
      .m_recall_line      (m_recall_line),
      .s_recall_done_valid(s_recall_done_valid),
      .s_recall_done_tag  (s_recall_done_tag),
      .s_recall_done_line (s_recall_done_line),
      .s_flush_done_valid (s_flush_done_valid),
      .flush_req_valid    (flush_req_valid),
      .flush_req_ready    (pick_flush),
      .cam_region         (cam_region),
      .cam_writes         (cam_writes),
      .pending_writes     (pending_writes),
      .write_done_now     (write_done_now),
      .m_rsp_valid        (m_rsp_valid),
      .m_rsp_ready        (m_rsp_ready),
      .m_rsp_header       (m_rsp_header),
      .stat_recall_rx     (stat_recall_rx),
      .stat_recall_line   (stat_recall_line),
      .recalls_in_flight  (recalls_in_flight),
      .filter_flushing    (),
      .evt_protocol_error (recall_protocol_error)
  );

  // Events. Protocol errors are staged for a cycle, with the address of the
  // first in the order home request, RecallDone, SNP, RSP, DAT.
  wire recall_error = s_recall_done_valid && (s_recall_done_err != `RK_ERR_OK);
  wire rsp_error = rsp_take && !rsp_good;
  wire [`RK_TAG_W-1:0] dat_full_tag = dat_in_header_reg[`RK_HDR_TAG];

  reg [`RK_LOG_COUNT_W-1:0] protocol_count_reg;
  reg [`RK_LINE_ADDR_W-1:0] protocol_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      protocol_count_reg <= {`RK_LOG_COUNT_W{1'b0}};
    end else begin
      protocol_count_reg <= {2'd0, request_dropped} + {2'd0, recall_error} +
          {2'd0, recall_protocol_error} + {2'd0, rsp_error} + {2'd0, dat_protocol_error};
    end
  end

  always @(posedge clk) begin
    if (request_dropped) begin
      protocol_addr_reg <= request_line;
    end else if (recall_error) begin
      protocol_addr_reg <= s_recall_done_line;
    end else if (recall_protocol_error) begin
      protocol_addr_reg <= snp_in_header_reg[`RK_HDR_LINE];
    end else if (rsp_error) begin
      protocol_addr_reg <= {{(`RK_LINE_ADDR_W - `RK_TAG_W) {1'b0}}, rsp_full_tag};
    end else begin
      protocol_addr_reg <= {{(`RK_LINE_ADDR_W - `RK_TAG_W) {1'b0}}, dat_full_tag};
    end
  end

  assign evt_memory_error = rsp_good && (rsp_err != `RK_ERR_OK);
  assign evt_memory_code = rsp_err;
  assign evt_memory_line = tag_line[rsp_tag*`RK_LINE_ADDR_W+:`RK_LINE_ADDR_W];
  assign evt_protocol_count = protocol_count_reg;
  assign evt_protocol_addr = protocol_addr_reg;

endmodule
