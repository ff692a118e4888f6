// Client testbench top: the client and the fabric port joined by their client-side streams
`include "rk_defs.vh"

`ifndef RK_CLIENT_TB_CACHE_BYTES
`define RK_CLIENT_TB_CACHE_BYTES 8192
`endif

module rk_client_tb (
    input logic clk,
    input logic rst_n,
    input logic link_up,
    input logic link_down,

    // ReadSectors in
    input  logic                  s_req_valid,
    output logic                  s_req_ready,
    input  logic [`RK_SLOT_W-1:0] s_req_header,

    // WriteSectors in
    input  logic                     s_wrt_valid,
    output logic                     s_wrt_ready,
    input  logic [   `RK_SLOT_W-1:0] s_wrt_header,
    input  logic [`RK_PAYLOAD_W-1:0] s_wrt_data,
    input  logic [              2:0] s_wrt_count,
    input  logic                     s_wrt_last,

    // ReadData out
    output logic                     m_dat_valid,
    input  logic                     m_dat_ready,
    output logic [   `RK_SLOT_W-1:0] m_dat_header,
    output logic [`RK_PAYLOAD_W-1:0] m_dat_data,
    output logic [              2:0] m_dat_count,
    output logic                     m_dat_last,

    // ReadError and WriteDone out
    output logic                  m_rsp_valid,
    input  logic                  m_rsp_ready,
    output logic [`RK_SLOT_W-1:0] m_rsp_header,

    // Fabric requests
    output logic                       m_fab_req_valid,
    output logic [   `RK_FAB_OP_W-1:0] m_fab_req_op,
    output logic [  `RK_FAB_TXN_W-1:0] m_fab_req_txn,
    output logic [`RK_LINE_ADDR_W-1:0] m_fab_req_line,
    output logic [     `RK_MASK_W-1:0] m_fab_req_mask,
    output logic                       m_fab_req_recall,
    input  logic                       m_fab_req_credit,
    input  logic                       m_fab_req_recall_credit,

    // Fabric responses
    output logic                       m_fab_rsp_valid,
    output logic [   `RK_FAB_OP_W-1:0] m_fab_rsp_op,
    output logic [  `RK_FAB_TXN_W-1:0] m_fab_rsp_txn,
    output logic [`RK_LINE_ADDR_W-1:0] m_fab_rsp_line,
    output logic [    `RK_MOESI_W-1:0] m_fab_rsp_state,
    output logic                       m_fab_rsp_data,
    output logic [      `RK_ERR_W-1:0] m_fab_rsp_err,
    input  logic                       m_fab_rsp_credit,

    // Fabric data
    output logic                            m_fab_dat_valid,
    output logic [        `RK_FAB_OP_W-1:0] m_fab_dat_kind,
    output logic [       `RK_FAB_TXN_W-1:0] m_fab_dat_txn,
    output logic [     `RK_LINE_ADDR_W-1:0] m_fab_dat_line,
    output logic                            m_fab_dat_half,
    output logic [`RK_FAB_HALF_SECTORS-1:0] m_fab_dat_sectors,
    output logic [`RK_FAB_HALF_SECTORS-1:0] m_fab_dat_dirty,
    output logic [      `RK_FAB_DATA_W-1:0] m_fab_dat_data,
    input  logic                            m_fab_dat_credit,

    // Snoops from the home
    input  logic                       s_fab_snp_valid,
    input  logic [   `RK_FAB_OP_W-1:0] s_fab_snp_op,
    input  logic [  `RK_FAB_TXN_W-1:0] s_fab_snp_txn,
    input  logic [`RK_LINE_ADDR_W-1:0] s_fab_snp_line,
    output logic                       s_fab_snp_credit,

    // Responses from the home
    input  logic                     s_fab_rsp_valid,
    input  logic [ `RK_FAB_OP_W-1:0] s_fab_rsp_op,
    input  logic [`RK_FAB_TXN_W-1:0] s_fab_rsp_txn,
    input  logic [  `RK_MOESI_W-1:0] s_fab_rsp_state,
    input  logic [   `RK_MASK_W-1:0] s_fab_rsp_mask,
    input  logic [    `RK_ERR_W-1:0] s_fab_rsp_err,
    output logic                     s_fab_rsp_credit,

    // Data from the home
    input  logic                            s_fab_dat_valid,
    input  logic [        `RK_FAB_OP_W-1:0] s_fab_dat_kind,
    input  logic [       `RK_FAB_TXN_W-1:0] s_fab_dat_txn,
    input  logic [     `RK_LINE_ADDR_W-1:0] s_fab_dat_line,
    input  logic                            s_fab_dat_half,
    input  logic [`RK_FAB_HALF_SECTORS-1:0] s_fab_dat_sectors,
    input  logic [`RK_FAB_HALF_SECTORS-1:0] s_fab_dat_dirty,
    input  logic [      `RK_FAB_DATA_W-1:0] s_fab_dat_data,
    output logic                            s_fab_dat_credit,

    output logic stat_hit,
    output logic stat_miss,
    output logic stat_snoop,
    output logic stat_writeback
);

  // Client-side streams
  logic                            creq_valid;
  logic                            creq_ready;
  logic [        `RK_FAB_OP_W-1:0] creq_op;
  logic [       `RK_FAB_TXN_W-1:0] creq_txn;
  logic [     `RK_LINE_ADDR_W-1:0] creq_line;
  logic [          `RK_MASK_W-1:0] creq_mask;

  logic                            crsp_out_valid;
  logic                            crsp_out_ready;
  logic [        `RK_FAB_OP_W-1:0] crsp_out_op;
  logic [       `RK_FAB_TXN_W-1:0] crsp_out_txn;
  logic [     `RK_LINE_ADDR_W-1:0] crsp_out_line;
  logic [         `RK_MOESI_W-1:0] crsp_out_state;
  logic                            crsp_out_data;
  logic [           `RK_ERR_W-1:0] crsp_out_err;

  logic                            cdat_out_valid;
  logic                            cdat_out_ready;
  logic [        `RK_FAB_OP_W-1:0] cdat_out_kind;
  logic [       `RK_FAB_TXN_W-1:0] cdat_out_txn;
  logic [     `RK_LINE_ADDR_W-1:0] cdat_out_line;
  logic                            cdat_out_half;
  logic [`RK_FAB_HALF_SECTORS-1:0] cdat_out_sectors;
  logic [`RK_FAB_HALF_SECTORS-1:0] cdat_out_dirty;
  logic [      `RK_FAB_DATA_W-1:0] cdat_out_data;

  logic                            csnp_valid;
  logic                            csnp_ready;
  logic [        `RK_FAB_OP_W-1:0] csnp_op;
  logic [       `RK_FAB_TXN_W-1:0] csnp_txn;
  logic [     `RK_LINE_ADDR_W-1:0] csnp_line;

  logic                            crsp_in_valid;
  logic                            crsp_in_ready;
  logic [        `RK_FAB_OP_W-1:0] crsp_in_op;
  logic [       `RK_FAB_TXN_W-1:0] crsp_in_txn;
  logic [         `RK_MOESI_W-1:0] crsp_in_state;
  logic [          `RK_MASK_W-1:0] crsp_in_mask;
  logic [           `RK_ERR_W-1:0] crsp_in_err;

  logic                            cdat_in_valid;
  logic                            cdat_in_ready;
  logic [        `RK_FAB_OP_W-1:0] cdat_in_kind;
  logic [       `RK_FAB_TXN_W-1:0] cdat_in_txn;
  logic [     `RK_LINE_ADDR_W-1:0] cdat_in_line;
  logic                            cdat_in_half;
  logic [`RK_FAB_HALF_SECTORS-1:0] cdat_in_sectors;
  logic [`RK_FAB_HALF_SECTORS-1:0] cdat_in_dirty;
  logic [      `RK_FAB_DATA_W-1:0] cdat_in_data;

  // Recall path unused here
  logic                            recall_ready;
  logic                            recall_done_valid;
  logic [    `RK_RECALL_TAG_W-1:0] recall_done_tag;
  logic [     `RK_LINE_ADDR_W-1:0] recall_done_line;
  logic [           `RK_ERR_W-1:0] recall_done_err;
  logic                            flush_done_valid;

  rk_client #(
      .CACHE_BYTES(`RK_CLIENT_TB_CACHE_BYTES)
  ) u_client (
      .clk           (clk),
      .rst_n         (rst_n),
      .link_up       (link_up),
      .link_down     (link_down),
      .s_req_valid   (s_req_valid),
      .s_req_ready   (s_req_ready),
      .s_req_header  (s_req_header),
      .s_wrt_valid   (s_wrt_valid),
      .s_wrt_ready   (s_wrt_ready),
      .s_wrt_header  (s_wrt_header),
      .s_wrt_data    (s_wrt_data),
      .s_wrt_count   (s_wrt_count),
      .s_wrt_last    (s_wrt_last),
      .m_dat_valid   (m_dat_valid),
      .m_dat_ready   (m_dat_ready),
      .m_dat_header  (m_dat_header),
      .m_dat_data    (m_dat_data),
      .m_dat_count   (m_dat_count),
      .m_dat_last    (m_dat_last),
      .m_rsp_valid   (m_rsp_valid),
      .m_rsp_ready   (m_rsp_ready),
      .m_rsp_header  (m_rsp_header),
      .m_creq_valid  (creq_valid),
      .m_creq_ready  (creq_ready),
      .m_creq_op     (creq_op),
      .m_creq_txn    (creq_txn),
      .m_creq_line   (creq_line),
      .m_creq_mask   (creq_mask),
      .m_crsp_valid  (crsp_out_valid),
      .m_crsp_ready  (crsp_out_ready),
      .m_crsp_op     (crsp_out_op),
      .m_crsp_txn    (crsp_out_txn),
      .m_crsp_line   (crsp_out_line),
      .m_crsp_state  (crsp_out_state),
      .m_crsp_data   (crsp_out_data),
      .m_crsp_err    (crsp_out_err),
      .m_cdat_valid  (cdat_out_valid),
      .m_cdat_ready  (cdat_out_ready),
      .m_cdat_kind   (cdat_out_kind),
      .m_cdat_txn    (cdat_out_txn),
      .m_cdat_line   (cdat_out_line),
      .m_cdat_half   (cdat_out_half),
      .m_cdat_sectors(cdat_out_sectors),
      .m_cdat_dirty  (cdat_out_dirty),
      .m_cdat_data   (cdat_out_data),
      .s_csnp_valid  (csnp_valid),
      .s_csnp_ready  (csnp_ready),
      .s_csnp_op     (csnp_op),
      .s_csnp_txn    (csnp_txn),
      .s_csnp_line   (csnp_line),
      .s_crsp_valid  (crsp_in_valid),
      .s_crsp_ready  (crsp_in_ready),
      .s_crsp_op     (crsp_in_op),
      .s_crsp_txn    (crsp_in_txn),
      .s_crsp_state  (crsp_in_state),
      .s_crsp_mask   (crsp_in_mask),
      .s_crsp_err    (crsp_in_err),
      .s_cdat_valid  (cdat_in_valid),
      .s_cdat_ready  (cdat_in_ready),
      .s_cdat_kind   (cdat_in_kind),
      .s_cdat_txn    (cdat_in_txn),
      .s_cdat_line   (cdat_in_line),
      .s_cdat_half   (cdat_in_half),
      .s_cdat_sectors(cdat_in_sectors),
      .s_cdat_dirty  (cdat_in_dirty),
      .s_cdat_data   (cdat_in_data),
      .stat_hit      (stat_hit),
      .stat_miss     (stat_miss),
      .stat_snoop    (stat_snoop),
      .stat_writeback(stat_writeback)
  );

  rk_fabric_port u_fabric_port (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_creq_valid           (creq_valid),
      .s_creq_ready           (creq_ready),
      .s_creq_op              (creq_op),
      .s_creq_txn             (creq_txn),
      .s_creq_line            (creq_line),
      .s_creq_mask            (creq_mask),
      .s_crsp_valid           (crsp_out_valid),
      .s_crsp_ready           (crsp_out_ready),
      .s_crsp_op              (crsp_out_op),
      .s_crsp_txn             (crsp_out_txn),
      .s_crsp_line            (crsp_out_line),
      .s_crsp_state           (crsp_out_state),
      .s_crsp_data            (crsp_out_data),
      .s_crsp_err             (crsp_out_err),
      .s_cdat_valid           (cdat_out_valid),
      .s_cdat_ready           (cdat_out_ready),
      .s_cdat_kind            (cdat_out_kind),
      .s_cdat_txn             (cdat_out_txn),
      .s_cdat_line            (cdat_out_line),
      .s_cdat_half            (cdat_out_half),
      .s_cdat_sectors         (cdat_out_sectors),
      .s_cdat_dirty           (cdat_out_dirty),
      .s_cdat_data            (cdat_out_data),
      .m_csnp_valid           (csnp_valid),
      .m_csnp_ready           (csnp_ready),
      .m_csnp_op              (csnp_op),
      .m_csnp_txn             (csnp_txn),
      .m_csnp_line            (csnp_line),
      .m_crsp_valid           (crsp_in_valid),
      .m_crsp_ready           (crsp_in_ready),
      .m_crsp_op              (crsp_in_op),
      .m_crsp_txn             (crsp_in_txn),
      .m_crsp_state           (crsp_in_state),
      .m_crsp_mask            (crsp_in_mask),
      .m_crsp_err             (crsp_in_err),
      .m_cdat_valid           (cdat_in_valid),
      .m_cdat_ready           (cdat_in_ready),
      .m_cdat_kind            (cdat_in_kind),
      .m_cdat_txn             (cdat_in_txn),
      .m_cdat_line            (cdat_in_line),
      .m_cdat_half            (cdat_in_half),
      .m_cdat_sectors         (cdat_in_sectors),
      .m_cdat_dirty           (cdat_in_dirty),
      .m_cdat_data            (cdat_in_data),
      .s_prsp_valid           (1'b0),
      .s_prsp_ready           (),
      .s_prsp_op              ({`RK_FAB_OP_W{1'b0}}),
      .s_prsp_txn             ({`RK_FAB_TXN_W{1'b0}}),
      .s_prsp_line            ({`RK_LINE_ADDR_W{1'b0}}),
      .s_prsp_err             ({`RK_ERR_W{1'b0}}),
      .s_pdat_valid           (1'b0),
      .s_pdat_ready           (),
      .s_pdat_kind            ({`RK_FAB_OP_W{1'b0}}),
      .s_pdat_txn             ({`RK_FAB_TXN_W{1'b0}}),
      .s_pdat_line            ({`RK_LINE_ADDR_W{1'b0}}),
      .s_pdat_half            (1'b0),
      .s_pdat_sectors         ({`RK_FAB_HALF_SECTORS{1'b0}}),
      .s_pdat_dirty           ({`RK_FAB_HALF_SECTORS{1'b0}}),
      .s_pdat_data            ({`RK_FAB_DATA_W{1'b0}}),
      .m_pwdat_valid          (),
      .m_pwdat_ready          (1'b0),
      .m_pwdat_txn            (),
      .m_pwdat_half           (),
      .m_pwdat_data           (),
      .s_recall_valid         (1'b0),
      .s_recall_ready         (recall_ready),
      .s_recall_tag           ('0),
      .s_recall_line          ('0),
      .m_recall_done_valid    (recall_done_valid),
      .m_recall_done_tag      (recall_done_tag),
      .m_recall_done_line     (recall_done_line),
      .m_recall_done_err      (recall_done_err),
      .m_flush_done_valid     (flush_done_valid),
      .m_fab_req_valid        (m_fab_req_valid),
      .m_fab_req_op           (m_fab_req_op),
      .m_fab_req_txn          (m_fab_req_txn),
      .m_fab_req_line         (m_fab_req_line),
      .m_fab_req_mask         (m_fab_req_mask),
      .m_fab_req_recall       (m_fab_req_recall),
      .m_fab_req_credit       (m_fab_req_credit),
      .m_fab_req_recall_credit(m_fab_req_recall_credit),
      .m_fab_rsp_valid        (m_fab_rsp_valid),
      .m_fab_rsp_op           (m_fab_rsp_op),
      .m_fab_rsp_txn          (m_fab_rsp_txn),
      .m_fab_rsp_line         (m_fab_rsp_line),
      .m_fab_rsp_state        (m_fab_rsp_state),
      .m_fab_rsp_data         (m_fab_rsp_data),
      .m_fab_rsp_err          (m_fab_rsp_err),
      .m_fab_rsp_credit       (m_fab_rsp_credit),
      .m_fab_dat_valid        (m_fab_dat_valid),
      .m_fab_dat_kind         (m_fab_dat_kind),
      .m_fab_dat_txn          (m_fab_dat_txn),
      .m_fab_dat_line         (m_fab_dat_line),
      .m_fab_dat_half         (m_fab_dat_half),
      .m_fab_dat_sectors      (m_fab_dat_sectors),
      .m_fab_dat_dirty        (m_fab_dat_dirty),
      .m_fab_dat_data         (m_fab_dat_data),
      .m_fab_dat_credit       (m_fab_dat_credit),
      .s_fab_snp_valid        (s_fab_snp_valid),
      .s_fab_snp_op           (s_fab_snp_op),
      .s_fab_snp_txn          (s_fab_snp_txn),
      .s_fab_snp_line         (s_fab_snp_line),
      .s_fab_snp_credit       (s_fab_snp_credit),
      .s_fab_rsp_valid        (s_fab_rsp_valid),
      .s_fab_rsp_op           (s_fab_rsp_op),
      .s_fab_rsp_txn          (s_fab_rsp_txn),
      .s_fab_rsp_state        (s_fab_rsp_state),
      .s_fab_rsp_mask         (s_fab_rsp_mask),
      .s_fab_rsp_err          (s_fab_rsp_err),
      .s_fab_rsp_credit       (s_fab_rsp_credit),
      .s_fab_dat_valid        (s_fab_dat_valid),
      .s_fab_dat_kind         (s_fab_dat_kind),
      .s_fab_dat_txn          (s_fab_dat_txn),
      .s_fab_dat_line         (s_fab_dat_line),
      .s_fab_dat_half         (s_fab_dat_half),
      .s_fab_dat_sectors      (s_fab_dat_sectors),
      .s_fab_dat_dirty        (s_fab_dat_dirty),
      .s_fab_dat_data         (s_fab_dat_data),
      .s_fab_dat_credit       (s_fab_dat_credit)
  );

endmodule
