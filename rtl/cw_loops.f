// top: cw_sync_loops cw_acq_seq
rtl/cw_pkg.sv
rtl/cw_sync_loops.sv
rtl/cw_acq_seq.sv
// sva
rtl/sva/cw_checker_arm.sv
rtl/sva/cw_sync_loops_checker.sv
rtl/sva/cw_sync_loops_cover.sv
rtl/sva/cw_acq_seq_cover.sv
rtl/sva/cw_acq_seq_checker.sv
