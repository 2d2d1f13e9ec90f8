// top: cw_interp
rtl/cw_pkg.sv
rtl/cw_interp.sv
// sva
rtl/sva/cw_checker_arm.sv
rtl/sva/cw_interp_checker.sv
