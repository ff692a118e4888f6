// Whole client with one set filled by a fixed warm-up, then free inputs, so
// that a dirty line can be evicted while a miss and a snoop of its set are out.
// MIXED picks a second warm-up, in which line 1 is read, written and snooped.
`include "rk_defs.vh"

module rk_client_evict_formal #(
    parameter CACHE_BYTES = 2048,
    parameter MSHRS       = 2,
    parameter WRITEBACKS  = 2,
    parameter LINE_BITS   = 5,
    parameter WARM_WRITES = 7,
    parameter MIXED       = 0,
    // The cover job narrows the inputs after the warm-up to a subset of the
    // proof's, so its traces are also traces of the proof job
    parameter GUIDE       = 0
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
  localparam TAG_BITS = LINE_BITS - SET_W;

  // Warm-up: WARM_WRITES whole-sector writes to lines 1 to WARM_WRITES of set
  // 0, which leave them dirty in M, then a read of the next line of the set,
  // which takes its last way. Every input is free from the cycle that read's
  // RdShared is taken, with the home still to answer it.
  //
  // Mixed warm-up: a read of sector 0 of line 1, granted E, and writes of one
  // sector each to lines 2 to WARM_WRITES, with a write hit on sector 1 of
  // line 1 third, which makes it dirty in M. Once that write is done a
  // SnpShared of line 1 leaves it in O with sector 1 dirty. The read of the
  // next line ends the warm-up as above.
  localparam [TAG_BITS-1:0] LAST_TAG = WARM_WRITES + 1;
  localparam [`RK_LINE_ADDR_W-1:0] LAST_LINE = {LAST_TAG, {SET_W{1'b0}}};
  localparam [`RK_LINE_ADDR_W-1:0] FIRST_LINE = {{(TAG_BITS - 1) {1'b0}}, 1'b1, {SET_W{1'b0}}};
  localparam [`RK_LINE_ADDR_W-1:0] NEXT_LINE = {LAST_TAG + 1'b1, {SET_W{1'b0}}};

  localparam [11:0] FIRST_READ_TAG = 14;
  localparam [11:0] LAST_READ_TAG = 15;
  localparam [3:0] WRITE_HIT = 2;

  logic                     warm_reg;
  logic [              3:0] written_reg;
  logic [              3:0] done_reg;
  logic                     read_sent_reg;
  logic                     first_read_sent_reg;
  logic                     first_read_done_reg;
  logic                     hit_done_reg;
  logic                     snoop_sent_reg;
  logic                     comp_due_reg;
  logic [`RK_FAB_TXN_W-1:0] comp_txn_reg;
  logic [   `RK_MASK_W-1:0] comp_mask_reg;
  logic                     comp_shared_reg;
  logic                     fill_due_reg;

  logic                     wrt_valid;
  logic [   `RK_SLOT_W-1:0] wrt_header;
  logic                     req_valid;
  logic [   `RK_SLOT_W-1:0] req_header;
  logic                     crsp_valid;
  logic                     cdat_valid;
  logic                     csnp_valid;

  // Inner wrapper ports
  logic                     client_wrt_valid;
  logic                     client_req_valid;
  logic                     client_crsp_valid;

  wire                      first_read = MIXED && !first_read_sent_reg;
  wire                      write_hit = MIXED && (written_reg == WRITE_HIT);

  always_comb begin
    wrt_header = '0;
    wrt_header[`RK_HDR_OPCODE] = `RK_OP_WRITE_SECTORS;
    wrt_header[`RK_HDR_MASK] = write_hit ? 8'd2 : 8'd1 << written_reg[2:0];
    wrt_header[`RK_HDR_TAG] = {8'd0, written_reg};
    wrt_header[`RK_HDR_LINE] = write_hit ? FIRST_LINE :
        {written_reg + ((MIXED && written_reg < WRITE_HIT) ? 4'd2 : 4'd1), {SET_W{1'b0}}};
    req_header = '0;
    req_header[`RK_HDR_OPCODE] = `RK_OP_READ_SECTORS;
    req_header[`RK_HDR_MASK] = 8'd1;
    req_header[`RK_HDR_TAG] = first_read ? FIRST_READ_TAG : LAST_READ_TAG;
    req_header[`RK_HDR_LINE] = first_read ? FIRST_LINE : LAST_LINE;
  end

  // The write hit waits for the read of line 1 to be answered, and the
  // SnpShared for the write hit to be done
  assign wrt_valid  = (written_reg < WARM_WRITES) && (!write_hit || first_read_done_reg);
  assign req_valid  = first_read || ((done_reg == WARM_WRITES) && !read_sent_reg);
  assign crsp_valid = comp_due_reg;
  assign cdat_valid = fill_due_reg;
  assign csnp_valid = MIXED && hit_done_reg && !snoop_sent_reg;

  wire creq_fire = u_formal.m_creq_valid && u_formal.m_creq_ready;
  wire last_read_issued = creq_fire && (u_formal.m_creq_line == LAST_LINE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      warm_reg            <= 1'b1;
      written_reg         <= 4'd0;
      done_reg            <= 4'd0;
      read_sent_reg       <= 1'b0;
      first_read_sent_reg <= 1'b0;
      first_read_done_reg <= 1'b0;
      hit_done_reg        <= 1'b0;
      snoop_sent_reg      <= 1'b0;
      comp_due_reg        <= 1'b0;
      fill_due_reg        <= 1'b0;
    end else if (warm_reg) begin
      if (client_wrt_valid && u_formal.s_wrt_ready) begin
        written_reg <= written_reg + 4'd1;
      end
      if (u_formal.m_rsp_valid &&
          (u_formal.m_rsp_header[`RK_HDR_OPCODE] == `RK_OP_WRITE_DONE)) begin
        done_reg <= done_reg + 4'd1;
        if (u_formal.m_rsp_header[`RK_HDR_TAG] == WRITE_HIT) begin
          hit_done_reg <= 1'b1;
        end
      end
      if (client_req_valid && u_formal.s_req_ready) begin
        if (first_read) begin
          first_read_sent_reg <= 1'b1;
        end else begin
          read_sent_reg <= 1'b1;
        end
      end
      if (u_formal.m_dat_valid && u_formal.m_dat_last &&
          (u_formal.m_dat_header[`RK_HDR_TAG] == FIRST_READ_TAG)) begin
        first_read_done_reg <= 1'b1;
      end
      if (csnp_valid && u_formal.s_csnp_ready) begin
        snoop_sent_reg <= 1'b1;
      end

      // The home grants each RdUnique in M and each RdShared in E in the next
      // cycle, and sends the read's one fill beat beside its Comp
      comp_due_reg <= creq_fire && !last_read_issued;
      fill_due_reg <= creq_fire && !last_read_issued && (u_formal.m_creq_op == `RK_FAB_RD_SHARED);
      if (last_read_issued) begin
        warm_reg <= 1'b0;
      end
    end else begin
      comp_due_reg <= 1'b0;
      fill_due_reg <= 1'b0;
    end
    comp_txn_reg    <= u_formal.m_creq_txn;
    comp_mask_reg   <= u_formal.m_creq_mask;
    comp_shared_reg <= u_formal.m_creq_op == `RK_FAB_RD_SHARED;
  end

  assign client_wrt_valid  = warm_reg ? wrt_valid : s_wrt_valid;
  assign client_req_valid  = warm_reg ? req_valid : s_req_valid;
  assign client_crsp_valid = warm_reg ? crsp_valid : s_crsp_valid;

  rk_client_formal #(
      .CACHE_BYTES(CACHE_BYTES),
      .MSHRS      (MSHRS),
      .WRITEBACKS (WRITEBACKS),
      .LINE_BITS  (LINE_BITS)
  ) u_formal (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_req_valid  (client_req_valid),
      .s_req_header (warm_reg ? req_header : s_req_header),
      .s_wrt_valid  (client_wrt_valid),
      .s_wrt_header (warm_reg ? wrt_header : s_wrt_header),
      .s_wrt_data   (warm_reg ? {`RK_PAYLOAD_W{1'b0}} : s_wrt_data),
      .s_wrt_count  (warm_reg ? 3'd1 : s_wrt_count),
      .m_dat_ready  (warm_reg || m_dat_ready),
      .m_rsp_ready  (warm_reg || m_rsp_ready),
      .m_creq_ready (warm_reg || m_creq_ready),
      .m_crsp_ready (warm_reg || m_crsp_ready),
      .m_cdat_ready (warm_reg || m_cdat_ready),
      .s_csnp_valid (warm_reg ? csnp_valid : s_csnp_valid),
      .s_csnp_op    (warm_reg ? `RK_FAB_SNP_SHARED : s_csnp_op),
      .s_csnp_txn   (warm_reg ? '0 : s_csnp_txn),
      .s_csnp_line  (warm_reg ? FIRST_LINE : s_csnp_line),
      .s_crsp_valid (client_crsp_valid),
      .s_crsp_op    (warm_reg ? `RK_FAB_COMP : s_crsp_op),
      .s_crsp_txn   (warm_reg ? comp_txn_reg : s_crsp_txn),
      .s_crsp_state (warm_reg ? (comp_shared_reg ? `RK_MOESI_E : `RK_MOESI_M) : s_crsp_state),
      .s_crsp_mask  (warm_reg ? comp_mask_reg : s_crsp_mask),
      .s_crsp_err   (warm_reg ? `RK_ERR_OK : s_crsp_err),
      .s_cdat_valid (warm_reg ? cdat_valid : s_cdat_valid),
      .s_cdat_txn   (warm_reg ? comp_txn_reg : s_cdat_txn),
      .s_cdat_half  (warm_reg ? 1'b0 : s_cdat_half),
      .s_cdat_dirty (warm_reg ? 4'd0 : s_cdat_dirty),
      .followed_line(followed_line)
  );

  // After the warm-up: the warmed set only, GPU reads only, no error Comp
  wire [SET_W-1:0] req_set = s_req_header[`RK_HDR_LINE];
  logic [`RK_SLOT_W-1:0] next_header;

  always_comb begin
    next_header = '0;
    next_header[`RK_HDR_OPCODE] = `RK_OP_READ_SECTORS;
    next_header[`RK_HDR_MASK] = 8'd1;
    next_header[`RK_HDR_LINE] = NEXT_LINE;
  end

  always_comb begin
    assume (followed_line[SET_W-1:0] == '0);
    assume (!s_req_valid || (req_set == '0));
    assume (!s_csnp_valid || (s_csnp_line[SET_W-1:0] == '0));
    assume (!s_wrt_valid);
    assume (!s_crsp_valid || (s_crsp_err == `RK_ERR_OK));

    // Cover job: one new line read, snoops of the first warmed line only
    if (GUIDE != 0) begin
      assume (followed_line == FIRST_LINE);
      assume (!s_req_valid || ((s_req_header[`RK_HDR_LINE] == NEXT_LINE) &&
                               (s_req_header[`RK_HDR_MASK] == 8'd1)));
      assume (!s_csnp_valid || (s_csnp_line == FIRST_LINE));
      assume (m_dat_ready && m_rsp_ready && m_creq_ready && m_crsp_ready && m_cdat_ready);
    end

    // The mixed warm-up's cover job also keeps the home silent and sends
    // only SnpShared, which keeps its search within a job's time
    if (GUIDE != 0 && MIXED) begin
      assume (!s_crsp_valid && !s_cdat_valid);
      assume (!s_csnp_valid || ((s_csnp_op == `RK_FAB_SNP_SHARED) && (s_csnp_txn == '0)));
      assume (!s_req_valid || (s_req_header == next_header));
    end
  end

  // Followed line leaving its way in stage 2
  wire [SET_W-1:0] followed_set = followed_line[SET_W-1:0];
  wire [SET_W-1:0] s2_set = u_formal.u_client.u_pipe.s2_line_reg[SET_W-1:0];
  wire evicted = u_formal.u_client.u_pipe.fresh_alloc && !u_formal.u_client.u_pipe.s2_hit_reg &&
      (s2_set == followed_set) && u_formal.present_way[u_formal.u_client.u_pipe.s2_way_reg];
  wire [`RK_MASK_W-1:0] dirty = u_formal.cache_dirty;

  // Dirty sectors the followed line took into the writeback buffer
  logic [`RK_MASK_W-1:0] owed_reg;

  always_ff @(posedge clk) begin
    if (evicted) begin
      owed_reg <= dirty;
    end
  end

  logic [WRITEBACKS-1:0] buffer_mismatch;

  always_comb begin
    for (int entry = 0; entry < WRITEBACKS; entry++) begin
      buffer_mismatch[entry] = u_formal.in_buffer[entry] &&
          (u_formal.u_client.u_wbuf.dirty_reg[entry] != owed_reg);
    end
  end

  wire writeback_sent = creq_fire && (u_formal.m_creq_op == `RK_FAB_WRITE_BACK) &&
      (u_formal.m_creq_line == followed_line);

  // Snoop of the followed line that finds it only in the buffer
  logic buffer_snoop_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_snoop_reg <= 1'b0;
    end else begin
      buffer_snoop_reg <= u_formal.s2_followed_snoop && !u_formal.present && u_formal.buffered_reg;
    end
  end

  always_comb begin
    if (rst_n && u_formal.running_reg) begin
      // Dirty victim moved whole into one buffer entry, clean one dropped
      evict_to_buffer :
      assert (!evicted || (dirty == '0) ||
              (u_formal.u_client.u_pipe.wb_alloc_valid &&
               (u_formal.u_client.u_pipe.wb_alloc_line == followed_line) &&
               (u_formal.u_client.u_pipe.wb_alloc_dirty == dirty)));
      clean_victim_dropped :
      assert (!evicted || (dirty != '0) || !u_formal.u_client.u_pipe.wb_alloc_valid);

      // The buffer keeps those sectors until the WriteBack, which asks for
      // them, and a snoop that finds the line there is sent them
      buffer_keeps_dirty : assert (buffer_mismatch == '0);
      writeback_mask : assert (!writeback_sent || (u_formal.m_creq_mask == owed_reg));
      snoop_buffer_data :
      assert (!buffer_snoop_reg ||
              (u_formal.u_client.u_pipe.sdat_push_valid &&
               (u_formal.u_client.u_pipe.sdat_push_mask == owed_reg)));
    end
  end

  // Race on the followed set: another line's miss, and a snoop of the line
  // taken or offered
  logic [MSHRS-1:0] set_miss;

  always_comb begin
    for (int entry = 0; entry < MSHRS; entry++) begin
      set_miss[entry] = u_formal.u_client.u_mshr.valid_reg[entry] &&
          !u_formal.u_client.u_mshr.parked_reg[entry] &&
          (u_formal.u_client.u_mshr.line_reg[entry][SET_W-1:0] == followed_set) &&
          (u_formal.u_client.u_mshr.line_reg[entry] != followed_line);
    end
  end

  wire line_snoop = (u_formal.snoop_open_reg && (u_formal.snoop_line_reg == followed_line)) ||
      (s_csnp_valid && !warm_reg && (s_csnp_line == followed_line));
  wire dirty_evicted = evicted && (dirty != '0);

  logic race_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      race_reg <= 1'b0;
    end else if (dirty_evicted && (set_miss != '0) && line_snoop) begin
      race_reg <= 1'b1;
    end
  end

  // The mixed warm-up's cover job reaches the race only, since each step of
  // its search takes about a minute
  always_comb begin
    if (rst_n) begin
      eviction_race : cover (dirty_evicted && (set_miss != '0) && line_snoop);
      if (!MIXED) begin
        snoop_from_buffer_after_race : cover (buffer_snoop_reg && race_reg);
      end
    end
  end

endmodule
