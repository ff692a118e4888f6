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

  always_comb begin
    assume (rst_n == started_reg);
    assume (attach_size >= 3'd4 && attach_size <= `RK_AXI_MAX_SIZE);
    assume ((attach_addr & ~(7'h7f << attach_size)) == '0);
    assume ({4'd0, attach_addr} + span <= 11'd128);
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

  // Waiters, dispatched by the attach port's push ahead of the walker's check
  localparam FIELDS_W = AXI_ID_W + MSHR_W + 7 + 3 + 3;

  logic [ORDINAL_W-1:0] dispatched;
  logic [ORDINAL_W-1:0] served;
  logic [ WAITER_W-1:0] marked_waiter;
  logic [ FIELDS_W-1:0] marked_fields;

  assign marked_waiter = push ? push_waiter : check_waiter;

  rk_distributor_waiters_formal #(
      .WAITERS  (WAITERS),
      .ORDINAL_W(ORDINAL_W),
      .FIELDS_W (FIELDS_W)
  ) u_waiters (
      .clk          (clk),
      .rst_n        (rst_n),
      .check_enable (started_reg && rst_n),
      .attach       (attach),
      .attach_waiter(attach_waiter),
      .attach_fields({attach_id, attach_mshr, attach_addr, attach_len, attach_size}),
      .first        (push),
      .first_waiter (push_waiter),
      .second       (check),
      .second_waiter(check_waiter),
      .serve        (serve_valid),
      .serve_waiter (serve_waiter),
      .lookup_waiter(marked_waiter),
      .lookup_fields(marked_fields),
      .dispatched   (dispatched),
      .served       (served)
  );

  // One marked burst
  logic [ORDINAL_W-1:0] bursts_reg;
  logic [          2:0] beat_reg;
  logic                 marked_reg;
  logic [ORDINAL_W-1:0] marked_ordinal_reg;
  logic [ FIELDS_W-1:0] marked_fields_reg;
  logic                 marked_done_reg;
  logic [ AXI_ID_W-1:0] marked_id;
  logic [   MSHR_W-1:0] marked_mshr;
  logic [          6:0] marked_addr;
  logic [          2:0] marked_len;
  logic [          2:0] marked_size;

  assign {marked_id, marked_mshr, marked_addr, marked_len, marked_size} = marked_fields_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bursts_reg      <= '0;
      beat_reg        <= '0;
      marked_reg      <= 1'b0;
      marked_done_reg <= 1'b0;
    end else begin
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
        marked_ordinal_reg <= dispatched;
        marked_fields_reg  <= marked_fields;
      end
    end
  end

  // First bytes of the sectors in the marked burst's current beat
  logic              marked_beat;
  logic [       6:0] beat_offset;
  logic [DATA_W-1:0] lane_mask;
  logic [DATA_W-1:0] expected_data;

  assign marked_beat = marked_reg && rvalid && rready && bursts_reg == marked_ordinal_reg;
  assign beat_offset = marked_addr + (7'(beat_reg) << marked_size);

  always_comb begin
    lane_mask = '0;
    expected_data = '0;
    for (int lane = 0; lane < 64; lane += 16) begin
      lane_mask[lane*8+:8] = (6'(lane) >> marked_size) == (beat_offset[5:0] >> marked_size) ?
          8'hff : 8'h00;
      expected_data[lane*8+:8] = sector_byte(marked_mshr, {beat_offset[6], 2'(lane >> 4)});
    end
  end

  always_comb begin
    if (started_reg && rst_n) begin
      read_burst_attached : assert (!(rvalid && rready && rlast) || bursts_reg != dispatched);
      burst_id : assert (!marked_beat || rid == marked_id);
      burst_length : assert (!marked_beat || rlast == (beat_reg == marked_len));
      beat_data :
      assert (!marked_beat || rresp != `RK_AXI_RESP_OKAY || ((rdata ^ expected_data) & lane_mask) == '0);
    end
  end

`ifdef COVER
  always_comb begin
    if (started_reg && rst_n) begin
      marked_burst_done : cover (marked_done_reg && marked_len != '0 && marked_ordinal_reg != '0);
      three_served : cover (served == 4'd3);
    end
  end
`endif

endmodule
