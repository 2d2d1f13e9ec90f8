# Raises the resizer's limit on inserted buffers for the steps that repair hold, from its default of 20 % of
# the instances to CW_BUFFER_PERCENT. Every bit of a register bank copy in cw_ctrl (shadow to staged, staged
# to pending) is a hold path of one or two gates between two gated clock trees, so the repair needs about one
# buffer per endpoint. With 3,012 failing endpoints the default stopped the flow after 4,298 buffers, at a
# worst hold slack of +0.3 ps against the margin of 10 ps. In cw_coef_ram each RAM pin fed from an input port
# needs a chain of buffers, more than the unit has cells.
rename repair_timing cw_repair_timing
proc repair_timing {args} {
  cw_repair_timing -max_buffer_percent $::env(CW_BUFFER_PERCENT) {*}$args
}
