`verilator_config
// Lint waivers for Verilator -Wall. Every waiver names the file and gives
// the reason on the line above it.

// Only the low bits of an APB write reach the narrow register fields
lint_off -rule UNUSEDSIGNAL -file "*/rk_agent_regs.v" -match "*s_apb_pwdata*"

// One register block serves both builds: the gauge slots of the build's map
// take no increment, and the other build's error classes and filter gauges
// are left without a reader
lint_off -rule UNUSEDSIGNAL -file "*/rk_agent_regs.v" -match "*build_increment*"
lint_off -rule UNUSEDSIGNAL -file "*/rk_agent_regs.v" -match "*log_valid*"
lint_off -rule UNUSEDSIGNAL -file "*/rk_agent_regs.v" -match "*log_code*"
lint_off -rule UNUSEDSIGNAL -file "*/rk_agent_regs.v" -match "*log_addr*"
lint_off -rule UNUSEDSIGNAL -file "*/rk_agent_regs.v" -match "*filter_*_reg*"

// An output connected by name to nothing is a deliberate open output
lint_off -rule PINCONNECTEMPTY

// The device agent's remote filter, host-request handler and maintenance
// engine are not in this build: their ports and size parameter are unused
lint_off -rule UNUSEDPARAM -file "*/rk_device_agent.v" -match "*FILTER_ENTRIES*"
lint_off -rule UNUSEDSIGNAL -file "*/rk_device_agent.v" -match "*m_axi_*"
lint_off -rule UNUSEDSIGNAL -file "*/rk_device_agent.v" -match "*s_lookup_line*"
lint_off -rule UNUSEDSIGNAL -file "*/rk_device_agent.v" -match "*_inval_*"
lint_off -rule UNUSEDSIGNAL -file "*/rk_device_agent.v" -match "*_rx_header*"
lint_off -rule UNUSEDSIGNAL -file "*/rk_device_agent.v" -match "*wrt_rx_*"

// AXI lock, cache and protection attributes are ignored by specification
lint_off -rule UNUSEDSIGNAL -file "*/rk_device_agent.v" -match "*s_axi_*lock*"
lint_off -rule UNUSEDSIGNAL -file "*/rk_device_agent.v" -match "*s_axi_*cache*"
lint_off -rule UNUSEDSIGNAL -file "*/rk_device_agent.v" -match "*s_axi_*prot*"
