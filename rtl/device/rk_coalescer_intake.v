// AXI intake of the request coalescer
//
// AR and AW take turns into one intake register, which feeds the coalescer
// pipeline, so the order in which they are taken is the order of write epochs.
// We open the intake only while every operation in flight could still get an
// MSHR and a waiter slot. A rejected AW is held here until its last W beat has
// been taken, and AW stays closed meanwhile.
`include "rk_defs.vh"

module rk_coalescer_intake (
    input wire clk,
    input wire rst_n,

    // AXI AR
    input  wire [   `RK_AXI_ID_W-1:0] s_axi_arid,
    input  wire [ `RK_AXI_ADDR_W-1:0] s_axi_araddr,
    input  wire [  `RK_AXI_LEN_W-1:0] s_axi_arlen,
    input  wire [ `RK_AXI_SIZE_W-1:0] s_axi_arsize,
    input  wire [`RK_AXI_BURST_W-1:0] s_axi_arburst,
    input  wire                       s_axi_arvalid,
    output wire                       s_axi_arready,

    // AXI AW
    input  wire [   `RK_AXI_ID_W-1:0] s_axi_awid,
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

    // Operations in flight and free resources
    input wire                  b_valid,
    input wire                  c_valid,
    input wire [  `RK_MSHR_W:0] mshr_free,
    input wire [`RK_WAITER_W:0] waiter_free,

    output wire enable,
    output wire ar_take,
    output wire aw_take,

    // Intake register
    output wire                         in_valid,
    output wire                         in_write,
    output wire                         in_down,
    output wire [     `RK_AXI_ID_W-1:0] in_id,
    output wire [  `RK_LINE_ADDR_W-1:0] in_line,
    output wire [`RK_LINE_OFFSET_W-1:0] in_offset,
    output wire [    `RK_AXI_LEN_W-1:0] in_len,
    output wire [   `RK_AXI_SIZE_W-1:0] in_size,
    output wire [  `RK_AXI_BURST_W-1:0] in_burst
);

  localparam MASK_W = `RK_MASK_W;
  localparam LINE_W = `RK_LINE_ADDR_W;
  localparam OFFSET_W = `RK_LINE_OFFSET_W;
  localparam ID_W = `RK_AXI_ID_W;
  localparam LEN_W = `RK_AXI_LEN_W;
  localparam SIZE_W = `RK_AXI_SIZE_W;
  localparam BURST_W = `RK_AXI_BURST_W;
  localparam MSHR_COUNT_W = `RK_MSHR_W + 1;
  localparam WAITER_COUNT_W = `RK_WAITER_W + 1;

  reg                       enable_reg;
  reg                       prefer_write_reg;
  reg                       in_valid_reg;
  reg                       in_write_reg;
  reg                       in_down_reg;
  reg  [          ID_W-1:0] in_id_reg;
  reg  [        LINE_W-1:0] in_line_reg;
  reg  [      OFFSET_W-1:0] in_offset_reg;
  reg  [         LEN_W-1:0] in_len_reg;
  reg  [        SIZE_W-1:0] in_size_reg;
  reg  [       BURST_W-1:0] in_burst_reg;
  wire [               1:0] in_flight;
  wire                      room;
  wire                      intake_open;
  wire                      write_wants;
  wire                      read_wants;
  wire                      aw_enter;
  wire                      in_load;

  // Rejected writes wait for their W beats
  //
  // A rejected AW goes to the write buffer at once but enters the intake only
  // after its last W beat is taken, so its B can never come before its data.
  // AW stays closed meanwhile, which keeps B in AW order within each ID.
  reg                       deferred_reg;
  reg                       released_reg;
  reg  [          ID_W-1:0] deferred_id_reg;
  reg  [`RK_AXI_ADDR_W-1:0] deferred_addr_reg;
  reg  [         LEN_W-1:0] deferred_len_reg;
  reg  [        SIZE_W-1:0] deferred_size_reg;
  reg  [       BURST_W-1:0] deferred_burst_reg;
  wire                      aw_reject;
  wire [        MASK_W-1:0] aw_sectors;
  wire [      OFFSET_W-1:0] aw_wrap_mask;
  wire                      deferred_take;

  rk_axi_burst_decode u_aw_decode (
      .offset   (s_axi_awaddr[OFFSET_W-1:0]),
      .len      (s_axi_awlen),
      .size     (s_axi_awsize),
      .burst    (s_axi_awburst),
      .reject   (aw_reject),
      .sectors  (aw_sectors),
      .wrap_mask(aw_wrap_mask)
  );

  assign in_flight = {1'b0, in_valid_reg} + {1'b0, b_valid} + {1'b0, c_valid};
  assign room = (mshr_free > {{(MSHR_COUNT_W - 2) {1'b0}}, in_flight}) &&
      (waiter_free > {{(WAITER_COUNT_W - 2) {1'b0}}, in_flight});
  assign intake_open = enable_reg && room;
  assign read_wants = s_axi_arvalid;
  assign write_wants = s_axi_awvalid && desc_ready && !deferred_reg;
  assign deferred_take = deferred_reg && released_reg && intake_open;
  assign s_axi_arready = intake_open && !(write_wants && prefer_write_reg) &&
      !(deferred_reg && released_reg);
  assign s_axi_awready = intake_open && desc_ready && !deferred_reg &&
      !(read_wants && !prefer_write_reg);
  assign ar_take = s_axi_arvalid && s_axi_arready;
  assign aw_take = s_axi_awvalid && s_axi_awready;
  assign aw_enter = aw_take && !aw_reject;
  assign in_load = ar_take || aw_enter || deferred_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      deferred_reg <= 1'b0;
      released_reg <= 1'b0;
    end else if (aw_take && aw_reject) begin
      deferred_reg <= 1'b1;
      released_reg <= reject_done;
    end else if (deferred_take) begin
      deferred_reg <= 1'b0;
      released_reg <= 1'b0;
    end else if (reject_done) begin
      released_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (aw_take && aw_reject) begin
      deferred_id_reg    <= s_axi_awid;
      deferred_addr_reg  <= s_axi_awaddr;
      deferred_len_reg   <= s_axi_awlen;
      deferred_size_reg  <= s_axi_awsize;
      deferred_burst_reg <= s_axi_awburst;
    end
  end

  // Turns and intake register
  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg       <= 1'b0;
      prefer_write_reg <= 1'b0;
      in_valid_reg     <= 1'b0;
    end else begin
      enable_reg   <= 1'b1;
      in_valid_reg <= in_load;
      if (ar_take) begin
        prefer_write_reg <= 1'b1;
      end else if (aw_take) begin
        prefer_write_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (deferred_take) begin
      in_write_reg  <= 1'b1;
      in_down_reg   <= !link_up;
      in_id_reg     <= deferred_id_reg;
      in_line_reg   <= deferred_addr_reg[`RK_AXI_ADDR_W-1:OFFSET_W];
      in_offset_reg <= deferred_addr_reg[OFFSET_W-1:0];
      in_len_reg    <= deferred_len_reg;
      in_size_reg   <= deferred_size_reg;
      in_burst_reg  <= deferred_burst_reg;
    end else if (ar_take || aw_enter) begin
      in_write_reg <= aw_enter;
      in_down_reg <= !link_up;
      in_id_reg <= aw_enter ? s_axi_awid : s_axi_arid;
      in_line_reg   <= aw_enter ? s_axi_awaddr[`RK_AXI_ADDR_W-1:OFFSET_W] :
          s_axi_araddr[`RK_AXI_ADDR_W-1:OFFSET_W];
      in_offset_reg <= aw_enter ? s_axi_awaddr[OFFSET_W-1:0] : s_axi_araddr[OFFSET_W-1:0];
      in_len_reg <= aw_enter ? s_axi_awlen : s_axi_arlen;
      in_size_reg <= aw_enter ? s_axi_awsize : s_axi_arsize;
      in_burst_reg <= aw_enter ? s_axi_awburst : s_axi_arburst;
    end
  end

  assign enable    = enable_reg;
  assign in_valid  = in_valid_reg;
  assign in_write  = in_write_reg;
  assign in_down   = in_down_reg;
  assign in_id     = in_id_reg;
  assign in_line   = in_line_reg;
  assign in_offset = in_offset_reg;
  assign in_len    = in_len_reg;
  assign in_size   = in_size_reg;
  assign in_burst  = in_burst_reg;

  wire unused_ok = &{1'b0, aw_sectors, aw_wrap_mask};

endmodule
