# Complete proof by k-induction over 4 solver steps (2 clock cycles) that mutant m053 of the mutant table,
# epoch_q of cw_branch_metric reset to 1, leaves adopt unchanged after any reset, run from the repository root
[tasks]
prove default
cover default

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12
multiclock on

[engines]
smtbmc yices

[script]
read_verilog -formal cw_formal_clock.v
read_slang --top cw_branch_metric_m053_formal cw_pkg.sv cw_trellis_pkg.sv cw_branch_metric_pkg.sv cw_sine_table.sv cw_branch_metric_sine.sv cw_branch_metric_multiply.sv cw_branch_metric_lane.sv cw_branch_metric_artm.sv cw_branch_metric_pcmfm.sv cw_branch_metric_decision.sv cw_branch_metric.sv cw_branch_metric_m053_formal.sv
prep -top cw_branch_metric_m053_formal

[files]
rtl/cw_pkg.sv
rtl/cw_trellis_pkg.sv
rtl/cw_branch_metric_pkg.sv
rtl/cw_sine_table.sv
rtl/cw_branch_metric_sine.sv
rtl/cw_branch_metric_multiply.sv
rtl/cw_branch_metric_lane.sv
rtl/cw_branch_metric_artm.sv
rtl/cw_branch_metric_pcmfm.sv
rtl/cw_branch_metric_decision.sv
rtl/cw_branch_metric.sv
dv/formal/cw_formal_clock.v
dv/formal/cw_branch_metric_m053_formal.sv
