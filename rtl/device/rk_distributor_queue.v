// Small flop FIFO that takes up to two words per cycle
//
// The first word is placed ahead of the second when both arrive together. The
// head is read straight from the storage. There is no s_ready, so every user
// keeps its own bound on the count, and the checker asserts it. DEPTH must
// be a power of two because the pointers wrap freely.
module rk_distributor_queue #(
    parameter WIDTH = 16,
    parameter DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       first_valid,
    input  wire [          WIDTH-1:0] first_data,
    input  wire                       second_valid,
    input  wire [          WIDTH-1:0] second_data,
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [          WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam POINTER_WIDTH = $clog2(DEPTH);
  localparam COUNT_WIDTH = $clog2(DEPTH + 1);

  reg  [        WIDTH-1:0] storage           [0:DEPTH-1];
  reg  [POINTER_WIDTH-1:0] write_pointer_reg;
  reg  [POINTER_WIDTH-1:0] read_pointer_reg;
  reg  [  COUNT_WIDTH-1:0] count_reg;
  wire                     pop;
  wire [POINTER_WIDTH-1:0] second_pointer;
  wire [  COUNT_WIDTH-1:0] pushes;

  assign m_valid = (count_reg != {COUNT_WIDTH{1'b0}});
  assign m_data = storage[read_pointer_reg];
  assign count = count_reg;
  assign pop = m_valid && m_ready;

  // The second word lands one place later only when the first is also pushed
  assign second_pointer = first_valid ? write_pointer_reg + 1'b1 : write_pointer_reg;
  assign pushes = {{(COUNT_WIDTH - 1) {1'b0}}, first_valid} +
      {{(COUNT_WIDTH - 1) {1'b0}}, second_valid};

  always @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_reg <= {POINTER_WIDTH{1'b0}};
      read_pointer_reg  <= {POINTER_WIDTH{1'b0}};
      count_reg         <= {COUNT_WIDTH{1'b0}};
    end else begin
      write_pointer_reg <= write_pointer_reg + pushes[POINTER_WIDTH-1:0];
      read_pointer_reg  <= read_pointer_reg + {{(POINTER_WIDTH - 1) {1'b0}}, pop};
      count_reg         <= count_reg + pushes - {{(COUNT_WIDTH - 1) {1'b0}}, pop};
    end
  end

  // Storage
  always @(posedge clk) begin
    if (first_valid) begin
      storage[write_pointer_reg] <= first_data;
    end
    if (second_valid) begin
      storage[second_pointer] <= second_data;
    end
  end

endmodule
