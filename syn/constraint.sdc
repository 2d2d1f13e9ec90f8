# One 480 MHz core clock, times in ps

set clock_period 2083
set clock_port [get_ports clk]
create_clock -name core_clock -period $clock_period $clock_port

# Jitter and skew allowance before the clock tree exists
set_clock_uncertainty 50 [get_clocks core_clock]

# Port budgets as a share of the period, with separate hold-side values
set input_max [expr {0.30 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min [expr {0.02 * $clock_period}]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock core_clock $data_inputs
set_input_delay -min $input_min -clock core_clock $data_inputs
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
