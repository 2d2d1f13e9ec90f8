// top: cw_agc
rtl/cw_pkg.sv
rtl/cw_agc.sv
// sva
rtl/sva/cw_agc_checker.sv
