`verilator_config
// Lint waivers for Verilator -Wall. Every waiver names the file and gives
// the reason on the line above it.

// Only the low bits of an APB write reach the narrow register fields
lint_off -rule UNUSEDSIGNAL -file "*/rk_agent_regs.v" -match "*s_apb_pwdata*"
