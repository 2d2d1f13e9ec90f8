# One 480 MHz core clock, times in ps

set clock_period 2083
set clock_port [get_ports clk]
create_clock -name core_clock -period $clock_period $clock_port

# Jitter and skew allowance, kept after the clock tree is built
set_clock_uncertainty 50 [get_clocks core_clock]

# Port budgets as a share of the period, with separate hold-side values. They are measured from the clock
# edge at the clk port, so a budget holds the clock tree of the neighbouring unit, and the unit's own tree
# counts against it. The hold side is pessimistic by the unit's own insertion delay, which the flow repairs
# with buffers on the inputs.
set input_max [expr {0.30 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min [expr {0.02 * $clock_period}]

# Every input but the clock, rst_n included. Inside the design rst_n of a unit is the output of a reset
# synchronizer on core_clock, so it takes the same budgets as data, and the asynchronous set and reset
# pins it reaches get recovery and removal checks against core_clock once the reset tree is buffered.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock core_clock $data_inputs
set_input_delay -min $input_min -clock core_clock $data_inputs
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# No false or multicycle paths. Every path is timed in one cycle, the reset tree and the clock gate
# enables included.
