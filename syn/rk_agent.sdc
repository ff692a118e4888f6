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

set_input_delay -max $input_delay_max -clock core_clock $data_inputs
set_input_delay -min $input_delay_min -clock core_clock $data_inputs
set_output_delay -max $output_delay_max -clock core_clock [all_outputs]
set_output_delay -min $output_delay_min -clock core_clock [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]
