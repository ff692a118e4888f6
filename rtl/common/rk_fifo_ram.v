// RAM FIFO with first-word fall-through
//
// Entries wait in a one-read one-write RAM and are read ahead into a
// two-entry output queue, whose head drives m_data. With one read in flight
// and one word in the queue we sustain a push and a pop every cycle. While the
// RAM holds nothing and no read is in flight, a pushed word goes straight
// into the queue, so an empty FIFO offers it on the next cycle.
//
// The RAM is read in every cycle it holds a word and written on every push,
// so that its enables never wait for the pop. With COPIES above one it is cut
// into that many column slices, each driven by its own copy of the pointers
// and read enable.
module rk_fifo_ram #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 256,
    parameter COPIES = 1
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

  localparam POINTER_WIDTH = $clog2(DEPTH);
  localparam COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam QUEUE_COUNT_WIDTH = 2;
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [POINTER_WIDTH-1:0] LAST_ENTRY = LAST_INDEX[POINTER_WIDTH-1:0];
  localparam integer DEPTH_VALUE = DEPTH;
  localparam [COUNT_WIDTH-1:0] FULL_COUNT = DEPTH_VALUE[COUNT_WIDTH-1:0];
  localparam [QUEUE_COUNT_WIDTH-1:0] QUEUE_EMPTY = 2'd0;
  localparam [QUEUE_COUNT_WIDTH-1:0] QUEUE_ONE = 2'd1;
  localparam [QUEUE_COUNT_WIDTH-1:0] QUEUE_FULL = 2'd2;

  reg  [    POINTER_WIDTH-1:0] write_pointer_reg;
  reg  [    POINTER_WIDTH-1:0] write_pointer_next;
  reg  [    POINTER_WIDTH-1:0] read_pointer_reg;
  reg  [    POINTER_WIDTH-1:0] read_pointer_next;
  reg  [      COUNT_WIDTH-1:0] count_reg;
  reg  [      COUNT_WIDTH-1:0] count_next;
  reg  [      COUNT_WIDTH-1:0] stored_reg;
  reg  [      COUNT_WIDTH-1:0] stored_next;
  reg                          in_flight_reg;
  reg  [QUEUE_COUNT_WIDTH-1:0] queue_count_reg;
  reg  [QUEUE_COUNT_WIDTH-1:0] queue_count_next;
  reg  [            WIDTH-1:0] head_data_reg;
  reg  [            WIDTH-1:0] head_data_next;
  reg  [            WIDTH-1:0] tail_data_reg;
  reg  [            WIDTH-1:0] tail_data_next;
  wire                         push;
  wire                         pop;
  wire [QUEUE_COUNT_WIDTH-1:0] queue_after_pop;
  wire                         bypass;
  wire                         ram_write;
  wire                         ram_read;
  wire [            WIDTH-1:0] ram_read_data;
  wire                         incoming;
  wire [            WIDTH-1:0] incoming_data;
  wire                         stored_any;

  assign s_ready = (count_reg != FULL_COUNT);
  assign m_valid = (queue_count_reg != QUEUE_EMPTY);
  assign m_data = head_data_reg;
  assign count = count_reg;
  assign push = s_valid && s_ready;
  assign pop = m_valid && m_ready;

  // Read-ahead and bypass decisions
  assign queue_after_pop = queue_count_reg - {1'b0, pop};
  assign bypass = push && (stored_reg == {COUNT_WIDTH{1'b0}}) && !in_flight_reg &&
      (queue_after_pop != QUEUE_FULL);
  assign ram_write = push && !bypass;
  assign ram_read = (stored_reg != {COUNT_WIDTH{1'b0}}) &&
      ((queue_after_pop == QUEUE_EMPTY) || ((queue_after_pop == QUEUE_ONE) && !in_flight_reg));
  assign incoming = in_flight_reg || bypass;
  assign incoming_data = in_flight_reg ? ram_read_data : s_data;

  // RAM slices. Only ram_read and ram_write move the pointers and counts. A
  // read that is not taken re-reads the head word, and a bypassed push writes
  // a free entry, so neither changes what the FIFO returns.
  assign stored_any = (stored_reg != {COUNT_WIDTH{1'b0}});

  genvar slice;
  generate
    for (slice = 0; slice < COPIES; slice = slice + 1) begin : g_slice
      localparam LOW = slice * WIDTH / COPIES;
      localparam HIGH = (slice + 1) * WIDTH / COPIES;

      wire [POINTER_WIDTH-1:0] slice_write_pointer;
      wire [POINTER_WIDTH-1:0] slice_read_pointer;
      wire                     slice_read;

      if (slice == 0) begin : g_own
        assign slice_write_pointer = write_pointer_reg;
        assign slice_read_pointer  = read_pointer_reg;
        assign slice_read          = stored_any;
      end else begin : g_copy
        (* keep *) reg [POINTER_WIDTH-1:0] write_pointer_copy_reg;
        (* keep *) reg [POINTER_WIDTH-1:0] read_pointer_copy_reg;
        (* keep *) reg                     read_copy_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            write_pointer_copy_reg <= {POINTER_WIDTH{1'b0}};
            read_pointer_copy_reg  <= {POINTER_WIDTH{1'b0}};
            read_copy_reg          <= 1'b0;
          end else begin
            write_pointer_copy_reg <= write_pointer_next;
            read_pointer_copy_reg  <= read_pointer_next;
            read_copy_reg          <= (stored_next != {COUNT_WIDTH{1'b0}});
          end
        end

        assign slice_write_pointer = write_pointer_copy_reg;
        assign slice_read_pointer  = read_pointer_copy_reg;
        assign slice_read          = read_copy_reg;
      end

      rk_ram_1r1w #(
          .WIDTH(HIGH - LOW),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk    (clk),
          .wr_en  (push),
          .wr_addr(slice_write_pointer),
          .wr_data(s_data[HIGH-1:LOW]),
          .rd_en  (slice_read),
          .rd_addr(slice_read_pointer),
          .rd_data(ram_read_data[HIGH-1:LOW])
      );
    end
  endgenerate

  // Pointers and counts
  always @(*) begin
    write_pointer_next = write_pointer_reg;
    read_pointer_next  = read_pointer_reg;
    count_next         = count_reg;
    stored_next        = stored_reg;

    if (ram_write) begin
      write_pointer_next = (write_pointer_reg == LAST_ENTRY) ? {POINTER_WIDTH{1'b0}} :
          write_pointer_reg + 1'b1;
    end
    if (ram_read) begin
      read_pointer_next = (read_pointer_reg == LAST_ENTRY) ? {POINTER_WIDTH{1'b0}} :
          read_pointer_reg + 1'b1;
    end

    if (ram_write && !ram_read) begin
      stored_next = stored_reg + 1'b1;
    end else if (ram_read && !ram_write) begin
      stored_next = stored_reg - 1'b1;
    end

    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  // Output queue
  always @(*) begin
    head_data_next   = head_data_reg;
    tail_data_next   = tail_data_reg;
    queue_count_next = queue_after_pop + {1'b0, incoming};

    if (pop) begin
      head_data_next = tail_data_reg;
    end
    if (incoming) begin
      if (queue_after_pop == QUEUE_EMPTY) begin
        head_data_next = incoming_data;
      end else begin
        tail_data_next = incoming_data;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_reg <= {POINTER_WIDTH{1'b0}};
      read_pointer_reg  <= {POINTER_WIDTH{1'b0}};
      count_reg         <= {COUNT_WIDTH{1'b0}};
      stored_reg        <= {COUNT_WIDTH{1'b0}};
      in_flight_reg     <= 1'b0;
      queue_count_reg   <= QUEUE_EMPTY;
    end else begin
      write_pointer_reg <= write_pointer_next;
      read_pointer_reg  <= read_pointer_next;
      count_reg         <= count_next;
      stored_reg        <= stored_next;
      in_flight_reg     <= ram_read;
      queue_count_reg   <= queue_count_next;
    end
  end

  always @(posedge clk) begin
    head_data_reg <= head_data_next;
    tail_data_reg <= tail_data_next;
  end

endmodule
