// top: cw_ingress
rtl/cw_pkg.sv
rtl/cw_ingress.sv
// sva
rtl/sva/cw_checker_arm.sv
rtl/sva/cw_ingress_checker.sv
rtl/sva/cw_ingress_cover.sv
