// Waiter readiness and per-ID order
//
// A waiter is dispatched to the R or B ready queue once it is data-ready and
// the head of its ID list, which holds the waiters of one AXI ID and channel
// not yet dispatched. A waiter that still lacks sectors at attach joins its
// MSHR's wait list. When a ReadData, ReadError or abort lands, the walker
// detaches that list and checks one waiter per cycle, and when a WriteDone
// lands, the lane beside it takes the write MSHR's one waiter. A dispatched
// waiter's successor is checked next through the promotion queue of its
// channel.
`include "rk_defs.vh"

module rk_distributor_order #(
    parameter MSHRS = `RK_MSHRS,
    parameter WAITERS = `RK_WAITERS,
    parameter AXI_ID_W = `RK_AXI_ID_W
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // Attach
    input  wire                       wt_valid,
    input  wire [$clog2(WAITERS)-1:0] wt_waiter,
    input  wire                       wt_write,
    input  wire [  $clog2(MSHRS)-1:0] wt_mshr,
    input  wire [       AXI_ID_W-1:0] wt_id,
    input  wire [     `RK_MASK_W-1:0] wt_sectors,
    input  wire                       wt_error,
    input  wire [     `RK_MASK_W-1:0] attach_arrived,
    // ID-list lookup, a cycle ahead of the attach
    input  wire                       lookup_write,
    input  wire [       AXI_ID_W-1:0] lookup_id,
    input  wire [  $clog2(MSHRS)-1:0] lookup_mshr,
    input  wire [     `RK_MASK_W-1:0] lookup_sectors,
    // Walks
    input  wire                       walk_valid,
    input  wire [  $clog2(MSHRS)-1:0] walk_mshr,
    output wire                       walk_ready,
    output wire [  $clog2(MSHRS)-1:0] check_mshr,
    input  wire [     `RK_MASK_W-1:0] check_arrived,
    // WriteDone lane
    input  wire                       lane_valid,
    input  wire [  $clog2(MSHRS)-1:0] lane_mshr,
    input  wire                       lane_complete,
    output wire                       lane_ready,
    // Ready queues
    output wire                       read_push_valid,
    output wire [$clog2(WAITERS)-1:0] read_push_waiter,
    output wire                       read_check_valid,
    output wire [$clog2(WAITERS)-1:0] read_check_waiter,
    output wire                       write_push_valid,
    output wire [$clog2(WAITERS)-1:0] write_push_waiter
);

  localparam WAITER_W = $clog2(WAITERS);
  localparam MSHR_W = $clog2(MSHRS);
  localparam MASK_W = `RK_MASK_W;
  localparam ID_W = AXI_ID_W;
  localparam LIST_W = ID_W + 1;
  localparam LISTS = 2 * (1 << AXI_ID_W);
  localparam CHECK_W = MASK_W + 1 + ID_W;
  localparam PROMOTION_W = WAITER_W + ID_W;
  localparam PROMOTION_DEPTH = 8;
  localparam PROMOTION_COUNT_W = $clog2(PROMOTION_DEPTH + 1);
  localparam [PROMOTION_COUNT_W-1:0] PROMOTION_FULL = PROMOTION_DEPTH;

  // Per-waiter state
  reg  [         WAITERS-1:0] data_ready_reg;
  reg  [         WAITERS-1:0] head_reg;
  reg  [         WAITERS-1:0] has_next_reg;
  reg  [WAITERS*WAITER_W-1:0] id_next_reg;
  reg  [WAITERS*WAITER_W-1:0] wait_next_reg;

  // ID lists, one per AXI ID and channel
  reg  [           LISTS-1:0] id_tail_valid_reg;
  reg                         lookup_busy_reg;
  reg                         lookup_bypass_reg;
  reg  [        WAITER_W-1:0] lookup_bypass_tail_reg;
  wire [        WAITER_W-1:0] lookup_table_tail;
  wire [        WAITER_W-1:0] lookup_tail;

  // MSHR wait lists, and whether an MSHR's present waiters are a write
  reg  [           MSHRS-1:0] wait_nonempty_reg;
  reg  [        WAITER_W-1:0] wait_head_reg          [0:MSHRS-1];
  reg  [        WAITER_W-1:0] wait_tail_reg          [0:MSHRS-1];
  reg  [        WAITER_W-1:0] attach_tail_reg;
  wire [        WAITER_W-1:0] attach_tail_next;
  reg  [           MSHRS-1:0] mshr_write_reg;

  // Walker
  reg                         step_active_reg;
  reg  [        WAITER_W-1:0] step_waiter_reg;
  // Copy of the step for the check RAM's tiles
  (* keep *) reg [WAITER_W-1:0] step_read_waiter_reg;
  reg  [        WAITER_W-1:0] step_last_reg;
  reg  [          MSHR_W-1:0] step_mshr_reg;
  reg                         check_valid_reg;
  reg  [        WAITER_W-1:0] check_waiter_reg;
  reg  [          MSHR_W-1:0] check_mshr_reg;
  wire [         CHECK_W-1:0] check_data;
  wire [          MASK_W-1:0] check_need;
  wire                        check_write;
  wire [            ID_W-1:0] check_id;

  wire                        check_stall;
  wire                        step_advance;
  wire                        step_final;
  wire                        walker_free;
  wire                        detach;
  wire                        detach_nonempty;

  // Lane
  reg                         lane_check_valid_reg;
  reg  [        WAITER_W-1:0] lane_waiter_reg;
  wire [            ID_W-1:0] lane_id;
  wire                        lane_stall;
  wire                        lane_free;
  wire                        lane_detach;
  wire                        lane_take;

  // Attach decisions
  wire [          MASK_W-1:0] attach_need;
  wire                        attach_ready;
  wire [          LIST_W-1:0] attach_list;
  wire                        attach_list_busy;
  wire [        WAITER_W-1:0] attach_list_tail;
  wire                        attach_dispatch;
  wire                        attach_id_append;
  wire                        attach_wait_append;
  wire                        attach_read;
  wire                        attach_write;

  assign attach_need = wt_write ? {MASK_W{1'b1}} : wt_sectors;
  assign attach_ready = wt_error || ((attach_need & ~attach_arrived) == {MASK_W{1'b0}});
  assign attach_list = {wt_write, wt_id};
  assign attach_list_busy = lookup_busy_reg;
  assign attach_list_tail = lookup_tail;
  assign attach_dispatch = wt_valid && attach_ready && !attach_list_busy;
  assign attach_id_append = wt_valid && !attach_dispatch;
  assign attach_wait_append = wt_valid && !attach_ready;
  assign attach_read = attach_dispatch && !wt_write;
  assign attach_write = attach_dispatch && wt_write;

  // Needed sectors, channel and ID of each waiter, read by the walker
  //
  // The write data is formed a cycle early from the lookup, so the attach's
  // sectors drive only the ready decision and not the RAM's tiles. The
  // register is kept apart, because synthesis otherwise drives ID-list logic
  // from it behind the load of the tiles.
  (* keep *) reg [CHECK_W-1:0] check_write_data_reg;

  always @(posedge clk) begin
    check_write_data_reg <= {
      lookup_write ? {MASK_W{1'b1}} : lookup_sectors, lookup_write, lookup_id
    };
  end

  rk_ram_1r1w #(
      .WIDTH(CHECK_W),
      .DEPTH(WAITERS)
  ) u_check (
      .clk    (clk),
      .wr_en  (wt_valid),
      .wr_addr(wt_waiter),
      .wr_data(check_write_data_reg),
      .rd_en  (step_advance),
      .rd_addr(step_read_waiter_reg),
      .rd_data(check_data)
  );

  assign {check_need, check_write, check_id} = check_data;

  // Walker steps
  //
  // When the lane takes the list that the walker detaches in the same cycle,
  // the walker gets an empty list.
  assign step_advance = step_active_reg && !check_stall;
  assign step_final = (step_waiter_reg == step_last_reg);
  assign walker_free = !step_active_reg || (step_advance && step_final);
  assign walk_ready = walker_free;
  assign detach = walk_valid && walker_free;
  assign detach_nonempty = wait_nonempty_reg[walk_mshr] && !(lane_take && (lane_mshr == walk_mshr));

  always @(posedge clk) begin
    if (!rst_n) begin
      step_active_reg <= 1'b0;
      check_valid_reg <= 1'b0;
    end else begin
      if (detach) begin
        step_active_reg <= detach_nonempty;
      end else if (step_advance && step_final) begin
        step_active_reg <= 1'b0;
      end
      if (!check_stall) begin
        check_valid_reg <= step_advance;
      end
    end
  end

  always @(posedge clk) begin
    if (detach) begin
      step_waiter_reg      <= wait_head_reg[walk_mshr];
      step_read_waiter_reg <= wait_head_reg[walk_mshr];
      step_last_reg        <= wait_tail_reg[walk_mshr];
      step_mshr_reg        <= walk_mshr;
    end else if (step_advance) begin
      step_waiter_reg      <= wait_next_reg[step_waiter_reg*WAITER_W+:WAITER_W];
      step_read_waiter_reg <= wait_next_reg[step_waiter_reg*WAITER_W+:WAITER_W];
    end
    if (!check_stall) begin
      check_waiter_reg <= step_waiter_reg;
      check_mshr_reg   <= step_mshr_reg;
    end
  end

  assign check_mshr = check_mshr_reg;

  // Lane
  //
  // A write MSHR holds exactly one waiter, and a WriteDone makes it ready, so
  // the lane needs no check of sectors. It takes the list only while the
  // MSHR's present waiter is a write and all eight sectors have arrived.
  // Otherwise the walk is left over from an older use of the MSHR, and the
  // list stays for the walk of the event that completes it.
  assign lane_free = !lane_check_valid_reg || !lane_stall;
  assign lane_ready = lane_free;
  assign lane_detach = lane_valid && lane_free;
  assign lane_take = lane_detach && wait_nonempty_reg[lane_mshr] && mshr_write_reg[lane_mshr] &&
      lane_complete;

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_check_valid_reg <= 1'b0;
    end else if (lane_free) begin
      lane_check_valid_reg <= lane_take;
    end
  end

  always @(posedge clk) begin
    if (lane_take) begin
      lane_waiter_reg <= wait_head_reg[lane_mshr];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mshr_write_reg <= {MSHRS{1'b0}};
    end else if (wt_valid && !wt_error) begin
      mshr_write_reg[wt_mshr] <= wt_write;
    end
  end

  // ID of each write MSHR's write, read at the lane's take
  rk_ram_1r1w #(
      .WIDTH(ID_W),
      .DEPTH(MSHRS)
  ) u_write_id (
      .clk    (clk),
      .wr_en  (wt_valid && wt_write && !wt_error),
      .wr_addr(wt_mshr),
      .wr_data(wt_id),
      .rd_en  (lane_take),
      .rd_addr(lane_mshr),
      .rd_data(lane_id)
  );

  // Promotion queues: successors that just became the head of their ID
  wire                         read_promotion_valid;
  wire [         WAITER_W-1:0] read_promotion_waiter;
  wire [             ID_W-1:0] read_promotion_id;
  wire [PROMOTION_COUNT_W-1:0] read_promotion_count;
  wire                         read_promotion_pop;
  wire                         read_promotion_room;
  wire                         write_promotion_valid;
  wire [         WAITER_W-1:0] write_promotion_waiter;
  wire [             ID_W-1:0] write_promotion_id;
  wire [PROMOTION_COUNT_W-1:0] write_promotion_count;
  wire                         write_promotion_pop;
  wire                         write_promotion_room;

  // Check of a walked waiter
  wire                         check_ready;
  wire                         check_reappend;
  wire                         check_wants_dispatch;
  wire                         check_room;
  wire                         check_port_free;
  wire                         check_dispatch;
  wire                         check_defer;
  wire                         check_mark;
  wire                         check_append_same;
  wire                         check_has_successor;
  wire [         WAITER_W-1:0] check_successor;
  wire                         check_holds_write;
  wire                         check_write_push;

  // Check of the lane's waiter
  wire                         lane_head;
  wire                         lane_mark;
  wire                         lane_dispatch;
  wire                         lane_defer;
  wire                         lane_append_same;
  wire                         lane_has_successor;
  wire [         WAITER_W-1:0] lane_successor;
  wire                         lane_push;

  // Checks of the promoted waiters
  wire                         read_promotion_ready;
  wire                         read_promotion_dispatch;
  wire                         read_promotion_park;
  wire                         read_promotion_append_same;
  wire                         read_promotion_has_successor;
  wire [         WAITER_W-1:0] read_promotion_successor;
  wire                         write_promotion_ready;
  wire                         write_promotion_dispatch;
  wire                         write_promotion_park;
  wire                         write_promotion_append_same;
  wire                         write_promotion_has_successor;
  wire [         WAITER_W-1:0] write_promotion_successor;
  wire                         write_port_late_free;

  assign check_ready = check_valid_reg && ((check_need & ~check_arrived) == {MASK_W{1'b0}});
  assign check_reappend = check_valid_reg && !check_ready;
  assign check_wants_dispatch = check_ready && head_reg[check_waiter_reg];
  assign check_mark = check_ready && !check_stall;
  assign lane_mark = lane_check_valid_reg;

  // A promoted waiter that the walker or the lane marks ready in the same
  // cycle is not yet a head, so the promotion path dispatches it and the
  // walker or lane does not
  assign read_promotion_ready = data_ready_reg[read_promotion_waiter] ||
      (check_ready && (check_waiter_reg == read_promotion_waiter));
  assign read_promotion_dispatch = read_promotion_valid && read_promotion_ready && !attach_read;
  assign read_promotion_park = read_promotion_valid && !read_promotion_ready;
  assign read_promotion_pop = read_promotion_dispatch || read_promotion_park;

  assign write_promotion_ready = data_ready_reg[write_promotion_waiter] ||
      (check_ready && (check_waiter_reg == write_promotion_waiter)) ||
      (lane_mark && (lane_waiter_reg == write_promotion_waiter));
  assign write_promotion_dispatch = write_promotion_valid && write_promotion_ready && !attach_write;
  assign write_promotion_park = write_promotion_valid && !write_promotion_ready;
  assign write_promotion_pop = write_promotion_dispatch || write_promotion_park;

  assign read_promotion_room = (read_promotion_count != PROMOTION_FULL);
  assign write_promotion_room = (write_promotion_count != PROMOTION_FULL);
  assign write_port_late_free = !(attach_write || write_promotion_dispatch);

  // The R ready queue takes the walker's dispatch on a port of its own. When
  // one answer serves reads on many IDs, walked read heads would otherwise
  // lose to promotions nearly every cycle, fill the promotion queue and stall
  // the walker. A walked write that loses its port goes through the write
  // promotion queue, so the walker stalls only on a full promotion queue and
  // its detach never waits on the attach decision of the same cycle.
  assign check_room = check_write ? write_promotion_room : read_promotion_room;
  assign check_port_free = !check_write || write_port_late_free;
  assign check_stall = check_wants_dispatch && !check_room;
  assign check_dispatch = check_wants_dispatch && check_room && check_port_free;
  assign check_defer = check_wants_dispatch && check_room && !check_port_free;
  assign check_write_push = (check_dispatch && check_write && check_has_successor) || check_defer;

  // The lane's head goes out like a walked write. The walker and the lane
  // share the last B port and the write promotion queue's second place, and
  // the lane waits while the walker checks a write. Only abort walks and
  // walks left over from an older use of an MSHR bring the walker a write,
  // so this never holds the lane for long.
  assign check_holds_write = check_valid_reg && check_write;
  assign lane_head = lane_check_valid_reg && head_reg[lane_waiter_reg];
  assign lane_stall = lane_head && (!write_promotion_room || check_holds_write);
  assign lane_dispatch = lane_head && !lane_stall && write_port_late_free;
  assign lane_defer = lane_head && !lane_stall && !write_port_late_free;
  assign lane_push = (lane_dispatch && lane_has_successor) || lane_defer;

  // Successors, including a waiter that attaches to the same list this cycle
  assign read_promotion_append_same = attach_id_append &&
      (attach_list == {1'b0, read_promotion_id});
  assign read_promotion_has_successor = has_next_reg[read_promotion_waiter] ||
      read_promotion_append_same;
  assign read_promotion_successor = has_next_reg[read_promotion_waiter] ?
      id_next_reg[read_promotion_waiter*WAITER_W+:WAITER_W] : wt_waiter;

  assign write_promotion_append_same = attach_id_append &&
      (attach_list == {1'b1, write_promotion_id});
  assign write_promotion_has_successor = has_next_reg[write_promotion_waiter] ||
      write_promotion_append_same;
  assign write_promotion_successor = has_next_reg[write_promotion_waiter] ?
      id_next_reg[write_promotion_waiter*WAITER_W+:WAITER_W] : wt_waiter;

  assign check_append_same = attach_id_append && (attach_list == {check_write, check_id});
  assign check_has_successor = has_next_reg[check_waiter_reg] || check_append_same;
  assign check_successor = has_next_reg[check_waiter_reg] ? id_next_reg[check_waiter_reg*WAITER_W+:WAITER_W] :
      wt_waiter;

  assign lane_append_same = attach_id_append && (attach_list == {1'b1, lane_id});
  assign lane_has_successor = has_next_reg[lane_waiter_reg] || lane_append_same;
  assign lane_successor = has_next_reg[lane_waiter_reg] ? id_next_reg[lane_waiter_reg*WAITER_W+:WAITER_W] :
      wt_waiter;

  rk_distributor_queue #(
      .WIDTH(PROMOTION_W),
      .DEPTH(PROMOTION_DEPTH)
  ) u_read_promotion (
      .clk         (clk),
      .rst_n       (rst_n),
      .first_valid (read_promotion_dispatch && read_promotion_has_successor),
      .first_data  ({read_promotion_successor, read_promotion_id}),
      .second_valid(check_dispatch && !check_write && check_has_successor),
      .second_data ({check_successor, check_id}),
      .m_valid     (read_promotion_valid),
      .m_ready     (read_promotion_pop),
      .m_data      ({read_promotion_waiter, read_promotion_id}),
      .count       (read_promotion_count)
  );

  // The walker and the lane never push here in one cycle, so the word is
  // picked by whether the walker holds a write, and the late port decision
  // only picks between a successor and a deferred head at the end.
  wire [PROMOTION_W-1:0] write_promotion_second;
  wire [   WAITER_W-1:0] late_waiter;
  wire [   WAITER_W-1:0] late_successor;
  wire [       ID_W-1:0] late_id;

  assign late_waiter = check_holds_write ? check_waiter_reg : lane_waiter_reg;
  assign late_successor = check_holds_write ? check_successor : lane_successor;
  assign late_id = check_holds_write ? check_id : lane_id;
  assign write_promotion_second = {write_port_late_free ? late_successor : late_waiter, late_id};

  rk_distributor_queue #(
      .WIDTH(PROMOTION_W),
      .DEPTH(PROMOTION_DEPTH)
  ) u_write_promotion (
      .clk         (clk),
      .rst_n       (rst_n),
      .first_valid (write_promotion_dispatch && write_promotion_has_successor),
      .first_data  ({write_promotion_successor, write_promotion_id}),
      .second_valid(check_write_push || lane_push),
      .second_data (write_promotion_second),
      .m_valid     (write_promotion_valid),
      .m_ready     (write_promotion_pop),
      .m_data      ({write_promotion_waiter, write_promotion_id}),
      .count       (write_promotion_count)
  );

  // Ready queue pushes, attach first
  assign read_push_valid = attach_read || read_promotion_dispatch;
  assign read_push_waiter = attach_read ? wt_waiter : read_promotion_waiter;
  assign read_check_valid = check_dispatch && !check_write;
  assign read_check_waiter = check_waiter_reg;
  assign write_push_valid = attach_write || write_promotion_dispatch ||
      (check_dispatch && check_write) || lane_dispatch;
  assign write_push_waiter = attach_write ? wt_waiter :
      write_promotion_dispatch ? write_promotion_waiter :
      lane_dispatch ? lane_waiter_reg : check_waiter_reg;

  // Per-waiter flags
  always @(posedge clk) begin
    if (!rst_n) begin
      data_ready_reg <= {WAITERS{1'b0}};
      head_reg       <= {WAITERS{1'b0}};
      has_next_reg   <= {WAITERS{1'b0}};
    end else begin
      if (check_mark) begin
        data_ready_reg[check_waiter_reg] <= 1'b1;
      end
      if (lane_mark) begin
        data_ready_reg[lane_waiter_reg] <= 1'b1;
      end
      if (read_promotion_park) begin
        head_reg[read_promotion_waiter] <= 1'b1;
      end
      if (write_promotion_park) begin
        head_reg[write_promotion_waiter] <= 1'b1;
      end
      if (wt_valid) begin
        data_ready_reg[wt_waiter] <= attach_ready;
        head_reg[wt_waiter]       <= !attach_list_busy;
        has_next_reg[wt_waiter]   <= 1'b0;
      end
      if (attach_id_append && attach_list_busy) begin
        has_next_reg[attach_list_tail] <= 1'b1;
      end
    end
  end

  // ID lists
  always @(posedge clk) begin
    if (attach_id_append && attach_list_busy) begin
      id_next_reg[attach_list_tail*WAITER_W+:WAITER_W] <= wt_waiter;
    end
  end

  // The attach comes last so that it wins over an emptying dispatch
  wire read_promotion_empties;
  wire write_promotion_empties;
  wire check_empties;
  wire lane_empties;

  assign read_promotion_empties = read_promotion_dispatch && !read_promotion_has_successor;
  assign write_promotion_empties = write_promotion_dispatch && !write_promotion_has_successor;
  assign check_empties = check_dispatch && !check_has_successor;
  assign lane_empties = lane_dispatch && !lane_has_successor;

  always @(posedge clk) begin
    if (!rst_n) begin
      id_tail_valid_reg <= {LISTS{1'b0}};
    end else begin
      if (read_promotion_empties) begin
        id_tail_valid_reg[{1'b0, read_promotion_id}] <= 1'b0;
      end
      if (write_promotion_empties) begin
        id_tail_valid_reg[{1'b1, write_promotion_id}] <= 1'b0;
      end
      if (check_empties) begin
        id_tail_valid_reg[{check_write, check_id}] <= 1'b0;
      end
      if (lane_empties) begin
        id_tail_valid_reg[{1'b1, lane_id}] <= 1'b0;
      end
      if (attach_id_append) begin
        id_tail_valid_reg[attach_list] <= 1'b1;
      end
    end
  end

  // ID-list lookup for the next attach
  //
  // The list of the waiter arriving at the distributor is looked up here, a
  // cycle before its attach. The tail table is a 1R1W RAM read in this cycle,
  // and an append to the same list in this cycle is not yet in the RAM's read
  // data, so we register a bypass for it. The busy bit stays in flops because
  // an attach and four emptying dispatches can write it in one cycle.
  wire [LIST_W-1:0] lookup_list;
  wire              lookup_appended;
  wire              lookup_emptied;
  wire              lookup_busy_next;

  assign lookup_list = {lookup_write, lookup_id};
  assign lookup_appended = attach_id_append && (attach_list == lookup_list);
  assign lookup_emptied =
      (read_promotion_empties && ({1'b0, read_promotion_id} == lookup_list)) ||
      (write_promotion_empties && ({1'b1, write_promotion_id} == lookup_list)) ||
      (check_empties && ({check_write, check_id} == lookup_list)) ||
      (lane_empties && ({1'b1, lane_id} == lookup_list));
  assign lookup_busy_next = lookup_appended || (id_tail_valid_reg[lookup_list] && !lookup_emptied);

  // Copies of the list number for the tail RAM's write address, each driving
  // a share of its tiles. They load in every cycle from the lookup, which is
  // the next cycle's attach, and matter only in a cycle that writes.
  localparam TAIL_COPIES = (LISTS + 255) / 256;

  wire [TAIL_COPIES*LIST_W-1:0] tail_write_lists;

  genvar copy;
  generate
    for (copy = 0; copy < TAIL_COPIES; copy = copy + 1) begin : g_tail_copy
      (* keep *) reg [LIST_W-1:0] list_reg;

      always @(posedge clk) begin
        list_reg <= lookup_list;
      end

      assign tail_write_lists[copy*LIST_W+:LIST_W] = list_reg;
    end
  endgenerate

  rk_ram_1r1w #(
      .WIDTH (WAITER_W),
      .DEPTH (LISTS),
      .COPIES(TAIL_COPIES)
  ) u_id_tail (
      .clk    (clk),
      .wr_en  (attach_id_append),
      .wr_addr(tail_write_lists),
      .wr_data(wt_waiter),
      .rd_en  (1'b1),
      .rd_addr(lookup_list),
      .rd_data(lookup_table_tail)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_busy_reg   <= 1'b0;
      lookup_bypass_reg <= 1'b0;
    end else begin
      lookup_busy_reg   <= lookup_busy_next;
      lookup_bypass_reg <= lookup_appended;
    end
  end

  always @(posedge clk) begin
    lookup_bypass_tail_reg <= wt_waiter;
  end

  assign lookup_tail = lookup_bypass_reg ? lookup_bypass_tail_reg : lookup_table_tail;

  // MSHR wait lists
  //
  // A detached list starts again empty in the same cycle, and a walked
  // waiter that still waits goes back ahead of a waiter attached in that
  // cycle to the same MSHR.
  //
  // We read the tail of the next attach's list a cycle early and forward
  // this cycle's tail writes into it, the attach's last as it wins. The MSHR
  // number then never reaches the 1,024 link rows through the tail mux.
  assign attach_tail_next = (attach_wait_append && (wt_mshr == lookup_mshr)) ? wt_waiter :
      (check_reappend && (check_mshr_reg == lookup_mshr)) ? check_waiter_reg :
      wait_tail_reg[lookup_mshr];

  always @(posedge clk) begin
    attach_tail_reg <= attach_tail_next;
  end

  wire check_base_nonempty;
  wire attach_base_nonempty;
  wire append_same_mshr;

  assign check_base_nonempty = wait_nonempty_reg[check_mshr_reg] &&
      !(detach && (walk_mshr == check_mshr_reg)) && !(lane_take && (lane_mshr == check_mshr_reg));
  assign attach_base_nonempty = wait_nonempty_reg[wt_mshr] && !(detach && (walk_mshr == wt_mshr)) &&
      !(lane_take && (lane_mshr == wt_mshr));
  assign append_same_mshr = check_reappend && attach_wait_append && (check_mshr_reg == wt_mshr);

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_nonempty_reg <= {MSHRS{1'b0}};
    end else begin
      if (detach) begin
        wait_nonempty_reg[walk_mshr] <= 1'b0;
      end
      if (lane_take) begin
        wait_nonempty_reg[lane_mshr] <= 1'b0;
      end
      if (check_reappend) begin
        wait_nonempty_reg[check_mshr_reg] <= 1'b1;
      end
      if (attach_wait_append) begin
        wait_nonempty_reg[wt_mshr] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (check_reappend) begin
      if (check_base_nonempty) begin
        wait_next_reg[(wait_tail_reg[check_mshr_reg])*WAITER_W+:WAITER_W] <= check_waiter_reg;
      end else begin
        wait_head_reg[check_mshr_reg] <= check_waiter_reg;
      end
      wait_tail_reg[check_mshr_reg] <= check_waiter_reg;
    end
    if (attach_wait_append) begin
      if (append_same_mshr) begin
        wait_next_reg[check_waiter_reg*WAITER_W+:WAITER_W] <= wt_waiter;
      end else if (attach_base_nonempty) begin
        wait_next_reg[attach_tail_reg*WAITER_W+:WAITER_W] <= wt_waiter;
      end else begin
        wait_head_reg[wt_mshr] <= wt_waiter;
      end
      wait_tail_reg[wt_mshr] <= wt_waiter;
    end
  end

endmodule
