// Flop FIFO with first-word fall-through
//
// The head entry drives m_data straight from the storage array, so a word
// written into an empty FIFO is offered on the next cycle. s_ready depends
// only on the registered count, never on m_ready.
module rk_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_valid,
    output wire                       s_ready,
    input  wire [          WIDTH-1:0] s_data,
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [          WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam POINTER_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [POINTER_WIDTH-1:0] LAST_ENTRY = LAST_INDEX[POINTER_WIDTH-1:0];
  localparam integer DEPTH_VALUE = DEPTH;
  localparam [COUNT_WIDTH-1:0] FULL_COUNT = DEPTH_VALUE[COUNT_WIDTH-1:0];

  reg  [        WIDTH-1:0] storage            [0:DEPTH-1];
  reg  [POINTER_WIDTH-1:0] write_pointer_reg;
  reg  [POINTER_WIDTH-1:0] write_pointer_next;
  reg  [POINTER_WIDTH-1:0] read_pointer_reg;
  reg  [POINTER_WIDTH-1:0] read_pointer_next;
  reg  [  COUNT_WIDTH-1:0] count_reg;
  reg  [  COUNT_WIDTH-1:0] count_next;
  wire                     push;
  wire                     pop;

  assign s_ready = (count_reg != FULL_COUNT);
  assign m_valid = (count_reg != {COUNT_WIDTH{1'b0}});
  assign m_data  = storage[read_pointer_reg];
  assign count   = count_reg;
  assign push    = s_valid && s_ready;
  assign pop     = m_valid && m_ready;

  // Pointers and count
  always @(*) begin
    write_pointer_next = write_pointer_reg;
    read_pointer_next  = read_pointer_reg;
    count_next         = count_reg;

    if (push) begin
      write_pointer_next = (write_pointer_reg == LAST_ENTRY) ? {POINTER_WIDTH{1'b0}} :
          write_pointer_reg + 1'b1;
    end
    if (pop) begin
      read_pointer_next = (read_pointer_reg == LAST_ENTRY) ? {POINTER_WIDTH{1'b0}} :
          read_pointer_reg + 1'b1;
    end
    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_reg <= {POINTER_WIDTH{1'b0}};
      read_pointer_reg  <= {POINTER_WIDTH{1'b0}};
      count_reg         <= {COUNT_WIDTH{1'b0}};
    end else begin
      write_pointer_reg <= write_pointer_next;
      read_pointer_reg  <= read_pointer_next;
      count_reg         <= count_next;
    end
  end

  // Storage
  always @(posedge clk) begin
    if (push) begin
      storage[write_pointer_reg] <= s_data;
    end
  end

endmodule
