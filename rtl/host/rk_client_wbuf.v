// Client writeback buffer
//
// A dirty victim is copied here from the data banks and leaves as a WriteBack
// request followed by its dirty halves. The entry stays until WbAck has come
// and its data has left, so a snoop of the line in the meantime is answered
// from the buffer, and the pipeline holds back any new miss to the line.
`include "rk_defs.vh"

module rk_client_wbuf (
    input wire clk,
    input wire rst_n,

    // Line CAM, compared in stage 1 and read in stage 2
    input  wire                       cam_valid,
    input  wire [`RK_LINE_ADDR_W-1:0] cam_line,
    output wire                       match_any,
    output reg  [`RK_WRITEBACK_W-1:0] match_index,
    output reg  [     `RK_MASK_W-1:0] match_dirty,

    // Allocation in stage 2 and the victim data in stage 3
    output wire                       free_any,
    output wire [`RK_WRITEBACK_W-1:0] free_index,
    input  wire                       alloc_valid,
    input  wire [`RK_LINE_ADDR_W-1:0] alloc_line,
    input  wire [     `RK_MASK_W-1:0] alloc_dirty,
    input  wire                       data_write_valid,
    input  wire [`RK_WRITEBACK_W-1:0] data_write_index,
    input  wire [     `RK_LINE_W-1:0] data_write,

    // Snoop read in stage 2, data in stage 3
    input  wire                       snoop_read_valid,
    input  wire [`RK_WRITEBACK_W-1:0] snoop_read_index,
    output wire [     `RK_LINE_W-1:0] snoop_read_data,

    // WriteBack requests
    output wire                       req_valid,
    input  wire                       req_ready,
    output wire [  `RK_FAB_TXN_W-1:0] req_txn,
    output wire [`RK_LINE_ADDR_W-1:0] req_line,
    output wire [     `RK_MASK_W-1:0] req_mask,

    // WriteBack data
    output wire                            dat_valid,
    input  wire                            dat_ready,
    output wire [       `RK_FAB_TXN_W-1:0] dat_txn,
    output wire [     `RK_LINE_ADDR_W-1:0] dat_line,
    output wire                            dat_half,
    output wire [`RK_FAB_HALF_SECTORS-1:0] dat_sectors,
    output wire [      `RK_FAB_DATA_W-1:0] dat_data,
    output wire                            dat_last,

    // WbAck from the home
    input wire                       ack_valid,
    input wire [`RK_WRITEBACK_W-1:0] ack_index,

    output wire free_event
);

  localparam ENTRIES = `RK_WRITEBACK_ENTRIES;
  localparam INDEX_W = `RK_WRITEBACK_W;
  localparam HALF = `RK_FAB_HALF_SECTORS;
  localparam [`RK_FAB_TXN_W-1:0] TXN_BASE = `RK_FAB_TXN_WB_BASE;

  localparam [1:0] SEND_IDLE = 2'd0;
  localparam [1:0] SEND_READ = 2'd1;
  localparam [1:0] SEND_CAPTURE = 2'd2;
  localparam [1:0] SEND_DATA = 2'd3;

  reg     [        ENTRIES-1:0] valid_reg;
  reg     [`RK_LINE_ADDR_W-1:0] line_reg  [0:ENTRIES-1];
  reg     [     `RK_MASK_W-1:0] dirty_reg [0:ENTRIES-1];
  integer                       entry;

  // CAM
  reg     [        ENTRIES-1:0] match_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      match_reg <= {ENTRIES{1'b0}};
    end else begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        match_reg[entry] <= cam_valid && valid_reg[entry] && (line_reg[entry] == cam_line);
      end
    end
  end

  always @(*) begin
    match_index = {INDEX_W{1'b0}};
    match_dirty = {`RK_MASK_W{1'b0}};
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (match_reg[entry]) begin
        match_index = match_index | entry[INDEX_W-1:0];
        match_dirty = match_dirty | dirty_reg[entry];
      end
    end
  end

  assign match_any = |match_reg;

  // Free entry pick, skipping the one allocated this cycle
  reg [INDEX_W-1:0] first_free;
  reg               first_found;
  reg [INDEX_W-1:0] second_free;
  reg               second_found;
  reg [INDEX_W-1:0] free_index_reg;
  reg               free_any_reg;

  always @(*) begin
    first_free   = {INDEX_W{1'b0}};
    first_found  = 1'b0;
    second_free  = {INDEX_W{1'b0}};
    second_found = 1'b0;
    for (entry = ENTRIES - 1; entry >= 0; entry = entry - 1) begin
      if (!valid_reg[entry]) begin
        second_free  = first_free;
        second_found = first_found;
        first_free   = entry[INDEX_W-1:0];
        first_found  = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      free_index_reg <= {INDEX_W{1'b0}};
      free_any_reg   <= 1'b0;
    end else if (alloc_valid && (first_free == free_index_reg)) begin
      free_index_reg <= second_free;
      free_any_reg   <= second_found;
    end else begin
      free_index_reg <= first_free;
      free_any_reg   <= first_found;
    end
  end

  assign free_any   = free_any_reg;
  assign free_index = free_index_reg;

  // The home may answer WbAck before the data has left, so an entry is
  // freed only once both have happened
  reg [1:0] send_state_reg;
  reg [INDEX_W-1:0] send_index_reg;
  reg [ENTRIES-1:0] acked_reg;
  reg [ENTRIES-1:0] sent_reg;
  wire send_done;
  wire ack_sent = sent_reg[ack_index] || (send_done && (send_index_reg == ack_index));
  wire sent_acked = acked_reg[send_index_reg] || (ack_valid && (ack_index == send_index_reg));
  wire ack_frees = ack_valid && ack_sent;
  wire send_frees = send_done && sent_acked;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {ENTRIES{1'b0}};
      acked_reg <= {ENTRIES{1'b0}};
      sent_reg  <= {ENTRIES{1'b0}};
    end else begin
      if (alloc_valid) begin
        valid_reg[free_index_reg] <= 1'b1;
        acked_reg[free_index_reg] <= 1'b0;
        sent_reg[free_index_reg]  <= 1'b0;
      end
      if (ack_valid) begin
        acked_reg[ack_index] <= 1'b1;
      end
      if (send_done) begin
        sent_reg[send_index_reg] <= 1'b1;
      end
      if (ack_frees) begin
        valid_reg[ack_index] <= 1'b0;
      end
      if (send_frees) begin
        valid_reg[send_index_reg] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (alloc_valid) begin
      line_reg[free_index_reg]  <= alloc_line;
      dirty_reg[free_index_reg] <= alloc_dirty;
    end
  end

  assign free_event = ack_frees || send_frees;

  // Data store
  wire                  ram_read;
  wire [   INDEX_W-1:0] ram_read_index;
  wire [`RK_LINE_W-1:0] ram_read_data;

  assign ram_read = snoop_read_valid || (send_state_reg == SEND_READ);
  assign ram_read_index = snoop_read_valid ? snoop_read_index : send_index_reg;

  rk_ram_1r1w #(
      .WIDTH(`RK_LINE_W),
      .DEPTH(ENTRIES)
  ) u_data_ram (
      .clk    (clk),
      .wr_en  (data_write_valid),
      .wr_addr(data_write_index),
      .wr_data(data_write),
      .rd_en  (ram_read),
      .rd_addr(ram_read_index),
      .rd_data(ram_read_data)
  );

  assign snoop_read_data = ram_read_data;

  // Sender: one entry at a time, request then its dirty halves
  wire                         queue_ready_unused;
  wire                         queue_valid;
  wire [          INDEX_W-1:0] queue_head;
  wire [$clog2(ENTRIES+1)-1:0] queue_count_unused;
  wire                         req_fire;
  reg                          send_half_reg;
  reg  [       `RK_LINE_W-1:0] send_data_reg;
  wire [       `RK_MASK_W-1:0] send_dirty;
  wire                         send_last;

  rk_fifo #(
      .WIDTH(INDEX_W),
      .DEPTH(ENTRIES)
  ) u_send_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(alloc_valid),
      .s_ready(queue_ready_unused),
      .s_data (free_index_reg),
      .m_valid(queue_valid),
      .m_ready(req_fire),
      .m_data (queue_head),
      .count  (queue_count_unused)
  );

  assign req_valid = queue_valid && (send_state_reg == SEND_IDLE);
  assign req_fire = req_valid && req_ready;
  assign req_txn = TXN_BASE | {{(`RK_FAB_TXN_W - INDEX_W) {1'b0}}, queue_head};
  assign req_line = line_reg[queue_head];
  assign req_mask = dirty_reg[queue_head];

  assign send_dirty = dirty_reg[send_index_reg];
  assign send_last = send_half_reg || ~|send_dirty[2*HALF-1:HALF];

  always @(posedge clk) begin
    if (!rst_n) begin
      send_state_reg <= SEND_IDLE;
      send_index_reg <= {INDEX_W{1'b0}};
      send_half_reg  <= 1'b0;
    end else begin
      case (send_state_reg)
        SEND_IDLE: begin
          if (req_fire) begin
            send_state_reg <= SEND_READ;
            send_index_reg <= queue_head;
          end
        end
        // The snoop port wins the RAM; the sender waits a cycle
        SEND_READ: begin
          if (!snoop_read_valid) begin
            send_state_reg <= SEND_CAPTURE;
          end
        end
        SEND_CAPTURE: begin
          send_state_reg <= SEND_DATA;
          send_half_reg  <= ~|send_dirty[HALF-1:0];
        end
        default: begin
          if (dat_ready) begin
            if (send_last) begin
              send_state_reg <= SEND_IDLE;
            end else begin
              send_half_reg <= 1'b1;
            end
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (send_state_reg == SEND_CAPTURE) begin
      send_data_reg <= ram_read_data;
    end
  end

  assign send_done = dat_valid && dat_ready && send_last;
  assign dat_valid = (send_state_reg == SEND_DATA);
  assign dat_last = send_last;
  assign dat_txn = TXN_BASE | {{(`RK_FAB_TXN_W - INDEX_W) {1'b0}}, send_index_reg};
  assign dat_line = line_reg[send_index_reg];
  assign dat_half = send_half_reg;
  assign dat_sectors = send_half_reg ? send_dirty[2*HALF-1:HALF] : send_dirty[HALF-1:0];
  assign dat_data    = send_half_reg ? send_data_reg[`RK_LINE_W-1:`RK_FAB_DATA_W] :
      send_data_reg[`RK_FAB_DATA_W-1:0];

endmodule
