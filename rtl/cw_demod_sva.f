// sva
rtl/sva/cw_checker_arm.sv
rtl/sva/cw_checker_pkg.sv
rtl/sva/cw_sram_1p_checker.sv
rtl/sva/cw_ingress_checker.sv
rtl/sva/cw_agc_checker.sv
rtl/sva/cw_freq_acq_checker.sv
rtl/sva/cw_interp_checker.sv
rtl/sva/cw_coef_ram_checker.sv
rtl/sva/cw_mf_bank_checker.sv
rtl/sva/cw_freq_disc_checker.sv
rtl/sva/cw_branch_metric_checker.sv
rtl/sva/cw_branch_metric_lane_checker.sv
rtl/sva/cw_acs_checker.sv
rtl/sva/cw_survivor_checker.sv
rtl/sva/cw_sync_loops_checker.sv
rtl/sva/cw_acq_seq_checker.sv
rtl/sva/cw_bit_out_checker.sv
rtl/sva/cw_out_buffer_checker.sv
rtl/sva/cw_ctrl_regs_checker.sv
rtl/sva/cw_ctrl_checker.sv
rtl/sva/cw_channel_checker.sv
rtl/sva/cw_ingress_cover.sv
rtl/sva/cw_freq_acq_cover.sv
rtl/sva/cw_branch_metric_cover.sv
rtl/sva/cw_branch_metric_artm_cover.sv
rtl/sva/cw_branch_metric_decision_cover.sv
rtl/sva/cw_branch_metric_pcmfm_cover.sv
rtl/sva/cw_sync_loops_cover.sv
rtl/sva/cw_acq_seq_cover.sv
rtl/sva/cw_sram_1p_formal_checker.sv
rtl/sva/cw_out_buffer_formal_checker.sv
rtl/sva/cw_ctrl_regs_formal_checker.sv
rtl/sva/cw_ctrl_formal_checker.sv
