// top: cw_agc
rtl/cw_pkg.sv
rtl/cw_agc.sv
// sva
rtl/sva/cw_checker_arm.sv
rtl/sva/cw_agc_checker.sv
