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
    input logic [      `RK_MSHRS-1:0] page_rows,
    input logic [      `RK_MSHRS-1:0] marks,
    input logic                       attach,
    input logic [     `RK_MSHR_W-1:0] attach_index,
    input logic [`RK_LINE_ADDR_W-1:0] op_line,
    input logic                       wt_valid,
    input logic [   `RK_WAITER_W-1:0] wt_waiter,
    input logic                       wt_write,
    input logic                       wt_error,
    input logic                       srv_read_valid,
    input logic [   `RK_WAITER_W-1:0] srv_read_waiter
);

  localparam PAGE_LINES_W = `RK_PAGE_OFFSET_W - `RK_LINE_OFFSET_W;
  localparam BIG_PAGE_LINES_W = `RK_PAGE_64K_OFFSET_W - `RK_LINE_OFFSET_W;
  localparam int WAITERS = `RK_WAITERS;
  localparam int PIPE_DEPTH = 8;
  localparam int PIPE_W = $clog2(PIPE_DEPTH);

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

  // A mark closes its MSHR in the next cycle, so only a read already in
  // stage 3 in the mark's first cycle may still join it
  logic [`RK_MSHRS-1:0] marked_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marked_reg <= '0;
    end else begin
      marked_reg <= marks;
    end
  end

  no_join_after_mark :
  assert property (@(posedge clk) disable iff (!rst_n) attach |-> !marked_reg[attach_index])
  else $error("read joined MSHR %0d a cycle after its flush mark", attach_index);

  // Reads between AR and the waiter output, in order, and the line of every
  // read waiter not yet served
  logic [`RK_LINE_ADDR_W-1:0] pipe_line_reg   [PIPE_DEPTH];
  logic [         PIPE_W-1:0] pipe_head_reg;
  logic [           PIPE_W:0] pipe_count_reg;
  logic [`RK_LINE_ADDR_W-1:0] waiter_line_reg [   WAITERS];
  logic [        WAITERS-1:0] waiter_read_reg;
  logic [`RK_LINE_ADDR_W-1:0] op_line_reg;
  logic                       wt_read;
  logic                       pipe_on_page;
  logic                       waiter_on_page;

  assign wt_read = wt_valid && !wt_write;

  always_ff @(posedge clk) begin
    op_line_reg <= op_line;
    if (!rst_n) begin
      pipe_head_reg   <= '0;
      pipe_count_reg  <= '0;
      waiter_read_reg <= '0;
    end else begin
      if (ar_take) begin
        pipe_line_reg[PIPE_W'(pipe_head_reg+pipe_count_reg)] <= ar_line;
      end
      if (wt_read) begin
        pipe_head_reg <= pipe_head_reg + 1'b1;
      end
      pipe_count_reg <= pipe_count_reg + (PIPE_W + 1)'(ar_take) - (PIPE_W + 1)'(wt_read);
      if (srv_read_valid) begin
        waiter_read_reg[srv_read_waiter] <= 1'b0;
      end
      if (wt_valid) begin
        waiter_read_reg[wt_waiter] <= wt_read && !wt_error;
        waiter_line_reg[wt_waiter] <= op_line_reg;
      end
    end
  end

  always_comb begin
    pipe_on_page = 1'b0;
    for (int entry = 0; entry < PIPE_DEPTH; entry++) begin
      if ((PIPE_W + 1)'(entry) < pipe_count_reg && on_page(
              pipe_line_reg[PIPE_W'(pipe_head_reg+PIPE_W'(entry))]
          )) begin
        pipe_on_page = 1'b1;
      end
    end
    waiter_on_page = 1'b0;
    if (flush_drained) begin
      for (int waiter = 0; waiter < WAITERS; waiter++) begin
        if (waiter_read_reg[waiter] && on_page(waiter_line_reg[waiter])) begin
          waiter_on_page = 1'b1;
        end
      end
    end
  end

  read_pipe_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_count_reg <= (PIPE_W + 1)'(PIPE_DEPTH))
  else $error("more than %0d reads between AR and the waiter output", PIPE_DEPTH);

  drained_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_drained |-> !pipe_on_page && !waiter_on_page)
  else $error("m_flush_drained with a read of page %h not yet served", page_line);

  release_after_drained :
  assert property (@(posedge clk) disable iff (!rst_n) flush_release |-> flush_drained)
  else $error("flush released before it drained");

endmodule
