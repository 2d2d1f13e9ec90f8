# Complete proof by k-induction over 24 solver steps (12 clock cycles) at the full 128-entry FIFO,
# run from the repository root. The cover_full task is not run by default because it needs about
# 16 minutes to fill the FIFO and reach a drop.
[tasks]
prove default
cover default covering
cover_full covering

[options]
prove: mode prove
prove: depth 24
covering: mode cover
cover: depth 24
cover_full: depth 280
multiclock on

[engines]
smtbmc yices

[script]
read_verilog -formal cw_formal_clock.v
read_slang --top cw_out_buffer_formal cw_pkg.sv cw_clock_gate.sv cw_out_buffer.sv cw_out_buffer_formal.sv
prep -top cw_out_buffer_formal
cover: chformal -cover -remove c:ClearMeetsDropAtFull

[files]
rtl/cw_pkg.sv
rtl/cw_clock_gate.sv
rtl/cw_out_buffer.sv
dv/formal/cw_formal_clock.v
dv/formal/cw_out_buffer_formal.sv
