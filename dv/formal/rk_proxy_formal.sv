// Device-range proxy and recall path with a free home, device and fabric,
// checked by the bound order checker
`include "rk_defs.vh"

module rk_proxy_formal #(
    parameter TAGS          = 4,
    parameter WRITE_TAGS    = 1,
    parameter REQUEST_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,

    // Home
    input logic                       s_fab_req_valid,
    input logic [   `RK_FAB_OP_W-1:0] s_fab_req_op,
    input logic [                1:0] s_fab_req_txn,
    input logic [                1:0] s_fab_req_line,
    input logic [     `RK_MASK_W-1:0] s_fab_req_mask,
    input logic                       s_pwdat_valid,
    input logic [                1:0] s_pwdat_txn,
    input logic                       s_pwdat_half,
    input logic [               15:0] s_pwdat_low,
    input logic                       m_prsp_ready,
    input logic                       m_pdat_ready,
    input logic                       m_recall_ready,

    // Device
    input logic                        m_req_ready,
    input logic                        m_wrt_ready,
    input logic                        m_rsp_ready,
    input logic                        s_snp_valid,
    input logic [    `RK_OPCODE_W-1:0] snp_opcode,
    input logic                        snp_tag,
    input logic [                 1:0] snp_line,
    input logic [      `RK_MASK_W-1:0] snp_mask,
    input logic                        s_rsp_valid,
    input logic [    `RK_OPCODE_W-1:0] rsp_opcode,
    input logic [       `RK_ERR_W-1:0] rsp_err,
    input logic [                 1:0] rsp_tag,
    input logic                        s_dat_valid,
    input logic [    `RK_OPCODE_W-1:0] dat_opcode,
    input logic [                 1:0] dat_tag,
    input logic [                15:0] s_dat_low,
    input logic [`RK_SLOT_COUNT_W-1:0] s_dat_count,
    input logic                        s_dat_last,
    input logic                        rx_rsp_header,
    input logic                        rx_dat_header
);

  localparam COUNT_W = 6;

  logic                                     s_fab_req_credit;
  logic                                     s_pwdat_ready;
  logic                                     m_prsp_valid;
  logic [                 `RK_FAB_OP_W-1:0] m_prsp_op;
  logic [                `RK_FAB_TXN_W-1:0] m_prsp_txn;
  logic [              `RK_LINE_ADDR_W-1:0] m_prsp_line;
  logic [                    `RK_ERR_W-1:0] m_prsp_err;
  logic                                     m_pdat_valid;
  logic [                 `RK_FAB_OP_W-1:0] m_pdat_kind;
  logic [                `RK_FAB_TXN_W-1:0] m_pdat_txn;
  logic [              `RK_LINE_ADDR_W-1:0] m_pdat_line;
  logic                                     m_pdat_half;
  logic [         `RK_FAB_HALF_SECTORS-1:0] m_pdat_sectors;
  logic [         `RK_FAB_HALF_SECTORS-1:0] m_pdat_dirty;
  logic [               `RK_FAB_DATA_W-1:0] m_pdat_data;
  logic                                     m_recall_valid;
  logic [             `RK_RECALL_TAG_W-1:0] m_recall_tag;
  logic [              `RK_LINE_ADDR_W-1:0] m_recall_line;
  logic                                     m_req_valid;
  logic [                   `RK_SLOT_W-1:0] m_req_header;
  logic                                     m_wrt_valid;
  logic [                   `RK_SLOT_W-1:0] m_wrt_header;
  logic [                `RK_PAYLOAD_W-1:0] m_wrt_data;
  logic [             `RK_SLOT_COUNT_W-1:0] m_wrt_count;
  logic                                     m_wrt_last;
  logic                                     m_rsp_valid;
  logic [                   `RK_SLOT_W-1:0] m_rsp_header;
  logic                                     s_snp_ready;
  logic                                     s_rsp_ready;
  logic                                     s_dat_ready;
  logic [`RK_CHANNELS*`RK_SLOT_COUNT_W-1:0] rx_headers;

  // Headers and home fields carry only the low bits that the solver picks:
  // four lines in region 0, four txns, recall trackers 0 and 1
  logic [`RK_SLOT_W-1:0] s_snp_header;
  logic [`RK_SLOT_W-1:0] s_rsp_header;
  logic [`RK_SLOT_W-1:0] s_dat_header;

  always_comb begin
    s_snp_header = '0;
    s_snp_header[`RK_HDR_OPCODE] = snp_opcode;
    s_snp_header[`RK_HDR_TAG] = `RK_TAG_W'(snp_tag);
    s_snp_header[`RK_HDR_LINE] = `RK_LINE_ADDR_W'(snp_line);
    s_snp_header[`RK_HDR_MASK] = snp_mask;
    s_rsp_header = '0;
    s_rsp_header[`RK_HDR_OPCODE] = rsp_opcode;
    s_rsp_header[`RK_HDR_ERR] = rsp_err;
    s_rsp_header[`RK_HDR_TAG] = `RK_TAG_W'(rsp_tag);
    s_dat_header = '0;
    s_dat_header[`RK_HDR_OPCODE] = dat_opcode;
    s_dat_header[`RK_HDR_TAG] = `RK_TAG_W'(dat_tag);
  end

  always_comb begin
    rx_headers = '0;
    rx_headers[`RK_CH_RSP*`RK_SLOT_COUNT_W+:`RK_SLOT_COUNT_W] = `RK_SLOT_COUNT_W'(rx_rsp_header);
    rx_headers[`RK_CH_DAT*`RK_SLOT_COUNT_W+:`RK_SLOT_COUNT_W] = `RK_SLOT_COUNT_W'(rx_dat_header);
  end

  // The link stays up and the fabric sends no RecallDone or DevFlushDone
  rk_proxy #(
      .TAGS         (TAGS),
      .WRITE_TAGS   (WRITE_TAGS),
      .REQUEST_DEPTH(REQUEST_DEPTH)
  ) u_proxy (
      .clk                (clk),
      .rst_n              (rst_n),
      .link_up            (1'b1),
      .link_down          (1'b0),
      .s_fab_req_valid    (s_fab_req_valid),
      .s_fab_req_op       (s_fab_req_op),
      .s_fab_req_txn      (`RK_FAB_TXN_W'(s_fab_req_txn)),
      .s_fab_req_line     (`RK_LINE_ADDR_W'(s_fab_req_line)),
      .s_fab_req_mask     (s_fab_req_mask),
      .s_fab_req_credit   (s_fab_req_credit),
      .s_pwdat_valid      (s_pwdat_valid),
      .s_pwdat_ready      (s_pwdat_ready),
      .s_pwdat_txn        (`RK_FAB_TXN_W'(s_pwdat_txn)),
      .s_pwdat_half       (s_pwdat_half),
      .s_pwdat_data       (`RK_FAB_DATA_W'(s_pwdat_low)),
      .m_prsp_valid       (m_prsp_valid),
      .m_prsp_ready       (m_prsp_ready),
      .m_prsp_op          (m_prsp_op),
      .m_prsp_txn         (m_prsp_txn),
      .m_prsp_line        (m_prsp_line),
      .m_prsp_err         (m_prsp_err),
      .m_pdat_valid       (m_pdat_valid),
      .m_pdat_ready       (m_pdat_ready),
      .m_pdat_kind        (m_pdat_kind),
      .m_pdat_txn         (m_pdat_txn),
      .m_pdat_line        (m_pdat_line),
      .m_pdat_half        (m_pdat_half),
      .m_pdat_sectors     (m_pdat_sectors),
      .m_pdat_dirty       (m_pdat_dirty),
      .m_pdat_data        (m_pdat_data),
      .m_recall_valid     (m_recall_valid),
      .m_recall_ready     (m_recall_ready),
      .m_recall_tag       (m_recall_tag),
      .m_recall_line      (m_recall_line),
      .s_recall_done_valid(1'b0),
      .s_recall_done_tag  ('0),
      .s_recall_done_line ('0),
      .s_recall_done_err  ('0),
      .s_flush_done_valid (1'b0),
      .m_req_valid        (m_req_valid),
      .m_req_ready        (m_req_ready),
      .m_req_header       (m_req_header),
      .m_wrt_valid        (m_wrt_valid),
      .m_wrt_ready        (m_wrt_ready),
      .m_wrt_header       (m_wrt_header),
      .m_wrt_data         (m_wrt_data),
      .m_wrt_count        (m_wrt_count),
      .m_wrt_last         (m_wrt_last),
      .m_rsp_valid        (m_rsp_valid),
      .m_rsp_ready        (m_rsp_ready),
      .m_rsp_header       (m_rsp_header),
      .s_snp_valid        (s_snp_valid),
      .s_snp_ready        (s_snp_ready),
      .s_snp_header       (s_snp_header),
      .s_rsp_valid        (s_rsp_valid),
      .s_rsp_ready        (s_rsp_ready),
      .s_rsp_header       (s_rsp_header),
      .s_dat_valid        (s_dat_valid),
      .s_dat_ready        (s_dat_ready),
      .s_dat_header       (s_dat_header),
      .s_dat_data         (`RK_PAYLOAD_W'(s_dat_low)),
      .s_dat_count        (s_dat_count),
      .s_dat_last         (s_dat_last),
      .rx_headers         (rx_headers),
      .stat_proxy_read    (),
      .stat_proxy_claim   (),
      .stat_proxy_write   (),
      .stat_recall_rx     (),
      .stat_recall_line   (),
      .recalls_in_flight  (),
      .evt_memory_error   (),
      .evt_memory_code    (),
      .evt_memory_line    (),
      .evt_protocol_count (),
      .evt_protocol_addr  ()
  );

  // Reset in the first cycle only
  logic started_reg = 1'b0;

  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  // Home credits, and answers announced by the link before they are offered
  logic [COUNT_W-1:0] credits_reg;
  logic [COUNT_W-1:0] rsp_waiting_reg;
  logic [COUNT_W-1:0] dat_waiting_reg;
  logic               dat_second_reg;

  wire                dat_first = s_dat_valid && !dat_second_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits_reg     <= '0;
      rsp_waiting_reg <= '0;
      dat_waiting_reg <= '0;
      dat_second_reg  <= 1'b0;
    end else begin
      credits_reg <= credits_reg + COUNT_W'(s_fab_req_credit) - COUNT_W'(s_fab_req_valid);
      rsp_waiting_reg <= rsp_waiting_reg + COUNT_W'(rx_rsp_header) - COUNT_W'(s_rsp_valid);
      dat_waiting_reg <= dat_waiting_reg + COUNT_W'(rx_dat_header) -
          COUNT_W'(s_dat_valid && s_dat_last);
      if (s_dat_valid) begin
        dat_second_reg <= !s_dat_last;
      end
    end
  end

  // Requests on the link, each answered at most once and only after it left
  logic [TAGS-1:0] on_link_reg;
  logic            wrt_second_reg;

  wire [`RK_TAG_W-1:0] req_tag = m_req_header[`RK_HDR_TAG];
  wire [`RK_TAG_W-1:0] wrt_tag = m_wrt_header[`RK_HDR_TAG];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      on_link_reg    <= '0;
      wrt_second_reg <= 1'b0;
    end else begin
      for (int tag = 0; tag < TAGS; tag++) begin
        if ((m_req_valid && m_req_ready && req_tag == `RK_TAG_W'(tag)) ||
            (m_wrt_valid && m_wrt_ready && !wrt_second_reg && wrt_tag == `RK_TAG_W'(tag))) begin
          on_link_reg[tag] <= 1'b1;
        end else if ((s_rsp_valid && int'(rsp_tag) == tag) ||
                     (s_dat_valid && s_dat_last && int'(dat_tag) == tag)) begin
          on_link_reg[tag] <= 1'b0;
        end
      end
      if (m_wrt_valid && m_wrt_ready) begin
        wrt_second_reg <= !m_wrt_last;
      end
    end
  end

  always_comb begin
    assume (rst_n == started_reg);
    if (rst_n) begin
      assume (!s_fab_req_valid || credits_reg != '0);
      assume (!s_fab_req_valid || s_fab_req_op != `RK_FAB_MEM_WR || s_fab_req_mask != '0);
      assume (!s_rsp_valid || rsp_waiting_reg != '0);
      assume (!dat_first || dat_waiting_reg != '0);
      assume (!s_rsp_valid || on_link_reg[rsp_tag]);
      assume (!s_dat_valid || on_link_reg[dat_tag]);
      assume (rsp_waiting_reg < 2 ** COUNT_W - 2);
      assume (dat_waiting_reg < 2 ** COUNT_W - 2);
    end
  end

`ifdef COVER
  // Reached: answers of both channels delivered, a RecallLine after one of
  // them, and a request sent behind a done MemWrite of its line
  logic                       rsp_delivered_reg;
  logic                       dat_delivered_reg;
  logic                       write_done_reg;
  logic [`RK_LINE_ADDR_W-1:0] write_line_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_delivered_reg <= 1'b0;
      dat_delivered_reg <= 1'b0;
      write_done_reg    <= 1'b0;
    end else begin
      rsp_delivered_reg <= rsp_delivered_reg ||
          (m_prsp_valid && m_prsp_ready && m_prsp_op == `RK_FAB_MEM_CLAIM_DONE);
      dat_delivered_reg <= dat_delivered_reg || (m_pdat_valid && m_pdat_ready && m_pdat_half);
      write_done_reg <= write_done_reg ||
          (m_prsp_valid && m_prsp_ready && m_prsp_op == `RK_FAB_MEM_WR_RETIRED);
    end
  end

  always_ff @(posedge clk) begin
    if (m_prsp_valid && m_prsp_ready && m_prsp_op == `RK_FAB_MEM_WR_RETIRED) begin
      write_line_reg <= m_prsp_line;
    end
  end

  always_comb begin
    if (rst_n) begin
      claim_delivered : cover (rsp_delivered_reg);
      read_data_delivered : cover (dat_delivered_reg);
      recall_line_after_answer : cover (m_recall_valid && (rsp_delivered_reg || dat_delivered_reg));
      request_behind_done_write :
      cover (write_done_reg && m_req_valid && m_req_ready &&
             m_req_header[`RK_HDR_LINE] == write_line_reg);
    end
  end
`endif

endmodule
