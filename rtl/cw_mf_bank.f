// top: cw_mf_bank
rtl/cw_pkg.sv
rtl/cw_clock_gate.sv
rtl/cw_sram_1p.sv
rtl/cw_coef_ram.sv
rtl/cw_mf_bank.sv
// sva
rtl/sva/cw_checker_arm.sv
rtl/sva/cw_checker_pkg.sv
rtl/sva/cw_sram_1p_checker.sv
rtl/sva/cw_coef_ram_checker.sv
rtl/sva/cw_mf_bank_checker.sv
