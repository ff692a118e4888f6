// Packer input queue for one header channel
//
// Headers enter at one per cycle and leave up to four per cycle. The packer
// selects entries in one cycle and reads them in the next, so a selected entry
// stays held until the following selection and the incoming header can be
// selected in the cycle it arrives.
`include "rk_defs.vh"

module rk_packer_header_queue #(
    parameter DEPTH = 8
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            running,
    input  wire                            flush,
    input  wire                            s_valid,
    output wire                            s_ready,
    input  wire [          `RK_SLOT_W-1:0] s_header,
    output wire [    `RK_SLOT_COUNT_W-1:0] available,
    input  wire                            advance,
    input  wire [    `RK_SLOT_COUNT_W-1:0] select_count,
    output wire [`RK_SLOTS*`RK_SLOT_W-1:0] issue_headers
);

  localparam POINTER_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam integer DEPTH_VALUE = DEPTH;
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH_VALUE[COUNT_W-1:0];
  localparam [COUNT_W-1:0] SLOTS_COUNT = `RK_SLOTS;

  reg  [`RK_SLOT_W-1:0] storage             [0:DEPTH-1];
  reg  [ POINTER_W-1:0] write_pointer_reg;
  reg  [ POINTER_W-1:0] select_pointer_reg;
  reg  [ POINTER_W-1:0] issue_pointer_reg;
  reg  [   COUNT_W-1:0] pending_count_reg;
  reg  [   COUNT_W-1:0] held_count_reg;
  reg  [   COUNT_W-1:0] issued_count_reg;
  reg  [ POINTER_W-1:0] write_pointer_next;
  reg  [ POINTER_W-1:0] select_pointer_next;
  reg  [ POINTER_W-1:0] issue_pointer_next;
  reg  [   COUNT_W-1:0] pending_count_next;
  reg  [   COUNT_W-1:0] held_count_next;
  reg  [   COUNT_W-1:0] issued_count_next;
  wire                  push;
  wire [   COUNT_W-1:0] pending_with_push;
  wire [   COUNT_W-1:0] selected;
  wire [   COUNT_W-1:0] released;

  // Intake, dropped while the link is down
  assign s_ready = running && (flush || (held_count_reg != FULL_COUNT));
  assign push = s_valid && s_ready && !flush;
  assign pending_with_push = pending_count_reg + {{(COUNT_W - 1) {1'b0}}, push};
  assign available = (pending_with_push >= SLOTS_COUNT) ? `RK_SLOTS :
      pending_with_push[`RK_SLOT_COUNT_W-1:0];

  assign selected = advance ? {{(COUNT_W - `RK_SLOT_COUNT_W) {1'b0}}, select_count} :
      {COUNT_W{1'b0}};
  assign released = advance ? issued_count_reg : {COUNT_W{1'b0}};

  // Pointers and counts
  always @(*) begin
    write_pointer_next  = write_pointer_reg + {{(POINTER_W - 1) {1'b0}}, push};
    select_pointer_next = select_pointer_reg + selected[POINTER_W-1:0];
    issue_pointer_next  = advance ? select_pointer_reg : issue_pointer_reg;
    pending_count_next  = pending_with_push - selected;
    held_count_next     = held_count_reg + {{(COUNT_W - 1) {1'b0}}, push} - released;
    issued_count_next   = advance ? selected : issued_count_reg;

    if (flush) begin
      write_pointer_next  = {POINTER_W{1'b0}};
      select_pointer_next = {POINTER_W{1'b0}};
      issue_pointer_next  = {POINTER_W{1'b0}};
      pending_count_next  = {COUNT_W{1'b0}};
      held_count_next     = {COUNT_W{1'b0}};
      issued_count_next   = {COUNT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_reg  <= {POINTER_W{1'b0}};
      select_pointer_reg <= {POINTER_W{1'b0}};
      issue_pointer_reg  <= {POINTER_W{1'b0}};
      pending_count_reg  <= {COUNT_W{1'b0}};
      held_count_reg     <= {COUNT_W{1'b0}};
      issued_count_reg   <= {COUNT_W{1'b0}};
    end else begin
      write_pointer_reg  <= write_pointer_next;
      select_pointer_reg <= select_pointer_next;
      issue_pointer_reg  <= issue_pointer_next;
      pending_count_reg  <= pending_count_next;
      held_count_reg     <= held_count_next;
      issued_count_reg   <= issued_count_next;
    end
  end

  // Storage
  always @(posedge clk) begin
    if (push) begin
      storage[write_pointer_reg] <= s_header;
    end
  end

  // Entries selected in the previous cycle
  genvar word;
  generate
    for (word = 0; word < `RK_SLOTS; word = word + 1) begin : g_issue
      wire [POINTER_W-1:0] word_pointer;
      assign word_pointer = issue_pointer_reg + word[POINTER_W-1:0];
      assign issue_headers[word*`RK_SLOT_W+:`RK_SLOT_W] = storage[word_pointer];
    end
  endgenerate

endmodule
