// top: cw_out_buffer cw_bit_out
rtl/cw_pkg.sv
rtl/cw_clock_gate.sv
rtl/cw_bit_out.sv
rtl/cw_out_buffer.sv
// sva
rtl/sva/cw_checker_arm.sv
rtl/sva/cw_bit_out_checker.sv
rtl/sva/cw_out_buffer_checker.sv
rtl/sva/cw_out_buffer_formal_checker.sv
