# Dynamic power of each channel and its units, from the activity of the power run

foreach library $::env(CW_LIBS) {
  read_liberty $library
}
read_verilog $::env(CW_NETLIST)
link_design $::env(CW_TOP)
read_sdc $::env(CW_SDC)

# Activity by dotted RTL name
set activity [dict create]
set table [open $::env(CW_ACTIVITY)]
while {[gets $table line] >= 0} {
  lassign $line name density duty
  dict set activity $name [list $density $duty]
}
close $table

# Sets the activity of the inputs and flops of the netlist from the RTL bits under scope. A flop is
# named after the register bit it holds, with the hierarchy divider written as a dot. Every other net
# takes the activity that OpenSTA propagates from these.
proc annotate {activity scope} {
  foreach port [all_inputs -no_clocks] {
    set name $scope[get_full_name $port]
    if {[dict exists $activity $name]} {
      lassign [dict get $activity $name] density duty
      set_power_activity -input_ports $port -activity $density -duty $duty
    }
  }

  set mapped 0
  set unmapped {}
  foreach cell [all_registers -cells] {
    regsub {\$_.*$} [string map {/ . \\ {}} [get_full_name $cell]] {} name
    set name $scope$name
    if {![dict exists $activity $name]} {
      lappend unmapped $name
      continue
    }
    lassign [dict get $activity $name] density duty
    foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
      set pin_duty [expr {[string match *QN [get_full_name $pin]] ? 1.0 - $duty : $duty}]
      set_power_activity -pins $pin -activity $density -duty $pin_duty
    }
    incr mapped
  }
  puts "flops with activity from the run: $mapped, without: [llength $unmapped]"
  foreach name [lrange $unmapped 0 9] {
    puts "  no activity for $name"
  }
}

# The whole design, or one channel netlist taking each channel's activity in turn
set channels [get_cells -quiet g_channel*]
if {[llength $channels]} {
  annotate $activity ""
  report_power
  foreach channel $channels {
    report_power -instances $channel
    report_power -instances [get_cells -filter "ref_name =~ cw_*" [get_full_name $channel]/*]
  }
} else {
  foreach index {0 1 2 3} {
    puts "channel $index"
    annotate $activity "g_channel\[$index\].u_channel."
    report_power
    report_power -instances [get_cells -filter "ref_name =~ cw_*" *]
  }
}
