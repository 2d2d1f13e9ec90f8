// top: cw_demod
rtl/cw_pkg.sv
rtl/cw_trellis_pkg.sv
rtl/cw_branch_metric_pkg.sv
rtl/cw_clock_gate.sv
rtl/cw_reset_sync.sv
rtl/cw_sram_1p.sv
rtl/cw_sine_table.sv
rtl/cw_ingress.sv
rtl/cw_agc.sv
rtl/cw_freq_acq.sv
rtl/cw_interp.sv
rtl/cw_coef_ram.sv
rtl/cw_mf_bank.sv
rtl/cw_cordic_vectoring.sv
rtl/cw_freq_disc.sv
rtl/cw_branch_metric_sine.sv
rtl/cw_branch_metric_multiply.sv
rtl/cw_branch_metric_lane.sv
rtl/cw_branch_metric_artm.sv
rtl/cw_branch_metric_pcmfm.sv
rtl/cw_branch_metric_decision.sv
rtl/cw_branch_metric.sv
rtl/cw_acs.sv
rtl/cw_survivor.sv
rtl/cw_sync_loops.sv
rtl/cw_acq_seq.sv
rtl/cw_bit_out.sv
rtl/cw_out_buffer.sv
rtl/cw_channel.sv
rtl/cw_ctrl_regs.sv
rtl/cw_ctrl.sv
rtl/cw_demod.sv
