# Elaboration checks: yosys -c scripts/elab.tcl -- <file list> <top> <netlist out> [liberty ...]
yosys -import

lassign $argv file_list top netlist
foreach liberty [lrange $argv 3 end] {
  read_liberty -lib $liberty
}

read_slang --keep-hierarchy -f $file_list --top $top
hierarchy -check -top $top
yosys proc

# The clock gate latch is the only latch allowed
set latches {t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH* t:$_SR_* %u %u %u %u}
set gate_latch {cw_clock_gate$*/w:enable_latch %ci1:+$dlatch[Q] cw_clock_gate$*/t:$dlatch %i}
select -assert-none {*}$latches {*}$gate_latch %d

# Loops and multiply driven nets
flatten
check -assert

# read_slang ties an undriven net to x through a buffer, so any cell fed with x alone is reported
write_rtlil $netlist
set handle [open $netlist]
set text [read $handle]
close $handle
set undriven [regexp -all -inline -line {^\s+connect \\A \d+'x+\n\s+connect \\Y (.+)$} $text]
if {[llength $undriven] > 0} {
  foreach {match net} $undriven {
    log -stderr "undriven: $net"
  }
  error "[expr {[llength $undriven] / 2}] undriven nets in $top"
}
