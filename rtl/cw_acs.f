// top: cw_acs
rtl/cw_pkg.sv
rtl/cw_trellis_pkg.sv
rtl/cw_acs.sv
// sva
rtl/sva/cw_checker_arm.sv
rtl/sva/cw_acs_checker.sv
