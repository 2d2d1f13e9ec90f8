// top: cw_ctrl
rtl/cw_pkg.sv
rtl/cw_clock_gate.sv
rtl/cw_ctrl_regs.sv
rtl/cw_ctrl.sv
// sva
rtl/sva/cw_checker_arm.sv
rtl/sva/cw_ctrl_regs_checker.sv
rtl/sva/cw_ctrl_checker.sv
rtl/sva/cw_ctrl_regs_formal_checker.sv
rtl/sva/cw_ctrl_formal_checker.sv
