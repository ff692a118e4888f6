# Constraints of one agent: a single 400 MHz core clock, times in ps

set clock_period 2500
set clock_port clk

# Share of the period that logic outside the agent takes at each port
set input_delay_max [expr {0.30 * $clock_period}]
set input_delay_min [expr {0.02 * $clock_period}]
set output_delay_max [expr {0.30 * $clock_period}]
set output_delay_min [expr {0.02 * $clock_period}]

create_clock -name core_clock -period $clock_period [get_ports $clock_port]
set_clock_uncertainty 50 [get_clocks core_clock]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports $clock_port]]

# Port delays count from the clock at a register of the block, not at the
# clock port. The logic beyond the ports is clocked by the same tree, so after
# clock tree synthesis both sides see its insertion delay. Counted from the
# port, every input would miss hold by that delay at each corner.
set clock_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  set cell [get_cells -of_objects $pin]
  if {![get_property $cell is_memory]} {
    lappend clock_pins [get_full_name $pin]
  }
}
set reference_pin [get_pins [lindex [lsort $clock_pins] 0]]

set_input_delay -max $input_delay_max -clock core_clock -reference_pin $reference_pin $data_inputs
set_input_delay -min $input_delay_min -clock core_clock -reference_pin $reference_pin $data_inputs
set_output_delay -max $output_delay_max -clock core_clock -reference_pin $reference_pin [all_outputs]
set_output_delay -min $output_delay_min -clock core_clock -reference_pin $reference_pin [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]
