`verilator_config

// Ports of the wrapper around the flattened netlist, which the bench drives and reads
public_flat_rw -module "cw_demod" -var "*"

// Yosys writes the latch of each clock gate as a combinational block
lint_off -rule LATCH -file "*netlist_flat.v"
