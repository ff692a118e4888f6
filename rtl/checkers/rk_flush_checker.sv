// Page flush hold of the GPU port
`include "rk_defs.vh"

module rk_flush_checker #(
    parameter SETTLE_W = 3,
    parameter [SETTLE_W-1:0] SETTLE_CYCLES = 5
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       flush_valid,
    input logic                       flush_ready,
    input logic [`RK_LINE_ADDR_W-1:0] flush_line,
    input logic                       flush_size,
    input logic                       flush_drained,
    input logic                       flush_release,
    input logic                       flush_active,
    input logic [`RK_LINE_ADDR_W-1:0] page_line,
    input logic                       page_big,
    input logic                       ar_take,
    input logic [`RK_LINE_ADDR_W-1:0] ar_line,
    input logic                       alloc_read,
    input logic [`RK_LINE_ADDR_W-1:0] alloc_line,
    input logic [      `RK_MSHRS-1:0] page_rows
);

  localparam PAGE_LINES_W = `RK_PAGE_OFFSET_W - `RK_LINE_OFFSET_W;
  localparam BIG_PAGE_LINES_W = `RK_PAGE_64K_OFFSET_W - `RK_LINE_OFFSET_W;

  function automatic logic on_page(input logic [`RK_LINE_ADDR_W-1:0] line);
    if (page_big) begin
      return (line >> BIG_PAGE_LINES_W) == (page_line >> BIG_PAGE_LINES_W);
    end
    return (line >> PAGE_LINES_W) == (page_line >> PAGE_LINES_W);
  endfunction

  logic [SETTLE_W:0] since_take_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_take_reg <= '0;
    end else if (flush_valid && flush_ready) begin
      since_take_reg <= '0;
    end else if (since_take_reg <= (SETTLE_W + 1)'(SETTLE_CYCLES)) begin
      since_take_reg <= since_take_reg + 1'b1;
    end
  end

  rk_valid_ready_checker #(
      .WIDTH(`RK_LINE_ADDR_W + 1)
  ) u_flush (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(flush_valid),
      .ready(flush_ready),
      .data ({flush_line, flush_size})
  );

  one_flush_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) flush_active |-> !flush_ready)
  else $error("flush port ready while a flush is active");

  read_of_page_held :
  assert property (@(posedge clk) disable iff (!rst_n) flush_active && ar_take |-> !on_page(
      ar_line
  ))
  else $error("read of line %h taken during the flush of page %h", ar_line, page_line);

  no_read_mshr_opened_after_settle :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_active && (since_take_reg > (SETTLE_W + 1)'(SETTLE_CYCLES)) && alloc_read |-> !on_page(
      alloc_line
  ))
  else
    $error(
        "read MSHR for line %h opened after the flush of page %h settled", alloc_line, page_line
    );

  drained_means_no_read_mshr :
  assert property (@(posedge clk) disable iff (!rst_n) flush_drained |-> page_rows == '0)
  else $error("m_flush_drained with a read MSHR of page %h still valid", page_line);

  drained_held_until_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && flush_drained && !flush_release |=> flush_drained)
  else $error("m_flush_drained fell before the release");

  release_after_drained :
  assert property (@(posedge clk) disable iff (!rst_n) flush_release |-> flush_drained)
  else $error("flush released before it drained");

endmodule
