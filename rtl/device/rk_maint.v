// Maintenance engine
//
// We fetch 32-byte commands from a ring in GPU memory, one 64-byte beat (two
// commands) at a time, and run them one at a time in ring order. Before each
// fetch the ring line's 1 KB region is drained from the filter, so a ring line
// a CPU cache still holds dirty is written back first. A page flush holds the
// page's reads in the GPU port, waits for the marked reads to drain, then
// invalidates the page in the GPU L1s and releases the held reads.
`include "rk_defs.vh"

module rk_maint (
    input wire clk,
    input wire rst_n,
    input wire link_up,

    // Ring registers
    input  wire [         `RK_ADDR_W-1:0] cfg_ring_base,
    input  wire [`RK_RING_LOG_SIZE_W-1:0] cfg_ring_log_size,
    input  wire [   `RK_RING_INDEX_W-1:0] cfg_ring_tail,
    input  wire                           cfg_ring_enable,
    input  wire                           ring_restart,
    input  wire                           ring_clear,
    output wire [   `RK_RING_INDEX_W-1:0] ring_head,
    output wire [   `RK_RING_INDEX_W-1:0] ring_done,
    output wire                           ring_busy,
    output wire                           ring_stopped,
    output wire                           evt_ring_complete,
    output wire                           evt_ring_error,
    output wire [     `RK_RING_ERR_W-1:0] evt_ring_cause,
    output wire [   `RK_RING_INDEX_W-1:0] evt_ring_index,

    // Ring fetch, AR and R
    output wire [   `RK_MEM_ID_W-1:0] m_axi_arid,
    output wire [ `RK_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [  `RK_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [ `RK_AXI_SIZE_W-1:0] m_axi_arsize,
    output wire [`RK_AXI_BURST_W-1:0] m_axi_arburst,
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    input  wire [   `RK_MEM_ID_W-1:0] m_axi_rid,
    input  wire [ `RK_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [ `RK_AXI_RESP_W-1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,

    // Page invalidation
    output wire                        m_inval_valid,
    input  wire                        m_inval_ready,
    output wire [ `RK_LINE_ADDR_W-1:0] m_inval_line,
    output wire [`RK_INVAL_SIZE_W-1:0] m_inval_size,
    input  wire                        s_inval_ack,

    // Filter drain
    output wire                         m_drain_valid,
    input  wire                         m_drain_ready,
    output wire [`RK_REGION_ADDR_W-1:0] m_drain_first,
    output wire [  `RK_REGION_ADDR_W:0] m_drain_limit,
    input  wire                         s_drain_done,
    input  wire                         filter_trusted,

    // Page flush of the GPU port
    output wire                       m_flush_valid,
    input  wire                       m_flush_ready,
    output wire [`RK_LINE_ADDR_W-1:0] m_flush_line,
    output wire                       m_flush_size,
    input  wire                       s_flush_drained,
    output wire                       m_flush_release
);

  localparam INDEX_W = `RK_RING_INDEX_W;
  localparam ADDR_W = `RK_ADDR_W;
  localparam LINE_W = `RK_LINE_ADDR_W;
  localparam REGION_W = `RK_REGION_ADDR_W;
  localparam COMMAND_W = `RK_CMD_W;
  localparam CAUSE_W = `RK_RING_ERR_W;
  localparam OFFSET_W = `RK_LINE_OFFSET_W;
  localparam REGION_OFFSET_W = `RK_REGION_OFFSET_W;
  localparam PAGE_OFFSET_W = `RK_PAGE_OFFSET_W;
  localparam BIG_PAGE_OFFSET_W = `RK_PAGE_64K_OFFSET_W;
  localparam COMMAND_SHIFT = $clog2(`RK_CMD_BYTES);
  localparam BEAT_SHIFT = $clog2(`RK_AXI_STRB_W);
  localparam LIMIT_W = ADDR_W + 1;
  localparam IRQ_SPARE_LOW = `RK_CMD_IRQ + 1;
  localparam IRQ_SPARE_HIGH = `RK_CMD_IRQ + 7;

  localparam STATE_W = 4;
  localparam [STATE_W-1:0] IDLE = 4'd0;
  localparam [STATE_W-1:0] TRUST = 4'd1;
  localparam [STATE_W-1:0] RECALL = 4'd2;
  localparam [STATE_W-1:0] RECALL_WAIT = 4'd3;
  localparam [STATE_W-1:0] FETCH = 4'd4;
  localparam [STATE_W-1:0] FETCH_WAIT = 4'd5;
  localparam [STATE_W-1:0] DECODE = 4'd6;
  localparam [STATE_W-1:0] FLUSH = 4'd7;
  localparam [STATE_W-1:0] FLUSH_WAIT = 4'd8;
  localparam [STATE_W-1:0] INVAL = 4'd9;
  localparam [STATE_W-1:0] INVAL_WAIT = 4'd10;
  localparam [STATE_W-1:0] DRAIN = 4'd11;
  localparam [STATE_W-1:0] DRAIN_WAIT = 4'd12;
  localparam [STATE_W-1:0] COMPLETE = 4'd13;

  reg  [  STATE_W-1:0] state_reg;
  reg  [  INDEX_W-1:0] head_reg;
  reg  [  INDEX_W-1:0] done_reg;
  reg                  stopped_reg;
  reg                  active_reg;
  reg  [   ADDR_W-1:0] fetch_addr_reg;
  reg  [COMMAND_W-1:0] command_reg;
  reg  [COMMAND_W-1:0] spare_reg;
  reg                  spare_valid_reg;
  reg                  spare_published_reg;
  reg  [ REGION_W-1:0] drain_first_reg;
  reg  [   REGION_W:0] drain_limit_reg;
  reg                  complete_reg;
  reg                  error_reg;
  reg  [  CAUSE_W-1:0] cause_reg;
  reg  [  INDEX_W-1:0] error_index_reg;
  wire [  INDEX_W-1:0] index_mask;
  wire [  INDEX_W-1:0] tail;
  wire [  INDEX_W-1:0] done_plus_one;
  wire [  INDEX_W-1:0] available;
  wire                 pending;
  wire [   ADDR_W-1:0] command_addr;
  wire [   ADDR_W-1:0] beat_addr;
  wire                 fetch_error;

  // Ring pointers, modulo the ring size
  assign index_mask = ~({INDEX_W{1'b1}} << cfg_ring_log_size);
  assign tail = cfg_ring_tail & index_mask;
  assign done_plus_one = (done_reg + 1'b1) & index_mask;
  assign available = (tail - done_reg) & index_mask;
  assign pending = cfg_ring_enable && !stopped_reg && (done_reg != tail);

  // The ring base is aligned to the ring size, so the index can be ORed in
  assign command_addr = cfg_ring_base |
      {{(ADDR_W - INDEX_W - COMMAND_SHIFT) {1'b0}}, done_reg, {COMMAND_SHIFT{1'b0}}};
  assign beat_addr = {command_addr[ADDR_W-1:BEAT_SHIFT], {BEAT_SHIFT{1'b0}}};

  // Command fields
  wire [`RK_CMD_OP_W-1:0] opcode = command_reg[`RK_CMD_OPCODE];
  wire irq_flag = command_reg[`RK_CMD_IRQ];
  wire [1:0] size_field = command_reg[`RK_CMD_SIZE];
  wire [ADDR_W-1:0] addr_field = command_reg[`RK_CMD_ADDR];
  wire [LIMIT_W-1:0] limit_field = command_reg[`RK_CMD_LIMIT];
  wire is_flush = (opcode == `RK_CMD_PAGE_FLUSH);
  wire is_drain = (opcode == `RK_CMD_FILTER_DRAIN);
  wire is_fence = (opcode == `RK_CMD_FENCE);
  wire big_page = size_field[0];
  wire [LINE_W-1:0] page_line = addr_field[ADDR_W-1:OFFSET_W];

  // Malformed commands
  //
  // A field that the opcode does not use must be zero, like the reserved bits.
  wire reserved_set = (|command_reg[IRQ_SPARE_HIGH:IRQ_SPARE_LOW]) ||
      (|command_reg[`RK_CMD_ZERO_WORD0]) || (|command_reg[`RK_CMD_ZERO_ADDR]) ||
      (|command_reg[`RK_CMD_ZERO_LIMIT]);
  wire size_used = is_flush;
  wire addr_used = is_flush || is_drain;
  wire limit_used = is_drain;
  wire unused_set = (!size_used && (size_field != 2'd0)) ||
      (!addr_used && (addr_field != {ADDR_W{1'b0}})) ||
      (!limit_used && (limit_field != {LIMIT_W{1'b0}}));
  wire page_misaligned = big_page ? (|addr_field[BIG_PAGE_OFFSET_W-1:0]) :
      (|addr_field[PAGE_OFFSET_W-1:0]);
  wire flush_bad = is_flush && (size_field[1] || page_misaligned);
  wire drain_bad = is_drain && ((|addr_field[REGION_OFFSET_W-1:0]) ||
      (|limit_field[REGION_OFFSET_W-1:0]) ||
      (limit_field <= {1'b0, addr_field}));
  wire malformed = !(is_flush || is_drain || is_fence) || reserved_set || unused_set ||
      flush_bad || drain_bad;

  assign fetch_error = m_axi_rresp[1];

  // Engine state
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg           <= IDLE;
      head_reg            <= {INDEX_W{1'b0}};
      done_reg            <= {INDEX_W{1'b0}};
      stopped_reg         <= 1'b0;
      active_reg          <= 1'b0;
      spare_valid_reg     <= 1'b0;
      spare_published_reg <= 1'b0;
      complete_reg        <= 1'b0;
      error_reg           <= 1'b0;
      cause_reg           <= {CAUSE_W{1'b0}};
      error_index_reg     <= {INDEX_W{1'b0}};
    end else begin
      active_reg   <= 1'b1;
      complete_reg <= 1'b0;
      error_reg    <= 1'b0;

      case (state_reg)
        IDLE: begin
          if (pending && spare_valid_reg) begin
            state_reg       <= DECODE;
            spare_valid_reg <= 1'b0;
          end else if (pending) begin
            state_reg           <= TRUST;
            spare_published_reg <= (available > {{(INDEX_W - 1) {1'b0}}, 1'b1});
          end
        end

        TRUST: begin
          if (filter_trusted) begin
            state_reg <= RECALL;
          end
        end

        RECALL: begin
          if (m_drain_ready) begin
            state_reg <= RECALL_WAIT;
          end
        end

        RECALL_WAIT: begin
          if (s_drain_done) begin
            state_reg <= FETCH;
          end
        end

        FETCH: begin
          if (m_axi_arready) begin
            state_reg <= FETCH_WAIT;
          end
        end

        FETCH_WAIT: begin
          if (m_axi_rvalid && fetch_error) begin
            state_reg       <= IDLE;
            stopped_reg     <= 1'b1;
            error_reg       <= 1'b1;
            cause_reg       <= `RK_RING_ERR_FETCH;
            error_index_reg <= done_reg;
          end else if (m_axi_rvalid) begin
            state_reg       <= DECODE;
            spare_valid_reg <= spare_published_reg && !done_reg[0];
          end
        end

        DECODE: begin
          if (malformed) begin
            state_reg       <= IDLE;
            spare_valid_reg <= 1'b0;
            stopped_reg     <= 1'b1;
            error_reg       <= 1'b1;
            cause_reg       <= `RK_RING_ERR_MALFORMED;
            error_index_reg <= done_reg;
          end else begin
            head_reg <= done_plus_one;
            if (is_flush) begin
              state_reg <= FLUSH;
            end else if (is_drain) begin
              state_reg <= DRAIN;
            end else begin
              state_reg <= COMPLETE;
            end
          end
        end

        FLUSH: begin
          if (m_flush_ready) begin
            state_reg <= FLUSH_WAIT;
          end
        end

        FLUSH_WAIT: begin
          if (s_flush_drained) begin
            state_reg <= INVAL;
          end
        end

        INVAL: begin
          if (m_inval_ready) begin
            state_reg <= INVAL_WAIT;
          end
        end

        INVAL_WAIT: begin
          if (s_inval_ack) begin
            state_reg <= COMPLETE;
          end
        end

        DRAIN: begin
          if (m_drain_ready) begin
            state_reg <= DRAIN_WAIT;
          end
        end

        DRAIN_WAIT: begin
          if (s_drain_done) begin
            state_reg <= COMPLETE;
          end
        end

        // A ring clear during the command has already set head back to zero,
        // and done must follow it rather than count the command.
        COMPLETE: begin
          state_reg    <= IDLE;
          done_reg     <= head_reg;
          complete_reg <= irq_flag;
        end

        default: begin
          state_reg <= IDLE;
        end
      endcase

      // Restart, clear and disable
      if (ring_restart && stopped_reg) begin
        stopped_reg <= 1'b0;
      end
      if (ring_clear) begin
        head_reg <= {INDEX_W{1'b0}};
        done_reg <= {INDEX_W{1'b0}};
      end
      if (ring_clear || !cfg_ring_enable) begin
        spare_valid_reg <= 1'b0;
      end
    end
  end

  // Fetch address and the drain range, loaded as the states are entered
  always @(posedge clk) begin
    if (state_reg == IDLE) begin
      fetch_addr_reg  <= beat_addr;
      drain_first_reg <= beat_addr[ADDR_W-1:REGION_OFFSET_W];
      drain_limit_reg <= {1'b0, beat_addr[ADDR_W-1:REGION_OFFSET_W]} + 1'b1;
    end else if (state_reg == DECODE) begin
      drain_first_reg <= addr_field[ADDR_W-1:REGION_OFFSET_W];
      drain_limit_reg <= limit_field[LIMIT_W-1:REGION_OFFSET_W];
    end
  end

  // Command register: the even command of a beat keeps its odd neighbour as
  // the spare, which is used only if the driver had published it before the
  // recall, because a later store may not have reached GPU memory.
  always @(posedge clk) begin
    if ((state_reg == IDLE) && pending && spare_valid_reg) begin
      command_reg <= spare_reg;
    end else if ((state_reg == FETCH_WAIT) && m_axi_rvalid) begin
      command_reg <= done_reg[0] ? m_axi_rdata[2*COMMAND_W-1:COMMAND_W] : m_axi_rdata[COMMAND_W-1:0];
      spare_reg <= m_axi_rdata[2*COMMAND_W-1:COMMAND_W];
    end
  end

  // Outputs
  assign ring_head         = head_reg;
  assign ring_done         = done_reg;
  assign ring_busy         = (state_reg != IDLE);
  assign ring_stopped      = stopped_reg;
  assign evt_ring_complete = complete_reg;
  assign evt_ring_error    = error_reg;
  assign evt_ring_cause    = cause_reg;
  assign evt_ring_index    = error_index_reg;

  assign m_axi_arid        = `RK_MEM_ID_MAINT;
  assign m_axi_araddr      = fetch_addr_reg;
  assign m_axi_arlen       = {`RK_AXI_LEN_W{1'b0}};
  assign m_axi_arsize      = `RK_AXI_MAX_SIZE;
  assign m_axi_arburst     = `RK_AXI_BURST_INCR;
  assign m_axi_arvalid     = (state_reg == FETCH);
  assign m_axi_rready      = active_reg;

  assign m_drain_valid     = (state_reg == RECALL) || (state_reg == DRAIN);
  assign m_drain_first     = drain_first_reg;
  assign m_drain_limit     = drain_limit_reg;

  assign m_flush_valid     = (state_reg == FLUSH);
  assign m_flush_line      = page_line;
  assign m_flush_size      = big_page;
  assign m_flush_release   = (state_reg == COMPLETE) && is_flush;

  assign m_inval_valid     = (state_reg == INVAL);
  assign m_inval_line      = page_line;
  assign m_inval_size      = big_page ? `RK_INVAL_PAGE_64K : `RK_INVAL_PAGE_4K;

  wire unused_ok = &{1'b0, link_up, m_axi_rid, m_axi_rresp[0], m_axi_rlast, m_axi_rdata,
      command_addr[BEAT_SHIFT-1:0]};

endmodule
