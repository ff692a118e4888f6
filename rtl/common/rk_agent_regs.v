// APB registers and link counters of both agents
`include "rk_defs.vh"

module rk_agent_regs #(
    parameter [31:0] ID_VALUE = `RK_ID_DEVICE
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

    // Control
    output wire [`RK_GRANULE_W-1:0] cfg_granule,

    // Status and events
    input wire                 link_up,
    input wire                 filter_trusted,
    input wire                 evt_link_down,
    input wire                 evt_protocol_error,
    input wire [`RK_ERR_W-1:0] evt_error_code,

    // Link statistics
    input wire                        stat_flit_tx,
    input wire [`RK_SLOT_COUNT_W-1:0] stat_slots_tx,
    input wire [`RK_SLOT_COUNT_W-1:0] stat_data_slots_tx,
    input wire                        stat_flit_rx,
    input wire                        stat_crc_error,
    input wire                        stat_replay,

    output wire irq
);

  localparam IRQ_BITS = 3;
  localparam IRQ_LINK_DOWN = 0;
  localparam IRQ_LINK_ERROR = 1;
  localparam IRQ_PROTOCOL = 2;
  localparam STATUS_LINK_UP = 0;
  localparam STATUS_FILTER_TRUSTED = 1;
  localparam COUNTER_W = `RK_APB_DATA_W;

  reg  [`RK_GRANULE_W-1:0] control_reg;
  reg  [     IRQ_BITS-1:0] irq_status_reg;
  reg  [     IRQ_BITS-1:0] irq_enable_reg;
  reg  [    `RK_ERR_W-1:0] error_log_reg;
  reg                      error_logged_reg;
  reg  [    COUNTER_W-1:0] cnt_flits_tx_reg;
  reg  [    COUNTER_W-1:0] cnt_slots_tx_reg;
  reg  [    COUNTER_W-1:0] cnt_data_tx_reg;
  reg  [    COUNTER_W-1:0] cnt_flits_rx_reg;
  reg  [    COUNTER_W-1:0] cnt_crc_err_reg;
  reg  [    COUNTER_W-1:0] cnt_replay_reg;

  wire                     setup_phase = s_apb_psel & ~s_apb_penable;
  wire                     write_access = s_apb_psel & s_apb_penable & s_apb_pwrite;

  assign s_apb_pready = 1'b1;
  assign cfg_granule  = control_reg;
  assign irq          = |(irq_status_reg & irq_enable_reg);

  // Read mux
  reg [`RK_APB_DATA_W-1:0] read_data;
  reg                      read_hit;

  always @(*) begin
    read_hit  = 1'b1;
    read_data = {`RK_APB_DATA_W{1'b0}};
    case (s_apb_paddr)
      `RK_REG_ID:           read_data = ID_VALUE;
      `RK_REG_VERSION:      read_data = `RK_VERSION;
      `RK_REG_CONTROL:      read_data[`RK_GRANULE_W-1:0] = control_reg;
      `RK_REG_STATUS: begin
        read_data[STATUS_LINK_UP] = link_up;
        read_data[STATUS_FILTER_TRUSTED] = filter_trusted;
      end
      `RK_REG_IRQ_STATUS:   read_data[IRQ_BITS-1:0] = irq_status_reg;
      `RK_REG_IRQ_ENABLE:   read_data[IRQ_BITS-1:0] = irq_enable_reg;
      `RK_REG_ERROR_LOG:    read_data[`RK_ERR_W-1:0] = error_log_reg;
      `RK_REG_CNT_FLITS_TX: read_data = cnt_flits_tx_reg;
      `RK_REG_CNT_SLOTS_TX: read_data = cnt_slots_tx_reg;
      `RK_REG_CNT_DATA_TX:  read_data = cnt_data_tx_reg;
      `RK_REG_CNT_FLITS_RX: read_data = cnt_flits_rx_reg;
      `RK_REG_CNT_CRC_ERR:  read_data = cnt_crc_err_reg;
      `RK_REG_CNT_REPLAY:   read_data = cnt_replay_reg;
      default:              read_hit = 1'b0;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s_apb_prdata  <= {`RK_APB_DATA_W{1'b0}};
      s_apb_pslverr <= 1'b0;
    end else if (setup_phase) begin
      s_apb_prdata  <= s_apb_pwrite ? {`RK_APB_DATA_W{1'b0}} : read_data;
      s_apb_pslverr <= ~read_hit;
    end
  end

  // Control and interrupt registers
  wire [IRQ_BITS-1:0] irq_events;

  assign irq_events[IRQ_LINK_DOWN]  = evt_link_down;
  assign irq_events[IRQ_LINK_ERROR] = stat_crc_error;
  assign irq_events[IRQ_PROTOCOL]   = evt_protocol_error;

  wire [IRQ_BITS-1:0] irq_clear  = (write_access && s_apb_paddr == `RK_REG_IRQ_STATUS)
                                     ? s_apb_pwdata[IRQ_BITS-1:0] : {IRQ_BITS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      control_reg      <= `RK_GRANULE_16;
      irq_enable_reg   <= {IRQ_BITS{1'b0}};
      irq_status_reg   <= {IRQ_BITS{1'b0}};
      error_log_reg    <= `RK_ERR_OK;
      error_logged_reg <= 1'b0;
    end else begin
      if (write_access && s_apb_paddr == `RK_REG_CONTROL) begin
        control_reg <= s_apb_pwdata[`RK_GRANULE_W-1:0];
      end
      if (write_access && s_apb_paddr == `RK_REG_IRQ_ENABLE) begin
        irq_enable_reg <= s_apb_pwdata[IRQ_BITS-1:0];
      end

      // An event in the clearing cycle stays set
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_events;

      // A clear forgets the log, but an error in the clearing cycle starts it again
      if (irq_clear[IRQ_PROTOCOL]) begin
        error_logged_reg <= evt_protocol_error;
        error_log_reg    <= evt_protocol_error ? evt_error_code : `RK_ERR_OK;
      end else if (evt_protocol_error && !error_logged_reg) begin
        error_log_reg    <= evt_error_code;
        error_logged_reg <= 1'b1;
      end
    end
  end

  // Link counters
  always @(posedge clk) begin
    if (!rst_n) begin
      cnt_flits_tx_reg <= {COUNTER_W{1'b0}};
      cnt_slots_tx_reg <= {COUNTER_W{1'b0}};
      cnt_data_tx_reg  <= {COUNTER_W{1'b0}};
      cnt_flits_rx_reg <= {COUNTER_W{1'b0}};
      cnt_crc_err_reg  <= {COUNTER_W{1'b0}};
      cnt_replay_reg   <= {COUNTER_W{1'b0}};
    end else begin
      cnt_flits_tx_reg <= cnt_flits_tx_reg + {{(COUNTER_W - 1) {1'b0}}, stat_flit_tx};
      cnt_slots_tx_reg <= cnt_slots_tx_reg + {{(COUNTER_W - `RK_SLOT_COUNT_W){1'b0}}, stat_slots_tx};
      cnt_data_tx_reg  <= cnt_data_tx_reg + {{(COUNTER_W - `RK_SLOT_COUNT_W){1'b0}}, stat_data_slots_tx};
      cnt_flits_rx_reg <= cnt_flits_rx_reg + {{(COUNTER_W - 1) {1'b0}}, stat_flit_rx};
      cnt_crc_err_reg <= cnt_crc_err_reg + {{(COUNTER_W - 1) {1'b0}}, stat_crc_error};
      cnt_replay_reg <= cnt_replay_reg + {{(COUNTER_W - 1) {1'b0}}, stat_replay};
    end
  end

endmodule
