// Shift-register FIFO with the ports and behaviour of rk_fifo, for proofs
// of the units around it
`ifndef RK_FIFO_SHIFT_NAME
`define RK_FIFO_SHIFT_NAME rk_fifo_shift
`endif

module `RK_FIFO_SHIFT_NAME #(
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

  localparam COUNT_W = $clog2(DEPTH + 1);

  // Entry 0 is the head, and the entries in use are always the lowest ones
  reg     [  WIDTH-1:0] entry_reg                 [0:DEPTH-1];
  reg     [  DEPTH-1:0] used_reg;
  reg     [COUNT_W-1:0] used_count;

  wire                  push = s_valid && s_ready;
  wire                  pop = m_valid && m_ready;

  integer               entry;

  always @(*) begin
    used_count = {COUNT_W{1'b0}};
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      used_count = used_count + {{(COUNT_W - 1) {1'b0}}, used_reg[entry]};
    end
  end

  assign s_ready = !used_reg[DEPTH-1];
  assign m_valid = used_reg[0];
  assign m_data  = entry_reg[0];
  assign count   = used_count;

  // A push lands on the first free entry, one lower when a pop shifts
  always @(posedge clk) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (pop) begin
        if (entry < DEPTH - 1) begin
          entry_reg[entry] <= entry_reg[entry+1];
        end
        if (push && used_reg[entry] && (entry == DEPTH - 1 || !used_reg[entry+1])) begin
          entry_reg[entry] <= s_data;
        end
      end else if (push && !used_reg[entry] && (entry == 0 || used_reg[entry-1])) begin
        entry_reg[entry] <= s_data;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      used_reg <= {DEPTH{1'b0}};
    end else if (pop && !push) begin
      used_reg <= used_reg >> 1;
    end else if (push && !pop) begin
      used_reg <= {used_reg[DEPTH-2:0], 1'b1};
    end
  end

endmodule
