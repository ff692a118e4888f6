// MSHR table invariants, bound into rk_mshr_table
`include "rk_defs.vh"

module rk_mshr_table_checker #(
    parameter MSHRS = `RK_MSHRS,
    parameter WAITERS = `RK_WAITERS,
    localparam INDEX_W = $clog2(MSHRS),
    localparam WAITER_W = $clog2(WAITERS)
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [            MSHRS-1:0] valid,
    input logic [            MSHRS-1:0] open,
    input logic [            MSHRS-1:0] stale,
    input logic [            MSHRS-1:0] write,
    input logic [            MSHRS-1:0] latest,
    input logic [            MSHRS-1:0] done,
    input logic [  `RK_LINE_ADDR_W-1:0] line             [MSHRS],
    input logic [       `RK_MASK_W-1:0] pending          [MSHRS],
    input logic [           WAITER_W:0] waiters          [MSHRS],
    input logic [`RK_OUTSTANDING_W-1:0] outstanding      [MSHRS],
    input logic                         alloc_valid,
    input logic [          INDEX_W-1:0] alloc_index,
    input logic                         alloc_write,
    input logic [  `RK_LINE_ADDR_W-1:0] alloc_line,
    input logic                         alloc_held,
    input logic [          INDEX_W-1:0] alloc_hold_index,
    input logic                         attach_valid,
    input logic [          INDEX_W-1:0] attach_index,
    input logic                         close_valid,
    input logic [          INDEX_W-1:0] close_index,
    input logic                         unlatest_valid,
    input logic [          INDEX_W-1:0] unlatest_index,
    input logic [            MSHRS-1:0] issue_ready,
    input logic                         issue_valid,
    input logic [          INDEX_W-1:0] issue_index,
    input logic                         send_valid,
    input logic [          INDEX_W-1:0] send_index,
    input logic                         answer_valid,
    input logic [          INDEX_W-1:0] answer_index,
    input logic [       `RK_MASK_W-1:0] answer_mask,
    input logic                         error_valid,
    input logic [          INDEX_W-1:0] error_index,
    input logic [       `RK_MASK_W-1:0] error_mask,
    input logic                         done_valid,
    input logic [          INDEX_W-1:0] done_index,
    input logic                         serve_read_valid,
    input logic [          INDEX_W-1:0] serve_read_index,
    input logic                         serve_write_valid,
    input logic [          INDEX_W-1:0] serve_write_index,
    input logic                         abort_valid,
    input logic [          INDEX_W-1:0] walk_index
);

  localparam [`RK_OUTSTANDING_W-1:0] MAX_REQUESTS = `RK_SECTORS;

  logic                       opened_reg;
  logic [        INDEX_W-1:0] opened_index_reg;
  logic [`RK_LINE_ADDR_W-1:0] opened_line_reg;
  logic                       duplicate;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      opened_reg <= 1'b0;
    end else begin
      opened_reg <= alloc_valid && !alloc_write;
    end
    opened_index_reg <= alloc_index;
    opened_line_reg  <= alloc_line;
  end

  always_comb begin
    duplicate = 1'b0;
    for (int entry = 0; entry < MSHRS; entry++) begin
      if (entry != int'(opened_index_reg) && valid[entry] && open[entry] &&
          line[entry] == opened_line_reg) begin
        duplicate = 1'b1;
      end
    end
  end

  // Write epoch: the latest write of the line that is not done
  logic [MSHRS-1:0] epoch_write;

  always_comb begin
    for (int entry = 0; entry < MSHRS; entry++) begin
      epoch_write[entry] = valid[entry] && write[entry] && latest[entry] && !done[entry] &&
          line[entry] == alloc_line && !(done_valid && int'(done_index) == entry) &&
          !(abort_valid && int'(walk_index) == entry);
    end
  end

  // Rows of the line that a write allocation must close or demote
  logic [MSHRS-1:0] unclosed_read;
  logic [MSHRS-1:0] latest_left;

  always_comb begin
    for (int entry = 0; entry < MSHRS; entry++) begin
      unclosed_read[entry] = valid[entry] && open[entry] && !write[entry] &&
          line[entry] == alloc_line && !(close_valid && int'(close_index) == entry) &&
          !(abort_valid && int'(walk_index) == entry);
      latest_left[entry] = valid[entry] && latest[entry] && line[entry] == alloc_line &&
          !(unlatest_valid && int'(unlatest_index) == entry);
    end
  end

  // Reads opened before a write of their line, and reads held behind one
  logic [  MSHRS-1:0] before_write_reg;
  logic [  MSHRS-1:0] behind_write_reg;
  logic [INDEX_W-1:0] behind_index_reg [MSHRS];

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < MSHRS; entry++) begin
      if (!rst_n) begin
        before_write_reg[entry] <= 1'b0;
        behind_write_reg[entry] <= 1'b0;
      end else if (alloc_valid && int'(alloc_index) == entry) begin
        before_write_reg[entry] <= 1'b0;
        behind_write_reg[entry] <= !alloc_write && epoch_write != '0;
        behind_index_reg[entry] <= alloc_hold_index;
      end else begin
        if (alloc_valid && alloc_write && valid[entry] && !write[entry] &&
            line[entry] == alloc_line) begin
          before_write_reg[entry] <= 1'b1;
        end
        if ((done_valid && done_index == behind_index_reg[entry]) ||
            (abort_valid && walk_index == behind_index_reg[entry])) begin
          behind_write_reg[entry] <= 1'b0;
        end
      end
    end
  end

  // Sectors asked by each MSHR's ReadSectors and answered on either port since
  // it was allocated
  logic [`RK_MASK_W-1:0] issued_reg  [MSHRS];
  logic [`RK_MASK_W-1:0] answered_reg[MSHRS];

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < MSHRS; entry++) begin
      if (!rst_n || (alloc_valid && int'(alloc_index) == entry)) begin
        issued_reg[entry]   <= '0;
        answered_reg[entry] <= '0;
      end else begin
        if (issue_valid && int'(issue_index) == entry) begin
          issued_reg[entry] <= issued_reg[entry] | pending[entry];
        end
        answered_reg[entry] <= answered_reg[entry] |
            ((answer_valid && int'(answer_index) == entry && !write[entry]) ? answer_mask : '0) |
            ((error_valid && int'(error_index) == entry && !write[entry]) ? error_mask : '0);
      end
    end
  end

  // Sectors asked again, and sectors answered that are not outstanding
  logic [`RK_MASK_W-1:0] overlap;
  logic [`RK_MASK_W-1:0] unexpected;
  logic [`RK_MASK_W-1:0] error_unexpected;
  logic [`RK_MASK_W-1:0] both_answered;
  logic                  same_row;

  assign overlap = pending[issue_index] & issued_reg[issue_index];
  assign unexpected = answer_mask & ~(issued_reg[answer_index] & ~answered_reg[answer_index]);
  assign error_unexpected = error_mask & ~(issued_reg[error_index] & ~answered_reg[error_index]);
  assign same_row = answer_valid && error_valid && answer_index == error_index;
  assign both_answered = same_row ? (answer_mask & error_mask) : '0;

  alloc_or_attach :
  assert property (@(posedge clk) disable iff (!rst_n) !(alloc_valid && attach_valid))
  else $error("MSHR %0d allocated while a waiter attaches", alloc_index);

  one_open_read_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) opened_reg |-> !duplicate)
  else $error("two open read MSHRs for line %h", opened_line_reg);

  alloc_only_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid |-> !valid[alloc_index] && outstanding[alloc_index] == '0)
  else $error("MSHR %0d reused while busy", alloc_index);

  attach_only_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      attach_valid |-> valid[attach_index] && open[attach_index] && waiters[attach_index] != 0 &&
          waiters[attach_index] < WAITERS)
  else $error("waiter attached to MSHR %0d, which is not open", attach_index);

  // The coalescer drives the stage 3 line on alloc_line in every cycle
  attach_own_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      attach_valid |-> line[attach_index] == alloc_line)
  else $error("waiter of line %h attached to MSHR %0d of another line", alloc_line, attach_index);

  write_closes_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && alloc_write |-> unclosed_read == '0)
  else $error("write of line %h leaves an older read MSHR open", alloc_line);

  write_demotes_latest :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && alloc_write |-> latest_left == '0)
  else $error("write of line %h leaves an older write latest", alloc_line);

  // Write epochs
  older_read_closed :
  assert property (@(posedge clk) disable iff (!rst_n) (before_write_reg & valid & open) == '0)
  else $error("read MSHR opened before a write of its line is still open");

  held_read_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (behind_write_reg & ~stale & issue_ready) == '0)
  else $error("read MSHR ready to issue before the write it follows is done");

  held_on_own_line_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && !alloc_write && alloc_held |-> epoch_write[alloc_hold_index])
  else $error("read of line %h held on MSHR %0d, not its write", alloc_line, alloc_hold_index);

  read_after_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && !alloc_write && epoch_write != '0 |-> alloc_held)
  else $error("read of line %h allocated unheld while a write of the line is pending", alloc_line);

  // Outstanding ReadSectors of one MSHR ask disjoint sectors
  requests_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> overlap == '0)
  else $error("MSHR %0d asks sectors %h again", $sampled(issue_index), $sampled(overlap));

  answers_asked_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_valid && !write[answer_index] |-> unexpected == '0)
  else $error("MSHR %0d answered sectors %h not outstanding", answer_index, $sampled(unexpected));

  errors_asked_once :
  assert property (@(posedge clk) disable iff (!rst_n) error_valid |-> error_unexpected == '0)
  else
    $error("MSHR %0d failed sectors %h not outstanding", error_index, $sampled(error_unexpected));

  // A ReadData and a ReadError of one MSHR in one cycle answer two requests,
  // whose sectors never overlap
  answers_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) both_answered == '0)
  else $error("MSHR %0d answered sectors %h on both ports", answer_index, $sampled(both_answered));

  read_waiters_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      serve_read_valid |-> valid[serve_read_index] && !write[serve_read_index] &&
      waiters[serve_read_index] != 0)
  else $error("waiter count of read MSHR %0d underflows", serve_read_index);

  write_waiters_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      serve_write_valid |-> valid[serve_write_index] && write[serve_write_index] &&
      waiters[serve_write_index] != 0)
  else $error("waiter count of write MSHR %0d underflows", serve_write_index);

  // The row takes one serve a cycle
  serves_on_different_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      serve_read_valid && serve_write_valid |-> serve_read_index != serve_write_index)
  else $error("a read and a write serve of MSHR %0d in one cycle", serve_read_index);

  answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_valid |-> valid[answer_index] && outstanding[answer_index] != '0)
  else $error("answer for MSHR %0d with nothing outstanding", answer_index);

  error_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      error_valid |-> valid[error_index] && !write[error_index] && outstanding[error_index] != '0)
  else $error("ReadError for MSHR %0d with no ReadSectors outstanding", error_index);

  two_answers_expected :
  assert property (@(posedge clk) disable iff (!rst_n) same_row |-> outstanding[answer_index] > 1)
  else $error("two answers for MSHR %0d with one request outstanding", answer_index);

  done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> valid[done_index] && write[done_index] && outstanding[done_index] != '0)
  else $error("WriteDone for MSHR %0d with no WriteSectors outstanding", done_index);

  issue_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> pending[issue_index] != '0)
  else $error("MSHR %0d issues a request with no sector", issue_index);

  send_only_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_valid |-> valid[send_index] && write[send_index] && outstanding[send_index] < MAX_REQUESTS)
  else $error("WriteSectors for MSHR %0d, which is not a write", send_index);

  requests_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid |-> valid[issue_index] && outstanding[issue_index] < MAX_REQUESTS)
  else $error("MSHR %0d issues a ninth request", issue_index);

  // Link-down marks
  stale_never_issued :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> !stale[issue_index])
  else $error("MSHR %0d issues a request after the link went down", issue_index);

  stale_never_attached :
  assert property (@(posedge clk) disable iff (!rst_n) attach_valid |-> !stale[attach_index])
  else $error("waiter attached to MSHR %0d after the link went down", attach_index);

  abort_only_stale :
  assert property (@(posedge clk) disable iff (!rst_n) abort_valid |-> stale[walk_index])
  else $error("abort of MSHR %0d, which was not waiting on the link at link down", walk_index);

endmodule
