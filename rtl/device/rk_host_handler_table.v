// Tracker table of the host-request handler
//
// Every tracker is a row of flops: state, kind, line, tag, error code, the
// link-down orphan flag, its place in the order chain of its line and the
// recall it blocks. The handler sends one command per event and the row
// applies all that hit it in the same cycle. The table also holds the three
// flop CAMs of the handler: the line chain search, the wake set compare and
// the recall snapshot compare.
`include "rk_defs.vh"

module rk_host_handler_table #(
    parameter TRACKERS = `RK_HOST_TRACKERS,
    parameter SET_W = 10
) (
    input wire clk,
    input wire rst_n,
    input wire link_down,

    // State vectors
    output wire [TRACKERS-1:0] free_vector,
    output wire [TRACKERS-1:0] replay_vector,
    output wire [TRACKERS-1:0] inval_vector,
    output wire [TRACKERS-1:0] read_vector,
    output wire [TRACKERS-1:0] write_vector,
    output wire [TRACKERS-1:0] rsp_vector,
    output wire [TRACKERS-1:0] dat_vector,
    output wire [`RK_RECALL_TRACKERS-1:0] recall_blocked,

    // Read ports
    input  wire                          hop_replay,
    input  wire [          TRACKERS-1:0] hop_grant,
    input  wire [`RK_HOST_TRACKER_W-1:0] hop_head_index,
    output wire [   `RK_LINE_ADDR_W-1:0] hop_line,
    output wire                          hop_write,
    input  wire [`RK_HOST_TRACKER_W-1:0] result_index,
    output wire [   `RK_LINE_ADDR_W-1:0] result_line,
    input  wire [          TRACKERS-1:0] inval_grant,
    output wire [   `RK_LINE_ADDR_W-1:0] inval_line,
    input  wire [          TRACKERS-1:0] read_grant,
    output wire [   `RK_LINE_ADDR_W-1:0] read_line,
    input  wire [          TRACKERS-1:0] write_grant,
    output wire [   `RK_LINE_ADDR_W-1:0] write_line,
    input  wire [          TRACKERS-1:0] rsp_grant,
    output wire [   `RK_LINE_ADDR_W-1:0] rsp_line,
    output wire [         `RK_TAG_W-1:0] rsp_tag,
    output wire                          rsp_write,
    output wire                          rsp_claim,
    output wire [         `RK_ERR_W-1:0] rsp_error,
    output wire                          rsp_orphan,
    input  wire [`RK_HOST_TRACKER_W-1:0] dat_index,
    input  wire [          TRACKERS-1:0] dat_grant,
    output wire [   `RK_LINE_ADDR_W-1:0] dat_line,
    output wire [         `RK_TAG_W-1:0] dat_tag,

    // Commands
    input wire                          alloc_valid,
    input wire [`RK_HOST_TRACKER_W-1:0] alloc_index,
    input wire                          alloc_write,
    input wire                          alloc_claim,
    input wire [   `RK_LINE_ADDR_W-1:0] alloc_line,
    input wire [         `RK_TAG_W-1:0] alloc_tag,
    input wire                          replay_valid,
    input wire [`RK_HOST_TRACKER_W-1:0] replay_index,
    input wire                          result_valid,
    input wire [`RK_HOST_TRACKER_W-1:0] result_tracker,
    input wire [  `RK_HOP_RESULT_W-1:0] result_code,
    input wire                          wake_valid,
    input wire [             SET_W-1:0] wake_set,
    input wire                          link_valid,
    input wire [`RK_HOST_TRACKER_W-1:0] link_index,
    input wire [   `RK_LINE_ADDR_W-1:0] link_line,
    input wire                          inval_valid,
    input wire                          ack_valid,
    input wire [`RK_HOST_TRACKER_W-1:0] ack_index,
    input wire                          read_valid,
    input wire                          write_valid,
    input wire                          rbeat_valid,
    input wire [`RK_HOST_TRACKER_W-1:0] rbeat_index,
    input wire                          rbeat_last,
    input wire [         `RK_ERR_W-1:0] rbeat_error,
    input wire                          b_valid,
    input wire [`RK_HOST_TRACKER_W-1:0] b_index,
    input wire [         `RK_ERR_W-1:0] b_error,
    input wire                          rsp_valid,
    input wire                          dat_valid,
    input wire                          rsp_taken,
    input wire [`RK_HOST_TRACKER_W-1:0] rsp_taken_index,
    input wire                          dat_taken,
    input wire [`RK_HOST_TRACKER_W-1:0] dat_taken_index,
    input wire                          dat_done,
    input wire [`RK_HOST_TRACKER_W-1:0] dat_done_index,
    input wire                          orphan_done,
    input wire [`RK_HOST_TRACKER_W-1:0] orphan_index,
    input wire                          snap_valid,
    input wire [  `RK_RECALL_TAG_W-1:0] snap_recall,
    input wire [ `RK_REGION_ADDR_W-1:0] snap_region
);

  localparam INDEX_W = `RK_HOST_TRACKER_W;
  localparam ROW_W = $clog2(TRACKERS);
  localparam LINE_W = `RK_LINE_ADDR_W;
  localparam TAG_W = `RK_TAG_W;
  localparam ERR_W = `RK_ERR_W;
  localparam RECALLS = `RK_RECALL_TRACKERS;
  localparam RECALL_W = `RK_RECALL_TAG_W;
  localparam REGION_LOW = `RK_LINE_ADDR_W - `RK_REGION_ADDR_W;

  // Tracker states
  localparam STATE_W = 4;
  localparam [STATE_W-1:0] FREE = 4'd0;
  localparam [STATE_W-1:0] FILTER = 4'd1;
  localparam [STATE_W-1:0] PARKED = 4'd2;
  localparam [STATE_W-1:0] REPLAY = 4'd3;
  localparam [STATE_W-1:0] LINK = 4'd4;
  localparam [STATE_W-1:0] ORDER = 4'd5;
  localparam [STATE_W-1:0] INVAL = 4'd6;
  localparam [STATE_W-1:0] INVAL_WAIT = 4'd7;
  localparam [STATE_W-1:0] MEMORY = 4'd8;
  localparam [STATE_W-1:0] MEMORY_WAIT = 4'd9;
  localparam [STATE_W-1:0] ANSWER = 4'd10;
  localparam [STATE_W-1:0] SEND = 4'd11;

  reg     [ STATE_W-1:0] state_reg                                      [0:TRACKERS-1];
  reg     [ STATE_W-1:0] state_next                                     [0:TRACKERS-1];
  reg     [  LINE_W-1:0] line_reg                                       [0:TRACKERS-1];
  reg     [   TAG_W-1:0] tag_reg                                        [0:TRACKERS-1];
  reg     [   ERR_W-1:0] error_reg                                      [0:TRACKERS-1];
  reg     [   ERR_W-1:0] error_next                                     [0:TRACKERS-1];
  reg     [ INDEX_W-1:0] pred_reg                                       [0:TRACKERS-1];
  reg     [RECALL_W-1:0] block_recall_reg                               [0:TRACKERS-1];
  reg     [TRACKERS-1:0] write_reg;
  reg     [TRACKERS-1:0] claim_reg;
  reg     [TRACKERS-1:0] orphan_reg;
  reg     [TRACKERS-1:0] orphan_next;
  reg     [TRACKERS-1:0] granted_reg;
  reg     [TRACKERS-1:0] granted_next;
  reg     [TRACKERS-1:0] block_reg;
  reg     [TRACKERS-1:0] block_next;
  reg     [TRACKERS-1:0] chain_reg;
  reg     [TRACKERS-1:0] chain_next;
  reg     [TRACKERS-1:0] tail_reg;
  reg     [TRACKERS-1:0] tail_next;

  reg     [TRACKERS-1:0] chain_hit;
  reg     [TRACKERS-1:0] done_now;
  reg     [TRACKERS-1:0] wake_match;
  reg     [TRACKERS-1:0] region_match;
  reg     [TRACKERS-1:0] granted_now;
  reg     [TRACKERS-1:0] taken_now;
  reg     [ RECALLS-1:0] blocked;
  reg     [ INDEX_W-1:0] chain_pred;
  reg                    chain_wait;

  integer                entry;
  integer                recall;

  // Done events end a tracker's memory access and release its successor.
  // Tracker numbers index the rows by the bits the rows need, because with
  // fewer than 128 trackers a wider number reads past the end, which is x.
  wire    [   ROW_W-1:0] ack_entry = ack_index[ROW_W-1:0];
  wire                   claim_done = ack_valid && claim_reg[ack_entry];
  wire                   read_done = rbeat_valid && rbeat_last;

  // Flop CAMs and status vectors
  reg     [TRACKERS-1:0] free_bits;
  reg     [TRACKERS-1:0] replay_bits;
  reg     [TRACKERS-1:0] inval_bits;
  reg     [TRACKERS-1:0] read_bits;
  reg     [TRACKERS-1:0] write_bits;
  reg     [TRACKERS-1:0] rsp_bits;
  reg     [TRACKERS-1:0] dat_bits;

  always @(*) begin
    for (entry = 0; entry < TRACKERS; entry = entry + 1) begin
      chain_hit[entry] = chain_reg[entry] && tail_reg[entry] && (line_reg[entry] == link_line);
      done_now[entry] = (claim_done && (ack_index == entry[INDEX_W-1:0])) ||
          (read_done && (rbeat_index == entry[INDEX_W-1:0])) ||
          (b_valid && (b_index == entry[INDEX_W-1:0]));
      wake_match[entry] = wake_valid && (line_reg[entry][REGION_LOW+:SET_W] == wake_set);
      region_match[entry] = (line_reg[entry][LINE_W-1:REGION_LOW] == snap_region);
      granted_now[entry] = result_valid && (result_tracker == entry[INDEX_W-1:0]) &&
          (result_code == `RK_HOP_GRANTED) && !write_reg[entry];
      taken_now[entry] = (rsp_taken && (rsp_taken_index == entry[INDEX_W-1:0])) ||
          (dat_taken && (dat_taken_index == entry[INDEX_W-1:0]));

      free_bits[entry] = (state_reg[entry] == FREE);
      replay_bits[entry] = (state_reg[entry] == REPLAY);
      inval_bits[entry] = (state_reg[entry] == INVAL);
      read_bits[entry] = (state_reg[entry] == MEMORY) && !write_reg[entry];
      write_bits[entry] = (state_reg[entry] == MEMORY) && write_reg[entry];
      rsp_bits[entry] = (state_reg[entry] == ANSWER) &&
          (orphan_reg[entry] || write_reg[entry] || claim_reg[entry] ||
           (error_reg[entry] != `RK_ERR_OK));
      dat_bits[entry] = (state_reg[entry] == ANSWER) && !orphan_reg[entry] && !write_reg[entry] &&
          !claim_reg[entry] && (error_reg[entry] == `RK_ERR_OK);
    end
  end

  assign free_vector   = free_bits;
  assign replay_vector = replay_bits;
  assign inval_vector  = inval_bits;
  assign read_vector   = read_bits;
  assign write_vector  = write_bits;
  assign rsp_vector    = rsp_bits;
  assign dat_vector    = dat_bits;

  // Predecessor in the line chain
  always @(*) begin
    chain_pred = {INDEX_W{1'b0}};
    for (entry = 0; entry < TRACKERS; entry = entry + 1) begin
      if (chain_hit[entry]) begin
        chain_pred = chain_pred | entry[INDEX_W-1:0];
      end
    end
    chain_wait = |(chain_hit & ~done_now);
  end

  // Recalls blocked by unanswered granted trackers
  always @(*) begin
    blocked = {RECALLS{1'b0}};
    for (entry = 0; entry < TRACKERS; entry = entry + 1) begin
      for (recall = 0; recall < RECALLS; recall = recall + 1) begin
        if (block_reg[entry] && (block_recall_reg[entry] == recall[RECALL_W-1:0])) begin
          blocked[recall] = 1'b1;
        end
      end
    end
  end

  assign recall_blocked = blocked;

  // Read ports. Rows picked by a round robin are read by the one-hot grant,
  // which keeps the index encoder off the path from the pick.
  reg [LINE_W-1:0] replay_line;
  reg              replay_write;
  reg [LINE_W-1:0] inval_row_line;
  reg [LINE_W-1:0] read_row_line;
  reg [LINE_W-1:0] write_row_line;
  reg [LINE_W-1:0] rsp_row_line;
  reg [ TAG_W-1:0] rsp_row_tag;
  reg              rsp_row_write;
  reg              rsp_row_claim;
  reg [ ERR_W-1:0] rsp_row_error;
  reg              rsp_row_orphan;
  reg [LINE_W-1:0] dat_row_line;
  reg [ TAG_W-1:0] dat_row_tag;

  always @(*) begin
    replay_line    = {LINE_W{1'b0}};
    replay_write   = 1'b0;
    inval_row_line = {LINE_W{1'b0}};
    read_row_line  = {LINE_W{1'b0}};
    write_row_line = {LINE_W{1'b0}};
    rsp_row_line   = {LINE_W{1'b0}};
    rsp_row_tag    = {TAG_W{1'b0}};
    rsp_row_write  = 1'b0;
    rsp_row_claim  = 1'b0;
    rsp_row_error  = {ERR_W{1'b0}};
    rsp_row_orphan = 1'b0;
    dat_row_line   = {LINE_W{1'b0}};
    dat_row_tag    = {TAG_W{1'b0}};
    for (entry = 0; entry < TRACKERS; entry = entry + 1) begin
      replay_line    = replay_line | ({LINE_W{hop_grant[entry]}} & line_reg[entry]);
      replay_write   = replay_write | (hop_grant[entry] & write_reg[entry]);
      inval_row_line = inval_row_line | ({LINE_W{inval_grant[entry]}} & line_reg[entry]);
      read_row_line  = read_row_line | ({LINE_W{read_grant[entry]}} & line_reg[entry]);
      write_row_line = write_row_line | ({LINE_W{write_grant[entry]}} & line_reg[entry]);
      rsp_row_line   = rsp_row_line | ({LINE_W{rsp_grant[entry]}} & line_reg[entry]);
      rsp_row_tag    = rsp_row_tag | ({TAG_W{rsp_grant[entry]}} & tag_reg[entry]);
      rsp_row_write  = rsp_row_write | (rsp_grant[entry] & write_reg[entry]);
      rsp_row_claim  = rsp_row_claim | (rsp_grant[entry] & claim_reg[entry]);
      rsp_row_error  = rsp_row_error | ({ERR_W{rsp_grant[entry]}} & error_reg[entry]);
      rsp_row_orphan = rsp_row_orphan | (rsp_grant[entry] & orphan_reg[entry]);
      dat_row_line   = dat_row_line | ({LINE_W{dat_grant[entry]}} & line_reg[entry]);
      dat_row_tag    = dat_row_tag | ({TAG_W{dat_grant[entry]}} & tag_reg[entry]);
    end
  end

  assign hop_line = hop_replay ? replay_line : line_reg[hop_head_index[ROW_W-1:0]];
  assign hop_write = hop_replay ? replay_write : write_reg[hop_head_index[ROW_W-1:0]];
  assign result_line = line_reg[result_index[ROW_W-1:0]];
  assign inval_line = inval_row_line;
  assign read_line = read_row_line;
  assign write_line = write_row_line;
  assign rsp_line = rsp_row_line;
  assign rsp_tag = rsp_row_tag;
  assign rsp_write = rsp_row_write;
  assign rsp_claim = rsp_row_claim;
  assign rsp_error = rsp_row_error;
  assign rsp_orphan = rsp_row_orphan;
  assign dat_line = dat_row_line;
  assign dat_tag = dat_row_tag;

  // Row updates
  always @(*) begin : row_update
    reg here;
    reg released;

    for (entry = 0; entry < TRACKERS; entry = entry + 1) begin
      state_next[entry] = state_reg[entry];
      error_next[entry] = error_reg[entry];
      orphan_next[entry] = orphan_reg[entry];
      granted_next[entry] = granted_reg[entry];
      block_next[entry] = block_reg[entry];
      chain_next[entry] = chain_reg[entry];
      tail_next[entry] = tail_reg[entry];

      // Filter operation
      if (alloc_valid && (alloc_index == entry[INDEX_W-1:0])) begin
        state_next[entry]  = FILTER;
        error_next[entry]  = `RK_ERR_OK;
        orphan_next[entry] = 1'b0;
      end
      if (replay_valid && (replay_index == entry[INDEX_W-1:0])) begin
        state_next[entry] = FILTER;
      end
      if (result_valid && (result_tracker == entry[INDEX_W-1:0])) begin
        if (result_code == `RK_HOP_PARKED) begin
          // A wake in the cycle of the result already covers this tracker
          state_next[entry] = wake_match[entry] ? REPLAY : PARKED;
        end else begin
          state_next[entry] = LINK;
        end
      end
      if ((state_reg[entry] == PARKED) && wake_match[entry]) begin
        state_next[entry] = REPLAY;
      end

      // Line order
      if (link_valid && (link_index == entry[INDEX_W-1:0])) begin
        state_next[entry] = chain_wait ? ORDER : INVAL;
        chain_next[entry] = 1'b1;
        tail_next[entry]  = 1'b1;
      end
      if (link_valid && chain_hit[entry]) begin
        tail_next[entry] = 1'b0;
      end
      here = (state_reg[entry] == ORDER) &&
          ((claim_done && (pred_reg[entry] == ack_index)) ||
           (read_done && (pred_reg[entry] == rbeat_index)) ||
           (b_valid && (pred_reg[entry] == b_index)));
      if (here) begin
        state_next[entry] = INVAL;
      end
      if (done_now[entry]) begin
        chain_next[entry] = 1'b0;
      end

      // Invalidation and memory
      if (inval_valid && inval_grant[entry]) begin
        state_next[entry] = INVAL_WAIT;
      end
      if (ack_valid && (ack_index == entry[INDEX_W-1:0])) begin
        state_next[entry] = claim_reg[entry] ? ANSWER : MEMORY;
      end
      if ((read_valid && read_grant[entry]) || (write_valid && write_grant[entry])) begin
        state_next[entry] = MEMORY_WAIT;
      end
      if (rbeat_valid && (rbeat_index == entry[INDEX_W-1:0])) begin
        if (error_reg[entry] == `RK_ERR_OK) begin
          error_next[entry] = rbeat_error;
        end
        if (rbeat_last) begin
          state_next[entry] = ANSWER;
        end
      end
      if (b_valid && (b_index == entry[INDEX_W-1:0])) begin
        error_next[entry] = b_error;
        state_next[entry] = ANSWER;
      end

      // Answers
      released = (rsp_taken && (rsp_taken_index == entry[INDEX_W-1:0])) ||
          (dat_done && (dat_done_index == entry[INDEX_W-1:0])) ||
          (orphan_done && (orphan_index == entry[INDEX_W-1:0]));
      if ((rsp_valid && rsp_grant[entry]) ||
          (dat_valid && (dat_index == entry[INDEX_W-1:0]))) begin
        state_next[entry] = SEND;
      end
      if (released) begin
        state_next[entry] = FREE;
      end

      // Recall snapshot
      if (granted_now[entry]) begin
        granted_next[entry] = 1'b1;
      end
      if (snap_valid && region_match[entry] &&
          ((granted_reg[entry] && !taken_now[entry]) || granted_now[entry])) begin
        block_next[entry] = 1'b1;
      end
      if (taken_now[entry] || released) begin
        granted_next[entry] = 1'b0;
        block_next[entry]   = 1'b0;
      end

      // Link down
      if (link_down && (state_reg[entry] != FREE) && !released) begin
        orphan_next[entry] = 1'b1;
      end
    end
  end

  // Control state
  always @(posedge clk) begin
    if (!rst_n) begin
      for (entry = 0; entry < TRACKERS; entry = entry + 1) begin
        state_reg[entry] <= FREE;
        error_reg[entry] <= `RK_ERR_OK;
      end
      write_reg   <= {TRACKERS{1'b0}};
      claim_reg   <= {TRACKERS{1'b0}};
      orphan_reg  <= {TRACKERS{1'b0}};
      granted_reg <= {TRACKERS{1'b0}};
      block_reg   <= {TRACKERS{1'b0}};
      chain_reg   <= {TRACKERS{1'b0}};
      tail_reg    <= {TRACKERS{1'b0}};
    end else begin
      for (entry = 0; entry < TRACKERS; entry = entry + 1) begin
        state_reg[entry] <= state_next[entry];
        error_reg[entry] <= error_next[entry];
      end
      for (entry = 0; entry < TRACKERS; entry = entry + 1) begin
        if (alloc_valid && (alloc_index == entry[INDEX_W-1:0])) begin
          write_reg[entry] <= alloc_write;
          claim_reg[entry] <= alloc_claim;
        end
      end
      orphan_reg  <= orphan_next;
      granted_reg <= granted_next;
      block_reg   <= block_next;
      chain_reg   <= chain_next;
      tail_reg    <= tail_next;
    end
  end

  // Payload
  always @(posedge clk) begin
    for (entry = 0; entry < TRACKERS; entry = entry + 1) begin
      if (alloc_valid && (alloc_index == entry[INDEX_W-1:0])) begin
        line_reg[entry] <= alloc_line;
        tag_reg[entry]  <= alloc_tag;
      end
      if (link_valid && (link_index == entry[INDEX_W-1:0])) begin
        pred_reg[entry] <= chain_pred;
      end
      if (snap_valid && !block_reg[entry]) begin
        block_recall_reg[entry] <= snap_recall;
      end
    end
  end

endmodule
