// Client cache with its miss and snoop controller
//
// GPU reads and writes, snoops and miss completions share one lookup
// pipeline. Misses wait in the miss table for the home's Comp and fill, dirty
// victims leave through the writeback buffer, and answers to the device are
// built from one copy of the line each.
`include "rk_defs.vh"

module rk_client #(
    parameter CACHE_BYTES = 524288,
    parameter MSHRS = `RK_CLIENT_MSHRS,
    parameter WRITEBACK_ENTRIES = `RK_WRITEBACK_ENTRIES
) (
    input wire clk,
    input wire rst_n,
    input wire link_up,
    input wire link_down,

    // ReadSectors in
    input  wire                  s_req_valid,
    output wire                  s_req_ready,
    input  wire [`RK_SLOT_W-1:0] s_req_header,

    // WriteSectors in
    input  wire                     s_wrt_valid,
    output wire                     s_wrt_ready,
    input  wire [   `RK_SLOT_W-1:0] s_wrt_header,
    input  wire [`RK_PAYLOAD_W-1:0] s_wrt_data,
    input  wire [              2:0] s_wrt_count,
    input  wire                     s_wrt_last,

    // ReadData out
    output wire                     m_dat_valid,
    input  wire                     m_dat_ready,
    output wire [   `RK_SLOT_W-1:0] m_dat_header,
    output wire [`RK_PAYLOAD_W-1:0] m_dat_data,
    output wire [              2:0] m_dat_count,
    output wire                     m_dat_last,

    // ReadError and WriteDone out
    output wire                  m_rsp_valid,
    input  wire                  m_rsp_ready,
    output wire [`RK_SLOT_W-1:0] m_rsp_header,

    // Requests to the fabric port
    output wire                       m_creq_valid,
    input  wire                       m_creq_ready,
    output wire [   `RK_FAB_OP_W-1:0] m_creq_op,
    output wire [  `RK_FAB_TXN_W-1:0] m_creq_txn,
    output wire [`RK_LINE_ADDR_W-1:0] m_creq_line,
    output wire [     `RK_MASK_W-1:0] m_creq_mask,

    // Responses to the fabric port
    output wire                       m_crsp_valid,
    input  wire                       m_crsp_ready,
    output wire [   `RK_FAB_OP_W-1:0] m_crsp_op,
    output wire [  `RK_FAB_TXN_W-1:0] m_crsp_txn,
    output wire [`RK_LINE_ADDR_W-1:0] m_crsp_line,
    output wire [    `RK_MOESI_W-1:0] m_crsp_state,
    output wire                       m_crsp_data,
    output wire [      `RK_ERR_W-1:0] m_crsp_err,

    // Data to the fabric port
    output wire                            m_cdat_valid,
    input  wire                            m_cdat_ready,
    output wire [        `RK_FAB_OP_W-1:0] m_cdat_kind,
    output wire [       `RK_FAB_TXN_W-1:0] m_cdat_txn,
    output wire [     `RK_LINE_ADDR_W-1:0] m_cdat_line,
    output wire                            m_cdat_half,
    output wire [`RK_FAB_HALF_SECTORS-1:0] m_cdat_sectors,
    output wire [`RK_FAB_HALF_SECTORS-1:0] m_cdat_dirty,
    output wire [      `RK_FAB_DATA_W-1:0] m_cdat_data,

    // Snoops from the fabric port
    input  wire                       s_csnp_valid,
    output wire                       s_csnp_ready,
    input  wire [   `RK_FAB_OP_W-1:0] s_csnp_op,
    input  wire [  `RK_FAB_TXN_W-1:0] s_csnp_txn,
    input  wire [`RK_LINE_ADDR_W-1:0] s_csnp_line,

    // Home responses from the fabric port
    input  wire                     s_crsp_valid,
    output wire                     s_crsp_ready,
    input  wire [ `RK_FAB_OP_W-1:0] s_crsp_op,
    input  wire [`RK_FAB_TXN_W-1:0] s_crsp_txn,
    input  wire [  `RK_MOESI_W-1:0] s_crsp_state,
    input  wire [   `RK_MASK_W-1:0] s_crsp_mask,
    input  wire [    `RK_ERR_W-1:0] s_crsp_err,

    // Fill data from the fabric port
    input  wire                            s_cdat_valid,
    output wire                            s_cdat_ready,
    input  wire [        `RK_FAB_OP_W-1:0] s_cdat_kind,
    input  wire [       `RK_FAB_TXN_W-1:0] s_cdat_txn,
    input  wire [     `RK_LINE_ADDR_W-1:0] s_cdat_line,
    input  wire                            s_cdat_half,
    input  wire [`RK_FAB_HALF_SECTORS-1:0] s_cdat_sectors,
    input  wire [`RK_FAB_HALF_SECTORS-1:0] s_cdat_dirty,
    input  wire [      `RK_FAB_DATA_W-1:0] s_cdat_data,

    output wire stat_hit,
    output wire stat_miss,
    output wire stat_snoop,
    output wire stat_writeback,

    // Comps with POISON, a cycle after each, and the line of the miss
    output wire                       evt_poison_error,
    output wire [`RK_LINE_ADDR_W-1:0] evt_poison_line
);

  localparam SETS = CACHE_BYTES / (`RK_LINE_BYTES * `RK_CLIENT_WAYS);
  localparam SET_W = $clog2(SETS);
  localparam MSHR_W = `RK_CLIENT_MSHR_W;
  localparam HALF = `RK_FAB_HALF_SECTORS;
  localparam CRSP_W = `RK_FAB_OP_W + `RK_FAB_TXN_W + `RK_LINE_ADDR_W + `RK_MOESI_W + 1;
  localparam SDAT_W = `RK_FAB_TXN_W + `RK_LINE_ADDR_W + `RK_MASK_W + `RK_LINE_W;
  localparam [`RK_FAB_TXN_W-1:0] WB_BASE = `RK_FAB_TXN_WB_BASE;

  wire [`RK_LINK_EPOCH_W-1:0] epoch;

  // No input is taken in reset or in the cycle it ends
  reg                         running_reg;
  wire                        wrt_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg <= 1'b0;
    end else begin
      running_reg <= 1'b1;
    end
  end

  assign s_wrt_ready = wrt_ready && running_reg;

  // Write intake
  localparam WRITE_ENTRIES = 8;
  localparam WR_PTR_W = $clog2(WRITE_ENTRIES) + 1;

  wire                        wr_valid;
  wire                        wr_take;
  wire [        WR_PTR_W-1:0] wr_pointer;
  wire [       `RK_TAG_W-1:0] wr_tag;
  wire [ `RK_LINE_ADDR_W-1:0] wr_line;
  wire [      `RK_MASK_W-1:0] wr_mask;
  wire [      `RK_MASK_W-1:0] wr_partial;
  wire [`RK_LINK_EPOCH_W-1:0] wr_epoch;
  wire                        wr_rewind_valid;
  wire [        WR_PTR_W-1:0] wr_rewind_pointer;
  wire                        wr_release;
  wire                        wr_read_valid;
  wire [        WR_PTR_W-1:0] wr_read_pointer;
  wire [  `RK_LINE_BYTES-1:0] wr_enables;
  wire [      `RK_LINE_W-1:0] wr_data;

  rk_client_write_intake #(
      .DEPTH(WRITE_ENTRIES),
      .PTR_W(WR_PTR_W)
  ) u_write_intake (
      .clk           (clk),
      .rst_n         (rst_n),
      .link_down     (link_down),
      .epoch         (epoch),
      .s_wrt_valid   (s_wrt_valid && running_reg),
      .s_wrt_ready   (wrt_ready),
      .s_wrt_header  (s_wrt_header),
      .s_wrt_data    (s_wrt_data),
      .s_wrt_count   (s_wrt_count),
      .s_wrt_last    (s_wrt_last),
      .m_valid       (wr_valid),
      .m_take        (wr_take),
      .m_pointer     (wr_pointer),
      .m_tag         (wr_tag),
      .m_line        (wr_line),
      .m_mask        (wr_mask),
      .m_partial     (wr_partial),
      .m_epoch       (wr_epoch),
      .rewind_valid  (wr_rewind_valid),
      .rewind_pointer(wr_rewind_pointer),
      .release_valid (wr_release),
      .read_valid    (wr_read_valid),
      .read_pointer  (wr_read_pointer),
      .read_enables  (wr_enables),
      .read_data     (wr_data)
  );

  // Miss table signals
  wire mshr_cam_valid;
  wire [`RK_LINE_ADDR_W-1:0] mshr_cam_line;
  wire mshr_match_any;
  wire [MSHR_W-1:0] mshr_match_index_unused;
  wire mshr_match_write;
  wire mshr_match_issued;
  wire mshr_match_full;
  wire [`RK_MASK_W-1:0] mshr_match_fetch;
  wire mshr_free_any;
  wire [MSHR_W-1:0] mshr_free_index;
  wire mshr_alloc_valid;
  wire mshr_alloc_write;
  wire [`RK_LINE_ADDR_W-1:0] mshr_alloc_line;
  wire [`RK_CLIENT_WAY_W-1:0] mshr_alloc_way;
  wire mshr_alloc_present;
  wire [`RK_MASK_W-1:0] mshr_alloc_fetch;
  wire [`RK_MASK_W-1:0] mshr_alloc_held_valid;
  wire [`RK_MASK_W-1:0] mshr_alloc_held_dirty;
  wire mshr_alloc_park;
  wire mshr_alloc_wake;
  wire mshr_park_progress;
  wire mshr_park_valid;
  wire mshr_park_take;
  wire [`RK_LINE_ADDR_W-1:0] mshr_park_line;
  wire [`RK_TAG_W-1:0] mshr_park_tag;
  wire [`RK_MASK_W-1:0] mshr_park_mask;
  wire [`RK_LINK_EPOCH_W-1:0] mshr_park_epoch;
  wire mshr_attach_valid;
  wire [`RK_MASK_W-1:0] mshr_attach_fetch;
  wire [`RK_TAG_W-1:0] mshr_waiter_tag;
  wire [`RK_MASK_W-1:0] mshr_waiter_mask;
  wire [`RK_LINK_EPOCH_W-1:0] mshr_waiter_epoch;
  wire mshr_snoop_update_valid;
  wire mshr_snoop_update_invalid;
  wire mshr_complete_valid;
  wire mshr_complete_take;
  wire [MSHR_W-1:0] mshr_complete_index;
  wire [`RK_LINE_ADDR_W-1:0] mshr_complete_line;
  wire [`RK_CLIENT_WAY_W-1:0] mshr_complete_way;
  wire mshr_complete_write;
  wire mshr_complete_present;
  wire mshr_complete_error;
  wire [`RK_MOESI_W-1:0] mshr_complete_state;
  wire [4*`RK_TAG_W-1:0] mshr_complete_waiter_tags;
  wire [4*`RK_MASK_W-1:0] mshr_complete_waiter_masks;
  wire [4*`RK_LINK_EPOCH_W-1:0] mshr_complete_waiter_epochs;
  wire [3:0] mshr_complete_waiter_valid;
  wire [MSHR_W-1:0] mshr_retire_index;
  wire [`RK_MASK_W-1:0] mshr_retire_held_valid;
  wire [`RK_MASK_W-1:0] mshr_retire_held_dirty;
  wire [`RK_MASK_W-1:0] mshr_retire_fill_written;
  wire [`RK_MASK_W-1:0] mshr_retire_fill_dirty;
  wire mshr_retire_valid;
  wire mshr_retire_ack;
  wire mshr_retire_event;
  wire issue_valid;
  wire issue_ready;
  wire [`RK_FAB_OP_W-1:0] issue_op;
  wire [MSHR_W-1:0] issue_index;
  wire [`RK_LINE_ADDR_W-1:0] issue_line;
  wire [`RK_MASK_W-1:0] issue_mask;
  wire [1:0] fill_write_valid;
  wire [1:0] fill_write_grant;
  wire [2*SET_W-1:0] fill_write_set;
  wire [2*`RK_CLIENT_WAY_W-1:0] fill_write_way;
  wire [`RK_MASK_W-1:0] fill_write_banks;
  wire [`RK_LINE_W-1:0] fill_write_data;
  wire fill_in_ready;

  // Home responses: Comp, failed or not, to the miss table and WbAck to the buffer
  wire crsp_for_buffer = (s_crsp_txn[`RK_FAB_TXN_W-1:`RK_FAB_TXN_W-3] == WB_BASE[`RK_FAB_TXN_W-1:`RK_FAB_TXN_W-3]);
  wire crsp_for_mshr = !s_crsp_txn[`RK_FAB_TXN_W-1];
  wire comp_valid = s_crsp_valid && running_reg && crsp_for_mshr && (s_crsp_op == `RK_FAB_COMP);
  wire comp_error = s_crsp_err != `RK_ERR_OK;
  wire ack_valid = s_crsp_valid && running_reg && crsp_for_buffer && (s_crsp_op == `RK_FAB_WB_ACK);

  assign s_crsp_ready = running_reg;

  // Poisoned Comps
  reg poison_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      poison_reg <= 1'b0;
    end else begin
      poison_reg <= comp_valid && (s_crsp_err == `RK_ERR_POISON);
    end
  end

  assign evt_poison_error = poison_reg;

  // Fill beats; any other data kind is not for the client and is dropped
  wire fill_beat = (s_cdat_kind == `RK_FAB_DAT_FILL) && !s_cdat_txn[`RK_FAB_TXN_W-1];
  // A fill finds its MSHR by txn, so its line goes unread
  wire unused_fill_line = &{1'b0, s_cdat_line};

  assign s_cdat_ready = running_reg && (fill_beat ? fill_in_ready : 1'b1);

  rk_client_mshr #(
      .SET_W  (SET_W),
      .ENTRIES(MSHRS)
  ) u_mshr (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cam_valid             (mshr_cam_valid),
      .cam_line              (mshr_cam_line),
      .match_any             (mshr_match_any),
      .match_index           (mshr_match_index_unused),
      .match_write           (mshr_match_write),
      .match_issued          (mshr_match_issued),
      .match_full            (mshr_match_full),
      .match_fetch           (mshr_match_fetch),
      .free_any              (mshr_free_any),
      .free_index            (mshr_free_index),
      .alloc_valid           (mshr_alloc_valid),
      .alloc_write           (mshr_alloc_write),
      .alloc_line            (mshr_alloc_line),
      .alloc_way             (mshr_alloc_way),
      .alloc_present         (mshr_alloc_present),
      .alloc_fetch           (mshr_alloc_fetch),
      .alloc_held_valid      (mshr_alloc_held_valid),
      .alloc_held_dirty      (mshr_alloc_held_dirty),
      .alloc_park            (mshr_alloc_park),
      .alloc_wake            (mshr_alloc_wake),
      .park_progress         (mshr_park_progress),
      .park_valid            (mshr_park_valid),
      .park_take             (mshr_park_take),
      .park_line             (mshr_park_line),
      .park_tag              (mshr_park_tag),
      .park_mask             (mshr_park_mask),
      .park_epoch            (mshr_park_epoch),
      .attach_valid          (mshr_attach_valid),
      .attach_fetch          (mshr_attach_fetch),
      .waiter_tag            (mshr_waiter_tag),
      .waiter_mask           (mshr_waiter_mask),
      .waiter_epoch          (mshr_waiter_epoch),
      .snoop_update_valid    (mshr_snoop_update_valid),
      .snoop_update_invalid  (mshr_snoop_update_invalid),
      .complete_valid        (mshr_complete_valid),
      .complete_take         (mshr_complete_take),
      .complete_index        (mshr_complete_index),
      .complete_line         (mshr_complete_line),
      .complete_way          (mshr_complete_way),
      .complete_write        (mshr_complete_write),
      .complete_present      (mshr_complete_present),
      .complete_error        (mshr_complete_error),
      .complete_state        (mshr_complete_state),
      .complete_waiter_tags  (mshr_complete_waiter_tags),
      .complete_waiter_masks (mshr_complete_waiter_masks),
      .complete_waiter_epochs(mshr_complete_waiter_epochs),
      .complete_waiter_valid (mshr_complete_waiter_valid),
      .retire_index          (mshr_retire_index),
      .retire_held_valid     (mshr_retire_held_valid),
      .retire_held_dirty     (mshr_retire_held_dirty),
      .retire_fill_written   (mshr_retire_fill_written),
      .retire_fill_dirty     (mshr_retire_fill_dirty),
      .retire_valid          (mshr_retire_valid),
      .retire_ack            (mshr_retire_ack),
      .ack_sent_valid        (m_crsp_valid && m_crsp_ready && (m_crsp_op == `RK_FAB_COMP_ACK)),
      .ack_sent_index        (m_crsp_txn[MSHR_W-1:0]),
      .issue_valid           (issue_valid),
      .issue_ready           (issue_ready),
      .issue_op              (issue_op),
      .issue_index           (issue_index),
      .issue_line            (issue_line),
      .issue_mask            (issue_mask),
      .comp_valid            (comp_valid),
      .comp_index            (s_crsp_txn[MSHR_W-1:0]),
      .comp_error            (comp_error),
      .comp_state            (comp_error ? s_crsp_err : s_crsp_state),
      .comp_mask             (s_crsp_mask),
      .error_line            (evt_poison_line),
      .fill_in_valid         (s_cdat_valid && running_reg && fill_beat),
      .fill_in_ready         (fill_in_ready),
      .fill_in_index         (s_cdat_txn[MSHR_W-1:0]),
      .fill_in_half          (s_cdat_half),
      .fill_in_sectors       (s_cdat_sectors),
      .fill_in_dirty         (s_cdat_dirty),
      .fill_in_data          (s_cdat_data),
      .fill_write_valid      (fill_write_valid),
      .fill_write_grant      (fill_write_grant),
      .fill_write_set        (fill_write_set),
      .fill_write_way        (fill_write_way),
      .fill_write_banks      (fill_write_banks),
      .fill_write_data       (fill_write_data),
      .retire_event          (mshr_retire_event)
  );

  // Writeback buffer
  wire                       wb_cam_valid;
  wire [`RK_LINE_ADDR_W-1:0] wb_cam_line;
  wire                       wb_match_any;
  wire [`RK_WRITEBACK_W-1:0] wb_match_index;
  wire [     `RK_MASK_W-1:0] wb_match_dirty;
  wire                       wb_free_any;
  wire [`RK_WRITEBACK_W-1:0] wb_free_index;
  wire                       wb_alloc_valid;
  wire [`RK_LINE_ADDR_W-1:0] wb_alloc_line;
  wire [     `RK_MASK_W-1:0] wb_alloc_dirty;
  wire                       wb_data_write_valid;
  wire [`RK_WRITEBACK_W-1:0] wb_data_write_index;
  wire [     `RK_LINE_W-1:0] wb_data_write;
  wire                       wb_snoop_read_valid;
  wire [`RK_WRITEBACK_W-1:0] wb_snoop_read_index;
  wire [     `RK_LINE_W-1:0] wb_snoop_read_data;
  wire                       wb_free_event;
  wire                       wb_req_valid;
  wire                       wb_req_ready;
  wire [  `RK_FAB_TXN_W-1:0] wb_req_txn;
  wire [`RK_LINE_ADDR_W-1:0] wb_req_line;
  wire [     `RK_MASK_W-1:0] wb_req_mask;
  wire                       wb_dat_valid;
  wire                       wb_dat_ready;
  wire [  `RK_FAB_TXN_W-1:0] wb_dat_txn;
  wire [`RK_LINE_ADDR_W-1:0] wb_dat_line;
  wire                       wb_dat_half;
  wire [           HALF-1:0] wb_dat_sectors;
  wire [ `RK_FAB_DATA_W-1:0] wb_dat_data;
  wire                       wb_dat_last;

  rk_client_wbuf #(
      .ENTRIES(WRITEBACK_ENTRIES)
  ) u_wbuf (
      .clk             (clk),
      .rst_n           (rst_n),
      .cam_valid       (wb_cam_valid),
      .cam_line        (wb_cam_line),
      .match_any       (wb_match_any),
      .match_index     (wb_match_index),
      .match_dirty     (wb_match_dirty),
      .free_any        (wb_free_any),
      .free_index      (wb_free_index),
      .alloc_valid     (wb_alloc_valid),
      .alloc_line      (wb_alloc_line),
      .alloc_dirty     (wb_alloc_dirty),
      .data_write_valid(wb_data_write_valid),
      .data_write_index(wb_data_write_index),
      .data_write      (wb_data_write),
      .snoop_read_valid(wb_snoop_read_valid),
      .snoop_read_index(wb_snoop_read_index),
      .snoop_read_data (wb_snoop_read_data),
      .req_valid       (wb_req_valid),
      .req_ready       (wb_req_ready),
      .req_txn         (wb_req_txn),
      .req_line        (wb_req_line),
      .req_mask        (wb_req_mask),
      .dat_valid       (wb_dat_valid),
      .dat_ready       (wb_dat_ready),
      .dat_txn         (wb_dat_txn),
      .dat_line        (wb_dat_line),
      .dat_half        (wb_dat_half),
      .dat_sectors     (wb_dat_sectors),
      .dat_data        (wb_dat_data),
      .dat_last        (wb_dat_last),
      .ack_valid       (ack_valid),
      .ack_index       (s_crsp_txn[`RK_WRITEBACK_W-1:0]),
      .free_event      (wb_free_event)
  );

  // Answers to the device
  // One entry for each operation that may be in flight towards it, and five
  // to buffer answers for the link
  localparam ANSWER_ENTRIES = 9;

  wire                                ans_push_valid;
  wire [                         1:0] ans_push_kind;
  wire [               `RK_ERR_W-1:0] ans_push_err;
  wire [         `RK_LINE_ADDR_W-1:0] ans_push_line;
  wire [              `RK_LINE_W-1:0] ans_push_data;
  wire [             4*`RK_TAG_W-1:0] ans_push_tags;
  wire [            4*`RK_MASK_W-1:0] ans_push_masks;
  wire [      4*`RK_LINK_EPOCH_W-1:0] ans_push_epochs;
  wire [                         3:0] ans_push_waiters;
  wire [$clog2(ANSWER_ENTRIES+1)-1:0] ans_count;
  wire                                ans_pop_unused;

  rk_client_answer #(
      .DEPTH(ANSWER_ENTRIES)
  ) u_answer (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (ans_push_valid),
      .push_kind   (ans_push_kind),
      .push_err    (ans_push_err),
      .push_line   (ans_push_line),
      .push_data   (ans_push_data),
      .push_tags   (ans_push_tags),
      .push_masks  (ans_push_masks),
      .push_epochs (ans_push_epochs),
      .push_waiters(ans_push_waiters),
      .count       (ans_count),
      .pop         (ans_pop_unused),
      .epoch       (epoch),
      .m_dat_valid (m_dat_valid),
      .m_dat_ready (m_dat_ready),
      .m_dat_header(m_dat_header),
      .m_dat_data  (m_dat_data),
      .m_dat_count (m_dat_count),
      .m_dat_last  (m_dat_last),
      .m_rsp_valid (m_rsp_valid),
      .m_rsp_ready (m_rsp_ready),
      .m_rsp_header(m_rsp_header)
  );

  // Snoop responses and CompAck
  wire                       crsp_push_valid;
  wire [   `RK_FAB_OP_W-1:0] crsp_push_op;
  wire [  `RK_FAB_TXN_W-1:0] crsp_push_txn;
  wire [`RK_LINE_ADDR_W-1:0] crsp_push_line;
  wire [    `RK_MOESI_W-1:0] crsp_push_state;
  wire                       crsp_push_data;
  wire [                2:0] crsp_count;
  wire                       crsp_ready_unused;

  rk_fifo #(
      .WIDTH(CRSP_W),
      .DEPTH(4)
  ) u_crsp_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(crsp_push_valid),
      .s_ready(crsp_ready_unused),
      .s_data ({crsp_push_op, crsp_push_txn, crsp_push_line, crsp_push_state, crsp_push_data}),
      .m_valid(m_crsp_valid),
      .m_ready(m_crsp_ready),
      .m_data ({m_crsp_op, m_crsp_txn, m_crsp_line, m_crsp_state, m_crsp_data}),
      .count  (crsp_count)
  );

  assign m_crsp_err = `RK_ERR_OK;

  // Snoop data, sent as its dirty halves
  wire                       sdat_push_valid;
  wire [  `RK_FAB_TXN_W-1:0] sdat_push_txn;
  wire [`RK_LINE_ADDR_W-1:0] sdat_push_line;
  wire [     `RK_MASK_W-1:0] sdat_push_mask;
  wire [     `RK_LINE_W-1:0] sdat_push_data;
  wire [                1:0] sdat_count;
  wire                       sdat_ready_unused;
  wire                       sdat_valid;
  wire                       sdat_pop;
  wire [  `RK_FAB_TXN_W-1:0] sdat_txn;
  wire [`RK_LINE_ADDR_W-1:0] sdat_line;
  wire [     `RK_MASK_W-1:0] sdat_mask;
  wire [     `RK_LINE_W-1:0] sdat_data;
  reg                        sdat_half_reg;

  rk_fifo #(
      .WIDTH(SDAT_W),
      .DEPTH(2)
  ) u_sdat_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(sdat_push_valid),
      .s_ready(sdat_ready_unused),
      .s_data ({sdat_push_txn, sdat_push_line, sdat_push_mask, sdat_push_data}),
      .m_valid(sdat_valid),
      .m_ready(sdat_pop),
      .m_data ({sdat_txn, sdat_line, sdat_mask, sdat_data}),
      .count  (sdat_count)
  );

  wire sdat_low = |sdat_mask[HALF-1:0];
  // Snoop data carries no mask, so it always ends with a half-1 beat, empty
  // when no high sector is dirty
  wire sdat_beat_half = sdat_half_reg || !sdat_low;
  wire sdat_last = sdat_beat_half;

  // Data channel: one message's beats go out together
  localparam [1:0] OWNER_NONE = 2'd0;
  localparam [1:0] OWNER_SNOOP = 2'd1;
  localparam [1:0] OWNER_BUFFER = 2'd2;

  reg [1:0] owner_reg;
  wire grant_snoop = (owner_reg == OWNER_SNOOP) || ((owner_reg == OWNER_NONE) && sdat_valid);
  wire grant_buffer = (owner_reg == OWNER_BUFFER) || ((owner_reg == OWNER_NONE) && !sdat_valid);
  wire cdat_fire = m_cdat_valid && m_cdat_ready;

  assign m_cdat_valid = grant_snoop ? sdat_valid : wb_dat_valid;
  assign m_cdat_kind = grant_snoop ? `RK_FAB_DAT_SNP : `RK_FAB_DAT_WRITE_BACK;
  assign m_cdat_txn = grant_snoop ? sdat_txn : wb_dat_txn;
  assign m_cdat_line = grant_snoop ? sdat_line : wb_dat_line;
  assign m_cdat_half = grant_snoop ? sdat_beat_half : wb_dat_half;
  assign m_cdat_sectors = grant_snoop ? (sdat_beat_half ? sdat_mask[2*HALF-1:HALF] :
      sdat_mask[HALF-1:0]) : wb_dat_sectors;
  assign m_cdat_dirty = m_cdat_sectors;
  assign m_cdat_data = grant_snoop ? (sdat_beat_half ? sdat_data[`RK_LINE_W-1:`RK_FAB_DATA_W] :
      sdat_data[`RK_FAB_DATA_W-1:0]) : wb_dat_data;

  assign sdat_pop = grant_snoop && cdat_fire && sdat_last;
  assign wb_dat_ready = grant_buffer && m_cdat_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      owner_reg     <= OWNER_NONE;
      sdat_half_reg <= 1'b0;
    end else begin
      // A beat offered and not yet taken keeps its source
      if (grant_snoop && cdat_fire) begin
        sdat_half_reg <= !sdat_last;
        owner_reg     <= sdat_last ? OWNER_NONE : OWNER_SNOOP;
      end else if (grant_buffer && cdat_fire) begin
        owner_reg <= wb_dat_last ? OWNER_NONE : OWNER_BUFFER;
      end else if (m_cdat_valid) begin
        owner_reg <= grant_snoop ? OWNER_SNOOP : OWNER_BUFFER;
      end
    end
  end

  // Requests: writebacks first, then misses
  // A request offered and not yet taken keeps its source
  reg  creq_hold_reg;
  reg  creq_hold_buffer_reg;
  wire creq_buffer = creq_hold_reg ? creq_hold_buffer_reg : wb_req_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      creq_hold_reg        <= 1'b0;
      creq_hold_buffer_reg <= 1'b0;
    end else begin
      creq_hold_reg        <= m_creq_valid && !m_creq_ready;
      creq_hold_buffer_reg <= creq_buffer;
    end
  end

  assign m_creq_valid = creq_buffer ? wb_req_valid : issue_valid;
  assign m_creq_op = creq_buffer ? `RK_FAB_WRITE_BACK : issue_op;
  assign m_creq_txn = creq_buffer ? wb_req_txn : {1'b0, issue_index};
  assign m_creq_line = creq_buffer ? wb_req_line : issue_line;
  assign m_creq_mask = creq_buffer ? wb_req_mask : issue_mask;
  assign wb_req_ready = m_creq_ready && creq_buffer;
  assign issue_ready = m_creq_ready && !creq_buffer;

  rk_client_pipe #(
      .SETS    (SETS),
      .WR_PTR_W(WR_PTR_W),
      .MSHRS   (MSHRS)
  ) u_pipe (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .link_down                  (link_down),
      .epoch                      (epoch),
      .s_req_valid                (s_req_valid && link_up),
      .s_req_ready                (s_req_ready),
      .s_req_header               (s_req_header),
      .wr_valid                   (wr_valid),
      .wr_take                    (wr_take),
      .wr_pointer                 (wr_pointer),
      .wr_tag                     (wr_tag),
      .wr_line                    (wr_line),
      .wr_mask                    (wr_mask),
      .wr_partial                 (wr_partial),
      .wr_epoch                   (wr_epoch),
      .wr_rewind_valid            (wr_rewind_valid),
      .wr_rewind_pointer          (wr_rewind_pointer),
      .wr_release                 (wr_release),
      .wr_read_valid              (wr_read_valid),
      .wr_read_pointer            (wr_read_pointer),
      .wr_enables                 (wr_enables),
      .wr_data                    (wr_data),
      .s_csnp_valid               (s_csnp_valid),
      .s_csnp_ready               (s_csnp_ready),
      .s_csnp_op                  (s_csnp_op),
      .s_csnp_txn                 (s_csnp_txn),
      .s_csnp_line                (s_csnp_line),
      .mshr_cam_valid             (mshr_cam_valid),
      .mshr_cam_line              (mshr_cam_line),
      .mshr_match_any             (mshr_match_any),
      .mshr_match_write           (mshr_match_write),
      .mshr_match_issued          (mshr_match_issued),
      .mshr_match_full            (mshr_match_full),
      .mshr_match_fetch           (mshr_match_fetch),
      .mshr_free_any              (mshr_free_any),
      .mshr_free_index            (mshr_free_index),
      .mshr_alloc_valid           (mshr_alloc_valid),
      .mshr_alloc_write           (mshr_alloc_write),
      .mshr_alloc_line            (mshr_alloc_line),
      .mshr_alloc_way             (mshr_alloc_way),
      .mshr_alloc_present         (mshr_alloc_present),
      .mshr_alloc_fetch           (mshr_alloc_fetch),
      .mshr_alloc_held_valid      (mshr_alloc_held_valid),
      .mshr_alloc_held_dirty      (mshr_alloc_held_dirty),
      .mshr_alloc_park            (mshr_alloc_park),
      .mshr_alloc_wake            (mshr_alloc_wake),
      .mshr_park_progress         (mshr_park_progress),
      .mshr_park_valid            (mshr_park_valid),
      .mshr_park_take             (mshr_park_take),
      .mshr_park_line             (mshr_park_line),
      .mshr_park_tag              (mshr_park_tag),
      .mshr_park_mask             (mshr_park_mask),
      .mshr_park_epoch            (mshr_park_epoch),
      .mshr_attach_valid          (mshr_attach_valid),
      .mshr_attach_fetch          (mshr_attach_fetch),
      .mshr_waiter_tag            (mshr_waiter_tag),
      .mshr_waiter_mask           (mshr_waiter_mask),
      .mshr_waiter_epoch          (mshr_waiter_epoch),
      .mshr_snoop_update_valid    (mshr_snoop_update_valid),
      .mshr_snoop_update_invalid  (mshr_snoop_update_invalid),
      .mshr_complete_valid        (mshr_complete_valid),
      .mshr_complete_take         (mshr_complete_take),
      .mshr_complete_index        (mshr_complete_index),
      .mshr_complete_line         (mshr_complete_line),
      .mshr_complete_way          (mshr_complete_way),
      .mshr_complete_write        (mshr_complete_write),
      .mshr_complete_present      (mshr_complete_present),
      .mshr_complete_error        (mshr_complete_error),
      .mshr_complete_state        (mshr_complete_state),
      .mshr_complete_waiter_tags  (mshr_complete_waiter_tags),
      .mshr_complete_waiter_masks (mshr_complete_waiter_masks),
      .mshr_complete_waiter_epochs(mshr_complete_waiter_epochs),
      .mshr_complete_waiter_valid (mshr_complete_waiter_valid),
      .mshr_retire_index          (mshr_retire_index),
      .mshr_retire_held_valid     (mshr_retire_held_valid),
      .mshr_retire_held_dirty     (mshr_retire_held_dirty),
      .mshr_retire_fill_written   (mshr_retire_fill_written),
      .mshr_retire_fill_dirty     (mshr_retire_fill_dirty),
      .mshr_retire_valid          (mshr_retire_valid),
      .mshr_retire_ack            (mshr_retire_ack),
      .mshr_retire_event          (mshr_retire_event),
      .fill_write_valid           (fill_write_valid),
      .fill_write_grant           (fill_write_grant),
      .fill_write_set             (fill_write_set),
      .fill_write_way             (fill_write_way),
      .fill_write_banks           (fill_write_banks),
      .fill_write_data            (fill_write_data),
      .wb_cam_valid               (wb_cam_valid),
      .wb_cam_line                (wb_cam_line),
      .wb_match_any               (wb_match_any),
      .wb_match_index             (wb_match_index),
      .wb_match_dirty             (wb_match_dirty),
      .wb_free_any                (wb_free_any),
      .wb_free_index              (wb_free_index),
      .wb_alloc_valid             (wb_alloc_valid),
      .wb_alloc_line              (wb_alloc_line),
      .wb_alloc_dirty             (wb_alloc_dirty),
      .wb_data_write_valid        (wb_data_write_valid),
      .wb_data_write_index        (wb_data_write_index),
      .wb_data_write              (wb_data_write),
      .wb_snoop_read_valid        (wb_snoop_read_valid),
      .wb_snoop_read_index        (wb_snoop_read_index),
      .wb_snoop_read_data         (wb_snoop_read_data),
      .wb_free_event              (wb_free_event),
      .ans_push_valid             (ans_push_valid),
      .ans_push_kind              (ans_push_kind),
      .ans_push_err               (ans_push_err),
      .ans_push_line              (ans_push_line),
      .ans_push_data              (ans_push_data),
      .ans_push_tags              (ans_push_tags),
      .ans_push_masks             (ans_push_masks),
      .ans_push_epochs            (ans_push_epochs),
      .ans_push_waiters           (ans_push_waiters),
      .ans_count                  (ans_count),
      .crsp_push_valid            (crsp_push_valid),
      .crsp_push_op               (crsp_push_op),
      .crsp_push_txn              (crsp_push_txn),
      .crsp_push_line             (crsp_push_line),
      .crsp_push_state            (crsp_push_state),
      .crsp_push_data             (crsp_push_data),
      .crsp_count                 (crsp_count),
      .sdat_push_valid            (sdat_push_valid),
      .sdat_push_txn              (sdat_push_txn),
      .sdat_push_line             (sdat_push_line),
      .sdat_push_mask             (sdat_push_mask),
      .sdat_push_data             (sdat_push_data),
      .sdat_count                 (sdat_count),
      .stat_hit                   (stat_hit),
      .stat_miss                  (stat_miss),
      .stat_snoop                 (stat_snoop),
      .stat_writeback             (stat_writeback)
  );

endmodule
