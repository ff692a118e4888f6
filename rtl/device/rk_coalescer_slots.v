// MSHR and waiter-slot allocation of the request coalescer
//
// We find the next free MSHR one cycle ahead of stage 3, so an allocation
// never waits on a search of the valid vector. Waiter slots come from a count
// of fresh slots after reset and then from a queue of slots the distributor
// has served. The free counts that gate the intake follow allocations at
// once and retirements three cycles late.
`include "rk_defs.vh"

module rk_coalescer_slots (
    input wire clk,
    input wire rst_n,

    // MSHR table
    input wire [`RK_MSHRS-1:0] valid_vector,
    input wire [`RK_MSHRS-1:0] retire_vector,

    // Stage 3
    input wire alloc,
    input wire c_valid,
    input wire c_fail,

    // Service from the distributor
    input wire                    srv_valid,
    input wire [`RK_WAITER_W-1:0] srv_waiter,
    input wire [  `RK_MSHR_W-1:0] srv_mshr,

    output wire [  `RK_MSHR_W-1:0] alloc_index,
    output wire [`RK_WAITER_W-1:0] waiter_slot,
    output wire                    serve_valid,
    output wire [  `RK_MSHR_W-1:0] serve_index,
    output wire [    `RK_MSHR_W:0] mshr_free,
    output wire [  `RK_WAITER_W:0] waiter_free
);

  localparam MSHRS = `RK_MSHRS;
  localparam INDEX_W = `RK_MSHR_W;
  localparam WAITERS = `RK_WAITERS;
  localparam WAITER_W = `RK_WAITER_W;
  localparam MSHR_COUNT_W = INDEX_W + 1;
  localparam WAITER_COUNT_W = WAITER_W + 1;
  localparam GROUPS = 16;
  localparam GROUP_SIZE = MSHRS / GROUPS;
  localparam GROUP_COUNT_W = 5;
  localparam [MSHR_COUNT_W-1:0] ALL_MSHRS = MSHRS;
  localparam [WAITER_COUNT_W-1:0] ALL_WAITERS = WAITERS;

  // Lowest set bit of an MSHR vector
  function [INDEX_W-1:0] lowest_index(input [MSHRS-1:0] vector);
    integer entry;
    begin
      lowest_index = {INDEX_W{1'b0}};
      for (entry = MSHRS - 1; entry >= 0; entry = entry - 1) begin
        if (vector[entry]) begin
          lowest_index = entry[INDEX_W-1:0];
        end
      end
    end
  endfunction

  function [GROUP_COUNT_W-1:0] popcount_group(input [GROUP_SIZE-1:0] bits);
    integer bit_index;
    begin
      popcount_group = {GROUP_COUNT_W{1'b0}};
      for (bit_index = 0; bit_index < GROUP_SIZE; bit_index = bit_index + 1) begin
        popcount_group = popcount_group + {{(GROUP_COUNT_W - 1) {1'b0}}, bits[bit_index]};
      end
    end
  endfunction

  // Free MSHR, found one cycle ahead
  reg                alloc_valid_reg;
  reg  [INDEX_W-1:0] alloc_index_reg;
  reg  [  MSHRS-1:0] alloc_exclude;
  wire [  MSHRS-1:0] free_candidates;
  wire               alloc_refill;

  always @(*) begin
    alloc_exclude = {MSHRS{1'b0}};
    alloc_exclude[alloc_index_reg] = alloc_valid_reg;
  end

  assign free_candidates = ~valid_vector & ~alloc_exclude;
  assign alloc_refill = !alloc_valid_reg || alloc;

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_valid_reg <= 1'b0;
      alloc_index_reg <= {INDEX_W{1'b0}};
    end else if (alloc_refill) begin
      alloc_valid_reg <= (free_candidates != {MSHRS{1'b0}});
      alloc_index_reg <= lowest_index(free_candidates);
    end
  end

  // Waiter slots: fresh slots after reset, then the free queue
  reg  [WAITER_COUNT_W-1:0] fresh_reg;
  wire                      fresh_left;
  wire                      free_m_valid;
  wire [      WAITER_W-1:0] free_m_data;
  wire                      free_s_ready;
  wire [WAITER_COUNT_W-1:0] free_count;
  wire                      take_waiter;

  assign fresh_left  = !fresh_reg[WAITER_W];
  assign take_waiter = c_valid;
  assign waiter_slot = fresh_left ? fresh_reg[WAITER_W-1:0] : free_m_data;

  rk_fifo_ram #(
      .WIDTH(WAITER_W),
      .DEPTH(WAITERS)
  ) u_waiter_free (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(srv_valid),
      .s_ready(free_s_ready),
      .s_data (srv_waiter),
      .m_valid(free_m_valid),
      .m_ready(take_waiter && !fresh_left),
      .m_data (free_m_data),
      .count  (free_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_reg <= {WAITER_COUNT_W{1'b0}};
    end else if (take_waiter && fresh_left) begin
      fresh_reg <= fresh_reg + 1'b1;
    end
  end

  // Waiters with an MSHR, looked up when served
  wire attached_data;
  reg serve_valid_reg;
  reg [INDEX_W-1:0] serve_index_reg;

  rk_ram_1r1w #(
      .WIDTH(1),
      .DEPTH(WAITERS)
  ) u_attached (
      .clk    (clk),
      .wr_en  (take_waiter),
      .wr_addr(waiter_slot),
      .wr_data(!c_fail),
      .rd_en  (srv_valid),
      .rd_addr(srv_waiter),
      .rd_data(attached_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      serve_valid_reg <= 1'b0;
    end else begin
      serve_valid_reg <= srv_valid;
    end
  end

  always @(posedge clk) begin
    serve_index_reg <= srv_mshr;
  end

  // Free counts; retirements are counted three cycles late, which only
  // makes the intake more careful
  reg [MSHR_COUNT_W-1:0] mshr_free_reg;
  reg [WAITER_COUNT_W-1:0] waiter_free_reg;
  reg [MSHRS-1:0] retired_reg;
  reg [GROUP_COUNT_W-1:0] group_count_reg[0:GROUPS-1];
  reg [MSHR_COUNT_W-1:0] retired_count_reg;
  reg [MSHR_COUNT_W-1:0] retired_sum;

  integer group;

  always @(*) begin
    retired_sum = {MSHR_COUNT_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      retired_sum = retired_sum + {{(MSHR_COUNT_W - GROUP_COUNT_W) {1'b0}}, group_count_reg[group]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      retired_reg       <= {MSHRS{1'b0}};
      retired_count_reg <= {MSHR_COUNT_W{1'b0}};
      for (group = 0; group < GROUPS; group = group + 1) begin
        group_count_reg[group] <= {GROUP_COUNT_W{1'b0}};
      end
    end else begin
      retired_reg       <= retire_vector;
      retired_count_reg <= retired_sum;
      for (group = 0; group < GROUPS; group = group + 1) begin
        group_count_reg[group] <= popcount_group(retired_reg[GROUP_SIZE*group+:GROUP_SIZE]);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mshr_free_reg   <= ALL_MSHRS;
      waiter_free_reg <= ALL_WAITERS;
    end else begin
      mshr_free_reg <= mshr_free_reg + retired_count_reg -
          {{(MSHR_COUNT_W - 1) {1'b0}}, alloc && c_valid};
      waiter_free_reg <= waiter_free_reg + {{(WAITER_COUNT_W - 1) {1'b0}}, srv_valid} -
          {{(WAITER_COUNT_W - 1) {1'b0}}, take_waiter};
    end
  end

  assign alloc_index = alloc_index_reg;
  assign serve_valid = serve_valid_reg && attached_data;
  assign serve_index = serve_index_reg;
  assign mshr_free   = mshr_free_reg;
  assign waiter_free = waiter_free_reg;

  wire unused_ok = &{1'b0, free_m_valid, free_s_ready, free_count};

endmodule
