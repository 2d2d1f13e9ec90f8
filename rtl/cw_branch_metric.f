// top: cw_branch_metric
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
// sva
rtl/sva/cw_checker_arm.sv
rtl/sva/cw_branch_metric_checker.sv
rtl/sva/cw_branch_metric_lane_checker.sv
rtl/sva/cw_branch_metric_cover.sv
rtl/sva/cw_branch_metric_artm_cover.sv
rtl/sva/cw_branch_metric_decision_cover.sv
rtl/sva/cw_branch_metric_pcmfm_cover.sv
