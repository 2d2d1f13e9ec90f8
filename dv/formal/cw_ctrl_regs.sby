# Complete proof by k-induction over 8 solver steps (4 clock cycles), run from the repository root
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 24
multiclock on

[engines]
smtbmc yices

[script]
read_verilog -formal cw_formal_clock.v
read_slang --top cw_ctrl_regs_formal cw_pkg.sv cw_clock_gate.sv cw_ctrl_regs.sv cw_ctrl_regs_formal.sv
prep -top cw_ctrl_regs_formal

[files]
rtl/cw_pkg.sv
rtl/cw_clock_gate.sv
rtl/cw_ctrl_regs.sv
dv/formal/cw_formal_clock.v
dv/formal/cw_ctrl_regs_formal.sv
