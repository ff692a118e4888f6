// Write epochs seen at the coalescer's ports, bound into rk_coalescer
`include "rk_defs.vh"

module rk_coalescer_epoch_checker #(
    parameter  MSHRS   = `RK_MSHRS,
    localparam INDEX_W = $clog2(MSHRS)
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       req_valid,
    input logic [      `RK_TAG_W-1:0] req_tag,
    input logic                       wt_valid,
    input logic                       wt_write,
    input logic [        INDEX_W-1:0] wt_mshr,
    input logic                       wt_error,
    input logic                       wdone_valid,
    input logic [        INDEX_W-1:0] wdone_mshr,
    input logic                       abort_valid,
    input logic [        INDEX_W-1:0] abort_mshr,
    input logic                       alloc_valid,
    input logic [        INDEX_W-1:0] alloc_index,
    input logic                       alloc_write,
    input logic [`RK_LINE_ADDR_W-1:0] alloc_line,
    input logic [          MSHRS-1:0] valid,
    input logic [          MSHRS-1:0] write,
    input logic [`RK_LINE_ADDR_W-1:0] line       [MSHRS]
);

  logic [INDEX_W-1:0] req_mshr;

  assign req_mshr = req_tag[INDEX_W-1:0];

  wire                        unused_tag_ok = &{1'b0, req_tag[`RK_TAG_W-1:INDEX_W]};

  // Read MSHRs of a line that are valid when a write of the line reaches the
  // waiter output were opened before it. A read MSHR allocated later waits
  // only for the newest write of its line, because the host performs one
  // line's writes in AW order.
  logic [`RK_LINE_ADDR_W-1:0] wt_line_reg;
  logic [          MSHRS-1:0] before_write_reg;
  logic [          MSHRS-1:0] newest_reg;
  logic [          MSHRS-1:0] behind_reg                                            [MSHRS];
  logic [          MSHRS-1:0] newest_open;
  logic                       write_op;

  assign write_op = wt_valid && wt_write && !wt_error;

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      newest_open[m] = newest_reg[m] && line[m] == alloc_line &&
          !(wdone_valid && int'(wdone_mshr) == m) && !(abort_valid && int'(abort_mshr) == m);
    end
  end

  always_ff @(posedge clk) begin
    wt_line_reg <= alloc_line;
    if (!rst_n) begin
      before_write_reg <= '0;
      newest_reg       <= '0;
      for (int m = 0; m < MSHRS; m++) begin
        behind_reg[m] <= '0;
      end
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        if (alloc_valid && int'(alloc_index) == m) begin
          before_write_reg[m] <= 1'b0;
          newest_reg[m]       <= alloc_write;
          behind_reg[m]       <= alloc_write ? '0 : newest_open;
        end else begin
          if (write_op && valid[m] && !write[m] && line[m] == wt_line_reg) begin
            before_write_reg[m] <= 1'b1;
          end
          if ((alloc_valid && alloc_write && line[m] == alloc_line) ||
              (wdone_valid && int'(wdone_mshr) == m) || (abort_valid && int'(abort_mshr) == m)) begin
            newest_reg[m] <= 1'b0;
          end
          if (wdone_valid) begin
            behind_reg[m][wdone_mshr] <= 1'b0;
          end
          if (abort_valid) begin
            behind_reg[m][abort_mshr] <= 1'b0;
          end
        end
      end
    end
  end

  read_not_behind_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      wt_valid && !wt_write && !wt_error |-> !before_write_reg[wt_mshr])
  else $error("read joined MSHR %0d, opened before a write of its line", wt_mshr);

  read_after_write_done :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> behind_reg[req_mshr] == '0)
  else
    $error(
        "ReadSectors of MSHR %0d before the WriteDone of write MSHR(s) %h",
        req_mshr,
        behind_reg[req_mshr]
    );

endmodule
