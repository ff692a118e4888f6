// Two RAM FIFOs that take up to two words a cycle and give back one
//
// Words go to the two banks in turn and are taken back in the same turn, so
// they leave in the order they came, the first word ahead of the second when
// both come in one cycle. The banks never differ by more than one word, so
// each holds half of DEPTH, which must be even. The head is a two-way mux of
// the banks' registered heads. s_ready is high while both banks have room,
// so a user that can fill the pair keeps its own bound on the count.
module rk_fifo_ram_pair #(
    parameter WIDTH = 16,
    parameter DEPTH = 1024
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       first_valid,
    input  wire [          WIDTH-1:0] first_data,
    input  wire                       second_valid,
    input  wire [          WIDTH-1:0] second_data,
    output wire                       s_ready,
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [          WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam integer BANK_DEPTH = DEPTH / 2;
  localparam BANK_COUNT_W = $clog2(BANK_DEPTH + 1);
  localparam COUNT_W = $clog2(DEPTH + 1);

  reg                       push_bank_reg;
  reg                       pop_bank_reg;
  wire                      second_bank;
  wire                      pop;
  wire [               1:0] bank_push;
  wire [       2*WIDTH-1:0] bank_data;
  wire [               1:0] bank_ready;
  wire [               1:0] bank_valid;
  wire [               1:0] bank_pop;
  wire [       2*WIDTH-1:0] bank_head;
  wire [2*BANK_COUNT_W-1:0] bank_count;

  // Bank turns
  assign second_bank = first_valid ? !push_bank_reg : push_bank_reg;
  assign bank_push[0] = (first_valid && !push_bank_reg) || (second_valid && !second_bank);
  assign bank_push[1] = (first_valid && push_bank_reg) || (second_valid && second_bank);
  assign bank_data[0+:WIDTH] = (first_valid && !push_bank_reg) ? first_data : second_data;
  assign bank_data[WIDTH+:WIDTH] = (first_valid && push_bank_reg) ? first_data : second_data;

  assign m_valid = bank_valid[pop_bank_reg];
  assign m_data = pop_bank_reg ? bank_head[WIDTH+:WIDTH] : bank_head[0+:WIDTH];
  assign pop = m_valid && m_ready;
  assign bank_pop = {pop && pop_bank_reg, pop && !pop_bank_reg};
  assign s_ready = &bank_ready;
  assign count = {{(COUNT_W - BANK_COUNT_W) {1'b0}}, bank_count[0+:BANK_COUNT_W]} +
      {{(COUNT_W - BANK_COUNT_W) {1'b0}}, bank_count[BANK_COUNT_W+:BANK_COUNT_W]};

  always @(posedge clk) begin
    if (!rst_n) begin
      push_bank_reg <= 1'b0;
      pop_bank_reg  <= 1'b0;
    end else begin
      push_bank_reg <= push_bank_reg ^ first_valid ^ second_valid;
      pop_bank_reg  <= pop_bank_reg ^ pop;
    end
  end

  rk_fifo_ram #(
      .WIDTH(WIDTH),
      .DEPTH(BANK_DEPTH)
  ) u_bank_0 (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(bank_push[0]),
      .s_ready(bank_ready[0]),
      .s_data (bank_data[0+:WIDTH]),
      .m_valid(bank_valid[0]),
      .m_ready(bank_pop[0]),
      .m_data (bank_head[0+:WIDTH]),
      .count  (bank_count[0+:BANK_COUNT_W])
  );

  rk_fifo_ram #(
      .WIDTH(WIDTH),
      .DEPTH(BANK_DEPTH)
  ) u_bank_1 (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(bank_push[1]),
      .s_ready(bank_ready[1]),
      .s_data (bank_data[WIDTH+:WIDTH]),
      .m_valid(bank_valid[1]),
      .m_ready(bank_pop[1]),
      .m_data (bank_head[WIDTH+:WIDTH]),
      .count  (bank_count[BANK_COUNT_W+:BANK_COUNT_W])
  );

endmodule
