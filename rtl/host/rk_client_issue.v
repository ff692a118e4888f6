// Client pipeline stage 0: operation choice
//
// Each cycle we pick at most one operation for the lookup pipeline, in the
// order completion, snoop, retried read, then writes and reads taking turns,
// where a read parked in a miss entry and a new read take turns in their own.
// The choice is registered before the tag and state banks are read, so that
// their address comes from a register. Operations chosen one and two cycles
// before (p1, in the issue register, and p2, in stage 1) are the ones whose
// state writes a new lookup would miss, and p3 and p4 are in stages 2 and 3.
// Snoops and completions go only when their set is clear of p1 and p2, reads
// and writes may follow reads and writes of their set closely, and every
// operation needs room for its pushes in the queues of stage 3. While anything
// else waits a write never follows a write.
// Reads parked in the retry queue, which only a full miss table sends there,
// come back after a miss retires, a writeback entry frees or a parked read
// leaves its entry, six issues' worth each time, or at once when a read was
// parked only for following a snoop, or a read that changed its set.
`include "rk_defs.vh"

module rk_client_issue #(
    parameter SETS = 512
) (
    input wire clk,
    input wire rst_n,
    input wire link_down,
    output wire [`RK_LINK_EPOCH_W-1:0] epoch,
    input wire init_active,

    // ReadSectors
    input wire                  s_req_valid,
    input wire [`RK_SLOT_W-1:0] s_req_header,

    // Gathered writes
    input wire                       wr_valid,
    input wire [      `RK_TAG_W-1:0] wr_tag,
    input wire [`RK_LINE_ADDR_W-1:0] wr_line,
    input wire [     `RK_MASK_W-1:0] wr_mask,
    input wire [     `RK_MASK_W-1:0] wr_partial,
    input wire [                3:0] wr_epoch,

    // Snoops and completions
    input wire                       s_csnp_valid,
    input wire [  `RK_FAB_TXN_W-1:0] s_csnp_txn,
    input wire [`RK_LINE_ADDR_W-1:0] s_csnp_line,
    input wire                       mshr_complete_valid,
    input wire [`RK_LINE_ADDR_W-1:0] mshr_complete_line,

    // Queue levels
    input wire [3:0] ans_count,
    input wire [2:0] crsp_count,
    input wire [1:0] sdat_count,

    // Operations chosen one cycle before (the issue register) and two (stage 1)
    input wire                    p1_valid,
    input wire [             2:0] p1_op,
    input wire [$clog2(SETS)-1:0] p1_set,
    input wire                    p1_merge,
    input wire                    p2_valid,
    input wire [             2:0] p2_op,
    input wire [$clog2(SETS)-1:0] p2_set,
    input wire [  `RK_MASK_W-1:0] p2_mask,
    input wire                    p2_merge,
    // The operation in stage 2, whose attach a completion's waiter read must see
    input wire                    p3_valid,
    input wire [$clog2(SETS)-1:0] p3_set,

    // Retry queue head
    input  wire                       retry_valid,
    output wire                       retry_pop,
    input  wire [`RK_LINE_ADDR_W-1:0] retry_line,
    input  wire [      `RK_TAG_W-1:0] retry_tag,
    input  wire [     `RK_MASK_W-1:0] retry_mask,
    input  wire [                3:0] retry_epoch,
    input  wire [                2:0] retry_count,

    // Read parked in a miss entry, offered back
    input  wire                       park_valid,
    output wire                       park_take,
    input  wire [`RK_LINE_ADDR_W-1:0] park_line,
    input  wire [      `RK_TAG_W-1:0] park_tag,
    input  wire [     `RK_MASK_W-1:0] park_mask,
    input  wire [                3:0] park_epoch,

    // Stage 2 write outcome
    input  wire       write_wait,
    input  wire       write_sleep,
    output wire [1:0] write_generation,

    // Fill lanes of the data banks
    input wire [1:0] fill_write_valid,
    input wire [1:0] fill_write_grant,

    // Progress elsewhere
    input  wire mshr_retire_event,
    input  wire wb_free_event,
    input  wire snoop_retry,
    output wire progress_event,

    // Chosen operation
    output wire                       take_complete,
    output wire                       take_snoop,
    output wire                       take_write,
    output wire                       take_read,
    output reg  [                2:0] s0_op,
    output reg  [`RK_LINE_ADDR_W-1:0] s0_line,
    output reg  [     `RK_MASK_W-1:0] s0_mask,
    output reg  [      `RK_TAG_W-1:0] s0_tag,
    output reg  [                3:0] s0_epoch,
    output wire                       s0_behind_snoop
);

  localparam SET_W = $clog2(SETS);
  localparam ANS_DEPTH = 9;
  localparam CRSP_DEPTH = 4;
  localparam SDAT_DEPTH = 2;
  localparam RETRY_DEPTH = 4;
  localparam [3:0] RETRY_WAKE_BUDGET = 4'd6;

  // Operations
  localparam [2:0] OP_NONE = 3'd0;
  localparam [2:0] OP_READ = 3'd1;
  localparam [2:0] OP_WRITE = 3'd2;
  localparam [2:0] OP_SNOOP = 3'd3;
  localparam [2:0] OP_COMPLETE = 3'd4;

  // Link epoch: answers to requests from before a link down are dropped
  reg [`RK_LINK_EPOCH_W-1:0] epoch_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_reg <= 4'd0;
    end else if (link_down) begin
      epoch_reg <= epoch_reg + 4'd1;
    end
  end

  assign epoch = epoch_reg;

  // Progress elsewhere lets the waiting reads try again. A read parked
  // behind a snoop waits for nothing else, so it wakes the queue itself.
  reg [3:0] retry_budget_reg;

  assign progress_event = mshr_retire_event || wb_free_event;
  // A parked read leaving its entry frees one, which a read or write waiting
  // for a free entry may take
  wire entry_freed = progress_event || park_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      retry_budget_reg <= 4'd0;
    end else if (entry_freed || snoop_retry) begin
      retry_budget_reg <= RETRY_WAKE_BUDGET;
    end else if (retry_pop && (retry_budget_reg != 4'd0)) begin
      retry_budget_reg <= retry_budget_reg - 4'd1;
    end
  end

  // Writes in flight. A write that must wait sends itself and every younger
  // write back to the intake; the generation count marks the younger ones dead.
  reg [1:0] write_generation_reg;
  reg       write_wait_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_generation_reg <= 2'd0;
      write_wait_reg <= 1'b0;
    end else begin
      if (write_wait) begin
        write_generation_reg <= write_generation_reg + 2'd1;
      end
      if (write_sleep) begin
        write_wait_reg <= 1'b1;
      end else if (entry_freed) begin
        write_wait_reg <= 1'b0;
      end
    end
  end

  assign write_generation = write_generation_reg;

  // Room in the queues for what the operations in flight may push
  wire p1_ans = p1_valid && (p1_op != OP_SNOOP);
  wire p2_ans = p2_valid && (p2_op != OP_SNOOP);
  reg p3_ans_reg;
  reg p4_ans_reg;
  wire [3:0] ans_in_flight = {3'd0, p1_ans} + {3'd0, p2_ans} + {3'd0, p3_ans_reg} +
      {3'd0, p4_ans_reg};
  wire ans_room = (ans_count + ans_in_flight) < ANS_DEPTH;

  wire p1_crsp = p1_valid && ((p1_op == OP_SNOOP) || (p1_op == OP_COMPLETE));
  wire p2_crsp = p2_valid && ((p2_op == OP_SNOOP) || (p2_op == OP_COMPLETE));
  reg p3_crsp_reg;
  reg p4_crsp_reg;
  wire [2:0] crsp_in_flight = {2'd0, p1_crsp} + {2'd0, p2_crsp} + {2'd0, p3_crsp_reg} +
      {2'd0, p4_crsp_reg};
  wire crsp_room = ({1'b0, crsp_count} + {1'b0, crsp_in_flight}) < CRSP_DEPTH;

  wire p1_snoop = p1_valid && (p1_op == OP_SNOOP);
  wire p2_snoop = p2_valid && (p2_op == OP_SNOOP);
  reg p3_snoop_reg;
  reg p4_snoop_reg;
  wire [2:0] sdat_in_flight = {2'd0, p1_snoop} + {2'd0, p2_snoop} + {2'd0, p3_snoop_reg} +
      {2'd0, p4_snoop_reg};
  wire sdat_room = ({1'b0, sdat_count} + sdat_in_flight) < SDAT_DEPTH;

  wire p1_read = p1_valid && (p1_op == OP_READ);
  wire p2_read = p2_valid && (p2_op == OP_READ);
  reg p3_read_reg;
  wire [2:0] reads_in_flight = {2'd0, p1_read} + {2'd0, p2_read} + {2'd0, p3_read_reg};
  wire retry_room = ({1'b0, retry_count} + {1'b0, reads_in_flight}) < RETRY_DEPTH;

  always @(posedge clk) begin
    if (!rst_n) begin
      p3_ans_reg   <= 1'b0;
      p3_crsp_reg  <= 1'b0;
      p3_snoop_reg <= 1'b0;
      p3_read_reg  <= 1'b0;
      p4_ans_reg   <= 1'b0;
      p4_crsp_reg  <= 1'b0;
      p4_snoop_reg <= 1'b0;
    end else begin
      p3_ans_reg   <= p2_ans;
      p3_crsp_reg  <= p2_crsp;
      p3_snoop_reg <= p2_snoop;
      p3_read_reg  <= p2_read;
      p4_ans_reg   <= p3_ans_reg;
      p4_crsp_reg  <= p3_crsp_reg;
      p4_snoop_reg <= p3_snoop_reg;
    end
  end

  // Set interlock
  wire [`RK_LINE_ADDR_W-1:0] req_line = s_req_header[`RK_HDR_LINE];
  // A completion reads its waiter slots as it is chosen, so a read of its
  // line that may still attach in stage 2 holds it back too
  wire set_busy_complete = (p1_valid && (p1_set == mshr_complete_line[SET_W-1:0])) ||
      (p2_valid && (p2_set == mshr_complete_line[SET_W-1:0])) ||
      (p3_valid && (p3_set == mshr_complete_line[SET_W-1:0]));
  wire set_busy_snoop = (p1_valid && (p1_set == s_csnp_line[SET_W-1:0])) ||
      (p2_valid && (p2_set == s_csnp_line[SET_W-1:0]));
  // A read may follow a snoop of its set closely. It then decides on the
  // state from before the snoop, which is right for a hit, and otherwise parks
  // awake, in the retry queue if no miss entry is free. Snoops never stall hits.
  // Reads and writes may follow a read or write of their set one cycle
  // behind, where stage 2 checks what the one ahead changed, and two behind,
  // where the lookup bypasses its state write. A read never follows a write or
  // a completion one cycle behind, because the merge data and the state land
  // after its stage 2 read.
  wire p1_held_read = p1_valid && ((p1_op == OP_WRITE) || (p1_op == OP_COMPLETE));
  wire p1_held_write = p1_valid && ((p1_op == OP_SNOOP) || (p1_op == OP_COMPLETE));
  wire set_busy_retry = p1_held_read && (p1_set == retry_line[SET_W-1:0]);
  wire behind_snoop_retry = (p1_snoop && (p1_set == retry_line[SET_W-1:0])) ||
      (p2_snoop && (p2_set == retry_line[SET_W-1:0]));
  wire set_busy_write = p1_held_write && (p1_set == wr_line[SET_W-1:0]);
  wire set_busy_read = p1_held_read && (p1_set == req_line[SET_W-1:0]);
  wire behind_snoop_read = (p1_snoop && (p1_set == req_line[SET_W-1:0])) ||
      (p2_snoop && (p2_set == req_line[SET_W-1:0]));
  wire set_busy_park = p1_held_read && (p1_set == park_line[SET_W-1:0]);
  wire behind_snoop_park = (p1_snoop && (p1_set == park_line[SET_W-1:0])) ||
      (p2_snoop && (p2_set == park_line[SET_W-1:0]));

  wire unused_req_fields = &{1'b0, s_req_header[`RK_SLOT_W-1:`RK_HDR_PARTIAL], s_req_header[`RK_HDR_ZERO_LOW],
                             s_req_header[`RK_HDR_ERR], s_req_header[`RK_HDR_OPCODE]};
  wire p2_merge_op = p2_valid && ((p2_op == OP_WRITE) || ((p2_op == OP_COMPLETE) && p2_merge));
  wire open_slot = !init_active && !p2_merge_op;
  // Anything but a write needs the operation two ahead (p2) not to be a merge,
  // whose stage 4 write would meet its stage 2 bank read. A write may enter
  // behind a merge; it checks its own bank reads in stage 2
  wire write_slot = !init_active;

  // Fairness against write streams. Anything but a write needs p2 clear of a
  // merge, so writes back to back would shut it out for as long as they
  // last. A fill lane kept off the banks by stage 4 merges counts as waiting a
  // cycle late, because its grant comes from stage 2.
  reg fill_wait_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_wait_reg <= 1'b0;
    end else begin
      fill_wait_reg <= (fill_write_valid & ~fill_write_grant) != 2'b00;
    end
  end

  wire p1_merge_op = p1_valid && ((p1_op == OP_WRITE) || ((p1_op == OP_COMPLETE) && p1_merge));
  wire complete_waiting = mshr_complete_valid && ans_room && crsp_room;
  wire snoop_waiting = s_csnp_valid && crsp_room && sdat_room;
  wire retry_waiting = retry_valid && (retry_budget_reg != 4'd0) && ans_room;
  wire read_waiting = s_req_valid && ans_room && retry_room;
  wire park_waiting = park_valid && ans_room && retry_room;
  wire others_waiting = complete_waiting || snoop_waiting || retry_waiting || read_waiting ||
      park_waiting || fill_wait_reg;
  // A write into the set of a waiting snoop or completion would hold it
  // back by two more cycles, so it waits too
  wire write_meets_snoop = snoop_waiting && (wr_line[SET_W-1:0] == s_csnp_line[SET_W-1:0]);
  wire write_meets_complete = complete_waiting &&
      (wr_line[SET_W-1:0] == mshr_complete_line[SET_W-1:0]);
  wire write_yield = (others_waiting && p1_merge_op) || write_meets_snoop || write_meets_complete;
  // Reads of one set could follow each other for as long as they come, so a
  // read waits too while a snoop or completion of its set waits
  wire read_meets = (snoop_waiting && (req_line[SET_W-1:0] == s_csnp_line[SET_W-1:0])) ||
      (complete_waiting && (req_line[SET_W-1:0] == mshr_complete_line[SET_W-1:0]));
  wire park_meets = (snoop_waiting && (park_line[SET_W-1:0] == s_csnp_line[SET_W-1:0])) ||
      (complete_waiting && (park_line[SET_W-1:0] == mshr_complete_line[SET_W-1:0]));
  wire retry_meets = (snoop_waiting && (retry_line[SET_W-1:0] == s_csnp_line[SET_W-1:0])) ||
      (complete_waiting && (retry_line[SET_W-1:0] == mshr_complete_line[SET_W-1:0]));

  // A completion reads all eight data banks in stage 2, and so keeps both
  // fill lanes off them for that cycle. Two in a row could keep a lane's beat
  // waiting until the next beat of its half arrives and stall the fill
  // channel, so completions never follow each other; fills bring no more than
  // one line every two cycles anyway.
  wire p1_complete = p1_valid && (p1_op == OP_COMPLETE);
  wire complete_ok = open_slot && mshr_complete_valid && ans_room && crsp_room && !set_busy_complete &&
      !p1_complete;
  // A snoop of the set of a waiting completion waits too, or snoops taken
  // every three cycles would keep the completion out for as long as they came
  wire snoop_meets_complete = complete_waiting &&
      (s_csnp_line[SET_W-1:0] == mshr_complete_line[SET_W-1:0]);
  wire snoop_ok = open_slot && s_csnp_valid && crsp_room && sdat_room && !set_busy_snoop &&
      !snoop_meets_complete;
  // A retried read frees its own entry, so it needs one place less
  wire retry_ok = open_slot && retry_valid && (retry_budget_reg != 4'd0) && ans_room &&
      (({1'b0, retry_count} + {1'b0, reads_in_flight}) <= RETRY_DEPTH) &&
      !set_busy_retry && !retry_meets;
  // A write whose partial sectors the merge two ahead (p2) will write back waits
  // a cycle here rather than go round again from stage 2
  wire p2_write_op = p2_valid && (p2_op == OP_WRITE);
  wire p2_complete_merge = p2_valid && (p2_op == OP_COMPLETE) && p2_merge;
  wire write_bank_busy = (p2_write_op && ((wr_partial & p2_mask) != {`RK_MASK_W{1'b0}})) ||
      (p2_complete_merge && (wr_partial != {`RK_MASK_W{1'b0}}));
  wire write_ok = write_slot && wr_valid && !write_wait_reg && ans_room && !set_busy_write &&
      !write_bank_busy && !write_yield;
  wire read_ok = open_slot && s_req_valid && ans_room && retry_room && !set_busy_read &&
      !read_meets;
  // A parked read may park again, so it needs the room of a new read
  wire park_ok = open_slot && park_valid && ans_room && retry_room && !set_busy_park && !park_meets;

  // Writes and reads take turns when both can go, and among the reads a
  // parked one and a new one take turns
  reg write_turn_reg;
  reg park_turn_reg;
  wire take_retry = !take_complete && !take_snoop && retry_ok;
  wire fresh_slot = !take_complete && !take_snoop && !take_retry;
  wire any_read_ok = read_ok || park_ok;
  // A read of the write's set that waits keeps its turn, because the write
  // stream itself can hold it off in every other cycle (p1, then p2's merge)
  wire read_wants_set = (read_waiting && (req_line[SET_W-1:0] == wr_line[SET_W-1:0])) ||
      (park_waiting && (park_line[SET_W-1:0] == wr_line[SET_W-1:0])) ||
      (retry_waiting && (retry_line[SET_W-1:0] == wr_line[SET_W-1:0]));

  assign take_complete = complete_ok;
  assign take_snoop = !take_complete && snoop_ok;
  assign take_write = fresh_slot && write_ok && (write_turn_reg || (!any_read_ok && !read_wants_set));
  assign park_take = fresh_slot && park_ok && !take_write && (park_turn_reg || !read_ok);
  assign take_read = fresh_slot && read_ok && !take_write && !park_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_turn_reg <= 1'b0;
      park_turn_reg  <= 1'b0;
    end else begin
      if (take_write) begin
        write_turn_reg <= 1'b0;
      end else if (take_read || park_take || take_retry) begin
        write_turn_reg <= 1'b1;
      end
      if (park_take) begin
        park_turn_reg <= 1'b0;
      end else if (take_read) begin
        park_turn_reg <= 1'b1;
      end
    end
  end

  assign retry_pop = take_retry;
  assign s0_behind_snoop = (take_read && behind_snoop_read) || (take_retry && behind_snoop_retry) ||
      (park_take && behind_snoop_park);

  // Operation fields
  always @(*) begin
    s0_op = OP_NONE;
    s0_line = req_line;
    s0_mask = s_req_header[`RK_HDR_MASK];
    s0_tag = s_req_header[`RK_HDR_TAG];
    s0_epoch = epoch_reg;
    if (take_complete) begin
      s0_op   = OP_COMPLETE;
      s0_line = mshr_complete_line;
    end else if (take_snoop) begin
      s0_op   = OP_SNOOP;
      s0_line = s_csnp_line;
      s0_tag  = {{(`RK_TAG_W - `RK_FAB_TXN_W) {1'b0}}, s_csnp_txn};
    end else if (take_retry) begin
      s0_op = OP_READ;
      s0_line = retry_line;
      s0_mask = retry_mask;
      s0_tag = retry_tag;
      s0_epoch = retry_epoch;
    end else if (park_take) begin
      s0_op = OP_READ;
      s0_line = park_line;
      s0_mask = park_mask;
      s0_tag = park_tag;
      s0_epoch = park_epoch;
    end else if (take_write) begin
      s0_op = OP_WRITE;
      s0_line = wr_line;
      s0_mask = wr_mask;
      s0_tag = wr_tag;
      s0_epoch = wr_epoch;
    end else if (take_read) begin
      s0_op = OP_READ;
    end
  end

endmodule
