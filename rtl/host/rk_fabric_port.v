// Host fabric port, requester side
//
// We turn the client's valid/ready streams into the fabric's credited
// channels and back. Outbound channels send a beat only while their credit
// count is non-zero. Inbound beats land in buffers whose size we return as
// credits after reset, one pulse a cycle, and then one credit per beat taken.
// RecallLine has its own credit class and its own trackers, so a request queue
// stalled on normal credits never holds up a recall. The device-range proxy
// shares the outbound response and data channels with the client by round
// robin and takes the inbound MEM_WRITE data.
`include "rk_defs.vh"

module rk_fabric_port #(
    parameter CREDIT_W        = 8,
    parameter SNP_DEPTH       = 16,
    parameter RSP_DEPTH       = 16,
    parameter DAT_DEPTH       = 16,
    parameter RECALL_TRACKERS = `RK_RECALL_TRACKERS
) (
    input wire clk,
    input wire rst_n,

    // Client requests
    input  wire                       s_creq_valid,
    output wire                       s_creq_ready,
    input  wire [   `RK_FAB_OP_W-1:0] s_creq_op,
    input  wire [  `RK_FAB_TXN_W-1:0] s_creq_txn,
    input  wire [`RK_LINE_ADDR_W-1:0] s_creq_line,
    input  wire [     `RK_MASK_W-1:0] s_creq_mask,

    // Client responses
    input  wire                       s_crsp_valid,
    output wire                       s_crsp_ready,
    input  wire [   `RK_FAB_OP_W-1:0] s_crsp_op,
    input  wire [  `RK_FAB_TXN_W-1:0] s_crsp_txn,
    input  wire [`RK_LINE_ADDR_W-1:0] s_crsp_line,
    input  wire [    `RK_MOESI_W-1:0] s_crsp_state,
    input  wire                       s_crsp_data,
    input  wire [      `RK_ERR_W-1:0] s_crsp_err,

    // Client data
    input  wire                            s_cdat_valid,
    output wire                            s_cdat_ready,
    input  wire [        `RK_FAB_OP_W-1:0] s_cdat_kind,
    input  wire [       `RK_FAB_TXN_W-1:0] s_cdat_txn,
    input  wire [     `RK_LINE_ADDR_W-1:0] s_cdat_line,
    input  wire                            s_cdat_half,
    input  wire [`RK_FAB_HALF_SECTORS-1:0] s_cdat_sectors,
    input  wire [`RK_FAB_HALF_SECTORS-1:0] s_cdat_dirty,
    input  wire [      `RK_FAB_DATA_W-1:0] s_cdat_data,

    // Snoops to the client
    output wire                       m_csnp_valid,
    input  wire                       m_csnp_ready,
    output wire [   `RK_FAB_OP_W-1:0] m_csnp_op,
    output wire [  `RK_FAB_TXN_W-1:0] m_csnp_txn,
    output wire [`RK_LINE_ADDR_W-1:0] m_csnp_line,

    // Home responses to the client
    output wire                     m_crsp_valid,
    input  wire                     m_crsp_ready,
    output wire [ `RK_FAB_OP_W-1:0] m_crsp_op,
    output wire [`RK_FAB_TXN_W-1:0] m_crsp_txn,
    output wire [  `RK_MOESI_W-1:0] m_crsp_state,
    output wire [   `RK_MASK_W-1:0] m_crsp_mask,
    output wire [    `RK_ERR_W-1:0] m_crsp_err,

    // Fill data to the client
    output wire                            m_cdat_valid,
    input  wire                            m_cdat_ready,
    output wire [        `RK_FAB_OP_W-1:0] m_cdat_kind,
    output wire [       `RK_FAB_TXN_W-1:0] m_cdat_txn,
    output wire [     `RK_LINE_ADDR_W-1:0] m_cdat_line,
    output wire                            m_cdat_half,
    output wire [`RK_FAB_HALF_SECTORS-1:0] m_cdat_sectors,
    output wire [`RK_FAB_HALF_SECTORS-1:0] m_cdat_dirty,
    output wire [      `RK_FAB_DATA_W-1:0] m_cdat_data,

    // Proxy answers to the home
    input  wire                       s_prsp_valid,
    output wire                       s_prsp_ready,
    input  wire [   `RK_FAB_OP_W-1:0] s_prsp_op,
    input  wire [  `RK_FAB_TXN_W-1:0] s_prsp_txn,
    input  wire [`RK_LINE_ADDR_W-1:0] s_prsp_line,
    input  wire [      `RK_ERR_W-1:0] s_prsp_err,

    input  wire                            s_pdat_valid,
    output wire                            s_pdat_ready,
    input  wire [        `RK_FAB_OP_W-1:0] s_pdat_kind,
    input  wire [       `RK_FAB_TXN_W-1:0] s_pdat_txn,
    input  wire [     `RK_LINE_ADDR_W-1:0] s_pdat_line,
    input  wire                            s_pdat_half,
    input  wire [`RK_FAB_HALF_SECTORS-1:0] s_pdat_sectors,
    input  wire [`RK_FAB_HALF_SECTORS-1:0] s_pdat_dirty,
    input  wire [      `RK_FAB_DATA_W-1:0] s_pdat_data,

    // MEM_WRITE data to the proxy
    output wire                      m_pwdat_valid,
    input  wire                      m_pwdat_ready,
    output wire [ `RK_FAB_TXN_W-1:0] m_pwdat_txn,
    output wire                      m_pwdat_half,
    output wire [`RK_FAB_DATA_W-1:0] m_pwdat_data,

    // Recall path: RecallLine requests and their completions
    input  wire                        s_recall_valid,
    output wire                        s_recall_ready,
    input  wire [`RK_RECALL_TAG_W-1:0] s_recall_tag,
    input  wire [ `RK_LINE_ADDR_W-1:0] s_recall_line,
    output wire                        m_recall_done_valid,
    output wire [`RK_RECALL_TAG_W-1:0] m_recall_done_tag,
    output wire [ `RK_LINE_ADDR_W-1:0] m_recall_done_line,
    output wire [       `RK_ERR_W-1:0] m_recall_done_err,
    output wire                        m_flush_done_valid,

    // Fabric requests
    output wire                       m_fab_req_valid,
    output wire [   `RK_FAB_OP_W-1:0] m_fab_req_op,
    output wire [  `RK_FAB_TXN_W-1:0] m_fab_req_txn,
    output wire [`RK_LINE_ADDR_W-1:0] m_fab_req_line,
    output wire [     `RK_MASK_W-1:0] m_fab_req_mask,
    output wire                       m_fab_req_recall,
    input  wire                       m_fab_req_credit,
    input  wire                       m_fab_req_recall_credit,

    // Fabric responses
    output wire                       m_fab_rsp_valid,
    output wire [   `RK_FAB_OP_W-1:0] m_fab_rsp_op,
    output wire [  `RK_FAB_TXN_W-1:0] m_fab_rsp_txn,
    output wire [`RK_LINE_ADDR_W-1:0] m_fab_rsp_line,
    output wire [    `RK_MOESI_W-1:0] m_fab_rsp_state,
    output wire                       m_fab_rsp_data,
    output wire [      `RK_ERR_W-1:0] m_fab_rsp_err,
    input  wire                       m_fab_rsp_credit,

    // Fabric data
    output wire                            m_fab_dat_valid,
    output wire [        `RK_FAB_OP_W-1:0] m_fab_dat_kind,
    output wire [       `RK_FAB_TXN_W-1:0] m_fab_dat_txn,
    output wire [     `RK_LINE_ADDR_W-1:0] m_fab_dat_line,
    output wire                            m_fab_dat_half,
    output wire [`RK_FAB_HALF_SECTORS-1:0] m_fab_dat_sectors,
    output wire [`RK_FAB_HALF_SECTORS-1:0] m_fab_dat_dirty,
    output wire [      `RK_FAB_DATA_W-1:0] m_fab_dat_data,
    input  wire                            m_fab_dat_credit,

    // Snoops from the home
    input  wire                       s_fab_snp_valid,
    input  wire [   `RK_FAB_OP_W-1:0] s_fab_snp_op,
    input  wire [  `RK_FAB_TXN_W-1:0] s_fab_snp_txn,
    input  wire [`RK_LINE_ADDR_W-1:0] s_fab_snp_line,
    output wire                       s_fab_snp_credit,

    // Responses from the home
    input  wire                     s_fab_rsp_valid,
    input  wire [ `RK_FAB_OP_W-1:0] s_fab_rsp_op,
    input  wire [`RK_FAB_TXN_W-1:0] s_fab_rsp_txn,
    input  wire [  `RK_MOESI_W-1:0] s_fab_rsp_state,
    input  wire [   `RK_MASK_W-1:0] s_fab_rsp_mask,
    input  wire [    `RK_ERR_W-1:0] s_fab_rsp_err,
    output wire                     s_fab_rsp_credit,

    // Data from the home
    input  wire                            s_fab_dat_valid,
    input  wire [        `RK_FAB_OP_W-1:0] s_fab_dat_kind,
    input  wire [       `RK_FAB_TXN_W-1:0] s_fab_dat_txn,
    input  wire [     `RK_LINE_ADDR_W-1:0] s_fab_dat_line,
    input  wire                            s_fab_dat_half,
    input  wire [`RK_FAB_HALF_SECTORS-1:0] s_fab_dat_sectors,
    input  wire [`RK_FAB_HALF_SECTORS-1:0] s_fab_dat_dirty,
    input  wire [      `RK_FAB_DATA_W-1:0] s_fab_dat_data,
    output wire                            s_fab_dat_credit
);

  localparam RSP_OUT_W = `RK_FAB_OP_W + `RK_FAB_TXN_W + `RK_LINE_ADDR_W + `RK_MOESI_W + 1 +
      `RK_ERR_W;
  localparam DAT_W = `RK_FAB_OP_W + `RK_FAB_TXN_W + `RK_LINE_ADDR_W + 1 +
      2 * `RK_FAB_HALF_SECTORS + `RK_FAB_DATA_W;
  localparam SNP_W = `RK_FAB_OP_W + `RK_FAB_TXN_W + `RK_LINE_ADDR_W;
  localparam RSP_IN_W = `RK_FAB_OP_W + `RK_FAB_TXN_W + `RK_MOESI_W + `RK_MASK_W + `RK_ERR_W;
  localparam SNP_COUNT_W = $clog2(SNP_DEPTH + 1);
  localparam RSP_COUNT_W = $clog2(RSP_DEPTH + 1);
  localparam DAT_COUNT_W = $clog2(DAT_DEPTH + 1);
  localparam TRACKER_W = $clog2(RECALL_TRACKERS);
  localparam [CREDIT_W-1:0] ONE_CREDIT = {{(CREDIT_W - 1) {1'b0}}, 1'b1};
  localparam [CREDIT_W-1:0] NO_CREDIT = {CREDIT_W{1'b0}};
  localparam [`RK_FAB_TXN_W-1:0] RECALL_TXN_BASE = `RK_FAB_TXN_RECALL_BASE;

  // Outbound credit counters
  wire [CREDIT_W-1:0] req_credits;
  wire [CREDIT_W-1:0] recall_credits;
  wire [CREDIT_W-1:0] rsp_credits;
  wire [CREDIT_W-1:0] dat_credits;
  wire                req_send;
  wire                recall_send;
  wire                rsp_send;
  wire                dat_send;

  rk_credit_counter #(
      .WIDTH(CREDIT_W)
  ) u_req_credits (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (1'b0),
      .load_value(NO_CREDIT),
      .add       (m_fab_req_credit ? ONE_CREDIT : NO_CREDIT),
      .sub       (req_send ? ONE_CREDIT : NO_CREDIT),
      .count     (req_credits)
  );

  rk_credit_counter #(
      .WIDTH(CREDIT_W)
  ) u_recall_credits (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (1'b0),
      .load_value(NO_CREDIT),
      .add       (m_fab_req_recall_credit ? ONE_CREDIT : NO_CREDIT),
      .sub       (recall_send ? ONE_CREDIT : NO_CREDIT),
      .count     (recall_credits)
  );

  rk_credit_counter #(
      .WIDTH(CREDIT_W)
  ) u_rsp_credits (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (1'b0),
      .load_value(NO_CREDIT),
      .add       (m_fab_rsp_credit ? ONE_CREDIT : NO_CREDIT),
      .sub       (rsp_send ? ONE_CREDIT : NO_CREDIT),
      .count     (rsp_credits)
  );

  rk_credit_counter #(
      .WIDTH(CREDIT_W)
  ) u_dat_credits (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (1'b0),
      .load_value(NO_CREDIT),
      .add       (m_fab_dat_credit ? ONE_CREDIT : NO_CREDIT),
      .sub       (dat_send ? ONE_CREDIT : NO_CREDIT),
      .count     (dat_credits)
  );

  // Recall trackers
  reg     [ RECALL_TRACKERS-1:0] tracker_busy_reg;
  reg     [ RECALL_TRACKERS-1:0] tracker_busy_next;
  reg     [`RK_RECALL_TAG_W-1:0] tracker_tag_reg    [0:RECALL_TRACKERS-1];
  reg     [ `RK_LINE_ADDR_W-1:0] tracker_line_reg   [0:RECALL_TRACKERS-1];
  reg     [       TRACKER_W-1:0] free_tracker;
  reg                            free_tracker_found;
  integer                        index;

  always @(*) begin
    free_tracker = {TRACKER_W{1'b0}};
    free_tracker_found = 1'b0;
    for (index = RECALL_TRACKERS - 1; index >= 0; index = index - 1) begin
      if (!tracker_busy_reg[index]) begin
        free_tracker = index[TRACKER_W-1:0];
        free_tracker_found = 1'b1;
      end
    end
  end

  // Request channel: recall class first
  reg                       req_valid_reg;
  reg [   `RK_FAB_OP_W-1:0] req_op_reg;
  reg [  `RK_FAB_TXN_W-1:0] req_txn_reg;
  reg [`RK_LINE_ADDR_W-1:0] req_line_reg;
  reg [     `RK_MASK_W-1:0] req_mask_reg;
  reg                       req_recall_reg;

  assign recall_send = s_recall_valid && (recall_credits != NO_CREDIT) && free_tracker_found;
  assign s_recall_ready = recall_send;
  assign req_send = s_creq_valid && (req_credits != NO_CREDIT) && !recall_send;
  assign s_creq_ready = req_send;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg  <= 1'b0;
      req_recall_reg <= 1'b0;
    end else begin
      req_valid_reg  <= recall_send || req_send;
      req_recall_reg <= recall_send;
    end
  end

  always @(posedge clk) begin
    if (recall_send) begin
      req_op_reg   <= `RK_FAB_RECALL_LINE;
      req_txn_reg  <= RECALL_TXN_BASE | {{(`RK_FAB_TXN_W - TRACKER_W) {1'b0}}, free_tracker};
      req_line_reg <= s_recall_line;
      req_mask_reg <= {`RK_MASK_W{1'b1}};
    end else if (req_send) begin
      req_op_reg   <= s_creq_op;
      req_txn_reg  <= s_creq_txn;
      req_line_reg <= s_creq_line;
      req_mask_reg <= s_creq_mask;
    end
  end

  assign m_fab_req_valid  = req_valid_reg;
  assign m_fab_req_op     = req_op_reg;
  assign m_fab_req_txn    = req_txn_reg;
  assign m_fab_req_line   = req_line_reg;
  assign m_fab_req_mask   = req_mask_reg;
  assign m_fab_req_recall = req_recall_reg;

  // Response channel, client and proxy by turns
  reg                  rsp_valid_reg;
  reg  [RSP_OUT_W-1:0] rsp_payload_reg;
  wire [          1:0] rsp_grant;

  rk_arb_rr #(
      .N(2)
  ) u_rsp_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request({s_prsp_valid, s_crsp_valid}),
      .advance(rsp_send),
      .grant  (rsp_grant)
  );

  assign rsp_send = (s_crsp_valid || s_prsp_valid) && (rsp_credits != NO_CREDIT);
  assign s_crsp_ready = rsp_send && rsp_grant[0];
  assign s_prsp_ready = rsp_send && rsp_grant[1];

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
    end else begin
      rsp_valid_reg <= rsp_send;
    end
  end

  always @(posedge clk) begin
    if (s_crsp_ready) begin
      rsp_payload_reg <= {
        s_crsp_op, s_crsp_txn, s_crsp_line, s_crsp_state, s_crsp_data, s_crsp_err
      };
    end else if (s_prsp_ready) begin
      rsp_payload_reg <= {s_prsp_op, s_prsp_txn, s_prsp_line, `RK_MOESI_I, 1'b0, s_prsp_err};
    end
  end

  assign m_fab_rsp_valid = rsp_valid_reg;
  assign {m_fab_rsp_op, m_fab_rsp_txn, m_fab_rsp_line, m_fab_rsp_state, m_fab_rsp_data,
          m_fab_rsp_err} = rsp_payload_reg;

  // Data channel, client and proxy by turns
  reg              dat_valid_reg;
  reg  [DAT_W-1:0] dat_payload_reg;
  wire [      1:0] dat_grant;

  rk_arb_rr #(
      .N(2)
  ) u_dat_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request({s_pdat_valid, s_cdat_valid}),
      .advance(dat_send),
      .grant  (dat_grant)
  );

  assign dat_send = (s_cdat_valid || s_pdat_valid) && (dat_credits != NO_CREDIT);
  assign s_cdat_ready = dat_send && dat_grant[0];
  assign s_pdat_ready = dat_send && dat_grant[1];

  always @(posedge clk) begin
    if (!rst_n) begin
      dat_valid_reg <= 1'b0;
    end else begin
      dat_valid_reg <= dat_send;
    end
  end

  always @(posedge clk) begin
    if (s_cdat_ready) begin
      dat_payload_reg <= {
        s_cdat_kind, s_cdat_txn, s_cdat_line, s_cdat_half, s_cdat_sectors, s_cdat_dirty, s_cdat_data
      };
    end else if (s_pdat_ready) begin
      dat_payload_reg <= {
        s_pdat_kind, s_pdat_txn, s_pdat_line, s_pdat_half, s_pdat_sectors, s_pdat_dirty, s_pdat_data
      };
    end
  end

  assign m_fab_dat_valid = dat_valid_reg;
  assign {m_fab_dat_kind, m_fab_dat_txn, m_fab_dat_line, m_fab_dat_half, m_fab_dat_sectors,
          m_fab_dat_dirty, m_fab_dat_data} = dat_payload_reg;

  // Inbound snoop buffer
  wire                   snp_ready_unused;
  wire                   snp_pop;
  wire [      SNP_W-1:0] snp_head;
  wire [SNP_COUNT_W-1:0] snp_count_unused;

  rk_fifo #(
      .WIDTH(SNP_W),
      .DEPTH(SNP_DEPTH)
  ) u_snp_buffer (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_fab_snp_valid),
      .s_ready(snp_ready_unused),
      .s_data ({s_fab_snp_op, s_fab_snp_txn, s_fab_snp_line}),
      .m_valid(m_csnp_valid),
      .m_ready(m_csnp_ready),
      .m_data (snp_head),
      .count  (snp_count_unused)
  );

  assign snp_pop = m_csnp_valid && m_csnp_ready;
  assign {m_csnp_op, m_csnp_txn, m_csnp_line} = snp_head;

  rk_fabric_credit_return #(
      .DEPTH(SNP_DEPTH)
  ) u_snp_credit_return (
      .clk          (clk),
      .rst_n        (rst_n),
      .release_entry(snp_pop),
      .credit       (s_fab_snp_credit)
  );

  // Inbound response buffer
  wire                     rsp_in_ready_unused;
  wire                     rsp_in_valid;
  wire                     rsp_in_pop;
  wire [     RSP_IN_W-1:0] rsp_in_head;
  wire [  RSP_COUNT_W-1:0] rsp_in_count_unused;
  wire [ `RK_FAB_OP_W-1:0] rsp_in_op;
  wire [`RK_FAB_TXN_W-1:0] rsp_in_txn;
  wire [  `RK_MOESI_W-1:0] rsp_in_state;
  wire [   `RK_MASK_W-1:0] rsp_in_mask;
  wire [    `RK_ERR_W-1:0] rsp_in_err;
  wire                     rsp_in_recall;
  wire                     rsp_in_flush;
  wire [    TRACKER_W-1:0] rsp_in_tracker;

  rk_fifo #(
      .WIDTH(RSP_IN_W),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_buffer (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_fab_rsp_valid),
      .s_ready(rsp_in_ready_unused),
      .s_data ({s_fab_rsp_op, s_fab_rsp_txn, s_fab_rsp_state, s_fab_rsp_mask, s_fab_rsp_err}),
      .m_valid(rsp_in_valid),
      .m_ready(rsp_in_recall || rsp_in_flush || m_crsp_ready),
      .m_data (rsp_in_head),
      .count  (rsp_in_count_unused)
  );

  assign {rsp_in_op, rsp_in_txn, rsp_in_state, rsp_in_mask, rsp_in_err} = rsp_in_head;
  assign rsp_in_recall = (rsp_in_op == `RK_FAB_RECALL_DONE);
  assign rsp_in_flush = (rsp_in_op == `RK_FAB_DEV_FLUSH_DONE);
  assign rsp_in_tracker = rsp_in_txn[TRACKER_W-1:0];
  assign rsp_in_pop = rsp_in_valid && (rsp_in_recall || rsp_in_flush || m_crsp_ready);

  // RecallDone and DeviceFlushDone go to the recall path, which always takes them
  assign m_crsp_valid = rsp_in_valid && !rsp_in_recall && !rsp_in_flush;
  assign m_crsp_op = rsp_in_op;
  assign m_crsp_txn = rsp_in_txn;
  assign m_crsp_state = rsp_in_state;
  assign m_crsp_mask = rsp_in_mask;
  assign m_crsp_err = rsp_in_err;

  assign m_recall_done_valid = rsp_in_valid && rsp_in_recall;
  assign m_recall_done_tag = tracker_tag_reg[rsp_in_tracker];
  assign m_recall_done_line = tracker_line_reg[rsp_in_tracker];
  assign m_recall_done_err = rsp_in_err;
  assign m_flush_done_valid = rsp_in_valid && rsp_in_flush;

  rk_fabric_credit_return #(
      .DEPTH(RSP_DEPTH)
  ) u_rsp_credit_return (
      .clk          (clk),
      .rst_n        (rst_n),
      .release_entry(rsp_in_pop),
      .credit       (s_fab_rsp_credit)
  );

  // Tracker bookkeeping
  always @(*) begin
    tracker_busy_next = tracker_busy_reg;
    if (recall_send) begin
      tracker_busy_next[free_tracker] = 1'b1;
    end
    if (m_recall_done_valid) begin
      tracker_busy_next[rsp_in_tracker] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tracker_busy_reg <= {RECALL_TRACKERS{1'b0}};
    end else begin
      tracker_busy_reg <= tracker_busy_next;
    end
  end

  always @(posedge clk) begin
    if (recall_send) begin
      tracker_tag_reg[free_tracker]  <= s_recall_tag;
      tracker_line_reg[free_tracker] <= s_recall_line;
    end
  end

  // Inbound data buffer, MEM_WRITE to the proxy and the rest to the client
  wire                   dat_in_ready_unused;
  wire                   dat_ram_valid;
  wire                   dat_ram_ready;
  wire [      DAT_W-1:0] dat_ram_head;
  wire                   dat_in_valid;
  wire                   dat_in_pop;
  wire                   dat_in_write;
  wire [      DAT_W-1:0] dat_in_head;
  wire [DAT_COUNT_W-1:0] dat_in_count_unused;
  wire [            1:0] dat_out_count_unused;

  rk_fifo_ram #(
      .WIDTH(DAT_W),
      .DEPTH(DAT_DEPTH)
  ) u_dat_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_fab_dat_valid),
      .s_ready(dat_in_ready_unused),
      .s_data({
        s_fab_dat_kind,
        s_fab_dat_txn,
        s_fab_dat_line,
        s_fab_dat_half,
        s_fab_dat_sectors,
        s_fab_dat_dirty,
        s_fab_dat_data
      }),
      .m_valid(dat_ram_valid),
      .m_ready(dat_ram_ready),
      .m_data(dat_ram_head),
      .count(dat_in_count_unused)
  );

  // Two beats in flops behind the RAM FIFO, so the client's ready only moves
  // their pointers. Popping the RAM FIFO directly would put that ready on the
  // load of both of its output words and on its read pointer.
  rk_fifo #(
      .WIDTH(DAT_W),
      .DEPTH(2)
  ) u_dat_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(dat_ram_valid),
      .s_ready(dat_ram_ready),
      .s_data (dat_ram_head),
      .m_valid(dat_in_valid),
      .m_ready(dat_in_write ? m_pwdat_ready : m_cdat_ready),
      .m_data (dat_in_head),
      .count  (dat_out_count_unused)
  );

  assign dat_in_write = (m_cdat_kind == `RK_FAB_DAT_MEM_WRITE);
  assign dat_in_pop = dat_in_valid && (dat_in_write ? m_pwdat_ready : m_cdat_ready);
  assign m_cdat_valid = dat_in_valid && !dat_in_write;
  assign m_pwdat_valid = dat_in_valid && dat_in_write;
  assign m_pwdat_txn = m_cdat_txn;
  assign m_pwdat_half = m_cdat_half;
  assign m_pwdat_data = m_cdat_data;
  assign {m_cdat_kind, m_cdat_txn, m_cdat_line, m_cdat_half, m_cdat_sectors, m_cdat_dirty,
          m_cdat_data} = dat_in_head;

  rk_fabric_credit_return #(
      .DEPTH(DAT_DEPTH)
  ) u_dat_credit_return (
      .clk          (clk),
      .rst_n        (rst_n),
      .release_entry(dat_in_pop),
      .credit       (s_fab_dat_credit)
  );

endmodule
