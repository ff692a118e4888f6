// Sector delivery and waiter slots seen at the coalescer's ports, bound into rk_coalescer
`include "rk_defs.vh"

module rk_coalescer_sector_checker #(
    parameter MSHRS = `RK_MSHRS,
    parameter WAITERS = `RK_WAITERS,
    localparam INDEX_W = $clog2(MSHRS),
    localparam WAITER_W = $clog2(WAITERS)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  req_valid,
    input logic                  req_ready,
    input logic [ `RK_TAG_W-1:0] req_tag,
    input logic [`RK_MASK_W-1:0] req_mask,
    input logic                  wt_valid,
    input logic [  WAITER_W-1:0] wt_waiter,
    input logic                  wt_write,
    input logic [   INDEX_W-1:0] wt_mshr,
    input logic [`RK_MASK_W-1:0] wt_sectors,
    input logic                  wt_error,
    input logic                  ans_valid,
    input logic [   INDEX_W-1:0] ans_mshr,
    input logic [`RK_MASK_W-1:0] ans_mask,
    input logic                  err_valid,
    input logic [   INDEX_W-1:0] err_mshr,
    input logic [`RK_MASK_W-1:0] err_mask,
    input logic                  srv_read_valid,
    input logic [  WAITER_W-1:0] srv_read_waiter,
    input logic                  srv_write_valid,
    input logic [  WAITER_W-1:0] srv_write_waiter,
    input logic                  abort_valid,
    input logic [   INDEX_W-1:0] abort_mshr,
    input logic [`RK_MASK_W-1:0] pending         [MSHRS],
    input logic                  link_down,
    input logic                  walk_active,
    input logic [   INDEX_W-1:0] walk_index
);

  localparam MASK_W = `RK_MASK_W;

  logic [INDEX_W-1:0] req_mshr;
  logic               req_take;

  assign req_mshr = req_tag[INDEX_W-1:0];
  assign req_take = req_valid && req_ready;

  wire unused_tag_ok = &{1'b0, req_tag[`RK_TAG_W-1:INDEX_W]};

  // Sectors asked and not yet answered, per MSHR. A ReadData and a ReadError
  // may answer one MSHR in the same cycle.
  logic [MASK_W-1:0] asked_reg[MSHRS];

  function automatic logic [MASK_W-1:0] answered(input logic [INDEX_W-1:0] mshr);
    return ((ans_valid && ans_mshr == mshr) ? ans_mask : '0) |
        ((err_valid && err_mshr == mshr) ? err_mask : '0);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int m = 0; m < MSHRS; m++) begin
        asked_reg[m] <= '0;
      end
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        automatic logic [MASK_W-1:0] added = (req_take && int'(req_mshr) == m) ? req_mask : '0;
        automatic logic [MASK_W-1:0] gone = answered(INDEX_W'(m));

        if (abort_valid && int'(abort_mshr) == m) begin
          asked_reg[m] <= '0;
        end else begin
          asked_reg[m] <= (asked_reg[m] & ~gone) | added;
        end
      end
    end
  end

  // Answers carry only sectors asked and not yet answered, and the two
  // ports never carry one sector of an MSHR in the same cycle
  logic [MASK_W-1:0] data_stray;
  logic [MASK_W-1:0] error_stray;
  logic [MASK_W-1:0] both_ports;

  assign data_stray = ans_valid ? (ans_mask & ~asked_reg[ans_mshr]) : '0;
  assign error_stray = err_valid ? (err_mask & ~asked_reg[err_mshr]) : '0;
  assign both_ports = (ans_valid && err_valid && ans_mshr == err_mshr) ? (ans_mask & err_mask) : '0;

  data_answer_asked :
  assert property (@(posedge clk) disable iff (!rst_n) data_stray == '0)
  else $error("ReadData answer of MSHR %0d carries sectors %h not asked", ans_mshr, data_stray);

  error_answer_asked :
  assert property (@(posedge clk) disable iff (!rst_n) error_stray == '0)
  else $error("ReadError of MSHR %0d carries sectors %h not asked", err_mshr, error_stray);

  answer_ports_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) both_ports == '0)
  else $error("sectors %h of MSHR %0d answered on both ports at once", both_ports, ans_mshr);

  // Followed read: the first good read attached while none is followed. An
  // abort of its MSHR fails it, and from then on it is not checked.
  logic                following_reg;
  logic                aborted_reg;
  logic                old_reg;
  logic [WAITER_W-1:0] follow_waiter_reg;
  logic [ INDEX_W-1:0] follow_mshr_reg;
  logic [  MASK_W-1:0] follow_need_reg;
  logic [  MASK_W-1:0] follow_got_reg;
  logic                follow_start;
  logic                follow_answer;
  logic [  MASK_W-1:0] follow_now;
  logic                follow_serve;
  logic [  MASK_W-1:0] missing;
  logic [  MASK_W-1:0] on_the_way;

  assign follow_start = !following_reg && wt_valid && !wt_write && !wt_error;
  assign follow_now = answered(follow_mshr_reg);
  assign follow_answer = following_reg && follow_now != '0;
  assign follow_serve = following_reg && srv_read_valid && srv_read_waiter == follow_waiter_reg;
  assign missing = follow_need_reg & ~follow_got_reg;

  always_comb begin
    on_the_way = pending[follow_mshr_reg] | asked_reg[follow_mshr_reg];
    if (req_valid && req_mshr == follow_mshr_reg) begin
      on_the_way = on_the_way | req_mask;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      following_reg <= 1'b0;
      aborted_reg   <= 1'b0;
    end else if (follow_start) begin
      following_reg     <= 1'b1;
      aborted_reg       <= 1'b0;
      old_reg           <= link_down;
      follow_waiter_reg <= wt_waiter;
      follow_mshr_reg   <= wt_mshr;
      follow_need_reg   <= wt_sectors;
      follow_got_reg    <= answered(wt_mshr) & wt_sectors;
    end else begin
      if (follow_answer) begin
        follow_got_reg <= follow_got_reg | (follow_now & follow_need_reg);
      end
      if (following_reg && abort_valid && abort_mshr == follow_mshr_reg) begin
        aborted_reg <= 1'b1;
      end
      if (link_down) begin
        old_reg <= 1'b1;
      end
      if (follow_serve) begin
        following_reg <= 1'b0;
      end
    end
  end

  sector_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      follow_answer && !aborted_reg |-> (follow_now & follow_got_reg & follow_need_reg) == '0)
  else
    $error(
        "sectors %h delivered twice to a waiter of MSHR %0d",
        follow_now & follow_got_reg & follow_need_reg,
        follow_mshr_reg
    );

  sector_on_the_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      following_reg && !aborted_reg |-> (missing & ~on_the_way) == '0)
  else
    $error(
        "sectors %h of a waiter of MSHR %0d are neither pending nor asked",
        missing & ~on_the_way,
        follow_mshr_reg
    );

  sector_before_serve :
  assert property (@(posedge clk) disable iff (!rst_n)
      follow_serve && !aborted_reg |-> missing == '0)
  else $error("waiter of MSHR %0d served without sectors %h", follow_mshr_reg, missing);

  // Once the walk is done, two cycles after its last visit, a followed read
  // that waited at link_down has an abort or every sector it needs. Only its
  // own sectors are judged, because an MSHR answered before link_down stays
  // open, and a read taken after the link is up again may add a follow-up.
  logic walk_last_reg;
  logic walk_counted_reg;
  logic walk_done_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || link_down) begin
      walk_last_reg    <= 1'b0;
      walk_counted_reg <= 1'b0;
      walk_done_reg    <= 1'b0;
    end else begin
      walk_last_reg    <= walk_active && walk_index == INDEX_W'(MSHRS - 1);
      walk_counted_reg <= walk_last_reg;
      walk_done_reg    <= walk_done_reg || walk_counted_reg;
    end
  end

  answered_after_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_done_reg && following_reg && old_reg |-> aborted_reg || missing == '0)
  else $error("waiter of MSHR %0d still lacks sectors %h after the walk", follow_mshr_reg, missing);

  // Waiter slots in use
  logic [WAITERS-1:0] busy_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= '0;
    end else begin
      if (srv_read_valid) begin
        busy_reg[srv_read_waiter] <= 1'b0;
      end
      if (srv_write_valid) begin
        busy_reg[srv_write_waiter] <= 1'b0;
      end
      if (wt_valid) begin
        busy_reg[wt_waiter] <= 1'b1;
      end
    end
  end

  waiter_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) wt_valid |-> !busy_reg[wt_waiter])
  else $error("waiter slot %0d handed out while in use", wt_waiter);

endmodule
