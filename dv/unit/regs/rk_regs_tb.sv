// Register block testbench: one device and one host instance side by side
`include "rk_defs.vh"

module rk_regs_tb (
    input  logic                      clk,
    input  logic                      rst_n,
    // Device instance
    input  logic                      dev_apb_psel,
    input  logic                      dev_apb_penable,
    input  logic                      dev_apb_pwrite,
    input  logic [`RK_APB_ADDR_W-1:0] dev_apb_paddr,
    input  logic [`RK_APB_DATA_W-1:0] dev_apb_pwdata,
    output logic [`RK_APB_DATA_W-1:0] dev_apb_prdata,
    output logic                      dev_apb_pready,
    output logic                      dev_apb_pslverr,
    output logic [ `RK_GRANULE_W-1:0] dev_cfg_granule,
    input  logic                      dev_link_up,
    input  logic                      dev_filter_trusted,
    input  logic                      dev_evt_link_down,
    input  logic                      dev_evt_protocol_error,
    input  logic [     `RK_ERR_W-1:0] dev_evt_error_code,
    input  logic                      dev_stat_flit_tx,
    input  logic [               2:0] dev_stat_slots_tx,
    input  logic [               2:0] dev_stat_data_slots_tx,
    input  logic                      dev_stat_flit_rx,
    input  logic                      dev_stat_crc_error,
    input  logic                      dev_stat_replay,
    output logic                      dev_irq,
    // Host instance
    input  logic                      host_apb_psel,
    input  logic                      host_apb_penable,
    input  logic                      host_apb_pwrite,
    input  logic [`RK_APB_ADDR_W-1:0] host_apb_paddr,
    input  logic [`RK_APB_DATA_W-1:0] host_apb_pwdata,
    output logic [`RK_APB_DATA_W-1:0] host_apb_prdata,
    output logic                      host_apb_pready,
    output logic                      host_apb_pslverr,
    output logic [ `RK_GRANULE_W-1:0] host_cfg_granule,
    input  logic                      host_link_up,
    input  logic                      host_filter_trusted,
    input  logic                      host_evt_link_down,
    input  logic                      host_evt_protocol_error,
    input  logic [     `RK_ERR_W-1:0] host_evt_error_code,
    input  logic                      host_stat_flit_tx,
    input  logic [               2:0] host_stat_slots_tx,
    input  logic [               2:0] host_stat_data_slots_tx,
    input  logic                      host_stat_flit_rx,
    input  logic                      host_stat_crc_error,
    input  logic                      host_stat_replay,
    output logic                      host_irq
);

  rk_agent_regs #(
      .ID_VALUE(`RK_ID_DEVICE)
  ) u_device (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_apb_psel        (dev_apb_psel),
      .s_apb_penable     (dev_apb_penable),
      .s_apb_pwrite      (dev_apb_pwrite),
      .s_apb_paddr       (dev_apb_paddr),
      .s_apb_pwdata      (dev_apb_pwdata),
      .s_apb_prdata      (dev_apb_prdata),
      .s_apb_pready      (dev_apb_pready),
      .s_apb_pslverr     (dev_apb_pslverr),
      .cfg_granule       (dev_cfg_granule),
      .link_up           (dev_link_up),
      .filter_trusted    (dev_filter_trusted),
      .evt_link_down     (dev_evt_link_down),
      .evt_protocol_error(dev_evt_protocol_error),
      .evt_error_code    (dev_evt_error_code),
      .stat_flit_tx      (dev_stat_flit_tx),
      .stat_slots_tx     (dev_stat_slots_tx),
      .stat_data_slots_tx(dev_stat_data_slots_tx),
      .stat_flit_rx      (dev_stat_flit_rx),
      .stat_crc_error    (dev_stat_crc_error),
      .stat_replay       (dev_stat_replay),
      .irq               (dev_irq)
  );

  rk_agent_regs #(
      .ID_VALUE(`RK_ID_HOST)
  ) u_host (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_apb_psel        (host_apb_psel),
      .s_apb_penable     (host_apb_penable),
      .s_apb_pwrite      (host_apb_pwrite),
      .s_apb_paddr       (host_apb_paddr),
      .s_apb_pwdata      (host_apb_pwdata),
      .s_apb_prdata      (host_apb_prdata),
      .s_apb_pready      (host_apb_pready),
      .s_apb_pslverr     (host_apb_pslverr),
      .cfg_granule       (host_cfg_granule),
      .link_up           (host_link_up),
      .filter_trusted    (host_filter_trusted),
      .evt_link_down     (host_evt_link_down),
      .evt_protocol_error(host_evt_protocol_error),
      .evt_error_code    (host_evt_error_code),
      .stat_flit_tx      (host_stat_flit_tx),
      .stat_slots_tx     (host_stat_slots_tx),
      .stat_data_slots_tx(host_stat_data_slots_tx),
      .stat_flit_rx      (host_stat_flit_rx),
      .stat_crc_error    (host_stat_crc_error),
      .stat_replay       (host_stat_replay),
      .irq               (host_irq)
  );

endmodule
