// AXI intake of the request coalescer
//
// AR and AW take turns into one intake register, which feeds the coalescer
// pipeline, so the order in which they are taken is the order of write epochs.
// We open the intake only while every operation in flight could still get an
// MSHR and a waiter slot. A rejected AW waits in a small queue until its last W
// beat has been taken, so its B never comes before its data, and AWs that come
// after it queue behind it to keep B and writes in AW order.
`include "rk_defs.vh"

module rk_coalescer_intake #(
    parameter AW_QUEUE_DEPTH = 4,
    parameter MSHRS = `RK_MSHRS,
    parameter WAITERS = `RK_WAITERS,
    parameter AXI_ID_W = `RK_AXI_ID_W
) (
    input wire clk,
    input wire rst_n,

    // AXI AR
    input  wire [       AXI_ID_W-1:0] s_axi_arid,
    input  wire [ `RK_AXI_ADDR_W-1:0] s_axi_araddr,
    input  wire [  `RK_AXI_LEN_W-1:0] s_axi_arlen,
    input  wire [ `RK_AXI_SIZE_W-1:0] s_axi_arsize,
    input  wire [`RK_AXI_BURST_W-1:0] s_axi_arburst,
    input  wire                       s_axi_arvalid,
    output wire                       s_axi_arready,

    // AXI AW
    input  wire [       AXI_ID_W-1:0] s_axi_awid,
    input  wire [ `RK_AXI_ADDR_W-1:0] s_axi_awaddr,
    input  wire [  `RK_AXI_LEN_W-1:0] s_axi_awlen,
    input  wire [ `RK_AXI_SIZE_W-1:0] s_axi_awsize,
    input  wire [`RK_AXI_BURST_W-1:0] s_axi_awburst,
    input  wire                       s_axi_awvalid,
    output wire                       s_axi_awready,

    // Write buffer and link
    input wire desc_ready,
    input wire reject_done,
    input wire link_up,

    // Page flush hold
    input wire                       flush_hold,
    input wire [`RK_LINE_ADDR_W-1:0] flush_line,
    input wire                       flush_size,

    // Operations in flight and free resources
    input wire                     b_valid,
    input wire                     c_valid,
    input wire [  $clog2(MSHRS):0] mshr_free,
    input wire [$clog2(WAITERS):0] waiter_free,

    output wire enable,
    output wire ar_take,
    output wire aw_take,

    // Intake register
    output wire                         in_valid,
    output wire                         in_write,
    output wire                         in_down,
    output wire [         AXI_ID_W-1:0] in_id,
    output wire [  `RK_LINE_ADDR_W-1:0] in_line,
    output wire [`RK_LINE_OFFSET_W-1:0] in_offset,
    output wire [    `RK_AXI_LEN_W-1:0] in_len,
    output wire [   `RK_AXI_SIZE_W-1:0] in_size,
    output wire [  `RK_AXI_BURST_W-1:0] in_burst
);

  localparam MASK_W = `RK_MASK_W;
  localparam ADDR_W = `RK_AXI_ADDR_W;
  localparam LINE_W = `RK_LINE_ADDR_W;
  localparam OFFSET_W = `RK_LINE_OFFSET_W;
  localparam ID_W = AXI_ID_W;
  localparam LEN_W = `RK_AXI_LEN_W;
  localparam SIZE_W = `RK_AXI_SIZE_W;
  localparam BURST_W = `RK_AXI_BURST_W;
  localparam MSHR_COUNT_W = $clog2(MSHRS) + 1;
  localparam WAITER_COUNT_W = $clog2(WAITERS) + 1;
  localparam POINTER_W = (AW_QUEUE_DEPTH > 1) ? $clog2(AW_QUEUE_DEPTH) : 1;
  localparam QUEUE_COUNT_W = $clog2(AW_QUEUE_DEPTH + 1);
  localparam PAGE_LINES_W = `RK_PAGE_OFFSET_W - OFFSET_W;
  localparam BIG_PAGE_LINES_W = `RK_PAGE_64K_OFFSET_W - OFFSET_W;
  localparam integer LAST_ENTRY_VALUE = AW_QUEUE_DEPTH - 1;
  localparam [POINTER_W-1:0] LAST_ENTRY = LAST_ENTRY_VALUE[POINTER_W-1:0];
  localparam integer DEPTH_VALUE = AW_QUEUE_DEPTH;
  localparam [QUEUE_COUNT_W-1:0] FULL_COUNT = DEPTH_VALUE[QUEUE_COUNT_W-1:0];

  reg                 enable_reg;
  reg                 prefer_write_reg;
  reg                 in_valid_reg;
  reg                 in_read_reg;
  reg                 in_down_reg;
  reg  [    ID_W-1:0] read_id_reg;
  reg  [  ADDR_W-1:0] read_addr_reg;
  reg  [   LEN_W-1:0] read_len_reg;
  reg  [  SIZE_W-1:0] read_size_reg;
  reg  [ BURST_W-1:0] read_burst_reg;
  reg  [    ID_W-1:0] write_id_reg;
  reg  [  ADDR_W-1:0] write_addr_reg;
  reg  [   LEN_W-1:0] write_len_reg;
  reg  [  SIZE_W-1:0] write_size_reg;
  reg  [ BURST_W-1:0] write_burst_reg;
  wire [         1:0] in_flight;
  wire                room;
  wire                intake_open;
  wire                write_wants;
  wire                read_wants;
  wire                read_turn;
  wire                write_turn;
  wire                aw_enter;
  wire                aw_push;
  wire                in_load;
  wire                aw_reject;
  wire [  MASK_W-1:0] aw_sectors;
  wire [OFFSET_W-1:0] aw_wrap_mask;

  rk_axi_burst_decode u_aw_decode (
      .offset   (s_axi_awaddr[OFFSET_W-1:0]),
      .len      (s_axi_awlen),
      .size     (s_axi_awsize),
      .burst    (s_axi_awburst),
      .reject   (aw_reject),
      .sectors  (aw_sectors),
      .wrap_mask(aw_wrap_mask)
  );

  // Write address queue
  //
  // The write buffer reports last beats of rejected writes in AW order, so a
  // count of them is enough to release the rejected AWs here.
  reg     [          ID_W-1:0] queue_id_reg       [0:AW_QUEUE_DEPTH-1];
  reg     [        ADDR_W-1:0] queue_addr_reg     [0:AW_QUEUE_DEPTH-1];
  reg     [         LEN_W-1:0] queue_len_reg      [0:AW_QUEUE_DEPTH-1];
  reg     [        SIZE_W-1:0] queue_size_reg     [0:AW_QUEUE_DEPTH-1];
  reg     [       BURST_W-1:0] queue_burst_reg    [0:AW_QUEUE_DEPTH-1];
  reg     [AW_QUEUE_DEPTH-1:0] queue_legal_reg;
  reg     [     POINTER_W-1:0] queue_head_reg;
  reg     [     POINTER_W-1:0] queue_tail_reg;
  reg     [ QUEUE_COUNT_W-1:0] queue_count_reg;
  reg     [ QUEUE_COUNT_W-1:0] released_count_reg;
  reg     [AW_QUEUE_DEPTH-1:0] line_hit;
  wire                         queue_valid;
  wire                         queue_room;
  wire                         head_legal;
  wire    [          ID_W-1:0] head_id;
  wire    [        ADDR_W-1:0] head_addr;
  wire    [         LEN_W-1:0] head_len;
  wire    [        SIZE_W-1:0] head_size;
  wire    [       BURST_W-1:0] head_burst;
  wire                         head_ready;
  wire                         head_take;
  wire                         head_release;
  wire                         ar_blocked;
  wire                         ar_flushed;
  wire    [        LINE_W-1:0] page_mask;
  wire    [        LINE_W-1:0] ar_line;
  wire    [          ID_W-1:0] write_id;
  wire    [        ADDR_W-1:0] write_addr;
  wire    [         LEN_W-1:0] write_len;
  wire    [        SIZE_W-1:0] write_size;
  wire    [       BURST_W-1:0] write_burst;

  integer                      entry;

  assign queue_valid = (queue_count_reg != {QUEUE_COUNT_W{1'b0}});
  assign queue_room = (queue_count_reg != FULL_COUNT);
  assign head_legal = queue_legal_reg[queue_head_reg];
  assign head_id = queue_id_reg[queue_head_reg];
  assign head_addr = queue_addr_reg[queue_head_reg];
  assign head_len = queue_len_reg[queue_head_reg];
  assign head_size = queue_size_reg[queue_head_reg];
  assign head_burst = queue_burst_reg[queue_head_reg];
  assign head_ready = queue_valid && (head_legal || (released_count_reg != {QUEUE_COUNT_W{1'b0}}));
  assign head_release = head_take && !head_legal;

  // An AR must not pass a queued write of its line, or it would miss that
  // write's epoch. Reads of other lines go ahead.
  assign ar_line = s_axi_araddr[ADDR_W-1:OFFSET_W];

  always @(*) begin
    for (entry = 0; entry < AW_QUEUE_DEPTH; entry = entry + 1) begin
      line_hit[entry] = queue_legal_reg[entry] && (queue_addr_reg[entry][ADDR_W-1:OFFSET_W] == ar_line);
    end
  end

  // A read of a page under flush waits at the port. Reads behind it wait too,
  // since AR is in order.
  assign page_mask = flush_size ? {{(LINE_W - BIG_PAGE_LINES_W) {1'b1}}, {BIG_PAGE_LINES_W{1'b0}}} :
      {{(LINE_W - PAGE_LINES_W) {1'b1}}, {PAGE_LINES_W{1'b0}}};
  assign ar_flushed = flush_hold && (((ar_line ^ flush_line) & page_mask) == {LINE_W{1'b0}});
  assign ar_blocked = (|line_hit) || ar_flushed;

  // Write side of the intake register
  assign write_id = queue_valid ? head_id : s_axi_awid;
  assign write_addr = queue_valid ? head_addr : s_axi_awaddr;
  assign write_len = queue_valid ? head_len : s_axi_awlen;
  assign write_size = queue_valid ? head_size : s_axi_awsize;
  assign write_burst = queue_valid ? head_burst : s_axi_awburst;

  // Turns
  assign in_flight = {1'b0, in_valid_reg} + {1'b0, b_valid} + {1'b0, c_valid};
  assign room = (mshr_free > {{(MSHR_COUNT_W - 2) {1'b0}}, in_flight}) &&
      (waiter_free > {{(WAITER_COUNT_W - 2) {1'b0}}, in_flight});
  assign intake_open = enable_reg && room;
  assign read_wants = s_axi_arvalid && !ar_blocked;
  assign write_wants = head_ready || (s_axi_awvalid && desc_ready && queue_room);
  assign read_turn = !(write_wants && prefer_write_reg);
  assign write_turn = !(read_wants && !prefer_write_reg);
  assign s_axi_arready = intake_open && read_turn && !ar_blocked;
  assign s_axi_awready = intake_open && desc_ready && queue_room && write_turn;
  assign ar_take = s_axi_arvalid && s_axi_arready;
  assign aw_take = s_axi_awvalid && s_axi_awready;
  assign head_take = head_ready && intake_open && write_turn;
  assign aw_enter = aw_take && !aw_reject && !queue_valid;
  assign aw_push = aw_take && (aw_reject || queue_valid);
  assign in_load = ar_take || aw_enter || head_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_head_reg     <= {POINTER_W{1'b0}};
      queue_tail_reg     <= {POINTER_W{1'b0}};
      queue_count_reg    <= {QUEUE_COUNT_W{1'b0}};
      queue_legal_reg    <= {AW_QUEUE_DEPTH{1'b0}};
      released_count_reg <= {QUEUE_COUNT_W{1'b0}};
    end else begin
      if (head_take) begin
        queue_head_reg <= (queue_head_reg == LAST_ENTRY) ? {POINTER_W{1'b0}} : queue_head_reg + 1'b1;
        queue_legal_reg[queue_head_reg] <= 1'b0;
      end
      if (aw_push) begin
        queue_tail_reg <= (queue_tail_reg == LAST_ENTRY) ? {POINTER_W{1'b0}} : queue_tail_reg + 1'b1;
        queue_legal_reg[queue_tail_reg] <= !aw_reject;
      end
      if (aw_push && !head_take) begin
        queue_count_reg <= queue_count_reg + 1'b1;
      end else if (head_take && !aw_push) begin
        queue_count_reg <= queue_count_reg - 1'b1;
      end
      if (reject_done && !head_release) begin
        released_count_reg <= released_count_reg + 1'b1;
      end else if (head_release && !reject_done) begin
        released_count_reg <= released_count_reg - 1'b1;
      end
    end
  end

  // The tail entry is free while the queue has room, so it takes every AW
  // offered. This keeps the burst check off the enable of the wide entry.
  always @(posedge clk) begin
    if (s_axi_awvalid && queue_room) begin
      queue_id_reg[queue_tail_reg]    <= s_axi_awid;
      queue_addr_reg[queue_tail_reg]  <= s_axi_awaddr;
      queue_len_reg[queue_tail_reg]   <= s_axi_awlen;
      queue_size_reg[queue_tail_reg]  <= s_axi_awsize;
      queue_burst_reg[queue_tail_reg] <= s_axi_awburst;
    end
  end

  // Intake register
  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg       <= 1'b0;
      prefer_write_reg <= 1'b0;
      in_valid_reg     <= 1'b0;
      in_read_reg      <= 1'b0;
    end else begin
      enable_reg   <= 1'b1;
      in_valid_reg <= in_load;
      in_read_reg  <= ar_take;
      if (ar_take) begin
        prefer_write_reg <= 1'b1;
      end else if (aw_take || head_take) begin
        prefer_write_reg <= 1'b0;
      end
    end
  end

  // The fields matter only while in_valid_reg is set, so both sides load in
  // every cycle and the choice between them is made after the registers.
  // Whether the AR was taken depends on the line compares above, and as a
  // select of every field it would miss the clock.
  always @(posedge clk) begin
    in_down_reg     <= !link_up;
    read_id_reg     <= s_axi_arid;
    read_addr_reg   <= s_axi_araddr;
    read_len_reg    <= s_axi_arlen;
    read_size_reg   <= s_axi_arsize;
    read_burst_reg  <= s_axi_arburst;
    write_id_reg    <= write_id;
    write_addr_reg  <= write_addr;
    write_len_reg   <= write_len;
    write_size_reg  <= write_size;
    write_burst_reg <= write_burst;
  end

  assign enable    = enable_reg;
  assign in_valid  = in_valid_reg;
  assign in_write  = !in_read_reg;
  assign in_down   = in_down_reg;
  assign in_id     = in_read_reg ? read_id_reg : write_id_reg;
  assign in_line   = in_read_reg ? read_addr_reg[ADDR_W-1:OFFSET_W] :
      write_addr_reg[ADDR_W-1:OFFSET_W];
  assign in_offset = in_read_reg ? read_addr_reg[OFFSET_W-1:0] : write_addr_reg[OFFSET_W-1:0];
  assign in_len    = in_read_reg ? read_len_reg : write_len_reg;
  assign in_size   = in_read_reg ? read_size_reg : write_size_reg;
  assign in_burst  = in_read_reg ? read_burst_reg : write_burst_reg;

  wire unused_ok = &{1'b0, aw_sectors, aw_wrap_mask};

endmodule
