// MSHR lifetimes seen at the coalescer's ports: requests, answers and waiters
`include "rk_defs.vh"

module rk_coalescer_retire_checker (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    req_valid,
    input logic                    req_ready,
    input logic [   `RK_TAG_W-1:0] req_tag,
    input logic [  `RK_MASK_W-1:0] req_mask,
    input logic                    wrt_valid,
    input logic                    wrt_ready,
    input logic                    wrt_last,
    input logic [   `RK_TAG_W-1:0] wrt_tag,
    input logic                    wt_valid,
    input logic [`RK_WAITER_W-1:0] wt_waiter,
    input logic [  `RK_MSHR_W-1:0] wt_mshr,
    input logic                    wt_error,
    input logic                    ans_valid,
    input logic [  `RK_MSHR_W-1:0] ans_mshr,
    input logic                    err_valid,
    input logic [  `RK_MSHR_W-1:0] err_mshr,
    input logic                    wdone_valid,
    input logic [  `RK_MSHR_W-1:0] wdone_mshr,
    input logic                    srv_read_valid,
    input logic [`RK_WAITER_W-1:0] srv_read_waiter,
    input logic [  `RK_MSHR_W-1:0] srv_read_mshr,
    input logic                    srv_write_valid,
    input logic [`RK_WAITER_W-1:0] srv_write_waiter,
    input logic [  `RK_MSHR_W-1:0] srv_write_mshr,
    input logic                    alloc_valid,
    input logic [  `RK_MSHR_W-1:0] alloc_index,
    input logic                    abort_valid,
    input logic [  `RK_MSHR_W-1:0] abort_index,
    input logic [   `RK_MSHRS-1:0] retire_vector,
    input logic [   `RK_MSHRS-1:0] valid,
    input logic [   `RK_MSHRS-1:0] busy,
    input logic                    link_down,
    input logic                    walk_active,
    input logic [  `RK_MSHR_W-1:0] walk_index
);

  localparam int MSHRS = `RK_MSHRS;
  localparam int WAITERS = `RK_WAITERS;

  logic [`RK_MSHR_W-1:0] req_mshr;
  logic [`RK_MSHR_W-1:0] wrt_mshr;
  logic                  req_take;
  logic                  wrt_take;
  logic                  counted_read_serve;
  logic                  counted_write_serve;

  assign req_mshr = req_tag[`RK_MSHR_W-1:0];
  assign wrt_mshr = wrt_tag[`RK_MSHR_W-1:0];
  assign req_take = req_valid && req_ready;
  assign wrt_take = wrt_valid && wrt_ready && wrt_last;

  wire unused_tag_ok = &{1'b0, req_tag[`RK_TAG_W-1:`RK_MSHR_W], wrt_tag[`RK_TAG_W-1:`RK_MSHR_W]};

  // Per MSHR: sectors asked since allocation, requests not yet answered and
  // waiters not yet served. A ReadData and a ReadError of one MSHR in one
  // cycle answer two requests. A waiter attached with an error belongs to no
  // MSHR, so its serve is not counted.
  logic [`RK_MASK_W-1:0] asked_reg[MSHRS];
  int outstanding_reg[MSHRS];
  int waiting_reg[MSHRS];
  logic error_reg[WAITERS];

  assign counted_read_serve  = srv_read_valid && !error_reg[srv_read_waiter];
  assign counted_write_serve = srv_write_valid && !error_reg[srv_write_waiter];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int m = 0; m < MSHRS; m++) begin
        asked_reg[m]       <= '0;
        outstanding_reg[m] <= 0;
        waiting_reg[m]     <= 0;
      end
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        automatic logic [`RK_MSHR_W-1:0] row = `RK_MSHR_W'(m);
        automatic int sent = int'(req_take && req_mshr == row) + int'(wrt_take && wrt_mshr == row);
        automatic
        int
        read_answered = int'(ans_valid && ans_mshr == row) + int'(err_valid && err_mshr == row);
        automatic int write_answered = int'(wdone_valid && wdone_mshr == row);
        automatic int attached = int'(wt_valid && !wt_error && wt_mshr == row);
        automatic
        int
        served = int'(counted_read_serve && srv_read_mshr == row) +
            int'(counted_write_serve && srv_write_mshr == row);

        if (alloc_valid && alloc_index == row) begin
          asked_reg[m] <= '0;
        end else if (req_take && req_mshr == row) begin
          asked_reg[m] <= asked_reg[m] | req_mask;
        end
        if (abort_valid && abort_index == row) begin
          outstanding_reg[m] <= 0;
        end else begin
          outstanding_reg[m] <= outstanding_reg[m] + sent - read_answered - write_answered;
        end
        waiting_reg[m] <= waiting_reg[m] + attached - served;
      end
    end
    if (wt_valid) begin
      error_reg[wt_waiter] <= wt_error;
    end
  end

  request_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && req_take |-> (req_mask & asked_reg[req_mshr]) == '0)
  else
    $error(
        "ReadSectors of MSHR %0d asks sectors %h again", req_mshr, req_mask & asked_reg[req_mshr]
    );

  // A retiring row is checked against the counts at the ports
  logic [MSHRS-1:0] retire_waiting;
  logic [MSHRS-1:0] retire_outstanding;

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      retire_waiting[m] = retire_vector[m] && waiting_reg[m] != 0;
      retire_outstanding[m] = retire_vector[m] && outstanding_reg[m] > 0;
    end
  end

  retire_served :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> retire_waiting == '0)
  else $error("MSHR retires with waiters not served (%h)", retire_waiting);

  retire_answered :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> retire_outstanding == '0)
  else $error("MSHR retires with requests not answered (%h)", retire_outstanding);

  // Aborts since allocation, the MSHRs waiting on the link at the last
  // link_down, and the end of the walk that followed it. The walk is done two
  // cycles after its last visit, once that abort has reached every count.
  logic [MSHRS-1:0] aborted_reg;
  logic [MSHRS-1:0] owed_reg;
  logic [MSHRS-1:0] idle_reg;
  logic             walk_last_reg;
  logic             walk_counted_reg;
  logic             walk_done_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aborted_reg <= '0;
      owed_reg    <= '0;
      idle_reg    <= '0;
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        if (alloc_valid && alloc_index == `RK_MSHR_W'(m)) begin
          aborted_reg[m] <= 1'b0;
          owed_reg[m]    <= 1'b0;
        end else begin
          if (abort_valid && abort_index == `RK_MSHR_W'(m)) begin
            aborted_reg[m] <= 1'b1;
          end
          if (link_down) begin
            owed_reg[m] <= busy[m];
          end
        end
        idle_reg[m] <= valid[m] && waiting_reg[m] == 0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || link_down) begin
      walk_last_reg    <= 1'b0;
      walk_counted_reg <= 1'b0;
      walk_done_reg    <= 1'b0;
    end else begin
      walk_last_reg    <= walk_active && walk_index == `RK_MSHR_W'(MSHRS - 1);
      walk_counted_reg <= walk_last_reg;
      walk_done_reg    <= walk_done_reg || walk_counted_reg;
    end
  end

  abort_once :
  assert property (@(posedge clk) disable iff (!rst_n) abort_valid |-> !aborted_reg[abort_index])
  else $error("MSHR %0d aborted twice", abort_index);

  // MSHRs that waited on the link at some link_down since their allocation,
  // the only ones the walk may abort
  logic [MSHRS-1:0] stale_seen_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_seen_reg <= '0;
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        if (alloc_valid && alloc_index == `RK_MSHR_W'(m)) begin
          stale_seen_reg[m] <= 1'b0;
        end else if (link_down && busy[m]) begin
          stale_seen_reg[m] <= 1'b1;
        end
      end
    end
  end

  abort_only_owed :
  assert property (@(posedge clk) disable iff (!rst_n) abort_valid |-> stale_seen_reg[abort_index])
  else $error("MSHR %0d aborted without waiting on the link at a link_down", abort_index);

  answer_not_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) ans_valid |-> !aborted_reg[ans_mshr])
  else $error("answer to MSHR %0d after its abort", ans_mshr);

  error_not_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |-> !aborted_reg[err_mshr])
  else $error("ReadError for MSHR %0d after its abort", err_mshr);

  // Each answer on either port ends a request of its MSHR taken on REQ
  answer_of_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && ans_valid |-> outstanding_reg[ans_mshr] > 0)
  else $error("ReadData answer for MSHR %0d with no request unanswered", ans_mshr);

  error_of_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && err_valid |-> outstanding_reg[err_mshr] > int'(ans_valid && ans_mshr == err_mshr))
  else $error("ReadError for MSHR %0d with no request unanswered", err_mshr);

  done_not_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) wdone_valid |-> !aborted_reg[wdone_mshr])
  else $error("WriteDone for MSHR %0d after its abort", wdone_mshr);

  // After the walk no MSHR that waited on the link at link_down still does,
  // and one whose waiters have all been served retires
  logic [MSHRS-1:0] still_owed;
  logic [MSHRS-1:0] not_freed;

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      still_owed[m] = owed_reg[m] && (busy[m] || outstanding_reg[m] != 0);
      not_freed[m] = owed_reg[m] && valid[m] && idle_reg[m] && waiting_reg[m] == 0 &&
          !retire_vector[m];
    end
  end

  nothing_owed_after_walk :
  assert property (@(posedge clk) disable iff (!rst_n) walk_done_reg |-> still_owed == '0)
  else $error("MSHRs %h still wait on the link after the walk", still_owed);

  freed_after_walk :
  assert property (@(posedge clk) disable iff (!rst_n) walk_done_reg |-> not_freed == '0)
  else $error("MSHRs %h served but not retired after the walk", not_freed);

endmodule
