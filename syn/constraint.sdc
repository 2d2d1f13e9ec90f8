# One 480 MHz core clock, times in ps

set clock_period 2083
set clock_port [get_ports clk]
create_clock -name core_clock -period $clock_period $clock_port

# Jitter and skew allowance, kept after the clock tree is built
set clock_uncertainty 50
set_clock_uncertainty $clock_uncertainty [get_clocks core_clock]

# Port budgets. In the chip every unit hangs on one balanced clock tree, so a neighbour launches into our
# inputs from a leaf of that tree and captures our outputs at another. The budgets of a unit are therefore
# measured from the clock at a leaf of its own tree, the clock pin of one of its flops, and move with the
# insertion delay once the clock is propagated.
#
# Each unit signs off hold alone, so the two minimum budgets must add up for a path between two units. With
# both at 0 a sender changes its outputs at least one uncertainty after its leaf and a receiver holds any
# input that changes at its leaf for one more uncertainty. A path between two units whose leaves are less
# than one uncertainty apart therefore keeps at least the margin of a path inside one unit.
set input_max [expr {0.30 * $clock_period}]
set input_min 0
set output_max [expr {0.30 * $clock_period}]
set output_min 0

# Leaf of the unit's tree. Many units gate most of their flops, so the leaf is a flop on the clock net with
# the most flops among clk and the outputs of the cells on clk (the clock gates). With an ideal clock, as in
# make synth, a leaf and clk are the same, and a netlist with no such flop takes its budgets from clk.
set clock_nets [list [get_name $clock_port]]
foreach pin [get_pins -of_objects [get_nets [get_name $clock_port]]] {
  foreach gated [get_pins -quiet -of_objects [get_cells -of_objects $pin] -filter "direction == output"] {
    set net [get_nets -of_objects $gated]
    if {$net ne {}} {
      lappend clock_nets [get_full_name $net]
    }
  }
}
set leaf_pins {}
foreach pin [all_registers -clock_pins -edge_triggered] {
  set net [get_nets -of_objects $pin]
  if {$net ne {} && [get_full_name $net] in $clock_nets} {
    dict lappend leaf_pins [get_full_name $net] [list [get_full_name $pin] $pin]
  }
}
set reference {}
if {[dict size $leaf_pins]} {
  set leaf_net [lindex [lsort -stride 2 -index 1 -command {apply {{a b} {expr {[llength $b] - [llength $a]}}}} \
    $leaf_pins] 0]
  set leaf_pin [lindex [lsort -index 0 [dict get $leaf_pins $leaf_net]] 0 1]
  set reference [list -reference_pin $leaf_pin]
  puts "port budgets from [get_full_name $leaf_pin]"
} else {
  puts "port budgets from clk, no leaf"
}

# Every input but the clock, rst_n included. Inside the design rst_n of a unit is the output of a reset
# synchronizer on core_clock, so it takes the same budgets as data, and the asynchronous set and reset
# pins it reaches get recovery and removal checks against core_clock once the reset tree is buffered.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock core_clock {*}$reference $data_inputs
set_input_delay -min $input_min -clock core_clock {*}$reference $data_inputs
set_output_delay -max $output_max -clock core_clock {*}$reference [all_outputs]
set_output_delay -min $output_min -clock core_clock {*}$reference [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# No false or multicycle paths. Every path is timed in one cycle, the reset tree and the clock gate
# enables included.
