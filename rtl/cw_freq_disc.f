// top: cw_freq_disc
rtl/cw_pkg.sv
rtl/cw_cordic_vectoring.sv
rtl/cw_freq_disc.sv
// sva
rtl/sva/cw_checker_arm.sv
rtl/sva/cw_freq_disc_checker.sv
