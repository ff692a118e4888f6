// Whole client at two sets, two miss entries and two writeback entries, with a
// home that answers within the fabric rules and one line followed by the solver
`include "rk_defs.vh"

module rk_client_formal #(
    parameter CACHE_BYTES = 2048,
    parameter MSHRS       = 2,
    parameter WRITEBACKS  = 2,
    // Requests use the lines below 2 ** LINE_BITS, two in each set by default
    parameter LINE_BITS   = $clog2(CACHE_BYTES / (`RK_LINE_BYTES * `RK_CLIENT_WAYS)) + 1
) (
    input logic clk,
    input logic rst_n,

    // Link side
    input logic                     s_req_valid,
    input logic [   `RK_SLOT_W-1:0] s_req_header,
    input logic                     s_wrt_valid,
    input logic [   `RK_SLOT_W-1:0] s_wrt_header,
    input logic [`RK_PAYLOAD_W-1:0] s_wrt_data,
    input logic [              2:0] s_wrt_count,
    input logic                     m_dat_ready,
    input logic                     m_rsp_ready,

    // Fabric side
    input logic                       m_creq_ready,
    input logic                       m_crsp_ready,
    input logic                       m_cdat_ready,
    input logic                       s_csnp_valid,
    input logic [   `RK_FAB_OP_W-1:0] s_csnp_op,
    input logic [  `RK_FAB_TXN_W-1:0] s_csnp_txn,
    input logic [`RK_LINE_ADDR_W-1:0] s_csnp_line,
    input logic                       s_crsp_valid,
    input logic [   `RK_FAB_OP_W-1:0] s_crsp_op,
    input logic [  `RK_FAB_TXN_W-1:0] s_crsp_txn,
    input logic [    `RK_MOESI_W-1:0] s_crsp_state,
    input logic [     `RK_MASK_W-1:0] s_crsp_mask,
    input logic [      `RK_ERR_W-1:0] s_crsp_err,
    input logic                       s_cdat_valid,
    input logic [  `RK_FAB_TXN_W-1:0] s_cdat_txn,
    input logic                       s_cdat_half,
    input logic [                3:0] s_cdat_dirty,

    // Followed line
    input logic [`RK_LINE_ADDR_W-1:0] followed_line
);

  localparam SETS = CACHE_BYTES / (`RK_LINE_BYTES * `RK_CLIENT_WAYS);
  localparam SET_W = $clog2(SETS);
  localparam WAYS = `RK_CLIENT_WAYS;
  localparam HALF = `RK_FAB_HALF_SECTORS;

  localparam BUSY_BIT = 19;
  localparam STATE_HI = 18;
  localparam STATE_LO = 16;
  localparam VALID_HI = 15;
  localparam VALID_LO = 8;
  localparam DIRTY_HI = 7;
  localparam DIRTY_LO = 0;

  logic                            s_req_ready;
  logic                            s_wrt_ready;
  logic                            m_dat_valid;
  logic [          `RK_SLOT_W-1:0] m_dat_header;
  logic [       `RK_PAYLOAD_W-1:0] m_dat_data;
  logic [                     2:0] m_dat_count;
  logic                            m_dat_last;
  logic                            m_rsp_valid;
  logic [          `RK_SLOT_W-1:0] m_rsp_header;
  logic                            m_creq_valid;
  logic [        `RK_FAB_OP_W-1:0] m_creq_op;
  logic [       `RK_FAB_TXN_W-1:0] m_creq_txn;
  logic [     `RK_LINE_ADDR_W-1:0] m_creq_line;
  logic [          `RK_MASK_W-1:0] m_creq_mask;
  logic                            m_crsp_valid;
  logic [        `RK_FAB_OP_W-1:0] m_crsp_op;
  logic [       `RK_FAB_TXN_W-1:0] m_crsp_txn;
  logic [     `RK_LINE_ADDR_W-1:0] m_crsp_line;
  logic [         `RK_MOESI_W-1:0] m_crsp_state;
  logic                            m_crsp_data;
  logic [           `RK_ERR_W-1:0] m_crsp_err;
  logic                            m_cdat_valid;
  logic [        `RK_FAB_OP_W-1:0] m_cdat_kind;
  logic [       `RK_FAB_TXN_W-1:0] m_cdat_txn;
  logic [     `RK_LINE_ADDR_W-1:0] m_cdat_line;
  logic                            m_cdat_half;
  logic [`RK_FAB_HALF_SECTORS-1:0] m_cdat_sectors;
  logic [`RK_FAB_HALF_SECTORS-1:0] m_cdat_dirty;
  logic [      `RK_FAB_DATA_W-1:0] m_cdat_data;
  logic                            s_csnp_ready;
  logic                            s_crsp_ready;
  logic                            s_cdat_ready;
  logic [                     3:0] s_cdat_sectors;
  logic                            stat_hit;
  logic                            stat_miss;
  logic                            stat_snoop;
  logic                            stat_writeback;
  logic                            evt_poison_error;
  logic [     `RK_LINE_ADDR_W-1:0] evt_poison_line;

  rk_client #(
      .CACHE_BYTES      (CACHE_BYTES),
      .MSHRS            (MSHRS),
      .WRITEBACK_ENTRIES(WRITEBACKS)
  ) u_client (
      .clk             (clk),
      .rst_n           (rst_n),
      .link_up         (1'b1),
      .link_down       (1'b0),
      .s_req_valid     (s_req_valid),
      .s_req_ready     (s_req_ready),
      .s_req_header    (s_req_header),
      .s_wrt_valid     (s_wrt_valid),
      .s_wrt_ready     (s_wrt_ready),
      .s_wrt_header    (s_wrt_header),
      .s_wrt_data      (s_wrt_data),
      .s_wrt_count     (s_wrt_count),
      .s_wrt_last      (1'b1),
      .m_dat_valid     (m_dat_valid),
      .m_dat_ready     (m_dat_ready),
      .m_dat_header    (m_dat_header),
      .m_dat_data      (m_dat_data),
      .m_dat_count     (m_dat_count),
      .m_dat_last      (m_dat_last),
      .m_rsp_valid     (m_rsp_valid),
      .m_rsp_ready     (m_rsp_ready),
      .m_rsp_header    (m_rsp_header),
      .m_creq_valid    (m_creq_valid),
      .m_creq_ready    (m_creq_ready),
      .m_creq_op       (m_creq_op),
      .m_creq_txn      (m_creq_txn),
      .m_creq_line     (m_creq_line),
      .m_creq_mask     (m_creq_mask),
      .m_crsp_valid    (m_crsp_valid),
      .m_crsp_ready    (m_crsp_ready),
      .m_crsp_op       (m_crsp_op),
      .m_crsp_txn      (m_crsp_txn),
      .m_crsp_line     (m_crsp_line),
      .m_crsp_state    (m_crsp_state),
      .m_crsp_data     (m_crsp_data),
      .m_crsp_err      (m_crsp_err),
      .m_cdat_valid    (m_cdat_valid),
      .m_cdat_ready    (m_cdat_ready),
      .m_cdat_kind     (m_cdat_kind),
      .m_cdat_txn      (m_cdat_txn),
      .m_cdat_line     (m_cdat_line),
      .m_cdat_half     (m_cdat_half),
      .m_cdat_sectors  (m_cdat_sectors),
      .m_cdat_dirty    (m_cdat_dirty),
      .m_cdat_data     (m_cdat_data),
      .s_csnp_valid    (s_csnp_valid),
      .s_csnp_ready    (s_csnp_ready),
      .s_csnp_op       (s_csnp_op),
      .s_csnp_txn      (s_csnp_txn),
      .s_csnp_line     (s_csnp_line),
      .s_crsp_valid    (s_crsp_valid),
      .s_crsp_ready    (s_crsp_ready),
      .s_crsp_op       (s_crsp_op),
      .s_crsp_txn      (s_crsp_txn),
      .s_crsp_state    (s_crsp_state),
      .s_crsp_mask     (s_crsp_mask),
      .s_crsp_err      (s_crsp_err),
      .s_cdat_valid    (s_cdat_valid),
      .s_cdat_ready    (s_cdat_ready),
      .s_cdat_kind     (`RK_FAB_DAT_FILL),
      .s_cdat_txn      (s_cdat_txn),
      .s_cdat_line     ({`RK_LINE_ADDR_W{1'b0}}),
      .s_cdat_half     (s_cdat_half),
      .s_cdat_sectors  (s_cdat_sectors),
      .s_cdat_dirty    (s_cdat_dirty),
      .s_cdat_data     ({`RK_FAB_DATA_W{1'b0}}),
      .stat_hit        (stat_hit),
      .stat_miss       (stat_miss),
      .stat_snoop      (stat_snoop),
      .stat_writeback  (stat_writeback),
      .evt_poison_error(evt_poison_error),
      .evt_poison_line (evt_poison_line)
  );

  // Reset in the first cycle only
  logic started_reg = 1'b0;

  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  // The followed line is picked once
  logic [`RK_LINE_ADDR_W-1:0] followed_line_reg;

  always_ff @(posedge clk) begin
    followed_line_reg <= followed_line;
  end

  // Transfers
  wire req_fire = s_req_valid && s_req_ready;
  wire wrt_fire = s_wrt_valid && s_wrt_ready;
  wire creq_fire = m_creq_valid && m_creq_ready;
  wire crsp_fire = m_crsp_valid && m_crsp_ready;
  wire snoop_fire = s_csnp_valid && s_csnp_ready;
  wire comp_fire = s_crsp_valid && s_crsp_ready;
  wire fill_fire = s_cdat_valid && s_cdat_ready;

  // Home: one record per miss entry and per writeback entry
  logic [MSHRS-1:0] asked_reg;
  logic [MSHRS-1:0] unique_reg;
  logic [MSHRS-1:0] comp_sent_reg;
  logic [MSHRS-1:0] error_sent_reg;
  logic [MSHRS-1:0] half_sent_reg[0:1];
  logic [`RK_LINE_ADDR_W-1:0] asked_line_reg[0:MSHRS-1];
  logic [`RK_MASK_W-1:0] asked_mask_reg[0:MSHRS-1];
  logic [`RK_MASK_W-1:0] fill_mask_reg[0:MSHRS-1];
  logic [`RK_MOESI_W-1:0] given_state_reg[0:MSHRS-1];
  logic [WRITEBACKS-1:0] writeback_reg;
  logic snoop_open_reg;
  logic [`RK_LINE_ADDR_W-1:0] snoop_line_reg;

  wire [`RK_FAB_TXN_W-1:0] wb_base = `RK_FAB_TXN_WB_BASE;
  wire creq_miss = creq_fire && (m_creq_op != `RK_FAB_WRITE_BACK);
  wire creq_writeback = creq_fire && (m_creq_op == `RK_FAB_WRITE_BACK);
  wire ack_fire = crsp_fire && (m_crsp_op == `RK_FAB_COMP_ACK);
  wire snoop_resp_fire = crsp_fire && (m_crsp_op == `RK_FAB_SNP_RESP);
  wire crsp_comp = s_crsp_op == `RK_FAB_COMP;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      asked_reg        <= '0;
      unique_reg       <= '0;
      comp_sent_reg    <= '0;
      error_sent_reg   <= '0;
      half_sent_reg[0] <= '0;
      half_sent_reg[1] <= '0;
      writeback_reg    <= '0;
      snoop_open_reg   <= 1'b0;
    end else begin
      if (creq_miss) begin
        asked_reg[m_creq_txn]        <= 1'b1;
        unique_reg[m_creq_txn]       <= m_creq_op == `RK_FAB_RD_UNIQUE;
        comp_sent_reg[m_creq_txn]    <= 1'b0;
        half_sent_reg[0][m_creq_txn] <= 1'b0;
        half_sent_reg[1][m_creq_txn] <= 1'b0;
        asked_line_reg[m_creq_txn]   <= m_creq_line;
        asked_mask_reg[m_creq_txn]   <= m_creq_mask;
      end
      if (creq_writeback) begin
        writeback_reg[m_creq_txn-wb_base] <= 1'b1;
      end
      if (comp_fire && crsp_comp) begin
        comp_sent_reg[s_crsp_txn]   <= 1'b1;
        error_sent_reg[s_crsp_txn]  <= s_crsp_err != `RK_ERR_OK;
        fill_mask_reg[s_crsp_txn]   <= s_crsp_mask;
        given_state_reg[s_crsp_txn] <= s_crsp_state;
      end
      if (comp_fire && !crsp_comp) begin
        writeback_reg[s_crsp_txn-wb_base] <= 1'b0;
      end
      if (fill_fire) begin
        half_sent_reg[s_cdat_half][s_cdat_txn] <= 1'b1;
      end
      if (ack_fire) begin
        asked_reg[m_crsp_txn] <= 1'b0;
      end
      if (snoop_fire) begin
        snoop_open_reg <= 1'b1;
        snoop_line_reg <= s_csnp_line;
      end else if (snoop_resp_fire) begin
        snoop_open_reg <= 1'b0;
      end
    end
  end

  // A line with a Comp out and no CompAck back yet
  logic snoop_line_acking;

  always_comb begin
    snoop_line_acking = 1'b0;
    for (int entry = 0; entry < MSHRS; entry++) begin
      if (asked_reg[entry] && comp_sent_reg[entry] && (asked_line_reg[entry] == s_csnp_line)) begin
        snoop_line_acking = 1'b1;
      end
    end
  end

  // Fill beat: the half of the Comp's mask not yet sent, in half order. The
  // first beat may come in the cycle of the Comp.
  wire [`RK_FAB_TXN_W-1:0] fill_txn = s_cdat_txn;
  wire fill_with_comp = comp_fire && crsp_comp && (s_crsp_txn == fill_txn);
  wire [`RK_MASK_W-1:0] fill_mask = fill_with_comp ? s_crsp_mask : fill_mask_reg[fill_txn[0]];
  assign s_cdat_sectors = s_cdat_half ? fill_mask[2*HALF-1:HALF] : fill_mask[HALF-1:0];

  // Held inputs: a channel offered and not taken keeps its payload
  logic                       req_hold_reg;
  logic [     `RK_SLOT_W-1:0] req_header_reg;
  logic                       wrt_hold_reg;
  logic [     `RK_SLOT_W-1:0] wrt_header_reg;
  logic                       snoop_hold_reg;
  logic [   `RK_FAB_OP_W-1:0] snoop_op_reg;
  logic [`RK_LINE_ADDR_W-1:0] snoop_hold_line_reg;
  logic                       fill_hold_reg;
  logic [  `RK_FAB_TXN_W-1:0] fill_txn_reg;
  logic                       fill_half_reg;
  logic [                3:0] fill_dirty_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_hold_reg   <= 1'b0;
      wrt_hold_reg   <= 1'b0;
      snoop_hold_reg <= 1'b0;
      fill_hold_reg  <= 1'b0;
    end else begin
      req_hold_reg   <= s_req_valid && !s_req_ready;
      wrt_hold_reg   <= s_wrt_valid && !s_wrt_ready;
      snoop_hold_reg <= s_csnp_valid && !s_csnp_ready;
      fill_hold_reg  <= s_cdat_valid && !s_cdat_ready;
    end
    req_header_reg      <= s_req_header;
    wrt_header_reg      <= s_wrt_header;
    snoop_op_reg        <= s_csnp_op;
    snoop_hold_line_reg <= s_csnp_line;
    fill_txn_reg        <= s_cdat_txn;
    fill_half_reg       <= s_cdat_half;
    fill_dirty_reg      <= s_cdat_dirty;
  end

  // Miss entry fields that the home may see (what it knows as the directory)
  wire [`RK_MASK_W-1:0] held_dirty_of_fill = u_client.u_mshr.held_valid_reg[fill_txn[0]] &
      u_client.u_mshr.held_dirty_reg[fill_txn[0]];
  wire [HALF-1:0] held_dirty_half = s_cdat_half ? held_dirty_of_fill[2*HALF-1:HALF] :
      held_dirty_of_fill[HALF-1:0];

  wire [`RK_LINE_ADDR_W-1:0] req_line = s_req_header[`RK_HDR_LINE];
  wire [`RK_LINE_ADDR_W-1:0] wrt_line = s_wrt_header[`RK_HDR_LINE];

  always_comb begin
    assume (rst_n == started_reg);
    assume (followed_line[`RK_LINE_ADDR_W-1:LINE_BITS] == '0);
    assume (!started_reg || (followed_line == followed_line_reg));

    // Link side
    assume (!req_hold_reg || (s_req_valid && (s_req_header == req_header_reg)));
    assume (!wrt_hold_reg || (s_wrt_valid && (s_wrt_header == wrt_header_reg)));
    assume (!s_req_valid || (req_line[`RK_LINE_ADDR_W-1:LINE_BITS] == '0));
    assume (!s_req_valid || (s_req_header[`RK_HDR_MASK] != '0));
    assume (!s_wrt_valid || (wrt_line[`RK_LINE_ADDR_W-1:LINE_BITS] == '0));

    // Snoops: SnpShared or SnpInvalid, one open at a time, none of a line
    // between its Comp and CompAck
    assume (!snoop_hold_reg ||
            (s_csnp_valid && (s_csnp_op == snoop_op_reg) && (s_csnp_line == snoop_hold_line_reg)));
    assume (!s_csnp_valid ||
            ((s_csnp_line[`RK_LINE_ADDR_W-1:LINE_BITS] == '0) &&
             ((s_csnp_op == `RK_FAB_SNP_SHARED) || (s_csnp_op == `RK_FAB_SNP_INVALID)) &&
             !snoop_line_acking && (!snoop_open_reg || snoop_hold_reg)));

    // Home responses: Comp for an asked entry, once, and not while a snoop
    // of its line is open; WbAck for a WriteBack
    if (s_crsp_valid) begin
      if (crsp_comp) begin
        assume (s_crsp_txn < MSHRS);
        assume (asked_reg[s_crsp_txn[0]] && !comp_sent_reg[s_crsp_txn[0]]);
        assume (!snoop_open_reg || (snoop_line_reg != asked_line_reg[s_crsp_txn[0]]));
        assume ((s_crsp_err == `RK_ERR_OK) || (s_crsp_err == `RK_ERR_POISON));
        if (s_crsp_err == `RK_ERR_OK) begin
          assume ((asked_mask_reg[s_crsp_txn[0]] & ~s_crsp_mask) == '0);
          if (unique_reg[s_crsp_txn[0]]) begin
            assume ((s_crsp_state == `RK_MOESI_E) || (s_crsp_state == `RK_MOESI_M));
          end else begin
            assume ((s_crsp_state == `RK_MOESI_S) || (s_crsp_state == `RK_MOESI_E) ||
                    (s_crsp_state == `RK_MOESI_O));
            assume (s_crsp_mask != '0);
          end
        end else begin
          assume (s_crsp_mask == '0);
        end
      end else begin
        assume (s_crsp_op == `RK_FAB_WB_ACK);
        assume ((s_crsp_txn >= wb_base) && (s_crsp_txn < wb_base + WRITEBACKS));
        assume (writeback_reg[s_crsp_txn-wb_base]);
      end
    end

    // Fill beats after the Comp, each half of its mask once and in order.
    // Dirty sectors come only with RdUnique, and never for a sector the
    // client holds dirty itself.
    assume (!fill_hold_reg ||
            (s_cdat_valid && (s_cdat_txn == fill_txn_reg) && (s_cdat_half == fill_half_reg) &&
             (s_cdat_dirty == fill_dirty_reg)));
    if (s_cdat_valid) begin
      assume (fill_txn < MSHRS);
      assume (asked_reg[fill_txn[0]]);
      assume (fill_with_comp ? (s_crsp_err == `RK_ERR_OK) :
              (comp_sent_reg[fill_txn[0]] && !error_sent_reg[fill_txn[0]]));
      assume (s_cdat_sectors != '0);
      assume (!half_sent_reg[s_cdat_half][fill_txn[0]]);
      assume (!s_cdat_half || half_sent_reg[0][fill_txn[0]] || (fill_mask[HALF-1:0] == '0));
      assume ((s_cdat_dirty & ~s_cdat_sectors) == '0);
      assume (unique_reg[fill_txn[0]] || (s_cdat_dirty == '0));
      assume ((s_cdat_dirty & held_dirty_half) == '0);
    end
  end

  // Followed line: its set in the tag and state banks as stage 2 decides them
  wire [SET_W-1:0] followed_set = followed_line[SET_W-1:0];
  wire [`RK_LINE_ADDR_W-SET_W-1:0] followed_tag = followed_line[`RK_LINE_ADDR_W-1:SET_W];

  logic [`RK_LINE_ADDR_W-SET_W-1:0] shadow_tag[0:WAYS-1];
  logic [19:0] shadow_state[0:WAYS-1];

  wire tag_write = u_client.u_pipe.u_lookup.lookup_valid && u_client.u_pipe.u_lookup.tag_write &&
      (u_client.u_pipe.u_lookup.lookup_set == followed_set);
  wire state_write = u_client.u_pipe.u_lookup.state_write &&
      (u_client.u_pipe.u_lookup.state_write_set == followed_set);

  always_ff @(posedge clk) begin
    for (int way = 0; way < WAYS; way++) begin
      if (tag_write && (u_client.u_pipe.u_lookup.tag_write_way == way)) begin
        shadow_tag[way] <= u_client.u_pipe.u_lookup.lookup_tag;
      end
      if (!rst_n) begin
        shadow_state[way] <= '0;
      end else if (state_write && (u_client.u_pipe.u_lookup.state_write_way == way)) begin
        shadow_state[way] <= u_client.u_pipe.u_lookup.state_write_entry;
      end
    end
  end

  // The followed line in the cache, the miss table and the writeback buffer
  logic [       WAYS-1:0] present_way;
  logic [ `RK_MASK_W-1:0] cache_valid;
  logic [ `RK_MASK_W-1:0] cache_dirty;
  logic [`RK_MOESI_W-1:0] cache_state;
  logic [      MSHRS-1:0] in_miss;
  logic [ WRITEBACKS-1:0] in_buffer;

  always_comb begin
    cache_valid = '0;
    cache_dirty = '0;
    cache_state = `RK_MOESI_I;
    for (int way = 0; way < WAYS; way++) begin
      present_way[way] = (shadow_tag[way] == followed_tag) &&
          (shadow_state[way][STATE_HI:STATE_LO] != `RK_MOESI_I);
      if (present_way[way]) begin
        cache_valid = cache_valid | shadow_state[way][VALID_HI:VALID_LO];
        cache_dirty = cache_dirty |
            (shadow_state[way][VALID_HI:VALID_LO] & shadow_state[way][DIRTY_HI:DIRTY_LO]);
        cache_state = cache_state | shadow_state[way][STATE_HI:STATE_LO];
      end
    end
    for (int entry = 0; entry < MSHRS; entry++) begin
      in_miss[entry] = u_client.u_mshr.valid_reg[entry] && !u_client.u_mshr.parked_reg[entry] &&
          (u_client.u_mshr.line_reg[entry] == followed_line);
    end
    for (int entry = 0; entry < WRITEBACKS; entry++) begin
      in_buffer[entry] = u_client.u_wbuf.valid_reg[entry] &&
          (u_client.u_wbuf.line_reg[entry] == followed_line);
    end
  end

  // Stage 1 sees the banks as the last decision left them, except for a read
  // that follows a snoop of its set and decides on the state from before it
  wire s1_followed = u_client.u_pipe.s1_valid_reg && !u_client.u_pipe.s1_behind_snoop_reg &&
      (u_client.u_pipe.s1_line_reg[SET_W-1:0] == followed_set);
  wire [2:0] s1_way = u_client.u_pipe.chosen_way;

  // Stage 2 decides a hit, a write merge or a new miss on the banks as the
  // operation right ahead left them
  wire s2_followed_decides = (u_client.u_pipe.s2_set == followed_set) &&
      ((u_client.u_pipe.read_hit && !u_client.u_pipe.s2_behind_snoop_reg) ||
       u_client.u_pipe.write_merge || u_client.u_pipe.fresh_alloc);

  // Snoop of the followed line in stage 2, and the answer the table gives
  wire s2_followed_snoop = u_client.u_pipe.is_snoop &&
      (u_client.u_pipe.s2_line_reg == followed_line);
  wire s2_snoop_invalid = u_client.u_pipe.s2_snoop_invalid_reg;
  wire present = present_way != '0;
  logic [`RK_MOESI_W-1:0] state_after;
  logic expect_reg;
  logic [`RK_MOESI_W-1:0] expect_state_reg;
  logic expect_data_reg;
  logic expect_miss_reg;
  // A snoop is answered from the buffer as its stage 1 compare saw it, so an
  // entry freed while the snoop moves on to stage 2 still sends its data
  logic buffered_reg;

  always_comb begin
    if (!present || s2_snoop_invalid) begin
      state_after = `RK_MOESI_I;
    end else if (cache_state == `RK_MOESI_M) begin
      state_after = `RK_MOESI_O;
    end else if (cache_state == `RK_MOESI_E) begin
      state_after = `RK_MOESI_S;
    end else begin
      state_after = cache_state;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_reg <= 1'b0;
    end else begin
      expect_reg <= s2_followed_snoop;
    end
    expect_miss_reg  <= in_miss != '0;
    expect_state_reg <= state_after;
    expect_data_reg  <= (present && (cache_dirty != '0)) || buffered_reg;
    buffered_reg     <= in_buffer != '0;
  end

  // Completion of a read of the followed line
  wire s2_followed_complete = u_client.u_pipe.is_complete &&
      (u_client.u_pipe.s2_line_reg == followed_line) && !u_client.u_pipe.s2_write_reg &&
      !u_client.u_pipe.s2_error_reg;
  wire [`RK_MOESI_W-1:0] home_state = given_state_reg[u_client.u_pipe.s2_retire_index_reg[0]];
  // E over dirty sectors we held stays M, as the home never saw the write
  wire [`RK_MASK_W-1:0] written_dirty =
      u_client.u_pipe.state_write_entry[VALID_HI:VALID_LO] &
      u_client.u_pipe.state_write_entry[DIRTY_HI:DIRTY_LO];
  wire [`RK_MOESI_W-1:0] fill_state =
      ((home_state == `RK_MOESI_E) && (written_dirty != '0)) ? `RK_MOESI_M : home_state;

  // Fill lanes holding a beat of the followed line
  logic [`RK_MASK_W-1:0] lane_pending;

  always_comb begin
    lane_pending = '0;
    for (int lane = 0; lane < 2; lane++) begin
      if (u_client.u_mshr.lane_valid_reg[lane] &&
          in_miss[u_client.u_mshr.lane_index_reg[lane][0]]) begin
        lane_pending[lane*HALF+:HALF] = u_client.u_mshr.lane_banks[lane];
      end
    end
  end

  // Miss entries of the line that hold the cache's copy, unless chained behind
  // another, and that have filled a sector the line holds valid
  logic [MSHRS-1:0] mirrors_cache;
  logic [MSHRS-1:0] filled_valid;

  always_comb begin
    for (int entry = 0; entry < MSHRS; entry++) begin
      mirrors_cache[entry] = u_client.u_mshr.behind_reg[entry] ||
          ((u_client.u_mshr.held_valid_reg[entry] == cache_valid) &&
           ((u_client.u_mshr.held_valid_reg[entry] & u_client.u_mshr.held_dirty_reg[entry]) ==
            cache_dirty));
      filled_valid[entry] = ((cache_valid | u_client.u_mshr.held_valid_reg[entry]) &
                             u_client.u_mshr.written_reg[entry]) != '0;
    end
  end

  logic running_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_reg <= 1'b0;
    end else if (!u_client.u_pipe.init_active) begin
      running_reg <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && running_reg) begin
      lookup_sees_banks :
      assert (!s1_followed || (u_client.u_pipe.chosen_entry == shadow_state[s1_way]));
      decision_sees_banks :
      assert (!s2_followed_decides ||
              (u_client.u_pipe.s2_entry == shadow_state[u_client.u_pipe.s2_way_reg]));

      // One owner of the line's dirty sectors
      one_way : assert ((present_way & (present_way - 1'b1)) == '0);
      one_buffer_entry : assert ((in_buffer & (in_buffer - 1'b1)) == '0);
      buffer_alone : assert ((in_buffer == '0) || (!present && (in_miss == '0)));
      miss_mirrors_cache : assert ((in_miss & ~mirrors_cache) == '0);

      // No sector both valid and pending
      valid_not_filled : assert ((in_miss & filled_valid) == '0);
      valid_not_pending : assert ((lane_pending & cache_valid) == '0);

      // Snoops of the line answered as the specification gives (Snoops to the agent)
      snoop_answer :
      assert (!expect_reg ||
              (u_client.u_pipe.crsp_push_valid &&
               (u_client.u_pipe.crsp_push_op == `RK_FAB_SNP_RESP) &&
               (u_client.u_pipe.crsp_push_state == expect_state_reg) &&
               (u_client.u_pipe.crsp_push_data == expect_data_reg)));
      snoop_on_miss_clears :
      assert (!s2_followed_snoop || (in_miss == '0) ||
              (u_client.u_pipe.mshr_snoop_update_valid &&
               (u_client.u_pipe.mshr_snoop_update_invalid == s2_snoop_invalid)));
      fill_keeps_home_state :
      assert (!s2_followed_complete ||
              (u_client.u_pipe.state_write_entry[STATE_HI:STATE_LO] == fill_state));
    end
  end

  // What the bounded depth reaches on the followed line
  logic snoop_cleared_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snoop_cleared_reg <= 1'b0;
    end else if (s2_followed_snoop && s2_snoop_invalid && (in_miss != '0)) begin
      snoop_cleared_reg <= 1'b1;
    end
  end

  wire s2_followed_write_hit = u_client.u_pipe.write_merge &&
      (u_client.u_pipe.s2_line_reg == followed_line);

  always_comb begin
    if (rst_n) begin
      fill_completed : cover (s2_followed_complete);
      snoop_on_miss : cover (s2_followed_snoop && (in_miss != '0));
      fill_after_invalid_snoop : cover (s2_followed_complete && snoop_cleared_reg);
      write_hit : cover (s2_followed_write_hit);
      snoop_on_present_miss : cover (s2_followed_snoop && present && (in_miss != '0));
      dirty_fill :
      cover ((in_miss != '0) && (lane_pending != '0) && (u_client.u_mshr.lane_dirty_reg[0] != '0));
      follow_up : cover (in_miss == '1);
    end
  end

endmodule
