// MSHR and waiter-slot allocation of the request coalescer
//
// Free MSHRs come from a free list, so no cycle searches the valid vector.
// After reset the list is a counter that gives MSHRs 0 to 255 in turn, and
// after that a FIFO of retired MSHRs, which two round-robin picks over groups
// of 16 fill with up to two retirements a cycle. Waiter slots come from a
// count of fresh slots and then from a queue of slots the distributor has
// served, which takes a served read and a served write in one cycle.
`include "rk_defs.vh"

module rk_coalescer_slots #(
    parameter MSHRS   = `RK_MSHRS,
    parameter WAITERS = `RK_WAITERS,
    parameter GROUPS  = 16
) (
    input wire clk,
    input wire rst_n,

    // MSHR table
    input wire [MSHRS-1:0] valid_vector,
    input wire [MSHRS-1:0] retire_vector,

    // Stage 3
    input wire alloc,
    input wire c_valid,
    input wire c_fail,

    // Service from the distributor
    input wire                       srv_read_valid,
    input wire [$clog2(WAITERS)-1:0] srv_read_waiter,
    input wire [  $clog2(MSHRS)-1:0] srv_read_mshr,
    input wire                       srv_write_valid,
    input wire [$clog2(WAITERS)-1:0] srv_write_waiter,
    input wire [  $clog2(MSHRS)-1:0] srv_write_mshr,

    output wire [  $clog2(MSHRS)-1:0] alloc_index,
    output wire [$clog2(WAITERS)-1:0] waiter_slot,
    output wire                       serve_read_valid,
    output wire [  $clog2(MSHRS)-1:0] serve_read_index,
    output wire                       serve_write_valid,
    output wire [  $clog2(MSHRS)-1:0] serve_write_index,
    output wire [    $clog2(MSHRS):0] mshr_free,
    output wire [  $clog2(WAITERS):0] waiter_free
);

  localparam INDEX_W = $clog2(MSHRS);
  localparam WAITER_W = $clog2(WAITERS);
  localparam MSHR_COUNT_W = INDEX_W + 1;
  localparam WAITER_COUNT_W = WAITER_W + 1;
  localparam GROUP_W = $clog2(GROUPS);
  localparam GROUP_SIZE = MSHRS / GROUPS;
  localparam MEMBER_W = INDEX_W - GROUP_W;
  localparam [MSHR_COUNT_W-1:0] ALL_MSHRS = MSHRS;
  localparam [WAITER_COUNT_W-1:0] ALL_WAITERS = WAITERS;

  // Lowest set bit of a group, as its position in the group
  function [MEMBER_W-1:0] lowest_member(input [GROUP_SIZE-1:0] bits);
    integer member;
    begin
      lowest_member = {MEMBER_W{1'b0}};
      for (member = GROUP_SIZE - 1; member >= 0; member = member - 1) begin
        if (bits[member]) begin
          lowest_member = member[MEMBER_W-1:0];
        end
      end
    end
  endfunction

  // Retired MSHRs on their way to the free list
  reg  [   MSHRS-1:0] retired_reg;
  reg  [   MSHRS-1:0] drained;
  reg  [  GROUPS-1:0] group_valid_reg;
  reg  [MEMBER_W-1:0] group_member_reg[0:GROUPS-1];
  reg  [  GROUPS-1:0] group_load;
  wire [  GROUPS-1:0] first_grant;
  wire [  GROUPS-1:0] second_grant;

  integer group;

  always @(*) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_load[group] = !group_valid_reg[group] || first_grant[group] || second_grant[group];
      drained[GROUP_SIZE*group+:GROUP_SIZE] = {GROUP_SIZE{group_load[group]}} &
          retired_reg[GROUP_SIZE*group+:GROUP_SIZE] &
          (~retired_reg[GROUP_SIZE*group+:GROUP_SIZE] + 1'b1);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      retired_reg     <= {MSHRS{1'b0}};
      group_valid_reg <= {GROUPS{1'b0}};
    end else begin
      retired_reg <= (retired_reg & ~drained) | retire_vector;
      for (group = 0; group < GROUPS; group = group + 1) begin
        if (group_load[group]) begin
          group_valid_reg[group] <= |retired_reg[GROUP_SIZE*group+:GROUP_SIZE];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      if (group_load[group]) begin
        group_member_reg[group] <= lowest_member(retired_reg[GROUP_SIZE*group+:GROUP_SIZE]);
      end
    end
  end

  // Two groups a cycle into the free list
  //
  // With a read and a write served every cycle, MSHRs retire up to two a
  // cycle in steady traffic. The second pick takes the groups the first one
  // left, so the two never name one MSHR.
  reg                push_first_valid_reg;
  reg [ INDEX_W-1:0] push_first_index_reg;
  reg                push_second_valid_reg;
  reg [ INDEX_W-1:0] push_second_index_reg;
  reg [ GROUP_W-1:0] first_group;
  reg [MEMBER_W-1:0] first_member;
  reg [ GROUP_W-1:0] second_group;
  reg [MEMBER_W-1:0] second_member;

  rk_arb_rr #(
      .N(GROUPS)
  ) u_first_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(group_valid_reg),
      .advance(1'b1),
      .grant  (first_grant)
  );

  rk_arb_rr #(
      .N(GROUPS)
  ) u_second_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(group_valid_reg & ~first_grant),
      .advance(1'b1),
      .grant  (second_grant)
  );

  always @(*) begin
    first_group   = {GROUP_W{1'b0}};
    first_member  = {MEMBER_W{1'b0}};
    second_group  = {GROUP_W{1'b0}};
    second_member = {MEMBER_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      first_group   = first_group | ({GROUP_W{first_grant[group]}} & group[GROUP_W-1:0]);
      first_member  = first_member | ({MEMBER_W{first_grant[group]}} & group_member_reg[group]);
      second_group  = second_group | ({GROUP_W{second_grant[group]}} & group[GROUP_W-1:0]);
      second_member = second_member | ({MEMBER_W{second_grant[group]}} & group_member_reg[group]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      push_first_valid_reg  <= 1'b0;
      push_second_valid_reg <= 1'b0;
    end else begin
      push_first_valid_reg  <= |group_valid_reg;
      push_second_valid_reg <= |second_grant;
    end
  end

  always @(posedge clk) begin
    push_first_index_reg  <= {first_group, first_member};
    push_second_index_reg <= {second_group, second_member};
  end

  // Free list: fresh MSHRs after reset, then the FIFO
  reg  [MSHR_COUNT_W-1:0] mshr_fresh_reg;
  wire                    mshr_fresh_left;
  wire                    list_take;
  wire                    list_ready;
  wire                    list_valid;
  wire [     INDEX_W-1:0] list_data;
  wire [MSHR_COUNT_W-1:0] list_count;
  wire                    incoming_valid;
  wire [     INDEX_W-1:0] incoming_index;

  assign mshr_fresh_left = !mshr_fresh_reg[INDEX_W];

  // The list never overflows, since it holds only free MSHRs. Its s_ready
  // drops a word early (one bank full) and is not used.
  rk_fifo_ram_pair #(
      .WIDTH(INDEX_W),
      .DEPTH(MSHRS)
  ) u_mshr_list (
      .clk         (clk),
      .rst_n       (rst_n),
      .first_valid (push_first_valid_reg),
      .first_data  (push_first_index_reg),
      .second_valid(push_second_valid_reg),
      .second_data (push_second_index_reg),
      .s_ready     (list_ready),
      .m_valid     (list_valid),
      .m_ready     (list_take),
      .m_data      (list_data),
      .count       (list_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      mshr_fresh_reg <= {MSHR_COUNT_W{1'b0}};
    end else if (incoming_valid && mshr_fresh_left) begin
      mshr_fresh_reg <= mshr_fresh_reg + 1'b1;
    end
  end

  // Next MSHR and a spare behind it
  //
  // We fetch into the spare whenever it is empty, without looking at alloc.
  // Alloc is late in the cycle, and the list's pop logic must not wait for it.
  reg                alloc_valid_reg;
  reg  [INDEX_W-1:0] alloc_index_reg;
  reg                spare_valid_reg;
  reg  [INDEX_W-1:0] spare_index_reg;
  wire               alloc_refill;

  assign incoming_valid = !spare_valid_reg && (mshr_fresh_left || list_valid);
  assign incoming_index = mshr_fresh_left ? mshr_fresh_reg[INDEX_W-1:0] : list_data;
  assign list_take = !spare_valid_reg && !mshr_fresh_left;
  assign alloc_refill = !alloc_valid_reg || alloc;

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_valid_reg <= 1'b0;
      alloc_index_reg <= {INDEX_W{1'b0}};
      spare_valid_reg <= 1'b0;
    end else begin
      if (alloc_refill) begin
        alloc_valid_reg <= spare_valid_reg || incoming_valid;
        alloc_index_reg <= spare_valid_reg ? spare_index_reg : incoming_index;
      end
      spare_valid_reg <= spare_valid_reg ? !alloc_refill : incoming_valid && !alloc_refill;
    end
  end

  always @(posedge clk) begin
    if (!spare_valid_reg) begin
      spare_index_reg <= incoming_index;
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

  rk_fifo_ram_pair #(
      .WIDTH(WAITER_W),
      .DEPTH(WAITERS)
  ) u_waiter_free (
      .clk         (clk),
      .rst_n       (rst_n),
      .first_valid (srv_read_valid),
      .first_data  (srv_read_waiter),
      .second_valid(srv_write_valid),
      .second_data (srv_write_waiter),
      .s_ready     (free_s_ready),
      .m_valid     (free_m_valid),
      .m_ready     (take_waiter && !fresh_left),
      .m_data      (free_m_data),
      .count       (free_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_reg <= {WAITER_COUNT_W{1'b0}};
    end else if (take_waiter && fresh_left) begin
      fresh_reg <= fresh_reg + 1'b1;
    end
  end

  // Waiters with an MSHR, looked up when served
  //
  // Both paths look up their waiter in one cycle, so the bit is kept twice.
  wire               attached_read;
  wire               attached_write;
  reg                serve_read_valid_reg;
  reg  [INDEX_W-1:0] serve_read_index_reg;
  reg                serve_write_valid_reg;
  reg  [INDEX_W-1:0] serve_write_index_reg;

  rk_ram_1r1w #(
      .WIDTH(1),
      .DEPTH(WAITERS)
  ) u_attached_read (
      .clk    (clk),
      .wr_en  (take_waiter),
      .wr_addr(waiter_slot),
      .wr_data(!c_fail),
      .rd_en  (srv_read_valid),
      .rd_addr(srv_read_waiter),
      .rd_data(attached_read)
  );

  rk_ram_1r1w #(
      .WIDTH(1),
      .DEPTH(WAITERS)
  ) u_attached_write (
      .clk    (clk),
      .wr_en  (take_waiter),
      .wr_addr(waiter_slot),
      .wr_data(!c_fail),
      .rd_en  (srv_write_valid),
      .rd_addr(srv_write_waiter),
      .rd_data(attached_write)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      serve_read_valid_reg  <= 1'b0;
      serve_write_valid_reg <= 1'b0;
    end else begin
      serve_read_valid_reg  <= srv_read_valid;
      serve_write_valid_reg <= srv_write_valid;
    end
  end

  always @(posedge clk) begin
    serve_read_index_reg  <= srv_read_mshr;
    serve_write_index_reg <= srv_write_mshr;
  end

  // Free counts. An MSHR counts as free once it enters the free list.
  reg [  MSHR_COUNT_W-1:0] mshr_free_reg;
  reg [WAITER_COUNT_W-1:0] waiter_free_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mshr_free_reg   <= ALL_MSHRS;
      waiter_free_reg <= ALL_WAITERS;
    end else begin
      mshr_free_reg <= mshr_free_reg + {{(MSHR_COUNT_W - 1) {1'b0}}, push_first_valid_reg} +
          {{(MSHR_COUNT_W - 1) {1'b0}}, push_second_valid_reg} -
          {{(MSHR_COUNT_W - 1) {1'b0}}, alloc};
      waiter_free_reg <= waiter_free_reg + {{(WAITER_COUNT_W - 1) {1'b0}}, srv_read_valid} +
          {{(WAITER_COUNT_W - 1) {1'b0}}, srv_write_valid} -
          {{(WAITER_COUNT_W - 1) {1'b0}}, take_waiter};
    end
  end

  assign alloc_index       = alloc_index_reg;
  assign serve_read_valid  = serve_read_valid_reg && attached_read;
  assign serve_read_index  = serve_read_index_reg;
  assign serve_write_valid = serve_write_valid_reg && attached_write;
  assign serve_write_index = serve_write_index_reg;
  assign mshr_free         = mshr_free_reg;
  assign waiter_free       = waiter_free_reg;

  wire unused_ok = &{1'b0, valid_vector, list_ready, list_count, free_m_valid, free_s_ready,
      free_count};

endmodule
