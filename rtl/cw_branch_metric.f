// top: cw_branch_metric
rtl/cw_pkg.sv
rtl/cw_trellis_pkg.sv
rtl/cw_branch_metric.sv
// sva
rtl/sva/cw_checker_arm.sv
rtl/sva/cw_branch_metric_checker.sv
