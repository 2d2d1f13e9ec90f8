// top: cw_freq_acq
rtl/cw_pkg.sv
rtl/cw_sine_table.sv
rtl/cw_freq_acq.sv
// sva
rtl/sva/cw_checker_arm.sv
rtl/sva/cw_freq_acq_checker.sv
rtl/sva/cw_freq_acq_cover.sv
