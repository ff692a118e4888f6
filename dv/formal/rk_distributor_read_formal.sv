// R channel of the distributor, fed dispatched waiters and a model of the
// sector banks
`include "rk_defs.vh"

module rk_distributor_read_formal #(
    parameter MSHRS    = 2,
    parameter WAITERS  = 4,
    parameter AXI_ID_W = 1
) (
    input logic                         clk,
    input logic                         rst_n,
    // Attach and dispatch
    input logic                         attach,
    input logic [  $clog2(WAITERS)-1:0] attach_waiter,
    input logic [         AXI_ID_W-1:0] attach_id,
    input logic [    $clog2(MSHRS)-1:0] attach_mshr,
    input logic [`RK_LINE_OFFSET_W-1:0] attach_addr,
    input logic [                  2:0] attach_len,
    input logic [   `RK_AXI_SIZE_W-1:0] attach_size,
    input logic                         attach_error,
    input logic                         push,
    input logic [  $clog2(WAITERS)-1:0] push_waiter,
    input logic                         check,
    input logic [  $clog2(WAITERS)-1:0] check_waiter,
    input logic [       `RK_MASK_W-1:0] errored,
    input logic                         rready,
    input logic                         mark
);

  localparam MSHR_W = $clog2(MSHRS);
  localparam WAITER_W = $clog2(WAITERS);
  localparam MASK_W = `RK_MASK_W;
  localparam ORDINAL_W = 4;
  localparam DATA_W = `RK_AXI_DATA_W;

  logic [                AXI_ID_W-1:0] rid;
  logic [                  DATA_W-1:0] rdata;
  logic [          `RK_AXI_RESP_W-1:0] rresp;
  logic                                rlast;
  logic                                rvalid;
  logic [             `RK_SECTORS-1:0] bank_read_enable;
  logic [                  MSHR_W-1:0] bank_read_mshr;
  logic [`RK_SECTORS*`RK_SECTOR_W-1:0] bank_read_data;
  logic                                serve_valid;
  logic [                WAITER_W-1:0] serve_waiter;
  logic [                  MASK_W-1:0] sectors;

  rk_distributor_read #(
      .MSHRS   (MSHRS),
      .WAITERS (WAITERS),
      .AXI_ID_W(AXI_ID_W)
  ) u_read (
      .clk             (clk),
      .rst_n           (rst_n),
      .push_valid      (push),
      .push_waiter     (push_waiter),
      .check_valid     (check),
      .check_waiter    (check_waiter),
      .attach_valid    (attach),
      .attach_waiter   (attach_waiter),
      .attach_id       (attach_id),
      .attach_mshr     (attach_mshr),
      .attach_sectors  (sectors),
      .attach_addr     (attach_addr),
      .attach_len      ({5'd0, attach_len}),
      .attach_size     (attach_size),
      .attach_burst    (`RK_AXI_BURST_INCR),
      .attach_error    (attach_error),
      .query_mshr      (),
      .query_errored   (errored),
      .bank_read_enable(bank_read_enable),
      .bank_read_mshr  (bank_read_mshr),
      .bank_read_data  (bank_read_data),
      .s_axi_rid       (rid),
      .s_axi_rdata     (rdata),
      .s_axi_rresp     (rresp),
      .s_axi_rlast     (rlast),
      .s_axi_rvalid    (rvalid),
      .s_axi_rready    (rready),
      .serve_valid     (serve_valid),
      .serve_waiter    (serve_waiter),
      .serve_mshr      (),
      .serve_counted   ()
  );

  // Reset in the first cycle only
  logic started_reg = 1'b0;

  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  // Sectors of an INCR burst inside the line, aligned to its size
  logic [10:0] span;
  logic [ 6:0] last_byte;

  assign span = ({8'd0, attach_len} + 11'd1) << attach_size;
  assign last_byte = attach_addr + 7'(span - 11'd1);
  assign sectors = ({MASK_W{1'b1}} << attach_addr[6:4]) &
      ({MASK_W{1'b1}} >> (3'd7 - last_byte[6:4]));

  // Waiters: attached while idle, then dispatched once, by the attach or
  // promotion port or by the walker, and idle again when served
  logic waiter_attached_reg[WAITERS];
  logic waiter_pushed_reg  [WAITERS];

  always_comb begin
    assume (rst_n == started_reg);
    assume (attach_size >= 3'd4 && attach_size <= `RK_AXI_MAX_SIZE);
    assume ((attach_addr & ~(7'h7f << attach_size)) == '0);
    assume ({4'd0, attach_addr} + span <= 11'd128);
    if (attach) begin
      assume (!waiter_attached_reg[attach_waiter]);
    end
    if (push) begin
      assume ((waiter_attached_reg[push_waiter] || (attach && attach_waiter == push_waiter)) &&
              !waiter_pushed_reg[push_waiter]);
    end
    if (check) begin
      assume (waiter_attached_reg[check_waiter] && !waiter_pushed_reg[check_waiter]);
      assume (!(attach && attach_waiter == check_waiter));
      assume (!(push && push_waiter == check_waiter));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int w = 0; w < WAITERS; w++) begin
        waiter_attached_reg[w] <= 1'b0;
        waiter_pushed_reg[w]   <= 1'b0;
      end
    end else begin
      if (serve_valid) begin
        waiter_attached_reg[serve_waiter] <= 1'b0;
        waiter_pushed_reg[serve_waiter]   <= 1'b0;
      end
      if (attach) begin
        waiter_attached_reg[attach_waiter] <= 1'b1;
      end
      if (push) begin
        waiter_pushed_reg[push_waiter] <= 1'b1;
      end
      if (check) begin
        waiter_pushed_reg[check_waiter] <= 1'b1;
      end
    end
  end

  // Sector banks. The first byte of each sector names its MSHR and sector,
  // and the other bytes are left out of the proof.
  function automatic logic [7:0] sector_byte(input logic [MSHR_W-1:0] mshr,
                                             input logic [2:0] sector);
    return {4'(mshr), 1'b1, sector};
  endfunction

  logic [`RK_SECTORS-1:0] bank_read_reg;
  logic [     MSHR_W-1:0] bank_mshr_reg;

  always_ff @(posedge clk) begin
    bank_read_reg <= bank_read_enable;
    if (bank_read_enable != '0) begin
      bank_mshr_reg <= bank_read_mshr;
    end
  end

  always_comb begin
    bank_read_data = '0;
    for (int sector = 0; sector < `RK_SECTORS; sector++) begin
      bank_read_data[sector*`RK_SECTOR_W+:8] = sector_byte(bank_mshr_reg, 3'(sector));
    end
  end

  // Dispatch order, and one marked burst
  logic                 dispatch_first;
  logic                 dispatch_second;
  logic [ORDINAL_W-1:0] dispatched_reg;
  logic [ORDINAL_W-1:0] served_reg;
  logic [ORDINAL_W-1:0] waiter_ordinal_reg [WAITERS];
  logic [ORDINAL_W-1:0] bursts_reg;
  logic [          2:0] beat_reg;
  logic [ AXI_ID_W-1:0] waiter_id_reg      [WAITERS];
  logic [   MSHR_W-1:0] waiter_mshr_reg    [WAITERS];
  logic [          6:0] waiter_addr_reg    [WAITERS];
  logic [          2:0] waiter_len_reg     [WAITERS];
  logic [          2:0] waiter_size_reg    [WAITERS];
  logic                 marked_reg;
  logic [ORDINAL_W-1:0] marked_ordinal_reg;
  logic [ AXI_ID_W-1:0] marked_id_reg;
  logic [   MSHR_W-1:0] marked_mshr_reg;
  logic [          6:0] marked_addr_reg;
  logic [          2:0] marked_len_reg;
  logic [          2:0] marked_size_reg;
  logic                 marked_done_reg;

  logic [ WAITER_W-1:0] marked_waiter;

  // The attach port's push is queued ahead of the walker's in one cycle
  assign marked_waiter   = push ? push_waiter : check_waiter;
  assign dispatch_first  = push;
  assign dispatch_second = check;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dispatched_reg  <= '0;
      served_reg      <= '0;
      bursts_reg      <= '0;
      beat_reg        <= '0;
      marked_reg      <= 1'b0;
      marked_done_reg <= 1'b0;
    end else begin
      dispatched_reg <= dispatched_reg + dispatch_first + dispatch_second;
      served_reg     <= served_reg + serve_valid;
      if (rvalid && rready) begin
        beat_reg <= rlast ? '0 : beat_reg + 1'b1;
        if (rlast) begin
          bursts_reg <= bursts_reg + 1'b1;
          if (marked_reg && bursts_reg == marked_ordinal_reg) begin
            marked_done_reg <= 1'b1;
          end
        end
      end
      if (!marked_reg && mark && (push || check)) begin
        marked_reg         <= 1'b1;
        marked_ordinal_reg <= push ? dispatched_reg : dispatched_reg + dispatch_first;
        if (attach && attach_waiter == marked_waiter) begin
          marked_id_reg   <= attach_id;
          marked_mshr_reg <= attach_mshr;
          marked_addr_reg <= attach_addr;
          marked_len_reg  <= attach_len;
          marked_size_reg <= attach_size;
        end else begin
          marked_id_reg   <= waiter_id_reg[marked_waiter];
          marked_mshr_reg <= waiter_mshr_reg[marked_waiter];
          marked_addr_reg <= waiter_addr_reg[marked_waiter];
          marked_len_reg  <= waiter_len_reg[marked_waiter];
          marked_size_reg <= waiter_size_reg[marked_waiter];
        end
      end
    end
    if (push) begin
      waiter_ordinal_reg[push_waiter] <= dispatched_reg;
    end
    if (check) begin
      waiter_ordinal_reg[check_waiter] <= dispatched_reg + dispatch_first;
    end
    if (attach) begin
      waiter_id_reg[attach_waiter]   <= attach_id;
      waiter_mshr_reg[attach_waiter] <= attach_mshr;
      waiter_addr_reg[attach_waiter] <= attach_addr;
      waiter_len_reg[attach_waiter]  <= attach_len;
      waiter_size_reg[attach_waiter] <= attach_size;
    end
  end

  // First bytes of the sectors in the marked burst's current beat
  logic              marked_beat;
  logic [       6:0] beat_offset;
  logic [DATA_W-1:0] lane_mask;
  logic [DATA_W-1:0] expected_data;

  assign marked_beat = marked_reg && rvalid && rready && bursts_reg == marked_ordinal_reg;
  assign beat_offset = marked_addr_reg + (7'(beat_reg) << marked_size_reg);

  always_comb begin
    lane_mask = '0;
    expected_data = '0;
    for (int lane = 0; lane < 64; lane += 16) begin
      lane_mask[lane*8+:8] = (6'(lane) >> marked_size_reg) == (beat_offset[5:0] >> marked_size_reg) ?
          8'hff : 8'h00;
      expected_data[lane*8+:8] = sector_byte(marked_mshr_reg, {beat_offset[6], 2'(lane >> 4)});
    end
  end

  always_comb begin
    if (started_reg && rst_n) begin
      served_in_order : assert (!serve_valid || waiter_ordinal_reg[serve_waiter] == served_reg);
      read_burst_attached : assert (!(rvalid && rready && rlast) || bursts_reg != dispatched_reg);
      burst_id : assert (!marked_beat || rid == marked_id_reg);
      burst_length : assert (!marked_beat || rlast == (beat_reg == marked_len_reg));
      beat_data :
      assert (!marked_beat || rresp != `RK_AXI_RESP_OKAY || ((rdata ^ expected_data) & lane_mask) == '0);
    end
  end

`ifdef COVER
  always_comb begin
    if (started_reg && rst_n) begin
      marked_burst_done :
      cover (marked_done_reg && marked_len_reg != '0 && marked_ordinal_reg != '0);
      three_served : cover (served_reg == 4'd3);
    end
  end
`endif

endmodule
