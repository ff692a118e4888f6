// Client pipeline stages 3 and 4: pushes and the write merge
//
// Stage 3 registers what stage 2 decided and pushes ReadData, WriteDone,
// SnpResp, CompAck, snoop data and dirty victims, with the line the data
// banks read in stage 2. It also merges write bytes into that line, which
// the data banks write back in stage 4. The data and byte enables of a write
// miss wait in a slot beside its miss entry until the completion merges them,
// or, when the write has whole sectors only, writes them in stage 2.
`include "rk_defs.vh"

module rk_client_push #(
    parameter SETS  = 512,
    // One write-miss slot per miss entry
    parameter SLOTS = `RK_CLIENT_MSHRS
) (
    input wire clk,
    input wire rst_n,

    // Stage 1 write-miss completion, which reads its slot
    input wire                         s1_slot_read,
    input wire [`RK_CLIENT_MSHR_W-1:0] s1_mshr,

    // Stage 2 operation
    input wire                         s2_valid,
    input wire [  `RK_LINE_ADDR_W-1:0] s2_line,
    input wire [                  2:0] s2_way,
    input wire [`RK_CLIENT_MSHR_W-1:0] s2_mshr,
    input wire [        `RK_TAG_W-1:0] s2_tag,
    input wire [       `RK_MASK_W-1:0] s2_mask,
    input wire [                  3:0] s2_epoch,
    input wire                         s2_write,
    input wire                         s2_error,
    input wire [      `RK_MOESI_W-1:0] s2_state,
    input wire [      4*`RK_TAG_W-1:0] s2_waiter_tags,
    input wire [     4*`RK_MASK_W-1:0] s2_waiter_masks,
    input wire [                 15:0] s2_waiter_epochs,
    input wire [                  3:0] s2_waiter_valid,

    // Stage 2 decision
    input wire                         is_write,
    input wire                         is_snoop,
    input wire                         is_complete,
    input wire                         read_hit,
    input wire                         write_merge,
    input wire                         write_empty,
    input wire                         write_alloc,
    input wire                         complete_ok_fill,
    input wire                         complete_merge,
    input wire                         complete_store,
    input wire                         wb_alloc,
    input wire                         snoop_from_buffer,
    input wire [       `RK_MASK_W-1:0] snoop_data_mask,
    input wire [      `RK_MOESI_W-1:0] snoop_state,
    input wire [      `RK_MOESI_W-1:0] complete_line_state,
    input wire [`RK_CLIENT_MSHR_W-1:0] slot_free,
    input wire [                  4:0] wb_free_index,
    input wire [       `RK_MASK_W-1:0] bank_read,
    input wire [       `RK_MASK_W-1:0] merge_forward,

    // Write slot and data bank state seen by stage 2
    output wire [`RK_MASK_W-1:0] slot_mask,
    output wire [`RK_MASK_W-1:0] data_write_banks,

    // Write intake data
    input  wire [`RK_LINE_BYTES-1:0] wr_enables,
    input  wire [    `RK_LINE_W-1:0] wr_data,
    output wire                      wr_release,

    // Fill writes into the data banks
    input  wire [               1:0] fill_write_valid,
    output wire [               1:0] fill_write_grant,
    input  wire [2*$clog2(SETS)-1:0] fill_write_set,
    input  wire [               5:0] fill_write_way,
    input  wire [    `RK_MASK_W-1:0] fill_write_banks,
    input  wire [    `RK_LINE_W-1:0] fill_write_data,

    // Answer queue
    output wire                       ans_push_valid,
    output wire [                1:0] ans_push_kind,
    output wire [      `RK_ERR_W-1:0] ans_push_err,
    output wire [`RK_LINE_ADDR_W-1:0] ans_push_line,
    output wire [     `RK_LINE_W-1:0] ans_push_data,
    output wire [    4*`RK_TAG_W-1:0] ans_push_tags,
    output wire [   4*`RK_MASK_W-1:0] ans_push_masks,
    output wire [               15:0] ans_push_epochs,
    output wire [                3:0] ans_push_waiters,

    // Fabric responses and snoop data
    output wire                       crsp_push_valid,
    output wire [   `RK_FAB_OP_W-1:0] crsp_push_op,
    output wire [  `RK_FAB_TXN_W-1:0] crsp_push_txn,
    output wire [`RK_LINE_ADDR_W-1:0] crsp_push_line,
    output wire [    `RK_MOESI_W-1:0] crsp_push_state,
    output wire                       crsp_push_data,
    output wire                       sdat_push_valid,
    output wire [  `RK_FAB_TXN_W-1:0] sdat_push_txn,
    output wire [`RK_LINE_ADDR_W-1:0] sdat_push_line,
    output wire [     `RK_MASK_W-1:0] sdat_push_mask,
    output wire [     `RK_LINE_W-1:0] sdat_push_data,

    // Writeback buffer data
    output wire                  wb_data_write_valid,
    output wire [           4:0] wb_data_write_index,
    output wire [`RK_LINE_W-1:0] wb_data_write,
    input  wire [`RK_LINE_W-1:0] wb_snoop_read_data
);

  localparam SET_W = $clog2(SETS);
  localparam SLOT_ADDR_W = $clog2(SLOTS);
  localparam SLOT_DATA_W = `RK_TAG_W + 4 + `RK_LINE_BYTES + `RK_LINE_W;

  // Answer kinds
  localparam [1:0] KIND_DATA = 2'd0;
  localparam [1:0] KIND_READ_ERROR = 2'd1;
  localparam [1:0] KIND_WRITE_DONE = 2'd2;

  wire [SET_W-1:0] s2_set = s2_line[SET_W-1:0];

  // Write data of a write miss waits beside its miss entry. A completion
  // takes its slot's mask in stage 1, so that the stage 2 decision does not
  // wait for a selection among all the slots.
  reg [`RK_MASK_W-1:0] slot_mask_reg   [0:SLOTS-1];
  reg [`RK_MASK_W-1:0] s2_slot_mask_reg;

  always @(posedge clk) begin
    s2_slot_mask_reg <= slot_mask_reg[s1_mshr[SLOT_ADDR_W-1:0]];
  end

  assign slot_mask = s2_slot_mask_reg;

  // Stage 3 registers
  reg                         s3_ans_push_reg;
  reg [                  1:0] s3_ans_kind_reg;
  reg [        `RK_ERR_W-1:0] s3_ans_err_reg;
  reg [  `RK_LINE_ADDR_W-1:0] s3_line_reg;
  reg [      4*`RK_TAG_W-1:0] s3_tags_reg;
  reg [     4*`RK_MASK_W-1:0] s3_masks_reg;
  reg [                 15:0] s3_epochs_reg;
  reg [                  3:0] s3_waiters_reg;
  reg                         s3_crsp_push_reg;
  reg [     `RK_FAB_OP_W-1:0] s3_crsp_op_reg;
  reg [    `RK_FAB_TXN_W-1:0] s3_txn_reg;
  reg [      `RK_MOESI_W-1:0] s3_crsp_state_reg;
  reg                         s3_sdat_push_reg;
  reg                         s3_sdat_from_buffer_reg;
  reg [       `RK_MASK_W-1:0] s3_sdat_mask_reg;
  reg                         s3_wb_write_reg;
  reg [                  4:0] s3_wb_index_reg;
  reg                         s3_merge_reg;
  reg                         s3_merge_from_slot_reg;
  reg [       `RK_MASK_W-1:0] s3_merge_forward_reg;
  reg [       `RK_MASK_W-1:0] s3_merge_mask_reg;
  reg [            SET_W-1:0] s3_set_reg;
  reg [                  2:0] s3_way_reg;
  reg                         s3_slot_write_reg;
  reg                         s3_write_pop_reg;
  reg [`RK_CLIENT_MSHR_W-1:0] s3_slot_reg;
  reg                         s3_slot_answer_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_ans_push_reg   <= 1'b0;
      s3_crsp_push_reg  <= 1'b0;
      s3_sdat_push_reg  <= 1'b0;
      s3_wb_write_reg   <= 1'b0;
      s3_merge_reg      <= 1'b0;
      s3_slot_write_reg <= 1'b0;
      s3_write_pop_reg  <= 1'b0;
    end else begin
      s3_ans_push_reg   <= read_hit || write_merge || write_empty || is_complete;
      s3_crsp_push_reg  <= is_snoop || is_complete;
      s3_sdat_push_reg  <= is_snoop && (snoop_data_mask != {`RK_MASK_W{1'b0}});
      s3_wb_write_reg   <= wb_alloc;
      s3_merge_reg      <= write_merge || (complete_ok_fill && s2_write && complete_merge);
      s3_slot_write_reg <= write_alloc;
      s3_write_pop_reg  <= write_merge || write_alloc || write_empty;
    end
  end

  always @(posedge clk) begin
    if (s2_valid) begin
      s3_line_reg             <= s2_line;
      s3_set_reg              <= s2_set;
      s3_way_reg              <= s2_way;
      s3_txn_reg              <= is_complete ? {1'b0, s2_mshr} : s2_tag[`RK_FAB_TXN_W-1:0];
      s3_crsp_op_reg          <= is_snoop ? `RK_FAB_SNP_RESP : `RK_FAB_COMP_ACK;
      s3_crsp_state_reg       <= is_snoop ? snoop_state : complete_line_state;
      s3_sdat_from_buffer_reg <= snoop_from_buffer;
      s3_sdat_mask_reg        <= snoop_data_mask;
      s3_wb_index_reg         <= wb_free_index;
      s3_merge_from_slot_reg  <= is_complete;
      s3_merge_mask_reg       <= is_complete ? slot_mask : s2_mask;
      s3_merge_forward_reg    <= merge_forward;
      s3_slot_reg             <= is_complete ? s2_mshr : slot_free;
      s3_slot_answer_reg      <= is_complete && s2_write;
      // An error completion carries the Comp's err code in its state field
      s3_ans_err_reg          <= s2_error ? s2_state : `RK_ERR_OK;
      if (is_complete) begin
        if (s2_write) begin
          s3_ans_kind_reg <= KIND_WRITE_DONE;
          s3_tags_reg     <= {(4 * `RK_TAG_W) {1'b0}};
          s3_masks_reg    <= {{(3 * `RK_MASK_W) {1'b0}}, slot_mask};
          s3_epochs_reg   <= 16'd0;
          s3_waiters_reg  <= 4'b0001;
        end else begin
          s3_ans_kind_reg <= s2_error ? KIND_READ_ERROR : KIND_DATA;
          s3_tags_reg     <= s2_waiter_tags;
          s3_masks_reg    <= s2_waiter_masks;
          s3_epochs_reg   <= s2_waiter_epochs;
          s3_waiters_reg  <= s2_waiter_valid;
        end
      end else begin
        s3_ans_kind_reg <= is_write ? KIND_WRITE_DONE : KIND_DATA;
        s3_tags_reg     <= {{(3 * `RK_TAG_W) {1'b0}}, s2_tag};
        s3_masks_reg    <= {{(3 * `RK_MASK_W) {1'b0}}, s2_mask};
        s3_epochs_reg   <= {12'd0, s2_epoch};
        s3_waiters_reg  <= 4'b0001;
      end
    end
  end

  // Write slot of a write miss: its mask in flops, the rest in RAM. The
  // completion reads the RAM in stage 1, so a completion with whole sectors
  // can write them in stage 2. The read data must hold until stage 3 for the
  // WriteDone and the merge, which is safe because stage 0 never takes a
  // completion right behind another.
  integer slot;

  always @(posedge clk) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (write_alloc && (slot_free == slot[`RK_CLIENT_MSHR_W-1:0])) begin
        slot_mask_reg[slot] <= s2_mask;
      end
    end
  end

  wire [   SLOT_DATA_W-1:0] slot_read_data;
  wire [     `RK_TAG_W-1:0] slot_tag;
  wire [               3:0] slot_epoch;
  wire [`RK_LINE_BYTES-1:0] slot_enables;
  wire [    `RK_LINE_W-1:0] slot_data;

  rk_ram_1r1w #(
      .WIDTH(SLOT_DATA_W),
      .DEPTH(SLOTS)
  ) u_slot_ram (
      .clk    (clk),
      .wr_en  (s3_slot_write_reg),
      .wr_addr(s3_slot_reg[SLOT_ADDR_W-1:0]),
      .wr_data({s3_tags_reg[`RK_TAG_W-1:0], s3_epochs_reg[3:0], wr_enables, wr_data}),
      .rd_en  (s1_slot_read),
      .rd_addr(s1_mshr[SLOT_ADDR_W-1:0]),
      .rd_data(slot_read_data)
  );

  assign {slot_tag, slot_epoch, slot_enables, slot_data} = slot_read_data;

  assign wr_release = s3_write_pop_reg;

  // Data banks: stage 2 reads, stage 3 merges, stage 4 writes back
  wire [`RK_LINE_W-1:0] line_read_data;

  rk_client_data #(
      .SETS(SETS)
  ) u_data (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_banks   (bank_read),
      .read_set     (s2_set),
      .read_way     (s2_way),
      .read_data    (line_read_data),
      .store_banks  (complete_store ? slot_mask : {`RK_MASK_W{1'b0}}),
      .store_data   (slot_data),
      .merge_valid  (s3_merge_reg),
      .merge_banks  (s3_merge_mask_reg),
      .merge_set    (s3_set_reg),
      .merge_way    (s3_way_reg),
      .merge_enables(s3_merge_from_slot_reg ? slot_enables : wr_enables),
      .merge_data   (s3_merge_from_slot_reg ? slot_data : wr_data),
      .merge_forward(s3_merge_forward_reg),
      .write_banks  (data_write_banks),
      .fill_valid   (fill_write_valid),
      .fill_grant   (fill_write_grant),
      .fill_set     (fill_write_set),
      .fill_way     (fill_write_way),
      .fill_banks   (fill_write_banks),
      .fill_data    (fill_write_data)
  );

  // Stage 3 pushes
  assign ans_push_valid = s3_ans_push_reg;
  assign ans_push_kind = s3_ans_kind_reg;
  assign ans_push_err = s3_ans_err_reg;
  assign ans_push_line = s3_line_reg;
  assign ans_push_data = line_read_data;
  assign ans_push_tags = s3_slot_answer_reg ? {{(3 * `RK_TAG_W) {1'b0}}, slot_tag} : s3_tags_reg;
  assign ans_push_masks = s3_masks_reg;
  assign ans_push_epochs = s3_slot_answer_reg ? {12'd0, slot_epoch} : s3_epochs_reg;
  assign ans_push_waiters = s3_waiters_reg;

  assign crsp_push_valid = s3_crsp_push_reg;
  assign crsp_push_op = s3_crsp_op_reg;
  assign crsp_push_txn = s3_txn_reg;
  assign crsp_push_line = s3_line_reg;
  assign crsp_push_state = s3_crsp_state_reg;
  assign crsp_push_data = (s3_crsp_op_reg == `RK_FAB_SNP_RESP) &&
      (s3_sdat_mask_reg != {`RK_MASK_W{1'b0}});

  assign sdat_push_valid = s3_sdat_push_reg;
  assign sdat_push_txn = s3_txn_reg;
  assign sdat_push_line = s3_line_reg;
  assign sdat_push_mask = s3_sdat_mask_reg;
  assign sdat_push_data = s3_sdat_from_buffer_reg ? wb_snoop_read_data : line_read_data;

  assign wb_data_write_valid = s3_wb_write_reg;
  assign wb_data_write_index = s3_wb_index_reg;
  assign wb_data_write = line_read_data;

endmodule
