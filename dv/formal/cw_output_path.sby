# Bounded check over 18 clock cycles from reset of the survivor memory, the bit output and the output
# FIFO together, with one RAM word kept and open clock gates, run from the repository root. The
# cover task shows how far the followed symbol gets within that depth.
[tasks]
bmc default
cover default

[options]
bmc: mode bmc
bmc: depth 18
cover: mode cover
cover: depth 18

[engines]
smtbmc boolector

[script]
read_slang --top cw_output_path_formal cw_pkg.sv cw_trellis_pkg.sv cw_formal_clock_gate.sv cw_formal_sram_1p.sv cw_survivor.sv cw_bit_out.sv cw_out_buffer.sv cw_output_path_formal.sv
hierarchy -top cw_output_path_formal
cutpoint w:*free_address w:*free_data
prep -top cw_output_path_formal
flatten
memory_map
opt -fast

[files]
rtl/cw_pkg.sv
rtl/cw_trellis_pkg.sv
rtl/cw_survivor.sv
rtl/cw_bit_out.sv
rtl/cw_out_buffer.sv
dv/formal/cw_formal_clock_gate.sv
dv/formal/cw_formal_sram_1p.sv
dv/formal/cw_output_path_formal.sv
