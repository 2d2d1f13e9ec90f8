// top: cw_survivor
rtl/cw_pkg.sv
rtl/cw_trellis_pkg.sv
rtl/cw_clock_gate.sv
rtl/cw_sram_1p.sv
rtl/cw_survivor.sv
// sva
rtl/sva/cw_checker_arm.sv
rtl/sva/cw_sram_1p_checker.sv
rtl/sva/cw_survivor_checker.sv
