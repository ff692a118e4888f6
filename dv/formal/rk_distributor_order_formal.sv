// Per-ID dispatch order of the distributor, between a model of the
// coalescer and of the host, with aborts
`include "rk_defs.vh"

module rk_distributor_order_formal #(
    parameter MSHRS    = 4,
    parameter WAITERS  = 4,
    parameter AXI_ID_W = 1
) (
    input logic                         clk,
    input logic                         rst_n,
    // Waiters
    input logic                         attach,
    input logic [  $clog2(WAITERS)-1:0] waiter,
    input logic                         write,
    input logic [    $clog2(MSHRS)-1:0] mshr,
    input logic [         AXI_ID_W-1:0] id,
    input logic [`RK_LINE_OFFSET_W-1:0] addr,
    input logic [                  2:0] len,
    input logic [   `RK_AXI_SIZE_W-1:0] size,
    input logic                         error,
    // Host answers
    input logic                         dat_start,
    input logic [    $clog2(MSHRS)-1:0] dat_pick,
    input logic                         rsp_start,
    input logic [    $clog2(MSHRS)-1:0] rsp_pick,
    input logic [       `RK_MASK_W-1:0] fail_sectors,
    // Coalescer aborts
    input logic                         abort_start,
    input logic [    $clog2(MSHRS)-1:0] abort_pick,
    // AXI master
    input logic                         rready,
    input logic                         bready,
    // Tracked ID
    input logic [         AXI_ID_W-1:0] pick_id
);

  localparam MSHR_W = $clog2(MSHRS);
  localparam WAITER_W = $clog2(WAITERS);
  localparam MASK_W = `RK_MASK_W;
  localparam ORDINAL_W = 4;
  localparam DATA_W = `RK_AXI_DATA_W;
  localparam PROMOTION_DEPTH = 8;
  localparam PLACE_W = $clog2(PROMOTION_DEPTH);

  logic [        AXI_ID_W-1:0] rid;
  logic [          DATA_W-1:0] rdata;
  logic [  `RK_AXI_RESP_W-1:0] rresp;
  logic                        rlast;
  logic                        rvalid;
  logic [        AXI_ID_W-1:0] bid;
  logic [  `RK_AXI_RESP_W-1:0] bresp;
  logic                        bvalid;
  logic                        s_dat_valid;
  logic                        s_dat_ready;
  logic [      `RK_SLOT_W-1:0] s_dat_header;
  logic [   `RK_PAYLOAD_W-1:0] s_dat_data;
  logic [`RK_SLOT_COUNT_W-1:0] s_dat_count;
  logic                        s_dat_last;
  logic                        s_rsp_valid;
  logic                        s_rsp_ready;
  logic [      `RK_SLOT_W-1:0] s_rsp_header;
  logic                        srv_read_valid;
  logic [        WAITER_W-1:0] srv_read_waiter;
  logic [          MSHR_W-1:0] srv_read_mshr;
  logic                        srv_write_valid;
  logic [        WAITER_W-1:0] srv_write_waiter;
  logic [          MSHR_W-1:0] srv_write_mshr;
  logic [          MASK_W-1:0] sectors;
  logic                        abort;

  rk_distributor #(
      .MSHRS   (MSHRS),
      .WAITERS (WAITERS),
      .AXI_ID_W(AXI_ID_W)
  ) u_distributor (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_axi_rid   (rid),
      .s_axi_rdata (rdata),
      .s_axi_rresp (rresp),
      .s_axi_rlast (rlast),
      .s_axi_rvalid(rvalid),
      .s_axi_rready(rready),
      .s_axi_bid   (bid),
      .s_axi_bresp (bresp),
      .s_axi_bvalid(bvalid),
      .s_axi_bready(bready),
      .s_dat_valid (s_dat_valid),
      .s_dat_ready (s_dat_ready),
      .s_dat_header(s_dat_header),
      .s_dat_data  (s_dat_data),
      .s_dat_count (s_dat_count),
      .s_dat_last  (s_dat_last),
      .s_rsp_valid (s_rsp_valid),
      .s_rsp_ready (s_rsp_ready),
      .s_rsp_header(s_rsp_header),
      .link_up     (1'b1),
      .link_down   (1'b0),
      .wt_valid    (attach),
      .wt_waiter   (waiter),
      .wt_write    (write),
      .wt_mshr     (mshr),
      .wt_id       (id),
      .wt_sectors  (write ? {MASK_W{1'b1}} : sectors),
      .wt_addr     (addr),
      .wt_len      ({5'd0, len}),
      .wt_size     (size),
      .wt_burst    (`RK_AXI_BURST_INCR),
      .wt_error    (error),
      .abort_valid (abort),
      .abort_mshr  (abort_pick),
      .ans_valid   (),
      .ans_mshr    (),
      .ans_mask    (),
      .ans_error   (),
      .err_valid   (),
      .err_mshr    (),
      .err_mask    (),
      .wdone_valid (),
      .wdone_mshr  (),
      .wdone_error (),
      .srv_read_valid  (srv_read_valid),
      .srv_read_waiter (srv_read_waiter),
      .srv_read_mshr   (srv_read_mshr),
      .srv_write_valid (srv_write_valid),
      .srv_write_waiter(srv_write_waiter),
      .srv_write_mshr  (srv_write_mshr)
  );

  // Reset in the first cycle only
  logic started_reg = 1'b0;

  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  // Sectors of an INCR burst inside the line, aligned to its size
  logic [10:0] span;
  logic [ 6:0] last_byte;

  assign span = ({8'd0, len} + 11'd1) << size;
  assign last_byte = addr + 7'(span - 8'd1);
  assign sectors = ({MASK_W{1'b1}} << addr[6:4]) & ({MASK_W{1'b1}} >> (3'd7 - last_byte[6:4]));

  // Coalescer model. An MSHR opens with its first waiter and sends requests
  // for that waiter's sectors: a write one, a read one or two, of which the
  // host answers the sectors of fail_sectors with a ReadError and the others
  // with a ReadData, in any order or in one cycle. Later reads join it only
  // with sectors of those requests and before any answer has started, and it
  // closes once it is answered or aborted and its last waiter is served. An
  // abort comes at most once in an MSHR's life and never while an answer is
  // on the way, but it may follow an answer closely, as in the coalescer,
  // whose table learns of an answer a few cycles after the distributor has
  // taken it.
  logic              waiter_busy_reg  [WAITERS];
  logic              waiter_error_reg [WAITERS];
  logic [MSHR_W-1:0] waiter_mshr_reg  [WAITERS];
  logic [MASK_W-1:0] waiter_need_reg  [WAITERS];
  logic              mshr_aborted_reg [  MSHRS];
  logic              mshr_busy_reg    [  MSHRS];
  logic              mshr_write_reg   [  MSHRS];
  logic              mshr_pending_reg [  MSHRS];
  logic              mshr_dat_owed_reg[  MSHRS];
  logic              mshr_rsp_owed_reg[  MSHRS];
  logic              mshr_answered    [  MSHRS];
  logic [MASK_W-1:0] mshr_mask_reg    [  MSHRS];
  logic [MASK_W-1:0] mshr_data_reg    [  MSHRS];
  logic [MASK_W-1:0] mshr_failed_reg  [  MSHRS];
  logic [MASK_W-1:0] mshr_got_reg     [  MSHRS];
  logic [       1:0] mshr_epoch_reg   [  MSHRS];
  logic [WAITER_W:0] mshr_waiters_reg [  MSHRS];
  logic              counted_attach;
  logic              counted_read_serve;
  logic              counted_write_serve;
  logic              opening;

  assign counted_attach = attach && !error;
  assign counted_read_serve = srv_read_valid && !waiter_error_reg[srv_read_waiter];
  assign counted_write_serve = srv_write_valid && !waiter_error_reg[srv_write_waiter];
  assign opening = counted_attach && !mshr_busy_reg[mshr];

  always_comb begin
    assume (rst_n == started_reg);
    assume (size >= 3'd4 && size <= `RK_AXI_MAX_SIZE);
    assume ((addr & ~(7'h7f << size)) == '0);
    assume ({4'd0, addr} + span <= 11'd128);
    if (attach) begin
      assume (!waiter_busy_reg[waiter]);
    end
    if (counted_attach && mshr_busy_reg[mshr]) begin
      assume (!write && !mshr_write_reg[mshr] && mshr_pending_reg[mshr]);
      assume ((sectors & ~mshr_mask_reg[mshr]) == '0);
    end
    if (write) begin
      assume (len == '0);
    end

    // Waiters attached with an error, and reads other than one half of the
    // line, are left out to keep the depth within reach.
    assume (!error);
    assume (size == 3'd6 && len == '0);
  end

  // Host answers, one DAT and one RSP packet at a time
  logic              dat_busy_reg;
  logic [MSHR_W-1:0] dat_mshr_reg;
  logic              dat_beat_reg;
  logic              rsp_busy_reg;
  logic [MSHR_W-1:0] rsp_mshr_reg;
  logic              rsp_error_reg;
  logic              dat_load;
  logic              rsp_load;
  logic              dat_done;
  logic              rsp_done;

  assign dat_load = !dat_busy_reg && dat_start && mshr_dat_owed_reg[dat_pick];
  assign rsp_load = (!rsp_busy_reg || rsp_done) && rsp_start && mshr_rsp_owed_reg[rsp_pick];
  assign dat_done = s_dat_valid && s_dat_ready && s_dat_last;
  assign rsp_done = s_rsp_valid && s_rsp_ready;
  assign abort = abort_start && mshr_busy_reg[abort_pick] && !mshr_aborted_reg[abort_pick] &&
      !(dat_busy_reg && dat_mshr_reg == abort_pick && !dat_done) &&
      !(rsp_busy_reg && rsp_mshr_reg == abort_pick && !rsp_done) &&
      !(dat_load && dat_pick == abort_pick) && !(rsp_load && rsp_pick == abort_pick);

  // Answered once no request is owed or on the way
  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      mshr_answered[m] = mshr_aborted_reg[m] ||
          (!mshr_dat_owed_reg[m] && !mshr_rsp_owed_reg[m] &&
           !(dat_busy_reg && dat_mshr_reg == MSHR_W'(m)) &&
           !(rsp_busy_reg && rsp_mshr_reg == MSHR_W'(m)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int w = 0; w < WAITERS; w++) begin
        waiter_busy_reg[w] <= 1'b0;
      end
      for (int m = 0; m < MSHRS; m++) begin
        mshr_busy_reg[m]     <= 1'b0;
        mshr_pending_reg[m]  <= 1'b0;
        mshr_dat_owed_reg[m] <= 1'b0;
        mshr_rsp_owed_reg[m] <= 1'b0;
        mshr_waiters_reg[m]  <= '0;
        mshr_epoch_reg[m]    <= '0;
        mshr_aborted_reg[m]  <= 1'b0;
      end
      dat_busy_reg <= 1'b0;
      rsp_busy_reg <= 1'b0;
    end else begin
      if (srv_read_valid) begin
        waiter_busy_reg[srv_read_waiter] <= 1'b0;
      end
      if (srv_write_valid) begin
        waiter_busy_reg[srv_write_waiter] <= 1'b0;
      end
      if (attach) begin
        waiter_busy_reg[waiter] <= 1'b1;
      end

      for (int m = 0; m < MSHRS; m++) begin
        mshr_waiters_reg[m] <= mshr_waiters_reg[m] +
            (counted_attach && mshr == MSHR_W'(m)) -
            (counted_read_serve && srv_read_mshr == MSHR_W'(m)) -
            (counted_write_serve && srv_write_mshr == MSHR_W'(m));
        if (mshr_busy_reg[m] && mshr_answered[m] && mshr_waiters_reg[m] == '0) begin
          mshr_busy_reg[m] <= 1'b0;
        end
        if (dat_load && dat_pick == MSHR_W'(m)) begin
          mshr_pending_reg[m]  <= 1'b0;
          mshr_dat_owed_reg[m] <= 1'b0;
        end
        if (rsp_load && rsp_pick == MSHR_W'(m)) begin
          mshr_pending_reg[m]  <= 1'b0;
          mshr_rsp_owed_reg[m] <= 1'b0;
        end
        if ((dat_done && dat_mshr_reg == MSHR_W'(m)) || (rsp_done && rsp_mshr_reg == MSHR_W'(m)) ||
            (abort && abort_pick == MSHR_W'(m))) begin
          mshr_got_reg[m] <= mshr_got_reg[m] |
              ((dat_done && dat_mshr_reg == MSHR_W'(m)) ? mshr_data_reg[m] : '0) |
              ((rsp_done && rsp_mshr_reg == MSHR_W'(m)) ? mshr_failed_reg[m] : '0) |
              ((abort && abort_pick == MSHR_W'(m)) ? {MASK_W{1'b1}} : '0);
        end
        if (abort && abort_pick == MSHR_W'(m)) begin
          mshr_pending_reg[m]  <= 1'b0;
          mshr_dat_owed_reg[m] <= 1'b0;
          mshr_rsp_owed_reg[m] <= 1'b0;
          mshr_aborted_reg[m]  <= 1'b1;
        end
      end
      if (opening) begin
        mshr_busy_reg[mshr]     <= 1'b1;
        mshr_write_reg[mshr]    <= write;
        mshr_pending_reg[mshr]  <= 1'b1;
        mshr_dat_owed_reg[mshr] <= !write && (sectors & ~fail_sectors) != '0;
        mshr_rsp_owed_reg[mshr] <= write || (sectors & fail_sectors) != '0;
        mshr_mask_reg[mshr]     <= write ? {MASK_W{1'b1}} : sectors;
        mshr_data_reg[mshr]     <= write ? '0 : (sectors & ~fail_sectors);
        mshr_failed_reg[mshr]   <= write ? {MASK_W{1'b1}} : (sectors & fail_sectors);
        mshr_got_reg[mshr]      <= '0;
        mshr_epoch_reg[mshr]    <= mshr_epoch_reg[mshr] + 1'b1;
        mshr_aborted_reg[mshr]  <= 1'b0;
      end

      if (dat_load) begin
        dat_busy_reg <= 1'b1;
      end else if (dat_done) begin
        dat_busy_reg <= 1'b0;
      end
      if (rsp_load) begin
        rsp_busy_reg <= 1'b1;
      end else if (rsp_done) begin
        rsp_busy_reg <= 1'b0;
      end
    end

    if (attach) begin
      waiter_error_reg[waiter] <= error;
      waiter_mshr_reg[waiter]  <= mshr;
      waiter_need_reg[waiter]  <= write ? {MASK_W{1'b1}} : sectors;
    end
    if (dat_load) begin
      dat_mshr_reg <= dat_pick;
      dat_beat_reg <= 1'b0;
    end else if (s_dat_valid && s_dat_ready) begin
      dat_beat_reg <= 1'b1;
    end
    if (rsp_load) begin
      rsp_mshr_reg  <= rsp_pick;
      rsp_error_reg <= !mshr_write_reg[rsp_pick];
    end
  end

  // The first byte of each sector names its MSHR, the MSHR's lifetime and
  // the sector. The other bytes are zero and not checked, which keeps the
  // rest of the data path out of the proof.
  function automatic logic [7:0] sector_byte(input logic [1:0] epoch, input logic [1:0] tag,
                                             input logic [2:0] sector);
    return {1'b0, epoch, tag, sector};
  endfunction

  logic [MASK_W-1:0] dat_mask;
  logic [       2:0] rank_sector [8];
  logic [       3:0] dat_sectors;

  assign dat_mask = mshr_data_reg[dat_mshr_reg];

  // Sector of each slot rank, from the set bits below each sector
  logic [2:0] below[8];

  always_comb begin
    for (int s = 0; s < 8; s++) begin
      below[s] = '0;
      for (int lower = 0; lower < s; lower++) begin
        below[s] = below[s] + 3'(dat_mask[lower]);
      end
    end
    for (int rank = 0; rank < 8; rank++) begin
      rank_sector[rank] = '0;
      for (int s = 0; s < 8; s++) begin
        if (dat_mask[s] && below[s] == 3'(rank)) begin
          rank_sector[rank] = rank_sector[rank] | 3'(s);
        end
      end
    end
    dat_sectors = 4'(below[7]) + 4'(dat_mask[7]);
  end


  always_comb begin
    s_dat_header = '0;
    s_dat_header[`RK_HDR_OPCODE] = `RK_OP_READ_DATA;
    s_dat_header[`RK_HDR_MASK] = dat_mask;
    s_dat_header[16+:MSHR_W] = dat_mshr_reg;
    for (int slot = 0; slot < 4; slot++) begin
      s_dat_data[slot*`RK_SLOT_W+:`RK_SLOT_W] = {
        120'd0,
        sector_byte(
          mshr_epoch_reg[dat_mshr_reg], 2'(dat_mshr_reg), rank_sector[{dat_beat_reg, 2'(slot)}]
        )
      };
    end
    if (dat_beat_reg) begin
      s_dat_count = 3'(dat_sectors - 4'd4);
      s_dat_last  = 1'b1;
    end else begin
      s_dat_count = dat_sectors > 4'd4 ? 3'd4 : 3'(dat_sectors);
      s_dat_last  = dat_sectors <= 4'd4;
    end

    s_rsp_header = '0;
    s_rsp_header[`RK_HDR_OPCODE] = rsp_error_reg ? `RK_OP_READ_ERROR : `RK_OP_WRITE_DONE;
    s_rsp_header[`RK_HDR_ERR] = rsp_error_reg ? `RK_ERR_SLVERR : `RK_ERR_OK;
    s_rsp_header[`RK_HDR_MASK] = mshr_failed_reg[rsp_mshr_reg];
    s_rsp_header[16+:MSHR_W] = rsp_mshr_reg;
  end

  assign s_dat_valid = dat_busy_reg;
  assign s_rsp_valid = rsp_busy_reg;

  // Tracked ID, latched out of reset
  logic [AXI_ID_W-1:0] track_id_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_id_reg <= pick_id;
    end
  end

  // Attach order of the tracked ID, and its dispatches to the R and B ready
  // queues. The attach port's read is queued ahead of the walker's.
  logic                 read_push;
  logic                 read_check;
  logic                 write_push;
  logic [ WAITER_W-1:0] read_push_waiter;
  logic [ WAITER_W-1:0] read_check_waiter;
  logic [ WAITER_W-1:0] write_push_waiter;
  logic [ORDINAL_W-1:0] waiter_ordinal_reg   [WAITERS];
  logic                 waiter_tracked_reg   [WAITERS];
  logic                 waiter_dispatched_reg[WAITERS];
  logic [ORDINAL_W-1:0] read_attached_reg;
  logic [ORDINAL_W-1:0] write_attached_reg;
  logic [ORDINAL_W-1:0] read_dispatched_reg;
  logic [ORDINAL_W-1:0] write_dispatched_reg;
  logic                 push_tracked;
  logic                 check_tracked;
  logic                 write_tracked;

  assign read_push = u_distributor.read_push_valid;
  assign read_check = u_distributor.read_check_valid;
  assign write_push = u_distributor.write_push_valid;
  assign read_push_waiter = u_distributor.read_push_waiter;
  assign read_check_waiter = u_distributor.read_check_waiter;
  assign write_push_waiter = u_distributor.write_push_waiter;
  assign push_tracked = read_push && waiter_tracked_reg[read_push_waiter];
  assign check_tracked = read_check && waiter_tracked_reg[read_check_waiter];
  assign write_tracked = write_push && waiter_tracked_reg[write_push_waiter];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_attached_reg    <= '0;
      write_attached_reg   <= '0;
      read_dispatched_reg  <= '0;
      write_dispatched_reg <= '0;
      for (int w = 0; w < WAITERS; w++) begin
        waiter_dispatched_reg[w] <= 1'b0;
      end
    end else begin
      if (attach && id == track_id_reg) begin
        if (write) begin
          write_attached_reg <= write_attached_reg + 1'b1;
        end else begin
          read_attached_reg <= read_attached_reg + 1'b1;
        end
      end
      read_dispatched_reg  <= read_dispatched_reg + push_tracked + check_tracked;
      write_dispatched_reg <= write_dispatched_reg + write_tracked;
      if (read_push) begin
        waiter_dispatched_reg[read_push_waiter] <= 1'b1;
      end
      if (read_check) begin
        waiter_dispatched_reg[read_check_waiter] <= 1'b1;
      end
      if (write_push) begin
        waiter_dispatched_reg[write_push_waiter] <= 1'b1;
      end
      if (attach) begin
        waiter_dispatched_reg[waiter] <= 1'b0;
      end
    end
    if (attach) begin
      waiter_tracked_reg[waiter] <= id == track_id_reg;
      waiter_ordinal_reg[waiter] <= write ? write_attached_reg : read_attached_reg;
    end
  end

  // A waiter that is data-ready at the head of its ID and not yet dispatched
  // must still be on its way: in the lane's check or in a promotion queue. One
  // left anywhere else would never be dispatched. The flags of a waiter are
  // those of its last use until the order unit sees its attach.
  logic [WAITERS-1:0] on_the_way;
  logic [PLACE_W-1:0] read_place;
  logic [PLACE_W-1:0] write_place;
  logic               parked_ready_head;

  always_comb begin
    on_the_way = '0;
    if (u_distributor.u_order.lane_check_valid_reg) begin
      on_the_way[u_distributor.u_order.lane_waiter_reg] = 1'b1;
    end
    for (int place = 0; place < PROMOTION_DEPTH; place++) begin
      read_place  = PLACE_W'(u_distributor.u_order.u_read_promotion.read_pointer_reg + place);
      write_place = PLACE_W'(u_distributor.u_order.u_write_promotion.read_pointer_reg + place);
      if (place < u_distributor.u_order.u_read_promotion.count_reg) begin
        on_the_way[u_distributor.u_order.u_read_promotion.storage[read_place][AXI_ID_W+:WAITER_W]] = 1'b1;
      end
      if (place < u_distributor.u_order.u_write_promotion.count_reg) begin
        on_the_way[u_distributor.u_order.u_write_promotion.storage[write_place][AXI_ID_W+:WAITER_W]] = 1'b1;
      end
    end
    parked_ready_head = 1'b0;
    for (int w = 0; w < WAITERS; w++) begin
      parked_ready_head = parked_ready_head || (waiter_busy_reg[w] && !waiter_dispatched_reg[w] &&
          !(u_distributor.attach_valid_reg && u_distributor.attach_waiter_reg == WAITER_W'(w)) &&
          u_distributor.u_order.head_reg[w] && u_distributor.u_order.data_ready_reg[w] &&
          !on_the_way[w]);
    end
  end

  // A waiter whose sectors have all arrived, that is not yet data-ready and
  // not in the walker or the lane, must sit on a wait list that a walk or the
  // lane will still come to. The walker's MSHRs count as owed too, because
  // a waiter in its steps is on no list.
  logic [WAITERS-1:0] left_unwalked;
  logic [ MASK_W-1:0] arrived_of   [MSHRS];
  logic [  MSHRS-1:0] walk_owed;

  for (genvar m = 0; m < MSHRS; m++) begin : g_owed
    assign arrived_of[m] = u_distributor.u_arrival.arrived_reg[m];
    assign walk_owed[m] = u_distributor.u_arrival.read_pending_reg[m] ||
        u_distributor.u_arrival.write_pending_reg[m] ||
        (u_distributor.u_arrival.walk_valid_reg && u_distributor.u_arrival.walk_mshr_reg == MSHR_W'(m)) ||
        (u_distributor.u_arrival.lane_valid_reg && u_distributor.u_arrival.lane_mshr_reg == MSHR_W'(m)) ||
        (u_distributor.u_order.step_active_reg && u_distributor.u_order.step_mshr_reg == MSHR_W'(m)) ||
        (u_distributor.u_order.check_valid_reg && u_distributor.u_order.check_mshr_reg == MSHR_W'(m));
  end

  for (genvar w = 0; w < WAITERS; w++) begin : g_unwalked
    assign left_unwalked[w] = waiter_busy_reg[w] && !waiter_error_reg[w] && !waiter_dispatched_reg[w] &&
        !(u_distributor.attach_valid_reg && u_distributor.attach_waiter_reg == WAITER_W'(w)) &&
        !u_distributor.u_order.data_ready_reg[w] &&
        !(u_distributor.u_order.lane_check_valid_reg && u_distributor.u_order.lane_waiter_reg == WAITER_W'(w)) &&
        ((waiter_need_reg[w] & ~arrived_of[waiter_mshr_reg[w]]) == '0) && !walk_owed[waiter_mshr_reg[w]];
  end

  // An MSHR is walked only once for the answers and aborts that marked it
  // since its last walk, also when a ReadData and a ReadError come together
  logic [MSHRS-1:0] marked_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marked_reg <= '0;
    end else begin
      if (u_distributor.u_arrival.walk_load) begin
        marked_reg[u_distributor.u_arrival.read_walk_head] <= 1'b0;
      end
      if (u_distributor.u_arrival.answer_from_data) begin
        marked_reg[u_distributor.u_arrival.beat_mshr] <= 1'b1;
      end
      if (u_distributor.u_arrival.read_error) begin
        marked_reg[u_distributor.u_arrival.response_mshr_reg] <= 1'b1;
      end
      if (u_distributor.u_arrival.abort_valid) begin
        marked_reg[u_distributor.u_arrival.abort_mshr] <= 1'b1;
      end
    end
  end

  // Every sector of the waiter answered, or its MSHR aborted
  function automatic logic waiter_answered(input logic [WAITER_W-1:0] w);
    return (waiter_need_reg[w] & ~mshr_got_reg[waiter_mshr_reg[w]]) == '0;
  endfunction

  // The attach registers the waiter a cycle before the order unit sees it,
  // so a dispatch is judged against the waiters attached up to then.
  always_comb begin
    if (started_reg && rst_n) begin
      dispatched_in_order :
      assert ((!push_tracked || waiter_ordinal_reg[read_push_waiter] == read_dispatched_reg) &&
              (!check_tracked || waiter_ordinal_reg[read_check_waiter] ==
               read_dispatched_reg + push_tracked) &&
              (!write_tracked || waiter_ordinal_reg[write_push_waiter] == write_dispatched_reg));
      dispatched_once :
      assert ((!read_push || (waiter_busy_reg[read_push_waiter] &&
                              !waiter_dispatched_reg[read_push_waiter])) &&
              (!read_check || (waiter_busy_reg[read_check_waiter] &&
                               !waiter_dispatched_reg[read_check_waiter])) &&
              (!write_push || (waiter_busy_reg[write_push_waiter] &&
                               !waiter_dispatched_reg[write_push_waiter])));
      ready_head_on_its_way : assert (!parked_ready_head);
      answered_waiter_walked : assert (left_unwalked == '0);
      walk_of_marked :
      assert (!u_distributor.u_arrival.walk_load ||
              marked_reg[u_distributor.u_arrival.read_walk_head]);
      dispatched_after_answer :
      assert ((!read_push || waiter_answered(read_push_waiter)) &&
              (!read_check || waiter_answered(read_check_waiter)) &&
              (!write_push || waiter_answered(write_push_waiter)));
    end
  end

`ifdef COVER
  always_comb begin
    if (started_reg && rst_n) begin
      read_by_walker : cover (check_tracked);
      read_before_younger : cover ((push_tracked || check_tracked) && read_attached_reg >= 4'd2);
      write_before_younger : cover (write_tracked && write_attached_reg >= 4'd2);
      lane_meets_walker :
      cover (u_distributor.u_order.lane_take && u_distributor.u_order.detach &&
             u_distributor.u_order.walk_mshr == u_distributor.u_order.lane_mshr);
      lane_ready_at_promotion :
      cover (u_distributor.u_order.lane_mark && u_distributor.u_order.write_promotion_valid &&
             u_distributor.u_order.lane_waiter_reg == u_distributor.u_order.write_promotion_waiter);
      lane_stalled_by_walker :
      cover (u_distributor.u_order.lane_head && u_distributor.u_order.check_holds_write);
      lane_takes_emptied_list :
      cover (u_distributor.u_order.lane_empties && u_distributor.u_order.lookup_emptied && attach);
      lane_successor_attaching :
      cover (u_distributor.u_order.lane_dispatch && u_distributor.u_order.lane_append_same);
      abort_behind_lane_walk :
      cover (u_distributor.u_arrival.abort_valid && u_distributor.u_arrival.lane_valid_reg &&
             u_distributor.u_arrival.lane_mshr_reg == u_distributor.u_arrival.abort_mshr);
      both_ports_one_mshr :
      cover (u_distributor.ans_valid && u_distributor.err_valid &&
             u_distributor.ans_mshr == u_distributor.err_mshr);
      read_after_split_answer :
      cover ((push_tracked || check_tracked) &&
             mshr_data_reg[waiter_mshr_reg[push_tracked ? read_push_waiter : read_check_waiter]] != '0 &&
             mshr_failed_reg[waiter_mshr_reg[push_tracked ? read_push_waiter : read_check_waiter]] != '0);
      abort_behind_lane_check :
      cover (u_distributor.u_arrival.abort_valid && u_distributor.u_order.lane_check_valid_reg &&
             waiter_mshr_reg[u_distributor.u_order.lane_waiter_reg] == u_distributor.u_arrival.abort_mshr);
    end
  end
`endif

endmodule
