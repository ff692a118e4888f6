// Retire, request and write-epoch proof of rk_mshr_table
`include "rk_defs.vh"

module rk_mshr_table_formal #(
    parameter MSHRS   = 2,
    parameter WAITERS = 2
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [`RK_LINE_ADDR_W-1:0] lookup_line,
    input logic [  $clog2(MSHRS)-1:0] open_index,
    input logic [  $clog2(MSHRS)-1:0] write_index,
    input logic [  $clog2(MSHRS)-1:0] issue_index,
    input logic [  $clog2(MSHRS)-1:0] send_index,
    input logic [  $clog2(MSHRS)-1:0] walk_index,
    input logic [  $clog2(MSHRS)-1:0] answer_index,
    input logic                       alloc_valid,
    input logic [  $clog2(MSHRS)-1:0] alloc_index,
    input logic                       alloc_write,
    input logic [`RK_LINE_ADDR_W-1:0] alloc_line,
    input logic [     `RK_MASK_W-1:0] alloc_request,
    input logic [     `RK_MASK_W-1:0] alloc_need,
    input logic                       alloc_held,
    input logic                       attach_valid,
    input logic                       attach_widen,
    input logic [     `RK_MASK_W-1:0] attach_round,
    input logic [     `RK_MASK_W-1:0] attach_need,
    input logic                       close_valid,
    input logic                       unlatest_valid,
    input logic                       issue_valid,
    input logic                       send_valid,
    input logic                       answer_valid,
    input logic [     `RK_MASK_W-1:0] answer_mask,
    input logic                       error_valid,
    input logic [  $clog2(MSHRS)-1:0] error_index,
    input logic [     `RK_MASK_W-1:0] error_mask,
    input logic                       done_valid,
    input logic [  $clog2(MSHRS)-1:0] done_index,
    input logic                       serve_read_valid,
    input logic [  $clog2(MSHRS)-1:0] serve_read_index,
    input logic                       serve_write_valid,
    input logic [  $clog2(MSHRS)-1:0] serve_write_index,
    input logic                       abort_valid,
    input logic                       link_down,
    input logic                       flush_active,
    input logic [`RK_LINE_ADDR_W-1:0] flush_line,
    input logic                       flush_size
);

  localparam INDEX_W = $clog2(MSHRS);
  localparam MASK_W = `RK_MASK_W;
  localparam [`RK_OUTSTANDING_W-1:0] MAX_REQUESTS = `RK_SECTORS;

  logic [          MSHRS-1:0] open_match;
  logic [          MSHRS-1:0] write_match;
  logic [          MSHRS-1:0] valid_vector;
  logic [          MSHRS-1:0] issue_ready;
  logic [          MSHRS-1:0] retire_vector;
  logic                       open_valid;
  logic                       open_open;
  logic                       open_has_waiter;
  logic [         MASK_W-1:0] open_requested;
  logic [         MASK_W-1:0] open_pending;
  logic [         MASK_W-1:0] open_last;
  logic [         MASK_W-1:0] open_answered;
  logic                       write_valid;
  logic                       write_latest;
  logic                       write_done;
  logic [         MASK_W-1:0] pick_pending;
  logic [`RK_LINE_ADDR_W-1:0] pick_line;
  logic                       pick_sent;
  logic [`RK_LINE_ADDR_W-1:0] send_line;
  logic                       walk_valid;
  logic                       walk_write;
  logic                       walk_abort;
  logic [         MASK_W-1:0] answer_needed;
  logic [          MSHRS-1:0] flush_marked;

  // The coalescer drives one resolved index for attach, close and the open
  // port, and one for the hold, unlatest and the write port.
  rk_mshr_table #(
      .MSHRS  (MSHRS),
      .WAITERS(WAITERS)
  ) u_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .lookup_line     (lookup_line),
      .open_match      (open_match),
      .write_match     (write_match),
      .valid_vector    (valid_vector),
      .issue_ready     (issue_ready),
      .retire_vector   (retire_vector),
      .open_index      (open_index),
      .open_valid      (open_valid),
      .open_open       (open_open),
      .open_has_waiter (open_has_waiter),
      .open_requested  (open_requested),
      .open_pending    (open_pending),
      .open_last       (open_last),
      .open_answered   (open_answered),
      .write_index     (write_index),
      .write_valid     (write_valid),
      .write_latest    (write_latest),
      .write_done      (write_done),
      .pick_index      (issue_index),
      .pick_pending    (pick_pending),
      .pick_line       (pick_line),
      .pick_sent       (pick_sent),
      .send_index      (send_index),
      .send_line       (send_line),
      .walk_index      (walk_index),
      .walk_valid      (walk_valid),
      .walk_write      (walk_write),
      .walk_abort      (walk_abort),
      .answer_index    (answer_index),
      .answer_needed   (answer_needed),
      .alloc_valid     (alloc_valid),
      .alloc_index     (alloc_index),
      .alloc_write     (alloc_write),
      .alloc_line      (alloc_line),
      .alloc_request   (alloc_write ? '0 : alloc_request),
      .alloc_need      (alloc_need),
      .alloc_held      (alloc_held),
      .alloc_hold_index(write_index),
      .attach_valid    (attach_valid),
      .attach_index    (open_index),
      .attach_widen    (attach_widen),
      .attach_round    (attach_round),
      .attach_need     (attach_need),
      .close_valid     (close_valid),
      .close_index     (open_index),
      .unlatest_valid  (unlatest_valid),
      .unlatest_index  (write_index),
      .issue_valid     (issue_valid),
      .issue_index     (issue_index),
      .send_valid      (send_valid),
      .answer_valid    (answer_valid),
      .answer_mask     (answer_mask),
      .error_valid     (error_valid),
      .error_index     (error_index),
      .error_mask      (error_mask),
      .done_valid      (done_valid),
      .done_index      (done_index),
      .serve_read_valid (serve_read_valid),
      .serve_read_index (serve_read_index),
      .serve_write_valid(serve_write_valid),
      .serve_write_index(serve_write_index),
      .abort_valid     (abort_valid),
      .abort_write     (walk_write),
      .link_down       (link_down),
      .flush_active    (flush_active),
      .flush_line      (flush_line),
      .flush_size      (flush_size),
      .flush_marked    (flush_marked)
  );

  // Reset in the first cycle
  logic started_reg = 1'b0;

  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always_comb begin
    if (!started_reg) begin
      assume (!rst_n);
    end
  end

  logic checking;

  assign checking = started_reg && rst_n;

  // Row state seen by the neighbours
  logic [MSHRS-1:0] valid;
  logic [MSHRS-1:0] open;
  logic [MSHRS-1:0] write;
  logic [MSHRS-1:0] latest;
  logic [MSHRS-1:0] done;
  logic [MSHRS-1:0] stale;

  assign valid  = u_table.valid_reg;
  assign open   = u_table.open_reg;
  assign write  = u_table.write_reg;
  assign latest = u_table.latest_reg;
  assign done   = u_table.done_reg;
  assign stale  = u_table.stale_reg;

  // Pending write of the line at each index, as rk_mshr_table_checker has it
  logic [MSHRS-1:0] epoch_write;
  logic [MSHRS-1:0] older_open_read;
  logic [MSHRS-1:0] older_latest_write;

  always_comb begin
    for (int entry = 0; entry < MSHRS; entry++) begin
      epoch_write[entry] = valid[entry] && write[entry] && latest[entry] && !done[entry] &&
          u_table.line_reg[entry] == alloc_line && !(done_valid && int'(done_index) == entry) &&
          !(abort_valid && int'(walk_index) == entry);
      older_open_read[entry] = valid[entry] && open[entry] && !write[entry] &&
          u_table.line_reg[entry] == alloc_line;
      older_latest_write[entry] = valid[entry] && latest[entry] &&
          u_table.line_reg[entry] == alloc_line;
    end
  end

  // Commands of the coalescer, the issue picker and the write buffer
  always_comb begin
    if (checking) begin
      assume (!(alloc_valid && attach_valid));
      if (alloc_valid) begin
        assume (!valid[alloc_index] && u_table.outstanding_reg[alloc_index] == '0);
      end
      if (alloc_valid && !alloc_write && alloc_held) begin
        assume (epoch_write[write_index]);
      end
      if (alloc_valid && !alloc_write && epoch_write != '0) begin
        assume (alloc_held);
      end
      if (attach_valid) begin
        assume (valid[open_index] && open[open_index] && !stale[open_index]);
        assume (u_table.waiters_reg[open_index] != '0);
        assume (u_table.waiters_reg[open_index] < WAITERS);
      end
      if (issue_valid) begin
        assume (valid[issue_index] && !stale[issue_index] && pick_pending != '0);
        assume (u_table.outstanding_reg[issue_index] < MAX_REQUESTS);
      end
      if (send_valid) begin
        assume (valid[send_index] && write[send_index]);
        assume (u_table.outstanding_reg[send_index] < MAX_REQUESTS);
      end
      if (answer_valid) begin
        assume (valid[answer_index] && u_table.outstanding_reg[answer_index] != '0);
      end
      if (error_valid) begin
        assume (valid[error_index] && !write[error_index] &&
                u_table.outstanding_reg[error_index] != '0);
      end
      if (answer_valid && error_valid && answer_index == error_index) begin
        assume (u_table.outstanding_reg[answer_index] > 1);
        assume ((answer_mask & error_mask) == '0);
      end
      if (done_valid) begin
        assume (valid[done_index] && write[done_index] &&
                u_table.outstanding_reg[done_index] != '0);
      end
      if (serve_read_valid) begin
        assume (valid[serve_read_index] && !write[serve_read_index]);
        assume (u_table.waiters_reg[serve_read_index] != '0);
      end
      if (serve_write_valid) begin
        assume (valid[serve_write_index] && write[serve_write_index]);
        assume (u_table.waiters_reg[serve_write_index] != '0);
      end
      if (abort_valid) begin
        assume (stale[walk_index]);
      end
      for (int entry = 0; entry < MSHRS; entry++) begin
        if (alloc_valid && alloc_write && older_open_read[entry]) begin
          assume ((close_valid && int'(open_index) == entry) ||
                  (abort_valid && int'(walk_index) == entry));
        end
        if (alloc_valid && alloc_write && older_latest_write[entry]) begin
          assume (unlatest_valid && int'(write_index) == entry);
        end
      end
    end
  end

  // Waiters, requests and sectors of each MSHR since its allocation
  localparam COUNT_W = `RK_OUTSTANDING_W + 1;

  logic [COUNT_W-1:0] waiters_reg      [MSHRS];
  logic [COUNT_W-1:0] requests_reg     [MSHRS];
  logic [ MASK_W-1:0] asked_reg        [MSHRS];
  logic [  MSHRS-1:0] before_write_reg;
  logic [  MSHRS-1:0] after_write_reg  [MSHRS];
  logic [  MSHRS-1:0] held_seen_reg;
  logic [  MSHRS-1:0] joined_reg;
  logic [  MSHRS-1:0] both_ports_reg;

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < MSHRS; entry++) begin
      if (!rst_n) begin
        waiters_reg[entry]      <= '0;
        requests_reg[entry]     <= '0;
        asked_reg[entry]        <= '0;
        before_write_reg[entry] <= 1'b0;
        after_write_reg[entry]  <= '0;
        held_seen_reg[entry]    <= 1'b0;
        joined_reg[entry]       <= 1'b0;
        both_ports_reg[entry]   <= 1'b0;
      end else if (alloc_valid && int'(alloc_index) == entry) begin
        waiters_reg[entry]      <= 1;
        requests_reg[entry]     <= '0;
        asked_reg[entry]        <= '0;
        before_write_reg[entry] <= 1'b0;
        after_write_reg[entry]  <= alloc_write ? '0 : epoch_write;
        held_seen_reg[entry]    <= !alloc_write && epoch_write != '0;
        joined_reg[entry]       <= 1'b0;
        both_ports_reg[entry]   <= 1'b0;
      end else begin
        if (attach_valid && int'(open_index) == entry) begin
          joined_reg[entry] <= 1'b1;
        end
        if (answer_valid && error_valid && int'(answer_index) == entry &&
            int'(error_index) == entry) begin
          both_ports_reg[entry] <= 1'b1;
        end
        waiters_reg[entry] <= waiters_reg[entry] +
            COUNT_W'(attach_valid && int'(open_index) == entry) -
            COUNT_W'(serve_read_valid && int'(serve_read_index) == entry) -
            COUNT_W'(serve_write_valid && int'(serve_write_index) == entry);
        if (abort_valid && int'(walk_index) == entry) begin
          requests_reg[entry] <= '0;
        end else begin
          requests_reg[entry] <= requests_reg[entry] +
              COUNT_W'((issue_valid && int'(issue_index) == entry) ||
                       (send_valid && int'(send_index) == entry)) -
              COUNT_W'((answer_valid && int'(answer_index) == entry) ||
                       (done_valid && int'(done_index) == entry)) -
              COUNT_W'(error_valid && int'(error_index) == entry);
        end
        if (issue_valid && int'(issue_index) == entry) begin
          asked_reg[entry] <= asked_reg[entry] | pick_pending;
        end
        if (alloc_valid && alloc_write && older_open_read[entry]) begin
          before_write_reg[entry] <= 1'b1;
        end
        for (int other = 0; other < MSHRS; other++) begin
          if ((done_valid && int'(done_index) == other) ||
              (abort_valid && int'(walk_index) == other)) begin
            after_write_reg[entry][other] <= 1'b0;
          end
        end
      end
    end
  end

  // Retire, request and write-epoch rules
  for (genvar entry = 0; entry < MSHRS; entry++) begin : g_rules
    always_comb begin
      if (checking) begin
        if (retire_vector[entry]) begin
          retire_served : assert (waiters_reg[entry] == '0);
          retire_answered : assert (requests_reg[entry] == '0);
        end
        if (before_write_reg[entry]) begin
          older_read_closed : assert (!(valid[entry] && open[entry]));
        end
        if (after_write_reg[entry] != '0 && !stale[entry]) begin
          held_read_waits : assert (!issue_ready[entry]);
        end
        retire_joined_answered :
        cover (retire_vector[entry] && joined_reg[entry] && asked_reg[entry] != '0);
        retire_after_both_ports : cover (retire_vector[entry] && both_ports_reg[entry]);
        older_read_left : cover (before_write_reg[entry] && valid[entry]);
        held_read_ready : cover (issue_ready[entry] && held_seen_reg[entry]);
      end
    end
  end

  always_comb begin
    if (checking && issue_valid) begin
      request_once : assert ((pick_pending & asked_reg[issue_index]) == '0);
    end
  end

endmodule
