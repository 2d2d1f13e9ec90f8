# Complete proof by k-induction over 24 solver steps (12 clock cycles) that the loop inputs of the
# branch-metric unit get their own multiplier results, run from the repository root
[tasks]
prove default
cover default

[options]
prove: mode prove
prove: depth 24
cover: mode cover
cover: depth 24
multiclock on

[engines]
smtbmc yices

[script]
read_verilog -formal cw_formal_clock.v
read_slang --top cw_branch_metric_decision_formal cw_pkg.sv cw_trellis_pkg.sv cw_branch_metric_pkg.sv cw_sine_table.sv cw_branch_metric_sine.sv cw_branch_metric_multiply.sv cw_branch_metric_decision.sv cw_branch_metric_decision_formal.sv
prep -top cw_branch_metric_decision_formal

[files]
rtl/cw_pkg.sv
rtl/cw_trellis_pkg.sv
rtl/cw_branch_metric_pkg.sv
rtl/cw_sine_table.sv
rtl/cw_branch_metric_sine.sv
rtl/cw_branch_metric_multiply.sv
rtl/cw_branch_metric_decision.sv
dv/formal/cw_formal_clock.v
dv/formal/cw_branch_metric_decision_formal.sv
