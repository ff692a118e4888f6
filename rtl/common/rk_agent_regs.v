// Registers, counters and error logs behind the APB slave of either agent.
// DEVICE selects the device map, with the ring registers and the coalescer and
// filter counters, or the host map with the client and proxy counters, and the
// top ties off the other build's inputs. Statistics are staged for one cycle
// before they are added, and a read returns what the registers and inputs held
// in its setup cycle.
`include "rk_defs.vh"

module rk_agent_regs #(
    parameter DEVICE         = 1,
    parameter FILTER_COUNT_W = 14
) (
    input wire clk,
    input wire rst_n,

    // APB slave
    input  wire                      s_apb_psel,
    input  wire                      s_apb_penable,
    input  wire                      s_apb_pwrite,
    input  wire [`RK_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`RK_APB_DATA_W-1:0] s_apb_pwdata,
    output reg  [`RK_APB_DATA_W-1:0] s_apb_prdata,
    output wire                      s_apb_pready,
    output reg                       s_apb_pslverr,

    // Control and status
    output wire [`RK_GRANULE_W-1:0] cfg_granule,
    input  wire                     link_up,
    input  wire                     evt_link_down,
    input  wire                     filter_trusted,
    output wire                     irq,

    // Link statistics, both builds
    input wire                        stat_flit_tx,
    input wire [`RK_SLOT_COUNT_W-1:0] stat_slots_tx,
    input wire [`RK_SLOT_COUNT_W-1:0] stat_data_slots_tx,
    input wire                        stat_flit_rx,
    input wire                        stat_crc_error,
    input wire [       `RK_SEQ_W-1:0] stat_crc_seq,
    input wire                        stat_replay,
    input wire                        stat_idle_tx,
    input wire [`RK_SLOT_COUNT_W-1:0] stat_slots_rx,
    input wire [`RK_SLOT_COUNT_W-1:0] stat_data_slots_rx,

    // Device statistics
    input wire                      stat_read,
    input wire                      stat_read_merged,
    input wire                      stat_followup,
    input wire                      stat_read_req,
    input wire [`RK_SECTOR_IDX_W:0] stat_sectors_req,
    input wire [`RK_SECTOR_IDX_W:0] stat_sectors_rx,
    input wire [`RK_SECTOR_IDX_W:0] stat_sectors_discarded,
    input wire                      stat_write,
    input wire [FILTER_COUNT_W-1:0] filter_valid_count,
    input wire                      stat_recall,
    input wire                      stat_recall_done,
    input wire                      stat_victim_wait,
    input wire                      stat_host_req,
    input wire                      stat_parked,

    // Host statistics
    input wire stat_hit,
    input wire stat_miss,
    input wire stat_snoop,
    input wire stat_writeback,
    input wire stat_proxy_read,
    input wire stat_proxy_claim,
    input wire stat_proxy_write,
    input wire stat_recall_rx,
    input wire stat_recall_line,

    // Recall trackers busy, both builds
    input wire [`RK_RECALL_TAG_W:0] recalls_in_flight,

    // Error events, protocol errors counted per cycle
    input wire [`RK_LOG_COUNT_W-1:0] evt_protocol_count,
    input wire [      `RK_ERR_W-1:0] evt_protocol_code,
    input wire [`RK_LINE_ADDR_W-1:0] evt_protocol_addr,
    input wire                       evt_memory_error,
    input wire [      `RK_ERR_W-1:0] evt_memory_code,
    input wire [`RK_LINE_ADDR_W-1:0] evt_memory_line,
    input wire                       evt_poison_error,
    input wire [`RK_LINE_ADDR_W-1:0] evt_poison_line,

    // Command ring, device
    output wire [         `RK_ADDR_W-1:0] cfg_ring_base,
    output wire [`RK_RING_LOG_SIZE_W-1:0] cfg_ring_log_size,
    output wire [   `RK_RING_INDEX_W-1:0] cfg_ring_tail,
    output wire                           cfg_ring_enable,
    output wire                           ring_restart,
    output wire                           ring_clear,
    input  wire [   `RK_RING_INDEX_W-1:0] ring_head,
    input  wire [   `RK_RING_INDEX_W-1:0] ring_done,
    input  wire                           ring_busy,
    input  wire                           ring_stopped,
    input  wire                           evt_ring_complete,
    input  wire                           evt_ring_error,
    input  wire [     `RK_RING_ERR_W-1:0] evt_ring_cause,
    input  wire [   `RK_RING_INDEX_W-1:0] evt_ring_index
);

  localparam DATA_W = `RK_APB_DATA_W;
  localparam ADDR_W = `RK_APB_ADDR_W;
  localparam IRQ_W = `RK_IRQ_W;
  localparam INCREMENT_W = `RK_SECTOR_IDX_W + 1;
  localparam LINK_COUNTERS = 10;
  localparam BUILD_SLOTS = 16;
  localparam CLASSES = `RK_LOG_CLASSES;
  localparam LOG_SLOTS = 8;

  // Slots of the build's block at 0x080: present, and which hold a counter
  // rather than a gauge
  localparam [BUILD_SLOTS-1:0] SLOT_PRESENT = DEVICE ? 16'hFFFF : 16'h07FF;
  localparam [BUILD_SLOTS-1:0] SLOT_COUNTER = DEVICE ? 16'hECFF : 16'h05FF;
  localparam SLOT_FILTER_VALID = 8;
  localparam SLOT_FILTER_HIGH = 9;
  localparam SLOT_RECALLS = DEVICE ? 12 : 9;
  localparam [7:0] CLASS_PRESENT = DEVICE ? 8'b0000_1111 : 8'b0001_0111;
  localparam [IRQ_W-1:0] IRQ_PRESENT = DEVICE ? 7'h3F : 7'h67;

  // APB phases
  wire setup_phase = s_apb_psel & ~s_apb_penable;
  wire write_access = rst_n & s_apb_psel & s_apb_penable & s_apb_pwrite;

  // Write decode
  wire control_write = write_access && s_apb_paddr == `RK_REG_CONTROL;
  wire irq_enable_write = write_access && s_apb_paddr == `RK_REG_IRQ_ENABLE;
  wire irq_status_write = write_access && s_apb_paddr == `RK_REG_IRQ_STATUS;
  wire cnt_control_write = write_access && s_apb_paddr == `RK_REG_CNT_CONTROL;
  wire base_lo_write = write_access && s_apb_paddr == `RK_REG_RING_BASE_LO;
  wire base_hi_write = write_access && s_apb_paddr == `RK_REG_RING_BASE_HI;
  wire ring_size_write = write_access && s_apb_paddr == `RK_REG_RING_SIZE;
  wire tail_write = write_access && s_apb_paddr == `RK_REG_RING_TAIL;
  wire ring_control_write = write_access && s_apb_paddr == `RK_REG_RING_CONTROL;

  assign s_apb_pready = 1'b1;

  // Control, interrupts and ERROR_LOG
  reg [`RK_GRANULE_W-1:0] control_reg;
  reg [IRQ_W-1:0] irq_status_reg;
  reg [IRQ_W-1:0] irq_enable_reg;
  reg [`RK_ERR_W-1:0] error_log_reg;
  reg error_logged_reg;

  wire [IRQ_W-1:0] irq_events;
  wire evt_protocol_error = |evt_protocol_count;

  assign irq_events[`RK_IRQ_LINK_DOWN]      = evt_link_down;
  assign irq_events[`RK_IRQ_LINK_ERROR]     = stat_crc_error;
  assign irq_events[`RK_IRQ_PROTOCOL_ERROR] = evt_protocol_error;
  assign irq_events[`RK_IRQ_RING_COMPLETE]  = evt_ring_complete;
  assign irq_events[`RK_IRQ_RING_ERROR]     = evt_ring_error;
  assign irq_events[`RK_IRQ_MEMORY_ERROR]   = evt_memory_error;
  assign irq_events[`RK_IRQ_POISON]         = evt_poison_error;

  wire [IRQ_W-1:0] irq_clear = irq_status_write ? s_apb_pwdata[IRQ_W-1:0] : {IRQ_W{1'b0}};
  wire protocol_cleared = irq_clear[`RK_IRQ_PROTOCOL_ERROR];

  always @(posedge clk) begin
    if (!rst_n) begin
      control_reg      <= `RK_GRANULE_16;
      irq_enable_reg   <= {IRQ_W{1'b0}};
      irq_status_reg   <= {IRQ_W{1'b0}};
      error_log_reg    <= `RK_ERR_OK;
      error_logged_reg <= 1'b0;
    end else begin
      if (control_write) begin
        control_reg <= s_apb_pwdata[`RK_GRANULE_W-1:0];
      end
      if (irq_enable_write) begin
        irq_enable_reg <= s_apb_pwdata[IRQ_W-1:0] & IRQ_PRESENT;
      end

      // An event in the clearing cycle stays set
      irq_status_reg <= ((irq_status_reg & ~irq_clear) | irq_events) & IRQ_PRESENT;

      if (protocol_cleared) begin
        error_logged_reg <= evt_protocol_error;
        error_log_reg    <= evt_protocol_error ? evt_protocol_code : `RK_ERR_OK;
      end else if (evt_protocol_error && !error_logged_reg) begin
        error_log_reg    <= evt_protocol_code;
        error_logged_reg <= 1'b1;
      end
    end
  end

  assign cfg_granule = control_reg;
  assign irq = |(irq_status_reg & irq_enable_reg);

  // Snapshot and clear
  wire counters_snapshot = cnt_control_write & s_apb_pwdata[`RK_CNT_SNAPSHOT];
  wire counters_clear = cnt_control_write & s_apb_pwdata[`RK_CNT_CLEAR];

  // Link counters
  wire [LINK_COUNTERS*INCREMENT_W-1:0] link_increment;
  wire [DATA_W-1:0] link_count[0:BUILD_SLOTS-1];
  wire [DATA_W-1:0] link_shadow[0:BUILD_SLOTS-1];

  assign link_increment = {
    {1'b0, stat_data_slots_rx},
    {1'b0, stat_slots_rx},
    {3'd0, link_up},
    {3'd0, stat_idle_tx},
    {3'd0, stat_replay},
    {3'd0, stat_crc_error},
    {3'd0, stat_flit_rx},
    {1'b0, stat_data_slots_tx},
    {1'b0, stat_slots_tx},
    {3'd0, stat_flit_tx}
  };

  genvar index;
  generate
    for (index = LINK_COUNTERS; index < BUILD_SLOTS; index = index + 1) begin : g_link_absent
      assign link_count[index]  = {DATA_W{1'b0}};
      assign link_shadow[index] = {DATA_W{1'b0}};
    end

    for (index = 0; index < LINK_COUNTERS; index = index + 1) begin : g_link
      rk_agent_regs_counter #(
          .INCREMENT_W(INCREMENT_W)
      ) u_counter (
          .clk      (clk),
          .rst_n    (rst_n),
          .increment(link_increment[index*INCREMENT_W+:INCREMENT_W]),
          .clear    (counters_clear),
          .snapshot (counters_snapshot),
          .count    (link_count[index]),
          .shadow   (link_shadow[index])
      );
    end
  endgenerate

  // Build counters and gauges
  wire [BUILD_SLOTS*INCREMENT_W-1:0] device_increment;
  wire [BUILD_SLOTS*INCREMENT_W-1:0] host_increment;
  wire [BUILD_SLOTS*INCREMENT_W-1:0] build_increment;
  wire [DATA_W-1:0] build_value[0:BUILD_SLOTS-1];
  wire [DATA_W-1:0] build_shadow[0:BUILD_SLOTS-1];

  assign device_increment = {
    {3'd0, stat_parked},
    {3'd0, stat_host_req},
    {3'd0, stat_victim_wait},
    4'd0,
    {3'd0, stat_recall_done},
    {3'd0, stat_recall},
    4'd0,
    4'd0,
    {3'd0, stat_write},
    stat_sectors_discarded,
    stat_sectors_rx,
    stat_sectors_req,
    {3'd0, stat_read_req},
    {3'd0, stat_followup},
    {3'd0, stat_read_merged},
    {3'd0, stat_read}
  };

  assign host_increment = {
    4'd0,
    4'd0,
    4'd0,
    4'd0,
    4'd0,
    {3'd0, evt_poison_error},
    4'd0,
    {3'd0, stat_recall_line},
    {3'd0, stat_recall_rx},
    {3'd0, stat_proxy_write},
    {3'd0, stat_proxy_claim},
    {3'd0, stat_proxy_read},
    {3'd0, stat_writeback},
    {3'd0, stat_snoop},
    {3'd0, stat_miss},
    {3'd0, stat_hit}
  };

  assign build_increment = DEVICE ? device_increment : host_increment;

  generate
    for (index = 0; index < BUILD_SLOTS; index = index + 1) begin : g_build
      if (SLOT_COUNTER[index]) begin : g_counter
        rk_agent_regs_counter #(
            .INCREMENT_W(INCREMENT_W)
        ) u_counter (
            .clk      (clk),
            .rst_n    (rst_n),
            .increment(build_increment[index*INCREMENT_W+:INCREMENT_W]),
            .clear    (counters_clear),
            .snapshot (counters_snapshot),
            .count    (build_value[index]),
            .shadow   (build_shadow[index])
        );
      end
    end
  endgenerate

  // Gauges. The high mark compares the input rather than the staged gauge,
  // so it never reads below FILTER_VALID.
  reg [FILTER_COUNT_W-1:0] filter_valid_reg;
  reg [FILTER_COUNT_W-1:0] filter_high_reg;
  reg [`RK_RECALL_TAG_W:0] recalls_reg;
  reg [FILTER_COUNT_W-1:0] filter_valid_shadow_reg;
  reg [FILTER_COUNT_W-1:0] filter_high_shadow_reg;
  reg [`RK_RECALL_TAG_W:0] recalls_shadow_reg;

  wire [FILTER_COUNT_W-1:0] filter_high_next =
      filter_valid_count > filter_high_reg ? filter_valid_count : filter_high_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      filter_valid_reg        <= {FILTER_COUNT_W{1'b0}};
      filter_high_reg         <= {FILTER_COUNT_W{1'b0}};
      recalls_reg             <= {(`RK_RECALL_TAG_W + 1) {1'b0}};
      filter_valid_shadow_reg <= {FILTER_COUNT_W{1'b0}};
      filter_high_shadow_reg  <= {FILTER_COUNT_W{1'b0}};
      recalls_shadow_reg      <= {(`RK_RECALL_TAG_W + 1) {1'b0}};
    end else begin
      filter_valid_reg <= DEVICE ? filter_valid_count : {FILTER_COUNT_W{1'b0}};
      filter_high_reg  <= !DEVICE ? {FILTER_COUNT_W{1'b0}} :
                          counters_clear ? filter_valid_count : filter_high_next;
      recalls_reg <= recalls_in_flight;
      if (counters_snapshot) begin
        filter_valid_shadow_reg <= DEVICE ? filter_valid_count : {FILTER_COUNT_W{1'b0}};
        filter_high_shadow_reg  <= DEVICE ? filter_high_next : {FILTER_COUNT_W{1'b0}};
        recalls_shadow_reg      <= recalls_in_flight;
      end
    end
  end

  generate
    for (index = 0; index < BUILD_SLOTS; index = index + 1) begin : g_gauge
      if (!SLOT_COUNTER[index]) begin : g_value
        if (DEVICE && index == SLOT_FILTER_VALID) begin : g_filter_valid
          assign build_value[index] = {{(DATA_W - FILTER_COUNT_W) {1'b0}}, filter_valid_reg};
          assign build_shadow[index] = {
            {(DATA_W - FILTER_COUNT_W) {1'b0}}, filter_valid_shadow_reg
          };
        end else if (DEVICE && index == SLOT_FILTER_HIGH) begin : g_filter_high
          assign build_value[index] = {{(DATA_W - FILTER_COUNT_W) {1'b0}}, filter_high_reg};
          assign build_shadow[index] = {{(DATA_W - FILTER_COUNT_W) {1'b0}}, filter_high_shadow_reg};
        end else if (index == SLOT_RECALLS) begin : g_recalls
          assign build_value[index] = {{(DATA_W - `RK_RECALL_TAG_W - 1) {1'b0}}, recalls_reg};
          assign build_shadow[index] = {
            {(DATA_W - `RK_RECALL_TAG_W - 1) {1'b0}}, recalls_shadow_reg
          };
        end else begin : g_absent
          assign build_value[index]  = {DATA_W{1'b0}};
          assign build_shadow[index] = {DATA_W{1'b0}};
        end
      end
    end
  endgenerate

  // Error logs at 0x100, 16 bytes a class. A write to a class's CODE clears it.
  wire [`RK_LOG_CLASS_W-1:0] log_class = s_apb_paddr[6:4];
  wire in_log_block = s_apb_paddr[ADDR_W-1:7] == 5'h02;
  wire log_code_write = write_access && in_log_block && s_apb_paddr[3:0] == 4'h0;
  wire [CLASSES*`RK_LOG_COUNT_W-1:0] log_count;
  wire [CLASSES*`RK_LOG_CODE_W-1:0] log_code;
  wire [CLASSES*`RK_LINE_ADDR_W-1:0] log_addr;
  wire [DATA_W-1:0] log_word[0:4*LOG_SLOTS-1];

  assign log_count = {
    {{(`RK_LOG_COUNT_W - 1) {1'b0}}, evt_poison_error},
    {{(`RK_LOG_COUNT_W - 1) {1'b0}}, evt_ring_error},
    {{(`RK_LOG_COUNT_W - 1) {1'b0}}, evt_memory_error},
    {{(`RK_LOG_COUNT_W - 1) {1'b0}}, stat_crc_error},
    evt_protocol_count
  };
  assign log_code = {
    {{(`RK_LOG_CODE_W - `RK_ERR_W) {1'b0}}, `RK_ERR_POISON},
    {{(`RK_LOG_CODE_W - `RK_RING_ERR_W) {1'b0}}, evt_ring_cause},
    {{(`RK_LOG_CODE_W - `RK_ERR_W) {1'b0}}, evt_memory_code},
    {{(`RK_LOG_CODE_W - `RK_ERR_W) {1'b0}}, `RK_ERR_LINK},
    {{(`RK_LOG_CODE_W - `RK_ERR_W) {1'b0}}, evt_protocol_code}
  };
  assign log_addr = {
    evt_poison_line,
    {{(`RK_LINE_ADDR_W - `RK_RING_INDEX_W) {1'b0}}, evt_ring_index},
    evt_memory_line,
    {{(`RK_LINE_ADDR_W - `RK_SEQ_W) {1'b0}}, stat_crc_seq},
    evt_protocol_addr
  };

  generate
    for (index = 0; index < LOG_SLOTS; index = index + 1) begin : g_log
      if (CLASS_PRESENT[index]) begin : g_present
        localparam [`RK_LOG_CLASS_W-1:0] CLASS = index;

        rk_agent_regs_log u_log (
            .clk         (clk),
            .rst_n       (rst_n),
            .error_count (log_count[index*`RK_LOG_COUNT_W+:`RK_LOG_COUNT_W]),
            .error_code  (log_code[index*`RK_LOG_CODE_W+:`RK_LOG_CODE_W]),
            .error_addr  (log_addr[index*`RK_LINE_ADDR_W+:`RK_LINE_ADDR_W]),
            .clear       (log_code_write && log_class == CLASS),
            .code_word   (log_word[4*index]),
            .addr_lo_word(log_word[4*index+1]),
            .addr_hi_word(log_word[4*index+2]),
            .count_word  (log_word[4*index+3])
        );
      end else begin : g_absent
        assign log_word[4*index]   = {DATA_W{1'b0}};
        assign log_word[4*index+1] = {DATA_W{1'b0}};
        assign log_word[4*index+2] = {DATA_W{1'b0}};
        assign log_word[4*index+3] = {DATA_W{1'b0}};
      end
    end
  endgenerate

  // Command ring
  localparam RING_INDEX_W = `RK_RING_INDEX_W;
  localparam RING_SIZE_W = `RK_RING_LOG_SIZE_W;
  localparam BASE_LO_W = DATA_W - `RK_RING_BASE_ALIGN_W;
  localparam BASE_HI_W = `RK_ADDR_W - DATA_W;

  reg [BASE_LO_W-1:0] ring_base_lo_reg;
  reg [BASE_HI_W-1:0] ring_base_hi_reg;
  reg [RING_SIZE_W-1:0] ring_size_reg;
  reg [RING_INDEX_W-1:0] ring_tail_reg;
  reg [RING_INDEX_W-1:0] ring_index_mask_reg;
  reg ring_enable_reg;
  reg ring_error_valid_reg;
  reg [`RK_RING_ERR_W-1:0] ring_error_cause_reg;
  reg [RING_INDEX_W-1:0] ring_error_index_reg;

  wire [RING_SIZE_W-1:0] size_written = s_apb_pwdata[RING_SIZE_W-1:0];
  wire size_in_range = size_written >= `RK_RING_LOG_SIZE_MIN &&
      size_written <= `RK_RING_LOG_SIZE_MAX;
  wire ring_idle = !ring_enable_reg && !ring_busy;
  wire base_taken = ring_idle && (base_lo_write || base_hi_write);
  wire size_taken = ring_idle && ring_size_write && size_in_range;
  // The pulses come straight from the access cycle, so the engine clears its
  // pointers at the same edge as RING_TAIL and a read right after sees zeros.
  wire ring_clear_pulse = DEVICE && (base_taken || size_taken);
  wire ring_restart_pulse = DEVICE && ring_control_write && s_apb_pwdata[`RK_RING_RESTART];

  // Index mask of the ring size: bit i set when i is below the size
  wire [RING_INDEX_W-1:0] size_mask;

  generate
    for (index = 0; index < RING_INDEX_W; index = index + 1) begin : g_mask
      assign size_mask[index] = size_written > index;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      ring_base_lo_reg     <= {BASE_LO_W{1'b0}};
      ring_base_hi_reg     <= {BASE_HI_W{1'b0}};
      ring_size_reg        <= `RK_RING_LOG_SIZE_MIN;
      ring_index_mask_reg  <= {{(RING_INDEX_W - 1) {1'b0}}, 1'b1};
      ring_tail_reg        <= {RING_INDEX_W{1'b0}};
      ring_enable_reg      <= 1'b0;
      ring_error_valid_reg <= 1'b0;
      ring_error_cause_reg <= {`RK_RING_ERR_W{1'b0}};
      ring_error_index_reg <= {RING_INDEX_W{1'b0}};
    end else if (DEVICE) begin
      if (base_taken && base_lo_write) begin
        ring_base_lo_reg <= s_apb_pwdata[DATA_W-1:`RK_RING_BASE_ALIGN_W];
      end
      if (base_taken && base_hi_write) begin
        ring_base_hi_reg <= s_apb_pwdata[BASE_HI_W-1:0];
      end
      if (size_taken) begin
        ring_size_reg       <= size_written;
        ring_index_mask_reg <= size_mask;
      end

      if (ring_clear_pulse) begin
        ring_tail_reg <= {RING_INDEX_W{1'b0}};
      end else if (tail_write) begin
        ring_tail_reg <= s_apb_pwdata[RING_INDEX_W-1:0] & ring_index_mask_reg;
      end

      if (ring_control_write) begin
        ring_enable_reg <= s_apb_pwdata[`RK_RING_ENABLE];
      end

      // A new error wins over a restart in the same cycle
      if (evt_ring_error) begin
        ring_error_valid_reg <= 1'b1;
        ring_error_cause_reg <= evt_ring_cause;
        ring_error_index_reg <= evt_ring_index;
      end else if (ring_restart_pulse) begin
        ring_error_valid_reg <= 1'b0;
      end
    end
  end

  assign cfg_ring_base     = {ring_base_hi_reg, ring_base_lo_reg, {`RK_RING_BASE_ALIGN_W{1'b0}}};
  assign cfg_ring_log_size = ring_size_reg;
  assign cfg_ring_tail     = ring_tail_reg;
  assign cfg_ring_enable   = ring_enable_reg;
  assign ring_restart      = ring_restart_pulse;
  assign ring_clear        = ring_clear_pulse;

  // Read mux, by 64-byte block: counters at 0x040 and 0x080, shadows at 0x240 and 0x280
  wire aligned = s_apb_paddr[1:0] == 2'b00;
  wire [3:0] word = s_apb_paddr[5:2];
  wire in_link = aligned && s_apb_paddr[ADDR_W-1:6] == 6'h01 && word < LINK_COUNTERS;
  wire in_build = aligned && s_apb_paddr[ADDR_W-1:6] == 6'h02 && SLOT_PRESENT[word];
  wire in_link_shadow = aligned && s_apb_paddr[ADDR_W-1:6] == 6'h09 && word < LINK_COUNTERS;
  wire in_build_shadow = aligned && s_apb_paddr[ADDR_W-1:6] == 6'h0A && SLOT_PRESENT[word];
  wire in_log = aligned && in_log_block && CLASS_PRESENT[log_class];

  reg [DATA_W-1:0] read_data;
  reg read_hit;

  always @(*) begin
    read_hit  = 1'b1;
    read_data = {DATA_W{1'b0}};
    if (in_link) begin
      read_data = link_count[word];
    end else if (in_build) begin
      read_data = build_value[word];
    end else if (in_link_shadow) begin
      read_data = link_shadow[word];
    end else if (in_build_shadow) begin
      read_data = build_shadow[word];
    end else if (in_log) begin
      read_data = log_word[{log_class, s_apb_paddr[3:2]}];
    end else begin
      case (s_apb_paddr)
        `RK_REG_ID:          read_data = DEVICE ? `RK_ID_DEVICE : `RK_ID_HOST;
        `RK_REG_VERSION:     read_data = `RK_VERSION;
        `RK_REG_CONTROL:     read_data[`RK_GRANULE_W-1:0] = control_reg;
        `RK_REG_STATUS: begin
          read_data[`RK_STATUS_LINK_UP] = link_up;
          read_data[`RK_STATUS_FILTER_TRUSTED] = DEVICE && filter_trusted;
          read_data[`RK_STATUS_RING_BUSY] = DEVICE && ring_busy;
        end
        `RK_REG_IRQ_STATUS:  read_data[IRQ_W-1:0] = irq_status_reg;
        `RK_REG_IRQ_ENABLE:  read_data[IRQ_W-1:0] = irq_enable_reg;
        `RK_REG_ERROR_LOG:   read_data[`RK_ERR_W-1:0] = error_log_reg;
        `RK_REG_CNT_CONTROL: read_data = {DATA_W{1'b0}};
        `RK_REG_RING_BASE_LO: begin
          read_hit = DEVICE;
          read_data[DATA_W-1:`RK_RING_BASE_ALIGN_W] = ring_base_lo_reg;
        end
        `RK_REG_RING_BASE_HI: begin
          read_hit = DEVICE;
          read_data[BASE_HI_W-1:0] = ring_base_hi_reg;
        end
        `RK_REG_RING_SIZE: begin
          read_hit = DEVICE;
          read_data[RING_SIZE_W-1:0] = ring_size_reg;
        end
        `RK_REG_RING_TAIL: begin
          read_hit = DEVICE;
          read_data[RING_INDEX_W-1:0] = ring_tail_reg;
        end
        `RK_REG_RING_HEAD: begin
          read_hit = DEVICE;
          read_data[RING_INDEX_W-1:0] = ring_head;
        end
        `RK_REG_RING_DONE: begin
          read_hit = DEVICE;
          read_data[RING_INDEX_W-1:0] = ring_done;
        end
        `RK_REG_RING_CONTROL: begin
          read_hit = DEVICE;
          read_data[`RK_RING_ENABLE] = ring_enable_reg;
          read_data[`RK_RING_STOPPED] = ring_stopped;
        end
        `RK_REG_RING_ERROR: begin
          read_hit = DEVICE;
          read_data[`RK_RING_ERROR_VALID] = ring_error_valid_reg;
          read_data[`RK_RING_ERROR_CAUSE] = ring_error_cause_reg;
          read_data[`RK_RING_ERROR_INDEX] = ring_error_index_reg;
        end
        default:             read_hit = 1'b0;
      endcase
      if (!read_hit) begin
        read_data = {DATA_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s_apb_prdata  <= {DATA_W{1'b0}};
      s_apb_pslverr <= 1'b0;
    end else if (setup_phase) begin
      s_apb_prdata  <= s_apb_pwrite ? {DATA_W{1'b0}} : read_data;
      s_apb_pslverr <= ~read_hit;
    end
  end

endmodule
