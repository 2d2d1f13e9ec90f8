// top: cw_sram_1p
rtl/cw_clock_gate.sv
rtl/cw_sram_1p.sv
rtl/sva/cw_checker_arm.sv
rtl/sva/cw_sram_1p_checker.sv
rtl/sva/cw_sram_1p_formal_checker.sv
