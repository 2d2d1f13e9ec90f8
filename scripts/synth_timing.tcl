# Setup timing of the synthesized netlist at the slow corner, data pins only

foreach library $::env(CW_LIBS) {
  read_liberty $library
}
read_verilog $::env(CW_NETLIST)
link_design $::env(CW_TOP)
read_sdc $::env(CW_SDC)

# Resets are unbuffered until placement, so the reset synchronizers drive thousands of pins through one
# cell. Paths from them and the asynchronous set and reset pins are left out until the reset tree exists.
set_false_path -from [concat [get_ports rst_n] [get_cells -hierarchical *reset_sync*]]
set macro_pins [get_pins -quiet -of_objects [get_cells -hierarchical -filter "ref_name =~ fakeram*"] \
  -filter "direction == input"]
set data_pins {}
foreach pin [all_registers -data_pins] {
  if {![regexp {/(SETN|RESETN)$} [get_full_name $pin]]} {
    lappend data_pins $pin
  }
}
set endpoints [concat $data_pins [all_outputs] $macro_pins]

report_checks -path_delay max -to $endpoints -group_path_count 1 -fields {fanout slew cap}
report_checks -path_delay max -to $endpoints -slack_max 0 -group_path_count 200 -endpoint_path_count 1 \
  -format end
report_wns -max
