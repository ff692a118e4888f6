`verilator_config
// Lint waivers for Verilator -Wall. Every waiver names the file and gives
// the reason on the line above it.

// Only the low bits of an APB write reach the narrow register fields
lint_off -rule UNUSEDSIGNAL -file "*/rk_agent_regs.v" -match "*s_apb_pwdata*"

// One register block serves both builds: the gauge slots of the build's map
// take no increment, and the other build's error classes and filter gauges
// are left without a reader
lint_off -rule UNUSEDSIGNAL -file "*/rk_agent_regs.v" -match "*build_increment*"
lint_off -rule UNUSEDSIGNAL -file "*/rk_agent_regs.v" -match "*log_count*"
lint_off -rule UNUSEDSIGNAL -file "*/rk_agent_regs.v" -match "*log_code*"
lint_off -rule UNUSEDSIGNAL -file "*/rk_agent_regs.v" -match "*log_addr*"
lint_off -rule UNUSEDSIGNAL -file "*/rk_agent_regs.v" -match "*filter_*_reg*"

// An output connected by name to nothing is a deliberate open output
lint_off -rule PINCONNECTEMPTY

// The device top reads only the fields it routes or logs by: the opcode and
// line of stray packets and the tag of a RecallAck
lint_off -rule UNUSEDSIGNAL -file "*/rk_device_agent.v" -match "*_rx_header*"

// The filter orders its recalls after the agent's own answers, so only the
// RSP and DAT header counts of the sent flits are read
lint_off -rule UNUSEDSIGNAL -file "*/rk_device_agent.v" -match "*stat_tx_headers*"

// AXI lock, cache and protection attributes are ignored by specification
lint_off -rule UNUSEDSIGNAL -file "*/rk_device_agent.v" -match "*s_axi_*lock*"
lint_off -rule UNUSEDSIGNAL -file "*/rk_device_agent.v" -match "*s_axi_*cache*"
lint_off -rule UNUSEDSIGNAL -file "*/rk_device_agent.v" -match "*s_axi_*prot*"

// Host request headers have fields the handler does not use (ERR, the MASK
// of a MemRead, and the reserved bits that must be zero)
lint_off -rule UNUSEDSIGNAL -file "*/rk_host_handler_intake.v" -match "*s_req_header*"
lint_off -rule UNUSEDSIGNAL -file "*/rk_host_handler_intake.v" -match "*s_wrt_header*"

// The GPU memory arbiter routes responses with ID bit 7 set to the
// maintenance engine, so the handler sees only tracker numbers
lint_off -rule UNUSEDSIGNAL -file "*/rk_host_handler.v" -match "*m_axi_bid*"
lint_off -rule UNUSEDSIGNAL -file "*/rk_host_handler.v" -match "*m_axi_rid*"
