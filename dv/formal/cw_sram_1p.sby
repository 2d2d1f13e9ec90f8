# Complete proof by k-induction over 8 solver steps of the 4 x 4 behavioural model, with clk and
# every input free at each step, run from the repository root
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
read_verilog -formal cw_formal_gated_clock.v
read_slang --top cw_sram_1p_formal cw_clock_gate.sv cw_sram_1p.sv cw_sram_1p_formal.sv
prep -top cw_sram_1p_formal

[files]
rtl/cw_clock_gate.sv
rtl/cw_sram_1p.sv
dv/formal/cw_formal_gated_clock.v
dv/formal/cw_sram_1p_formal.sv
