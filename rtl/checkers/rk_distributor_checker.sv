// Response distributor rules at its ports: handshakes, bursts, per-ID order,
// every waiter served exactly once, and the beats and data of its burst
`include "rk_defs.vh"

module rk_distributor_checker (
    input logic                         clk,
    input logic                         rst_n,
    input logic [     `RK_AXI_ID_W-1:0] s_axi_rid,
    input logic [   `RK_AXI_DATA_W-1:0] s_axi_rdata,
    input logic [   `RK_AXI_RESP_W-1:0] s_axi_rresp,
    input logic                         s_axi_rlast,
    input logic                         s_axi_rvalid,
    input logic                         s_axi_rready,
    input logic [     `RK_AXI_ID_W-1:0] s_axi_bid,
    input logic [   `RK_AXI_RESP_W-1:0] s_axi_bresp,
    input logic                         s_axi_bvalid,
    input logic                         s_axi_bready,
    input logic                         s_dat_valid,
    input logic                         s_dat_ready,
    input logic [        `RK_TAG_W-1:0] s_dat_tag,
    input logic [       `RK_MASK_W-1:0] s_dat_mask,
    input logic [    `RK_PAYLOAD_W-1:0] s_dat_data,
    input logic [ `RK_SLOT_COUNT_W-1:0] s_dat_count,
    input logic                         s_dat_last,
    input logic                         s_rsp_valid,
    input logic                         s_rsp_ready,
    input logic [     `RK_OPCODE_W-1:0] s_rsp_opcode,
    input logic [        `RK_TAG_W-1:0] s_rsp_tag,
    input logic [       `RK_MASK_W-1:0] s_rsp_mask,
    input logic [        `RK_ERR_W-1:0] s_rsp_err,
    input logic                         err_valid,
    input logic [       `RK_MSHR_W-1:0] err_mshr,
    input logic [       `RK_MASK_W-1:0] err_mask,
    input logic                         wdone_valid,
    input logic [       `RK_MSHR_W-1:0] wdone_mshr,
    input logic                         wdone_error,
    input logic                         link_up,
    input logic                         link_down,
    input logic                         wt_valid,
    input logic [     `RK_WAITER_W-1:0] wt_waiter,
    input logic                         wt_write,
    input logic [       `RK_MSHR_W-1:0] wt_mshr,
    input logic [     `RK_AXI_ID_W-1:0] wt_id,
    input logic [`RK_LINE_OFFSET_W-1:0] wt_addr,
    input logic [    `RK_AXI_LEN_W-1:0] wt_len,
    input logic [   `RK_AXI_SIZE_W-1:0] wt_size,
    input logic [  `RK_AXI_BURST_W-1:0] wt_burst,
    input logic                         wt_error,
    input logic                         read_push_valid,
    input logic [     `RK_WAITER_W-1:0] read_push_waiter,
    input logic                         read_check_valid,
    input logic [     `RK_WAITER_W-1:0] read_check_waiter,
    input logic                         write_push_valid,
    input logic [     `RK_WAITER_W-1:0] write_push_waiter,
    input logic                         srv_read_valid,
    input logic [     `RK_WAITER_W-1:0] srv_read_waiter,
    input logic [       `RK_MSHR_W-1:0] srv_read_mshr,
    input logic                         srv_write_valid,
    input logic [     `RK_WAITER_W-1:0] srv_write_waiter,
    input logic [       `RK_MSHR_W-1:0] srv_write_mshr,
    input logic                         burst_valid,
    input logic                         beat_room,
    input logic                         beat_issue,
    input logic                         response_valid,
    input logic                         response_pop
);

  localparam int WAITERS = `RK_WAITERS;
  localparam int LISTS = 2 * `RK_AXI_IDS;
  localparam int LIST_W = `RK_AXI_ID_W + 1;
  localparam int MSHRS = `RK_MSHRS;
  localparam int SECTORS = `RK_SECTORS;

  // Handshakes
  rk_valid_ready_checker #(
      .WIDTH(`RK_AXI_ID_W + `RK_AXI_DATA_W + `RK_AXI_RESP_W + 1)
  ) u_r (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_axi_rvalid),
      .ready(s_axi_rready),
      .data ({s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast})
  );

  rk_valid_ready_checker #(
      .WIDTH(`RK_AXI_ID_W + `RK_AXI_RESP_W)
  ) u_b (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_axi_bvalid),
      .ready(s_axi_bready),
      .data ({s_axi_bid, s_axi_bresp})
  );

  // Quiet in reset and in the cycle after, judged from the edge after the
  // first reset edge, since the state before it is unknown
  quiet_after_reset :
  assert property (@(posedge clk) !rst_n |=>
      !s_axi_rvalid && !s_axi_bvalid && !s_dat_ready && !s_rsp_ready && !srv_read_valid &&
      !srv_write_valid)
  else $error("a port is active in reset or in the cycle after");

  // RSP is taken in every cycle but those of reset and the one after
  rsp_always_ready :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> s_rsp_ready)
  else $error("RSP not taken out of reset");

  // ReadError and WriteDone reach the coalescer exactly two cycles after RSP
  // took them, each on its own port, with the tag and mask or error of the
  // packet, and neither port is valid otherwise
  logic                  error_taken;
  logic                  done_taken;
  logic [           1:0] error_seen_reg;
  logic [           1:0] done_seen_reg;
  logic [`RK_MSHR_W-1:0] seen_mshr_reg   [2];
  logic [`RK_MASK_W-1:0] seen_mask_reg   [2];
  logic [           1:0] seen_failed_reg;

  assign error_taken = s_rsp_valid && s_rsp_ready && s_rsp_opcode == `RK_OP_READ_ERROR;
  assign done_taken  = s_rsp_valid && s_rsp_ready && s_rsp_opcode == `RK_OP_WRITE_DONE;

  wire unused_rsp_tag = &{1'b0, s_rsp_tag[`RK_TAG_W-1:`RK_MSHR_W]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_seen_reg <= '0;
      done_seen_reg  <= '0;
    end else begin
      error_seen_reg <= {error_seen_reg[0], error_taken};
      done_seen_reg  <= {done_seen_reg[0], done_taken};
    end
    seen_mshr_reg[0]   <= s_rsp_tag[`RK_MSHR_W-1:0];
    seen_mshr_reg[1]   <= seen_mshr_reg[0];
    seen_mask_reg[0]   <= s_rsp_mask;
    seen_mask_reg[1]   <= seen_mask_reg[0];
    seen_failed_reg[0] <= s_rsp_err != `RK_ERR_OK;
    seen_failed_reg[1] <= seen_failed_reg[0];
  end

  error_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_valid == error_seen_reg[1] &&
      (!err_valid || (err_mshr == seen_mshr_reg[1] && err_mask == seen_mask_reg[1])))
  else $error("error port off the ReadError taken on RSP two cycles before");

  done_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      wdone_valid == done_seen_reg[1] &&
      (!wdone_valid || (wdone_mshr == seen_mshr_reg[1] && wdone_error == seen_failed_reg[1])))
  else $error("WriteDone port off the WriteDone taken on RSP two cycles before");

  // A burst keeps its ID until its last beat
  logic                    in_burst_reg;
  logic [`RK_AXI_ID_W-1:0] burst_id_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_burst_reg <= 1'b0;
    end else if (s_axi_rvalid && s_axi_rready) begin
      in_burst_reg <= !s_axi_rlast;
      burst_id_reg <= s_axi_rid;
    end
  end

  burst_not_interleaved :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && s_axi_rvalid && in_burst_reg |-> s_axi_rid == burst_id_reg)
  else $error("R beat of ID %0d inside a burst of ID %0d", s_axi_rid, burst_id_reg);

  // Served once, in attach order per ID and channel. A read and a write
  // serve of one cycle count on lists of different channels.
  logic        [   WAITERS-1:0] live_reg;
  logic        [    LIST_W-1:0] list_of_reg  [WAITERS];
  logic        [`RK_MSHR_W-1:0] mshr_of_reg  [WAITERS];
  logic        [   WAITERS-1:0] error_of_reg;
  int unsigned                  place_reg    [WAITERS];
  int unsigned                  attached_reg [  LISTS];
  int unsigned                  served_reg   [  LISTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= '0;
      for (int list = 0; list < LISTS; list++) begin
        attached_reg[list] <= 0;
        served_reg[list]   <= 0;
      end
    end else begin
      if (srv_read_valid) begin
        live_reg[srv_read_waiter] <= 1'b0;
        served_reg[list_of_reg[srv_read_waiter]] <= served_reg[list_of_reg[srv_read_waiter]] + 1;
      end
      if (srv_write_valid) begin
        live_reg[srv_write_waiter] <= 1'b0;
        served_reg[list_of_reg[srv_write_waiter]] <= served_reg[list_of_reg[srv_write_waiter]] + 1;
      end
      if (wt_valid) begin
        live_reg[wt_waiter]             <= 1'b1;
        list_of_reg[wt_waiter]          <= {wt_write, wt_id};
        mshr_of_reg[wt_waiter]          <= wt_mshr;
        error_of_reg[wt_waiter]         <= wt_error;
        place_reg[wt_waiter]            <= attached_reg[{wt_write, wt_id}];
        attached_reg[{wt_write, wt_id}] <= attached_reg[{wt_write, wt_id}] + 1;
      end
    end
  end

  attach_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && wt_valid |-> !live_reg[wt_waiter])
  else $error("waiter %0d attached while still live", wt_waiter);

  read_served_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && srv_read_valid |-> live_reg[srv_read_waiter])
  else $error("read waiter %0d served but not live", srv_read_waiter);

  write_served_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && srv_write_valid |-> live_reg[srv_write_waiter])
  else $error("write waiter %0d served but not live", srv_write_waiter);

  read_served_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && srv_read_valid |-> !list_of_reg[srv_read_waiter][LIST_W-1])
  else $error("write waiter %0d served on the read path", srv_read_waiter);

  write_served_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && srv_write_valid |-> list_of_reg[srv_write_waiter][LIST_W-1])
  else $error("read waiter %0d served on the write path", srv_write_waiter);

  read_served_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && srv_read_valid |->
      place_reg[srv_read_waiter] == served_reg[list_of_reg[srv_read_waiter]])
  else $error("read waiter %0d served out of order on its ID", srv_read_waiter);

  write_served_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && srv_write_valid |->
      place_reg[srv_write_waiter] == served_reg[list_of_reg[srv_write_waiter]])
  else $error("write waiter %0d served out of order on its ID", srv_write_waiter);

  // Each path names the waiter's own MSHR. A waiter attached with an error
  // belongs to no MSHR, so its number is not checked.
  read_served_mshr :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && srv_read_valid && !error_of_reg[srv_read_waiter] |->
      srv_read_mshr == mshr_of_reg[srv_read_waiter])
  else $error("read waiter %0d served with MSHR %0d", srv_read_waiter, srv_read_mshr);

  write_served_mshr :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && srv_write_valid && !error_of_reg[srv_write_waiter] |->
      srv_write_mshr == mshr_of_reg[srv_write_waiter])
  else $error("write waiter %0d served with MSHR %0d", srv_write_waiter, srv_write_mshr);

  served_mshrs_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && srv_read_valid && srv_write_valid && !error_of_reg[srv_read_waiter] &&
      !error_of_reg[srv_write_waiter] |-> srv_read_mshr != srv_write_mshr)
  else $error("a read and a write of MSHR %0d served in one cycle", srv_read_mshr);

  // Each path reports its handshake in the next cycle
  logic read_taken_reg;
  logic write_taken_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_taken_reg  <= 1'b0;
      write_taken_reg <= 1'b0;
    end else begin
      read_taken_reg  <= s_axi_rvalid && s_axi_rready && s_axi_rlast;
      write_taken_reg <= s_axi_bvalid && s_axi_bready;
    end
  end

  read_served_after_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) srv_read_valid == read_taken_reg)
  else $error("read serve does not follow the last R beat by one cycle");

  write_served_after_response :
  assert property (@(posedge clk) disable iff (!rst_n) srv_write_valid == write_taken_reg)
  else $error("write serve does not follow the B handshake by one cycle");

  // Dispatch to the R and B ready queues, in attach order per ID and
  // channel. The attach port's read is queued ahead of the walker's.
  logic        [WAITERS-1:0] dispatched_reg;
  int unsigned               dispatch_count_reg[LISTS];
  logic                      same_list;

  assign same_list = read_push_valid && list_of_reg[read_push_waiter] == list_of_reg[read_check_waiter];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dispatched_reg <= '0;
      for (int list = 0; list < LISTS; list++) begin
        dispatch_count_reg[list] <= 0;
      end
    end else begin
      if (read_push_valid && read_check_valid && same_list) begin
        dispatch_count_reg[list_of_reg[read_push_waiter]] <=
            dispatch_count_reg[list_of_reg[read_push_waiter]] + 2;
      end else begin
        if (read_push_valid) begin
          dispatch_count_reg[list_of_reg[read_push_waiter]] <=
              dispatch_count_reg[list_of_reg[read_push_waiter]] + 1;
        end
        if (read_check_valid) begin
          dispatch_count_reg[list_of_reg[read_check_waiter]] <=
              dispatch_count_reg[list_of_reg[read_check_waiter]] + 1;
        end
      end
      if (write_push_valid) begin
        dispatch_count_reg[list_of_reg[write_push_waiter]] <=
            dispatch_count_reg[list_of_reg[write_push_waiter]] + 1;
      end
      if (read_push_valid) begin
        dispatched_reg[read_push_waiter] <= 1'b1;
      end
      if (read_check_valid) begin
        dispatched_reg[read_check_waiter] <= 1'b1;
      end
      if (write_push_valid) begin
        dispatched_reg[write_push_waiter] <= 1'b1;
      end
      if (wt_valid) begin
        dispatched_reg[wt_waiter] <= 1'b0;
      end
    end
  end

  dispatched_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |->
      (!read_push_valid ||
       place_reg[read_push_waiter] == dispatch_count_reg[list_of_reg[read_push_waiter]]) &&
      (!read_check_valid ||
       place_reg[read_check_waiter] ==
       dispatch_count_reg[list_of_reg[read_check_waiter]] + int'(same_list)) &&
      (!write_push_valid ||
       place_reg[write_push_waiter] == dispatch_count_reg[list_of_reg[write_push_waiter]]))
  else $error("waiter dispatched out of order on its ID");

  dispatched_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |->
      (!read_push_valid || (live_reg[read_push_waiter] && !dispatched_reg[read_push_waiter])) &&
      (!read_check_valid || (live_reg[read_check_waiter] && !dispatched_reg[read_check_waiter])) &&
      (!write_push_valid || (live_reg[write_push_waiter] && !dispatched_reg[write_push_waiter])))
  else $error("waiter dispatched twice or before its attach");

  // No burst or B response beyond those attached on its ID
  int unsigned r_done_reg[`RK_AXI_IDS];
  int unsigned b_done_reg[`RK_AXI_IDS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < `RK_AXI_IDS; id++) begin
        r_done_reg[id] <= 0;
        b_done_reg[id] <= 0;
      end
    end else begin
      if (s_axi_rvalid && s_axi_rready && s_axi_rlast) begin
        r_done_reg[s_axi_rid] <= r_done_reg[s_axi_rid] + 1;
      end
      if (s_axi_bvalid && s_axi_bready) begin
        b_done_reg[s_axi_bid] <= b_done_reg[s_axi_bid] + 1;
      end
    end
  end

  read_burst_attached :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && s_axi_rvalid && s_axi_rready && s_axi_rlast |->
      r_done_reg[s_axi_rid] < attached_reg[{1'b0, s_axi_rid}])
  else $error("R burst on ID %0d beyond the reads attached", s_axi_rid);

  write_response_attached :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && s_axi_bvalid && s_axi_bready |-> b_done_reg[s_axi_bid] < attached_reg[{1'b1, s_axi_bid}])
  else $error("B on ID %0d beyond the writes attached", s_axi_bid);

  // Sector data as last written for each MSHR, slot by slot in MASK order
  logic        [`RK_SECTOR_W-1:0] sector_reg    [MSHRS][SECTORS];
  int unsigned                    dat_slots_reg;

  logic        [  `RK_MSHR_W-1:0] dat_mshr;

  assign dat_mshr = s_dat_tag[`RK_MSHR_W-1:0];

  wire unused_tag_ok = &{1'b0, s_dat_tag[`RK_TAG_W-1:`RK_MSHR_W]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dat_slots_reg <= 0;
    end else if (s_dat_valid && s_dat_ready) begin
      automatic int unsigned rank = 0;
      for (int sector = 0; sector < SECTORS; sector++) begin
        if (s_dat_mask[sector]) begin
          if (rank >= dat_slots_reg && rank < dat_slots_reg + int'(s_dat_count)) begin
            sector_reg[dat_mshr][sector] <= s_dat_data[(rank-dat_slots_reg)*`RK_SLOT_W+:`RK_SLOT_W];
          end
          rank++;
        end
      end
      dat_slots_reg <= s_dat_last ? 0 : dat_slots_reg + int'(s_dat_count);
    end
    // A beat taken in the link_down cycle is recorded above and the packet
    // then ends, as in the buffer
    if (rst_n && (link_down || !link_up)) begin
      dat_slots_reg <= 0;
    end
  end


  // Followed read: the first attached while none is followed, found on R as
  // the burst of its place on its ID
  logic                                follow_reg;
  logic        [     `RK_AXI_ID_W-1:0] follow_id_reg;
  int unsigned                         follow_place_reg;
  logic        [       `RK_MSHR_W-1:0] follow_mshr_reg;
  logic        [`RK_LINE_OFFSET_W-1:0] follow_addr_reg;
  logic        [    `RK_AXI_LEN_W-1:0] follow_len_reg;
  logic        [   `RK_AXI_SIZE_W-1:0] follow_size_reg;
  logic                                follow_wrap_reg;
  logic        [    `RK_AXI_LEN_W-1:0] follow_beat_reg;
  logic                                follow_beat;
  logic        [`RK_LINE_OFFSET_W-1:0] beat_addr;
  logic        [                 15:0] wrap_bytes;
  logic        [`RK_LINE_OFFSET_W-1:0] wrap_span;
  logic        [`RK_LINE_OFFSET_W-1:0] size_mask;
  logic        [   `RK_AXI_DATA_W-1:0] beat_expected;
  logic        [   `RK_AXI_DATA_W-1:0] beat_lanes;

  assign follow_beat = follow_reg && s_axi_rvalid && s_axi_rready && s_axi_rid == follow_id_reg &&
      r_done_reg[follow_id_reg] == follow_place_reg;
  assign size_mask = ~({`RK_LINE_OFFSET_W{1'b1}} << follow_size_reg);
  assign wrap_bytes = (16'(follow_len_reg) + 16'd1) << follow_size_reg;
  assign wrap_span = `RK_LINE_OFFSET_W'(wrap_bytes - 16'd1);

  always_comb begin
    if (follow_wrap_reg) begin
      beat_addr = (follow_addr_reg & ~wrap_span) |
          ((follow_addr_reg + (`RK_LINE_OFFSET_W'(follow_beat_reg) << follow_size_reg)) & wrap_span);
    end else if (follow_beat_reg == '0) begin
      beat_addr = follow_addr_reg;
    end else begin
      beat_addr = (follow_addr_reg & ~size_mask) +
          (`RK_LINE_OFFSET_W'(follow_beat_reg) << follow_size_reg);
    end
    for (int lane = 0; lane < `RK_AXI_STRB_W; lane++) begin
      automatic logic [`RK_LINE_OFFSET_W-1:0] byte_addr = {beat_addr[6], 6'(lane)};
      beat_lanes[lane*8+:8] = (byte_addr >= beat_addr &&
                               (byte_addr & ~size_mask) == (beat_addr & ~size_mask)) ? 8'hff : 8'h00;
      beat_expected[lane*8+:8] = sector_reg[follow_mshr_reg][byte_addr[6:4]][byte_addr[3:0]*8+:8];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      follow_reg <= 1'b0;
    end else if (follow_beat && s_axi_rlast) begin
      follow_reg <= 1'b0;
    end else if (!follow_reg && wt_valid && !wt_write) begin
      follow_reg       <= 1'b1;
      follow_id_reg    <= wt_id;
      follow_place_reg <= attached_reg[{1'b0, wt_id}];
      follow_mshr_reg  <= wt_mshr;
      follow_addr_reg  <= wt_addr;
      follow_len_reg   <= wt_len;
      follow_size_reg  <= wt_size;
      follow_wrap_reg  <= wt_burst == `RK_AXI_BURST_WRAP;
      follow_beat_reg  <= '0;
    end
    if (follow_beat) begin
      follow_beat_reg <= follow_beat_reg + 1'b1;
    end
  end

  burst_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && follow_beat |-> s_axi_rlast == (follow_beat_reg == follow_len_reg))
  else
    $error(
        "R beat %0d of a %0d-beat burst on ID %0d has RLAST %0d",
        follow_beat_reg,
        follow_len_reg + 1,
        follow_id_reg,
        s_axi_rlast
    );

  beat_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && follow_beat && s_axi_rresp == `RK_AXI_RESP_OKAY |->
      ((s_axi_rdata ^ beat_expected) & beat_lanes) == '0)
  else
    $error(
        "R beat %0d on ID %0d does not carry the sectors of MSHR %0d",
        follow_beat_reg,
        follow_id_reg,
        follow_mshr_reg
    );

  // Followed write: its B, the one of its place on its ID, fails when the
  // write was attached with an error
  logic                           follow_write_reg;
  logic        [`RK_AXI_ID_W-1:0] follow_write_id_reg;
  int unsigned                    follow_write_place_reg;
  logic                           follow_write_error_reg;
  logic                           follow_response;

  assign follow_response = follow_write_reg && s_axi_bvalid && s_axi_bready &&
      s_axi_bid == follow_write_id_reg && b_done_reg[follow_write_id_reg] == follow_write_place_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      follow_write_reg <= 1'b0;
    end else if (follow_response) begin
      follow_write_reg <= 1'b0;
    end else if (!follow_write_reg && wt_valid && wt_write) begin
      follow_write_reg       <= 1'b1;
      follow_write_id_reg    <= wt_id;
      follow_write_place_reg <= attached_reg[{1'b1, wt_id}];
      follow_write_error_reg <= wt_error;
    end
  end

  // Neither channel waits for the other. A beat is issued whenever a burst
  // waits and the R output queue has room, and a B is raised whenever one
  // waits and the B register is free or being taken.
  beat_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) burst_valid && beat_room |-> beat_issue)
  else $error("R beat held back with a burst waiting and room for it");

  response_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      response_valid && (!s_axi_bvalid || s_axi_bready) |-> response_pop)
  else $error("B held back with a response waiting and the B register free");

  response_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && follow_response && follow_write_error_reg |-> s_axi_bresp != `RK_AXI_RESP_OKAY)
  else $error("B on ID %0d is OKAY for a write attached with an error", follow_write_id_reg);

endmodule
