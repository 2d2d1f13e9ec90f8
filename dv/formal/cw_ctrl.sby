# Complete proofs by k-induction over 16 solver steps (8 clock cycles), with the default 4 and the
# largest 15 channels, run from the repository root
[tasks]
prove proof
prove_max proof
cover

[options]
proof: mode prove
proof: depth 16
cover: mode cover
cover: depth 24
multiclock on

[engines]
smtbmc yices

[script]
read_verilog -formal cw_formal_clock.v
~prove_max: read_slang --top cw_ctrl_formal cw_pkg.sv cw_clock_gate.sv cw_ctrl_regs.sv cw_ctrl.sv cw_ctrl_formal.sv
prove_max: read_slang -G NUM_CHANNELS=15 --top cw_ctrl_formal cw_pkg.sv cw_clock_gate.sv cw_ctrl_regs.sv cw_ctrl.sv cw_ctrl_formal.sv
prep -top cw_ctrl_formal

[files]
rtl/cw_pkg.sv
rtl/cw_clock_gate.sv
rtl/cw_ctrl_regs.sv
rtl/cw_ctrl.sv
dv/formal/cw_formal_clock.v
dv/formal/cw_ctrl_formal.sv
