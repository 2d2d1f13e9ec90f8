# Complete proof by k-induction over 2 clock cycles that cw_bit_out writes the bits of every block
# in time order, nothing lost or repeated, with one symbol followed, run from the repository root
[tasks]
prove default
cover default

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang --top cw_bit_out_order_formal cw_pkg.sv cw_formal_clock_gate.sv cw_bit_out.sv cw_bit_out_order_formal.sv
prep -top cw_bit_out_order_formal
flatten
memory_map
opt -fast

[files]
rtl/cw_pkg.sv
rtl/cw_bit_out.sv
dv/formal/cw_formal_clock_gate.sv
dv/formal/cw_bit_out_order_formal.sv
