// Host-request handler
//
// Each MemRead, MemClaim or MemWrite from the host takes one of the trackers
// and walks through the filter operation, the line order, the GPU L1
// invalidation, the GPU memory access and the answer. Every step picks one
// waiting tracker a cycle by round robin from the state vectors of the
// tracker table, so many requests to different lines overlap. Requests to one
// line are chained in the order the filter grants them and each waits until
// the one ahead has finished its memory access.
`include "rk_defs.vh"

module rk_host_handler #(
    parameter TRACKERS       = `RK_HOST_TRACKERS,
    parameter WRITE_TRACKERS = `RK_HOST_WRITE_TRACKERS,
    parameter FILTER_ENTRIES = `RK_FILTER_ENTRIES
) (
    input wire clk,
    input wire rst_n,
    input wire link_up,
    input wire link_down,

    // Host requests from the REQ and WRT receive channels
    input  wire                        s_req_valid,
    output wire                        s_req_ready,
    input  wire [      `RK_SLOT_W-1:0] s_req_header,
    input  wire                        s_wrt_valid,
    output wire                        s_wrt_ready,
    input  wire [      `RK_SLOT_W-1:0] s_wrt_header,
    input  wire [   `RK_PAYLOAD_W-1:0] s_wrt_data,
    input  wire [`RK_SLOT_COUNT_W-1:0] s_wrt_count,
    input  wire                        s_wrt_last,

    // Answers to the DAT and RSP transmit channels
    output wire                        m_dat_valid,
    input  wire                        m_dat_ready,
    output wire [      `RK_SLOT_W-1:0] m_dat_header,
    output wire [   `RK_PAYLOAD_W-1:0] m_dat_data,
    output wire [`RK_SLOT_COUNT_W-1:0] m_dat_count,
    output wire                        m_dat_last,
    output wire                        m_rsp_valid,
    input  wire                        m_rsp_ready,
    output wire [      `RK_SLOT_W-1:0] m_rsp_header,

    // Filter host operations
    output wire                                              m_hop_valid,
    input  wire                                              m_hop_ready,
    output wire [                    `RK_HOST_TRACKER_W-1:0] m_hop_tracker,
    output wire [                       `RK_LINE_ADDR_W-1:0] m_hop_line,
    output wire                                              m_hop_write,
    input  wire                                              s_hop_valid,
    input  wire [                    `RK_HOST_TRACKER_W-1:0] s_hop_tracker,
    input  wire [                      `RK_HOP_RESULT_W-1:0] s_hop_result,
    input  wire                                              s_wake_valid,
    input  wire [$clog2(FILTER_ENTRIES/`RK_FILTER_WAYS)-1:0] s_wake_set,
    input  wire                                              s_snap_valid,
    input  wire [                      `RK_RECALL_TAG_W-1:0] s_snap_recall,
    input  wire [                     `RK_REGION_ADDR_W-1:0] s_snap_region,
    output wire [                   `RK_RECALL_TRACKERS-1:0] m_recall_blocked,

    // GPU memory master, IDs below 0x80
    output wire [   `RK_MEM_ID_W-1:0] m_axi_awid,
    output wire [ `RK_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [  `RK_AXI_LEN_W-1:0] m_axi_awlen,
    output wire [ `RK_AXI_SIZE_W-1:0] m_axi_awsize,
    output wire [`RK_AXI_BURST_W-1:0] m_axi_awburst,
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [ `RK_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [ `RK_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    input  wire [   `RK_MEM_ID_W-1:0] m_axi_bid,
    input  wire [ `RK_AXI_RESP_W-1:0] m_axi_bresp,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,
    output wire [   `RK_MEM_ID_W-1:0] m_axi_arid,
    output wire [ `RK_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [  `RK_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [ `RK_AXI_SIZE_W-1:0] m_axi_arsize,
    output wire [`RK_AXI_BURST_W-1:0] m_axi_arburst,
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    input  wire [   `RK_MEM_ID_W-1:0] m_axi_rid,
    input  wire [ `RK_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [ `RK_AXI_RESP_W-1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,

    // GPU L1 line invalidation
    output wire                        m_inval_valid,
    input  wire                        m_inval_ready,
    output wire [ `RK_LINE_ADDR_W-1:0] m_inval_line,
    output wire [`RK_INVAL_SIZE_W-1:0] m_inval_size,
    input  wire                        s_inval_ack,

    // Statistics and error log
    output wire                       stat_host_req,
    output wire                       evt_memory_error,
    output wire [      `RK_ERR_W-1:0] evt_memory_code,
    output wire [`RK_LINE_ADDR_W-1:0] evt_memory_line,
    output wire [                1:0] evt_protocol_count,
    output wire [`RK_LINE_ADDR_W-1:0] evt_protocol_line
);

  localparam INDEX_W = `RK_HOST_TRACKER_W;
  localparam SET_W = $clog2(FILTER_ENTRIES / `RK_FILTER_WAYS);
  localparam LINE_W = `RK_LINE_ADDR_W;
  localparam COUNT_W = $clog2(TRACKERS + 1);
  localparam HOP_DEPTH = 4;
  localparam [COUNT_W-1:0] WRITE_RESERVE = WRITE_TRACKERS;
  localparam [COUNT_W-1:0] ALL_FREE = TRACKERS;
  localparam [`RK_AXI_LEN_W-1:0] LINE_BURST_LEN = 1;
  localparam [`RK_MASK_W-1:0] FULL_MASK = {`RK_MASK_W{1'b1}};

  function [INDEX_W-1:0] index_of;
    input [TRACKERS-1:0] onehot;
    integer entry;
    begin
      index_of = {INDEX_W{1'b0}};
      for (entry = 0; entry < TRACKERS; entry = entry + 1) begin
        if (onehot[entry]) begin
          index_of = index_of | entry[INDEX_W-1:0];
        end
      end
    end
  endfunction

  // Lowest set bit. The bits below a position are ORed in two parts, the
  // groups of 16 below its own and the lower bits of its own group, which
  // keeps the search shallow at 128 trackers.
  localparam SEARCH_GROUP = 16;

  function [TRACKERS-1:0] lowest_of;
    input [TRACKERS-1:0] bits;
    integer position;
    integer start;
    reg [TRACKERS-1:0] below_group;
    reg [TRACKERS-1:0] below_inside;
    begin
      for (position = 0; position < TRACKERS; position = position + 1) begin
        start = position - position % SEARCH_GROUP;
        below_group = {TRACKERS{1'b1}} >> (TRACKERS - start);
        below_inside = ({TRACKERS{1'b1}} >> (TRACKERS - position)) & ~below_group;
        lowest_of[position] = bits[position] && !(|(bits & below_group)) &&
            !(|(bits & below_inside));
      end
    end
  endfunction

  function [`RK_SLOT_W-1:0] header_of;
    input [`RK_OPCODE_W-1:0] opcode;
    input [`RK_ERR_W-1:0] error;
    input [`RK_MASK_W-1:0] mask;
    input [`RK_TAG_W-1:0] tag;
    input [`RK_LINE_ADDR_W-1:0] line;
    begin
      header_of = {`RK_SLOT_W{1'b0}};
      header_of[`RK_HDR_OPCODE] = opcode;
      header_of[`RK_HDR_ERR] = error;
      header_of[`RK_HDR_MASK] = mask;
      header_of[`RK_HDR_TAG] = tag;
      header_of[`RK_HDR_LINE] = line;
    end
  endfunction

  function [`RK_ERR_W-1:0] error_of;
    input [`RK_AXI_RESP_W-1:0] resp;
    begin
      case (resp)
        `RK_AXI_RESP_SLVERR: error_of = `RK_ERR_SLVERR;
        `RK_AXI_RESP_DECERR: error_of = `RK_ERR_DECERR;
        default: error_of = `RK_ERR_OK;
      endcase
    end
  endfunction

  wire [      TRACKERS-1:0] free_vector;
  wire [      TRACKERS-1:0] replay_vector;
  wire [      TRACKERS-1:0] inval_vector;
  wire [      TRACKERS-1:0] read_vector;
  wire [      TRACKERS-1:0] write_vector;
  wire [      TRACKERS-1:0] rsp_vector;
  wire [      TRACKERS-1:0] dat_vector;
  wire [      TRACKERS-1:0] replay_grant;
  wire [      TRACKERS-1:0] inval_grant;
  wire [      TRACKERS-1:0] read_grant;
  wire [      TRACKERS-1:0] write_grant;
  wire [      TRACKERS-1:0] rsp_grant;
  wire [      TRACKERS-1:0] dat_grant;
  wire [       INDEX_W-1:0] hop_index;
  wire [        LINE_W-1:0] hop_line;
  wire                      hop_write;
  wire [        LINE_W-1:0] result_line;
  wire [        LINE_W-1:0] inval_line;
  wire [        LINE_W-1:0] read_line;
  wire [        LINE_W-1:0] write_line;
  wire [        LINE_W-1:0] rsp_line;
  wire [     `RK_TAG_W-1:0] rsp_tag;
  wire                      rsp_write;
  wire                      rsp_claim;
  wire [     `RK_ERR_W-1:0] rsp_error;
  wire                      rsp_orphan;
  wire [        LINE_W-1:0] dat_line;
  wire [     `RK_TAG_W-1:0] dat_tag;

  // Intake and allocation
  reg                       next_free_valid_reg;
  reg  [       INDEX_W-1:0] next_free_reg;
  reg  [      TRACKERS-1:0] next_free_onehot_reg;
  reg  [       COUNT_W-1:0] free_count_reg;
  wire                      hop_queue_ready;
  wire                      new_valid;
  wire                      new_write;
  wire                      new_claim;
  wire [        LINE_W-1:0] new_line;
  wire [     `RK_TAG_W-1:0] new_tag;
  wire [    `RK_LINE_W-1:0] new_data;
  wire [`RK_LINE_BYTES-1:0] new_strobe;
  wire                      bad_req;
  wire                      bad_wrt;

  wire                      write_room = next_free_valid_reg && hop_queue_ready;
  wire                      read_room = write_room && (free_count_reg > WRITE_RESERVE);

  rk_host_handler_intake u_intake (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_up     (link_up),
      .link_down   (link_down),
      .s_req_valid (s_req_valid),
      .s_req_ready (s_req_ready),
      .s_req_header(s_req_header),
      .s_wrt_valid (s_wrt_valid),
      .s_wrt_ready (s_wrt_ready),
      .s_wrt_header(s_wrt_header),
      .s_wrt_data  (s_wrt_data),
      .s_wrt_count (s_wrt_count),
      .s_wrt_last  (s_wrt_last),
      .read_room   (read_room),
      .write_room  (write_room),
      .new_valid   (new_valid),
      .new_write   (new_write),
      .new_claim   (new_claim),
      .new_line    (new_line),
      .new_tag     (new_tag),
      .new_data    (new_data),
      .new_strobe  (new_strobe),
      .bad_req     (bad_req),
      .bad_wrt     (bad_wrt)
  );

  // The lowest free tracker is found a cycle ahead, both with and without the
  // one offered now, and the allocation only picks between the two. This
  // keeps the REQ opcode check off the priority encoder.
  wire [TRACKERS-1:0] free_after = free_vector & ~next_free_onehot_reg;
  wire [TRACKERS-1:0] free_lowest = lowest_of(free_vector);
  wire [TRACKERS-1:0] after_lowest = lowest_of(free_after);
  wire [INDEX_W-1:0] free_index = index_of(free_lowest);
  wire [INDEX_W-1:0] after_index = index_of(after_lowest);
  wire free_any = (free_vector != {TRACKERS{1'b0}});
  wire after_any = (free_after != {TRACKERS{1'b0}});

  // Answer picks and releases
  reg rsp_valid_reg;
  reg [INDEX_W-1:0] rsp_index_reg;
  reg [`RK_SLOT_W-1:0] rsp_header_reg;
  wire rsp_taken = rsp_valid_reg && m_rsp_ready;
  wire rsp_pick = (rsp_vector != {TRACKERS{1'b0}}) && (!rsp_valid_reg || m_rsp_ready);
  wire [INDEX_W-1:0] rsp_index = index_of(rsp_grant);
  wire dat_send_ready;
  wire dat_pick = (dat_vector != {TRACKERS{1'b0}}) && dat_send_ready;
  wire [INDEX_W-1:0] dat_index = index_of(dat_grant);
  wire dat_taken;
  wire dat_done;
  wire [INDEX_W-1:0] dat_out_index;
  wire orphan_release = rsp_pick && rsp_orphan;

  // An orphan picked for RSP is freed a cycle later, so that the free count
  // takes only registered releases
  reg orphan_release_reg;
  reg [INDEX_W-1:0] orphan_index_reg;

  wire [1:0] releases = {1'b0, rsp_taken} + {1'b0, dat_done} + {1'b0, orphan_release_reg};

  always @(posedge clk) begin
    orphan_index_reg <= rsp_index;
    if (!rst_n) begin
      orphan_release_reg <= 1'b0;
      next_free_valid_reg <= 1'b0;
      next_free_reg <= {INDEX_W{1'b0}};
      next_free_onehot_reg <= {TRACKERS{1'b0}};
      free_count_reg <= ALL_FREE;
    end else begin
      orphan_release_reg <= orphan_release;
      next_free_valid_reg <= new_valid ? after_any : free_any;
      next_free_reg <= new_valid ? after_index : free_index;
      next_free_onehot_reg <= new_valid ? after_lowest : free_lowest;
      free_count_reg <= free_count_reg + {{(COUNT_W - 2) {1'b0}}, releases} -
          {{(COUNT_W - 1) {1'b0}}, new_valid};
    end
  end

  // Filter operations, new ones in arrival order and replays by round robin
  wire               hop_head_valid;
  wire [INDEX_W-1:0] hop_head_index;
  reg                hop_valid_reg;
  reg  [INDEX_W-1:0] hop_tracker_reg;
  reg  [ LINE_W-1:0] hop_line_reg;
  reg                hop_write_reg;

  wire               hop_load = !hop_valid_reg || m_hop_ready;
  wire               replay_pick = hop_load && (replay_vector != {TRACKERS{1'b0}});
  wire               new_hop_pick = hop_load && !replay_pick && hop_head_valid;
  wire [INDEX_W-1:0] replay_index = index_of(replay_grant);

  assign hop_index = replay_pick ? replay_index : hop_head_index;

  rk_fifo #(
      .WIDTH(INDEX_W),
      .DEPTH(HOP_DEPTH)
  ) u_hop_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(new_valid),
      .s_ready(hop_queue_ready),
      .s_data (next_free_reg),
      .m_valid(hop_head_valid),
      .m_ready(new_hop_pick),
      .m_data (hop_head_index),
      .count  ()
  );

  rk_host_handler_pick #(
      .N(TRACKERS)
  ) u_replay_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(replay_vector),
      .advance(replay_pick),
      .grant  (replay_grant)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      hop_valid_reg <= 1'b0;
    end else if (hop_load) begin
      hop_valid_reg <= replay_pick || new_hop_pick;
    end
  end

  always @(posedge clk) begin
    if (replay_pick || new_hop_pick) begin
      hop_tracker_reg <= hop_index;
      hop_line_reg <= hop_line;
      hop_write_reg <= hop_write;
    end
  end

  assign m_hop_valid   = hop_valid_reg;
  assign m_hop_tracker = hop_tracker_reg;
  assign m_hop_line    = hop_line_reg;
  assign m_hop_write   = hop_write_reg;

  // Results: the line is read a cycle later and chained the cycle after
  reg               result_valid_reg;
  reg               result_uncovered_reg;
  reg [INDEX_W-1:0] result_index_reg;
  reg               link_valid_reg;
  reg [INDEX_W-1:0] link_index_reg;
  reg [ LINE_W-1:0] link_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      result_valid_reg <= 1'b0;
      result_uncovered_reg <= 1'b0;
      link_valid_reg <= 1'b0;
    end else begin
      result_valid_reg <= s_hop_valid && (s_hop_result != `RK_HOP_PARKED);
      result_uncovered_reg <= s_hop_valid && (s_hop_result == `RK_HOP_UNCOVERED);
      link_valid_reg <= result_valid_reg;
    end
  end

  always @(posedge clk) begin
    result_index_reg <= s_hop_tracker;
    link_index_reg <= result_index_reg;
    link_line_reg <= result_line;
  end

  // Line invalidation, acknowledged in request order
  reg inval_valid_reg;
  reg [INDEX_W-1:0] inval_index_reg;
  reg [LINE_W-1:0] inval_line_reg;
  wire ack_head_valid;
  wire [INDEX_W-1:0] ack_index;
  wire inval_pick = (inval_vector != {TRACKERS{1'b0}}) && (!inval_valid_reg || m_inval_ready);
  wire [INDEX_W-1:0] inval_index = index_of(inval_grant);
  wire inval_taken = inval_valid_reg && m_inval_ready;

  rk_host_handler_pick #(
      .N(TRACKERS)
  ) u_inval_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(inval_vector),
      .advance(inval_pick),
      .grant  (inval_grant)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      inval_valid_reg <= 1'b0;
    end else if (!inval_valid_reg || m_inval_ready) begin
      inval_valid_reg <= inval_pick;
    end
  end

  always @(posedge clk) begin
    if (inval_pick) begin
      inval_index_reg <= inval_index;
      inval_line_reg  <= inval_line;
    end
  end

  // The tracker of the next acknowledgement waits in a register in front of
  // the order FIFO, so the table compares a registered index. An invalidation
  // taken while both are empty goes straight to the register.
  wire order_valid;
  wire [INDEX_W-1:0] order_index;
  reg ack_head_valid_reg;
  reg [INDEX_W-1:0] ack_index_reg;
  wire ack_head_free = !ack_head_valid_reg || s_inval_ack;
  wire ack_from_order = ack_head_free && order_valid;
  wire ack_from_inval = ack_head_free && !order_valid && inval_taken;

  rk_fifo #(
      .WIDTH(INDEX_W),
      .DEPTH(TRACKERS)
  ) u_ack_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(inval_taken && !ack_from_inval),
      .s_ready(),
      .s_data (inval_index_reg),
      .m_valid(order_valid),
      .m_ready(ack_from_order),
      .m_data (order_index),
      .count  ()
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_head_valid_reg <= 1'b0;
    end else if (ack_head_free) begin
      ack_head_valid_reg <= order_valid || inval_taken;
    end
    if (ack_from_order) begin
      ack_index_reg <= order_index;
    end else if (ack_from_inval) begin
      ack_index_reg <= inval_index_reg;
    end
  end

  assign ack_head_valid = ack_head_valid_reg;
  assign ack_index = ack_index_reg;

  wire ack_valid = s_inval_ack && ack_head_valid;

  assign m_inval_valid = inval_valid_reg;
  assign m_inval_line  = inval_line_reg;
  assign m_inval_size  = `RK_INVAL_LINE;

  // GPU memory reads
  reg ar_valid_reg;
  reg [INDEX_W-1:0] ar_index_reg;
  reg [LINE_W-1:0] ar_line_reg;
  wire read_pick = (read_vector != {TRACKERS{1'b0}}) && (!ar_valid_reg || m_axi_arready);
  wire [INDEX_W-1:0] read_index = index_of(read_grant);

  rk_host_handler_pick #(
      .N(TRACKERS)
  ) u_read_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(read_vector),
      .advance(read_pick),
      .grant  (read_grant)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg <= 1'b0;
    end else if (!ar_valid_reg || m_axi_arready) begin
      ar_valid_reg <= read_pick;
    end
  end

  always @(posedge clk) begin
    if (read_pick) begin
      ar_index_reg <= read_index;
      ar_line_reg  <= read_line;
    end
  end

  assign m_axi_arvalid = ar_valid_reg;
  assign m_axi_arid = {1'b0, ar_index_reg};
  assign m_axi_araddr = {ar_line_reg, {`RK_LINE_OFFSET_W{1'b0}}};
  assign m_axi_arlen = LINE_BURST_LEN;
  assign m_axi_arsize = `RK_AXI_MAX_SIZE;
  assign m_axi_arburst = `RK_AXI_BURST_INCR;
  assign m_axi_rready = 1'b1;

  wire rbeat_valid = m_axi_rvalid;
  wire [INDEX_W-1:0] rbeat_index = m_axi_rid[INDEX_W-1:0];

  // GPU memory writes
  reg aw_valid_reg;
  reg [INDEX_W-1:0] aw_index_reg;
  reg [LINE_W-1:0] aw_line_reg;
  wire order_ready;
  wire               write_pick = (write_vector != {TRACKERS{1'b0}}) && (!aw_valid_reg || m_axi_awready) &&
      order_ready;
  wire [INDEX_W-1:0] write_index = index_of(write_grant);

  rk_host_handler_pick #(
      .N(TRACKERS)
  ) u_write_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(write_vector),
      .advance(write_pick),
      .grant  (write_grant)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_reg <= 1'b0;
    end else if (!aw_valid_reg || m_axi_awready) begin
      aw_valid_reg <= write_pick;
    end
  end

  always @(posedge clk) begin
    if (write_pick) begin
      aw_index_reg <= write_index;
      aw_line_reg  <= write_line;
    end
  end

  assign m_axi_awvalid = aw_valid_reg;
  assign m_axi_awid = {1'b0, aw_index_reg};
  assign m_axi_awaddr = {aw_line_reg, {`RK_LINE_OFFSET_W{1'b0}}};
  assign m_axi_awlen = LINE_BURST_LEN;
  assign m_axi_awsize = `RK_AXI_MAX_SIZE;
  assign m_axi_awburst = `RK_AXI_BURST_INCR;
  assign m_axi_bready = 1'b1;

  rk_host_handler_write #(
      .TRACKERS(TRACKERS)
  ) u_write (
      .clk         (clk),
      .rst_n       (rst_n),
      .store_valid (new_valid && new_write),
      .store_index (next_free_reg),
      .store_data  (new_data),
      .store_strobe(new_strobe),
      .order_valid (write_pick),
      .order_ready (order_ready),
      .order_index (write_index),
      .m_axi_wdata (m_axi_wdata),
      .m_axi_wstrb (m_axi_wstrb),
      .m_axi_wlast (m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready)
  );

  // RSP answers, and orphans released without one
  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
    end else if (!rsp_valid_reg || m_rsp_ready) begin
      rsp_valid_reg <= rsp_pick && !rsp_orphan;
    end
  end

  always @(posedge clk) begin
    if (rsp_pick && !rsp_orphan) begin
      rsp_index_reg <= rsp_index;
      rsp_header_reg <= header_of(
          rsp_write ? `RK_OP_MEM_WRITE_DONE : (rsp_claim ? `RK_OP_MEM_CLAIM_DONE : `RK_OP_MEM_ERROR),
          rsp_error,
          {`RK_MASK_W{1'b0}},
          rsp_tag,
          rsp_line
      );
    end
  end

  rk_host_handler_pick #(
      .N(TRACKERS)
  ) u_rsp_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(rsp_vector),
      .advance(rsp_pick),
      .grant  (rsp_grant)
  );

  assign m_rsp_valid  = rsp_valid_reg;
  assign m_rsp_header = rsp_header_reg;

  // DAT answers
  rk_host_handler_pick #(
      .N(TRACKERS)
  ) u_dat_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(dat_vector),
      .advance(dat_pick),
      .grant  (dat_grant)
  );

  rk_host_handler_read #(
      .TRACKERS(TRACKERS)
  ) u_read (
      .clk         (clk),
      .rst_n       (rst_n),
      .beat_valid  (rbeat_valid),
      .beat_index  (rbeat_index),
      .beat_last   (m_axi_rlast),
      .beat_data   (m_axi_rdata),
      .send_valid  (dat_pick),
      .send_ready  (dat_send_ready),
      .send_index  (dat_index),
      .send_header (header_of(`RK_OP_MEM_READ_DATA, `RK_ERR_OK, FULL_MASK, dat_tag, dat_line)),
      .m_dat_valid (m_dat_valid),
      .m_dat_ready (m_dat_ready),
      .m_dat_header(m_dat_header),
      .m_dat_data  (m_dat_data),
      .m_dat_count (m_dat_count),
      .m_dat_last  (m_dat_last),
      .taken_valid (dat_taken),
      .done_valid  (dat_done),
      .out_index   (dat_out_index)
  );

  // Tracker table
  rk_host_handler_table #(
      .TRACKERS(TRACKERS),
      .SET_W   (SET_W)
  ) u_table (
      .clk            (clk),
      .rst_n          (rst_n),
      .link_down      (link_down),
      .free_vector    (free_vector),
      .replay_vector  (replay_vector),
      .inval_vector   (inval_vector),
      .read_vector    (read_vector),
      .write_vector   (write_vector),
      .rsp_vector     (rsp_vector),
      .dat_vector     (dat_vector),
      .recall_blocked (m_recall_blocked),
      .hop_replay     (replay_pick),
      .hop_grant      (replay_grant),
      .hop_head_index (hop_head_index),
      .hop_line       (hop_line),
      .hop_write      (hop_write),
      .result_index   (result_index_reg),
      .result_line    (result_line),
      .inval_grant    (inval_grant),
      .inval_line     (inval_line),
      .read_grant     (read_grant),
      .read_line      (read_line),
      .write_grant    (write_grant),
      .write_line     (write_line),
      .rsp_grant      (rsp_grant),
      .rsp_line       (rsp_line),
      .rsp_tag        (rsp_tag),
      .rsp_write      (rsp_write),
      .rsp_claim      (rsp_claim),
      .rsp_error      (rsp_error),
      .rsp_orphan     (rsp_orphan),
      .dat_index      (dat_index),
      .dat_grant      (dat_grant),
      .dat_line       (dat_line),
      .dat_tag        (dat_tag),
      .alloc_valid    (new_valid),
      .alloc_index    (next_free_reg),
      .alloc_write    (new_write),
      .alloc_claim    (new_claim),
      .alloc_line     (new_line),
      .alloc_tag      (new_tag),
      .replay_valid   (replay_pick),
      .replay_index   (replay_index),
      .result_valid   (s_hop_valid),
      .result_tracker (s_hop_tracker),
      .result_code    (s_hop_result),
      .wake_valid     (s_wake_valid),
      .wake_set       (s_wake_set),
      .link_valid     (link_valid_reg),
      .link_index     (link_index_reg),
      .link_line      (link_line_reg),
      .inval_valid    (inval_pick),
      .ack_valid      (ack_valid),
      .ack_index      (ack_index),
      .read_valid     (read_pick),
      .write_valid    (write_pick),
      .rbeat_valid    (rbeat_valid),
      .rbeat_index    (rbeat_index),
      .rbeat_last     (m_axi_rlast),
      .rbeat_error    (error_of(m_axi_rresp)),
      .b_valid        (m_axi_bvalid),
      .b_index        (m_axi_bid[INDEX_W-1:0]),
      .b_error        (error_of(m_axi_bresp)),
      .rsp_valid      (rsp_pick),
      .dat_valid      (dat_pick),
      .rsp_taken      (rsp_taken),
      .rsp_taken_index(rsp_index_reg),
      .dat_taken      (dat_taken),
      .dat_taken_index(dat_out_index),
      .dat_done       (dat_done),
      .dat_done_index (dat_out_index),
      .orphan_done    (orphan_release_reg),
      .orphan_index   (orphan_index_reg),
      .snap_valid     (s_snap_valid),
      .snap_recall    (s_snap_recall),
      .snap_region    (s_snap_region)
  );

  // Statistics and error events
  reg stat_host_req_reg;
  reg memory_error_reg;
  reg [LINE_W-1:0] memory_line_reg;
  reg [`RK_ERR_W-1:0] memory_code_reg;
  reg [LINE_W-1:0] protocol_line_reg;
  reg [1:0] protocol_count_reg;

  wire [1:0] protocol_events = {1'b0, bad_req} + {1'b0, bad_wrt} + {1'b0, result_uncovered_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      stat_host_req_reg  <= 1'b0;
      memory_error_reg   <= 1'b0;
      protocol_count_reg <= 2'd0;
    end else begin
      stat_host_req_reg  <= new_valid;
      memory_error_reg   <= rsp_pick && (rsp_error != `RK_ERR_OK);
      protocol_count_reg <= protocol_events;
    end
  end

  always @(posedge clk) begin
    if (rsp_pick) begin
      memory_line_reg <= rsp_line;
      memory_code_reg <= rsp_error;
    end
  end

  // Of errors in one cycle, the line of the first in this order is logged
  always @(posedge clk) begin
    if (result_uncovered_reg) begin
      protocol_line_reg <= result_line;
    end else if (bad_req) begin
      protocol_line_reg <= s_req_header[`RK_HDR_LINE];
    end else if (bad_wrt) begin
      protocol_line_reg <= s_wrt_header[`RK_HDR_LINE];
    end
  end

  assign stat_host_req      = stat_host_req_reg;
  assign evt_memory_error   = memory_error_reg;
  assign evt_memory_code    = memory_code_reg;
  assign evt_memory_line    = memory_line_reg;
  assign evt_protocol_count = protocol_count_reg;
  assign evt_protocol_line  = protocol_line_reg;

endmodule
