// Client writeback buffer
//
// A dirty victim is copied here from the data banks and leaves as a WriteBack
// request followed by its dirty halves. The entry stays until WbAck has come
// and its data has left, so a snoop of the line in the meantime is answered
// from the buffer, and the pipeline holds back any new miss to the line.
`include "rk_defs.vh"

module rk_client_wbuf #(
    // At most 2 ** RK_WRITEBACK_W, the fabric txn numbers of the writeback entries
    parameter ENTRIES = `RK_WRITEBACK_ENTRIES
) (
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

  localparam INDEX_W = `RK_WRITEBACK_W;
  localparam ADDR_W = $clog2(ENTRIES);
  localparam HALF = `RK_FAB_HALF_SECTORS;
  localparam [`RK_FAB_TXN_W-1:0] TXN_BASE = `RK_FAB_TXN_WB_BASE;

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
  // freed only once both have happened. Entry numbers read the table by the
  // bits it needs, because with fewer than 32 entries a wider number reads
  // past the end, which is x.
  reg [ENTRIES-1:0] acked_reg;
  reg [ENTRIES-1:0] sent_reg;
  wire send_done;
  wire [INDEX_W-1:0] send_index;
  wire ack_sent = sent_reg[ack_index[ADDR_W-1:0]] || (send_done && (send_index == ack_index));
  wire sent_acked = acked_reg[send_index[ADDR_W-1:0]] || (ack_valid && (ack_index == send_index));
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
        sent_reg[send_index] <= 1'b1;
      end
      if (ack_frees) begin
        valid_reg[ack_index] <= 1'b0;
      end
      if (send_frees) begin
        valid_reg[send_index] <= 1'b0;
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

  // Requests: one WriteBack a cycle, in allocation order
  wire                         req_queue_ready_unused;
  wire                         req_queue_valid;
  wire [          INDEX_W-1:0] req_head;
  wire [$clog2(ENTRIES+1)-1:0] req_queue_count_unused;
  wire                         req_fire;

  rk_fifo #(
      .WIDTH(INDEX_W),
      .DEPTH(ENTRIES)
  ) u_send_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(alloc_valid),
      .s_ready(req_queue_ready_unused),
      .s_data (free_index_reg),
      .m_valid(req_queue_valid),
      .m_ready(req_fire),
      .m_data (req_head),
      .count  (req_queue_count_unused)
  );

  assign req_valid = req_queue_valid;
  assign req_fire = req_valid && req_ready;
  assign req_txn = TXN_BASE | {{(`RK_FAB_TXN_W - INDEX_W) {1'b0}}, req_head};
  assign req_line = line_reg[req_head[ADDR_W-1:0]];
  assign req_mask = dirty_reg[req_head[ADDR_W-1:0]];

  // Data: entries whose request has gone, in the same order. An entry joins
  // this queue in the cycle after its request, so its read comes at least a
  // cycle after the victim data was written in stage 3.
  wire                         data_queue_ready_unused;
  wire                         data_queue_valid;
  wire [          INDEX_W-1:0] data_head;
  wire [$clog2(ENTRIES+1)-1:0] data_queue_count_unused;
  wire                         data_read;

  rk_fifo #(
      .WIDTH(INDEX_W),
      .DEPTH(ENTRIES)
  ) u_data_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(req_fire),
      .s_ready(data_queue_ready_unused),
      .s_data (req_head),
      .m_valid(data_queue_valid),
      .m_ready(data_read),
      .m_data (data_head),
      .count  (data_queue_count_unused)
  );

  // Data store
  wire                  ram_read;
  wire [   INDEX_W-1:0] ram_read_index;
  wire [`RK_LINE_W-1:0] ram_read_data;

  assign ram_read = snoop_read_valid || data_read;
  assign ram_read_index = snoop_read_valid ? snoop_read_index : data_head;

  rk_ram_1r1w #(
      .WIDTH(`RK_LINE_W),
      .DEPTH(ENTRIES)
  ) u_data_ram (
      .clk    (clk),
      .wr_en  (data_write_valid),
      .wr_addr(data_write_index[ADDR_W-1:0]),
      .wr_data(data_write),
      .rd_en  (ram_read),
      .rd_addr(ram_read_index[ADDR_W-1:0]),
      .rd_data(ram_read_data)
  );

  assign snoop_read_data = ram_read_data;

  // Sender: a RAM read, then the line into a two-entry line queue whose head
  // sends its dirty halves, so entries stream at one beat a cycle. A read
  // goes when the line queue will have room for its line, counting the line
  // read in the cycle before and the head leaving now. The snoop port wins
  // the RAM, and the sender then waits a cycle.
  localparam LINE_QUEUE_W = INDEX_W + `RK_LINE_W;

  reg                   read_pending_reg;
  reg  [   INDEX_W-1:0] read_index_reg;
  wire                  line_ready_unused;
  wire                  line_valid;
  wire [   INDEX_W-1:0] line_index;
  wire [`RK_LINE_W-1:0] line_data;
  wire [           1:0] line_count;
  wire                  line_pop;
  reg                   send_half_reg;
  wire [`RK_MASK_W-1:0] send_dirty;
  wire                  send_low;
  wire                  send_beat_half;
  wire                  send_last;
  wire [           1:0] lines_held = line_count + {1'b0, read_pending_reg};

  assign data_read = data_queue_valid && !snoop_read_valid && ((lines_held < 2'd2) || line_pop);

  always @(posedge clk) begin
    if (!rst_n) begin
      read_pending_reg <= 1'b0;
    end else begin
      read_pending_reg <= data_read;
    end
  end

  always @(posedge clk) begin
    if (data_read) begin
      read_index_reg <= data_head;
    end
  end

  rk_fifo #(
      .WIDTH(LINE_QUEUE_W),
      .DEPTH(2)
  ) u_line_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(read_pending_reg),
      .s_ready(line_ready_unused),
      .s_data ({read_index_reg, ram_read_data}),
      .m_valid(line_valid),
      .m_ready(line_pop),
      .m_data ({line_index, line_data}),
      .count  (line_count)
  );

  assign send_index = line_index;
  assign send_dirty = dirty_reg[line_index[ADDR_W-1:0]];
  assign send_low = |send_dirty[HALF-1:0];
  // An entry with no low dirty sector starts with its high half
  assign send_beat_half = send_half_reg || !send_low;
  assign send_last = send_beat_half || ~|send_dirty[2*HALF-1:HALF];
  assign line_pop = dat_valid && dat_ready && send_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      send_half_reg <= 1'b0;
    end else if (dat_valid && dat_ready) begin
      send_half_reg <= !send_last;
    end
  end

  assign send_done = line_pop;
  assign dat_valid = line_valid;
  assign dat_last = send_last;
  assign dat_txn = TXN_BASE | {{(`RK_FAB_TXN_W - INDEX_W) {1'b0}}, line_index};
  assign dat_line = line_reg[line_index[ADDR_W-1:0]];
  assign dat_half = send_beat_half;
  assign dat_sectors = send_beat_half ? send_dirty[2*HALF-1:HALF] : send_dirty[HALF-1:0];
  assign dat_data    = send_beat_half ? line_data[`RK_LINE_W-1:`RK_FAB_DATA_W] :
      line_data[`RK_FAB_DATA_W-1:0];

endmodule
