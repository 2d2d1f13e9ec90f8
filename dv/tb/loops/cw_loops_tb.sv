// Test harness: loops and sequencer wired as in the channel, records as plain ports
module cw_loops_tb
  import cw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [      CW_MODE_WIDTH-1:0]                          cfg_mode,
    input logic [   CW_COUNTER_WIDTH-1:0]                          cfg_counter_step,
    input logic [CW_RECIPROCAL_WIDTH-1:0]                          cfg_counter_reciprocal,
    input logic [                    8:0][ CW_GAIN_MANT_WIDTH-1:0] cfg_gain_mant,
    input logic [                    8:0][CW_GAIN_SHIFT_WIDTH-1:0] cfg_gain_shift,
    input logic [                   15:0]                          cfg_freq_dwell,
    input logic [                   15:0]                          cfg_phase_dwell,
    input logic [                   15:0]                          cfg_freq_aid_dwell,
    input logic [                   15:0]                          cfg_track_dwell,
    input logic [                    3:0]                          cfg_lock_shift,
    input logic [      CW_LOCK_WIDTH-1:0]                          cfg_lock_on_threshold,
    input logic [      CW_LOCK_WIDTH-1:0]                          cfg_lock_off_threshold,
    input logic [                    3:0]                          cfg_ebn0_window_log2,
    input logic                                                    cfg_freq_disc_enable,
    input logic [                   30:0]                          cfg_timing_limit,
    input logic [     CW_THETA_WIDTH-1:0]                          cfg_phase_slope_limit,
    input logic                                                    cfg_artm_acq_enable,
    input logic [CW_ARTM_EST_LENGTH_WIDTH-1:0]                     cfg_artm_est_length_log2,
    input logic [  CW_PSP_RATE_WIDTH-1:0]                          cfg_psp_shift,
    input logic [  CW_PSP_GEAR_WIDTH-1:0]                          cfg_psp_gear_shift,
    input logic [                   15:0]                          cfg_cell_dwell,
    input logic [                   15:0]                          cfg_psp_gear_time,
    input logic [      CW_LOCK_WIDTH-1:0]                          cfg_cell_threshold,
    input logic [                   31:0]                          cfg_filler,

    input logic                              in_valid,
    input logic        [CW_SYMBOL_WIDTH-1:0] in_count,
    input logic        [ CW_INDEX_WIDTH-1:0] in_sample_index,
    input logic                              in_parity,
    input logic                              in_epoch,
    input logic                              in_flush,
    input logic        [ CW_STATE_WIDTH-1:0] in_best_state,
    input logic        [                1:0] in_decision,
    input logic signed [  CW_CORR_WIDTH-1:0] in_correlation_i,
    input logic signed [  CW_CORR_WIDTH-1:0] in_correlation_q,
    input logic signed [  CW_CORR_WIDTH-1:0] in_timing_error,
    input logic        [  CW_LOCK_WIDTH-1:0] in_best_distance,
    input logic signed [CW_PSP_STEP_WIDTH-1:0] in_psp_step,

    input logic                                   est_write,
    input logic               [CW_SYMBOL_WIDTH-1:0] est_write_count,
    input cw_artm_est_steps_t                     est_write_steps,

    output logic                               event_valid,
    output logic        [ CW_SYMBOL_WIDTH-1:0] event_count,
    output logic signed [    CW_NCO_WIDTH-1:0] event_nco_frequency,
    output logic signed [CW_COUNTER_WIDTH-1:0] event_counter_step,
    output logic signed [CW_COUNTER_WIDTH-1:0] event_counter_kick,
    output logic signed [    CW_NCO_WIDTH-1:0] event_fll_step,
    output logic                               event_fll_enable,
    output logic                               event_agc_subsample,
    output logic                               event_flush,
    output logic                               event_parity_flip,
    output logic        [   CW_SLIP_WIDTH-1:0] event_slip,

    output logic                       theta_valid,
    output logic [CW_SYMBOL_WIDTH-1:0] theta_count,
    output logic [ CW_THETA_WIDTH-1:0] theta_value,
    output logic                         theta_psp_on,
    output logic [CW_PSP_RATE_WIDTH-1:0] theta_psp_rate,

    output logic       surv_valid,
    output logic       surv_locked,
    output logic [2:0] ctrl_state,
    output logic       ctrl_locked,
    output logic       ctrl_parity,
    output logic       ctrl_lock_loss,
    output logic       ctrl_reacquire,
    output logic       ctrl_ebn0_valid,
    output logic [9:0] ctrl_ebn0,
    output logic       parity_flip,
    output logic [10:0] ctrl_artm_est_result
);

  cw_chan_cfg_t                              pending_cfg;
  cw_loop_input_t                            bm_loops_input;
  cw_loop_input_t                            loops_seq_input;
  cw_loop_correction_t                       loops_ingress_event;
  logic                                      loops_seq_valid;
  logic                                      seq_loops_state_valid;
  cw_seq_state_e                             seq_loops_state;
  logic                                      seq_loops_aid;
  logic                                      seq_loops_update_valid;
  cw_seq_state_e                             seq_loops_next_state;
  logic                                      seq_loops_phase_clear;
  logic                                      seq_loops_timing_clear;
  logic                                      loops_seq_limit_valid;
  logic                                      loops_seq_over_limit;
  logic                                      loops_seq_phase_valid;
  logic signed         [   CW_NCO_WIDTH-1:0] loops_seq_phase_step;
  cw_theta_t                                 loops_bm_theta;
  logic                                      seq_loops_flush;
  logic                                      seq_loops_parity_flip;
  cw_seq_state_e                             seq_ctrl_state;
  logic                                      loops_disc_request;
  logic                [CW_SYMBOL_WIDTH-1:0] loops_disc_count;
  logic signed         [   CW_NCO_WIDTH-1:0] disc_loops_step;
  cw_artm_est_steps_t                        disc_loops_est_steps;
  logic                                      seq_loops_psp;
  logic                                      seq_loops_timing_hold;
  logic                [  CW_SLIP_WIDTH-1:0] seq_loops_slip;
  logic                                      seq_loops_psp_on;
  logic                [CW_PSP_RATE_WIDTH-1:0] seq_loops_psp_rate;
  logic                                      loops_seq_est_valid;
  cw_artm_est_steps_t                        loops_seq_est_steps;
  cw_artm_est_result_t                       seq_ctrl_artm_est_result;
  cw_artm_est_steps_t                        est_table_q[16];

  // Fields the units must not read carry a changing pattern
  always_comb begin
    pending_cfg = cw_chan_cfg_t'({($bits(cw_chan_cfg_t) + 31) / 32{cfg_filler}});
    pending_cfg.mode = cw_mode_e'(cfg_mode);
    pending_cfg.counter_step = cfg_counter_step;
    pending_cfg.counter_reciprocal = cfg_counter_reciprocal;
    {pending_cfg.phase_kp_acq_mant, pending_cfg.phase_kp_acq_shift} = {
      cfg_gain_mant[0], cfg_gain_shift[0]
    };
    {pending_cfg.phase_ki_acq_mant, pending_cfg.phase_ki_acq_shift} = {
      cfg_gain_mant[1], cfg_gain_shift[1]
    };
    {pending_cfg.phase_kp_trk_mant, pending_cfg.phase_kp_trk_shift} = {
      cfg_gain_mant[2], cfg_gain_shift[2]
    };
    {pending_cfg.phase_ki_trk_mant, pending_cfg.phase_ki_trk_shift} = {
      cfg_gain_mant[3], cfg_gain_shift[3]
    };
    {pending_cfg.timing_kp_acq_mant, pending_cfg.timing_kp_acq_shift} = {
      cfg_gain_mant[4], cfg_gain_shift[4]
    };
    {pending_cfg.timing_ki_acq_mant, pending_cfg.timing_ki_acq_shift} = {
      cfg_gain_mant[5], cfg_gain_shift[5]
    };
    {pending_cfg.timing_kp_trk_mant, pending_cfg.timing_kp_trk_shift} = {
      cfg_gain_mant[6], cfg_gain_shift[6]
    };
    {pending_cfg.timing_ki_trk_mant, pending_cfg.timing_ki_trk_shift} = {
      cfg_gain_mant[7], cfg_gain_shift[7]
    };
    {pending_cfg.phase_kf_acq_mant, pending_cfg.phase_kf_acq_shift} = {
      cfg_gain_mant[8], cfg_gain_shift[8]
    };
    pending_cfg.freq_dwell = cfg_freq_dwell;
    pending_cfg.phase_dwell = cfg_phase_dwell;
    pending_cfg.freq_aid_dwell = cfg_freq_aid_dwell;
    pending_cfg.track_dwell = cfg_track_dwell;
    pending_cfg.lock_shift = cfg_lock_shift;
    pending_cfg.lock_on_threshold = cfg_lock_on_threshold;
    pending_cfg.lock_off_threshold = cfg_lock_off_threshold;
    pending_cfg.ebn0_window_log2 = cfg_ebn0_window_log2;
    pending_cfg.freq_disc_enable = cfg_freq_disc_enable;
    pending_cfg.timing_limit = cfg_timing_limit;
    pending_cfg.phase_slope_limit = cfg_phase_slope_limit;
    pending_cfg.artm_acq_enable = cfg_artm_acq_enable;
    pending_cfg.artm_est_length_log2 = cfg_artm_est_length_log2;
    pending_cfg.psp_shift = cfg_psp_shift;
    pending_cfg.psp_gear_shift = cfg_psp_gear_shift;
    pending_cfg.cell_dwell = cfg_cell_dwell;
    pending_cfg.psp_gear_time = cfg_psp_gear_time;
    pending_cfg.cell_threshold = cfg_cell_threshold;
  end

  assign bm_loops_input = '{
          tag: '{
              sample_index: in_sample_index,
              count: in_count,
              parity: in_parity,
              epoch: in_epoch,
              flush: in_flush
          },
          best_state: in_best_state,
          decision: in_decision,
          correlation: '{q: in_correlation_q, i: in_correlation_i},
          timing_error: in_timing_error,
          best_distance: in_best_distance,
          psp_step: in_psp_step
      };

  cw_sync_loops u_sync_loops (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_chan_pending_cfg (pending_cfg),
      .bm_loops_valid        (in_valid),
      .bm_loops_input        (bm_loops_input),
      .loops_seq_valid       (loops_seq_valid),
      .loops_seq_input       (loops_seq_input),
      .loops_seq_limit_valid (loops_seq_limit_valid),
      .loops_seq_over_limit  (loops_seq_over_limit),
      .loops_seq_phase_valid(loops_seq_phase_valid),
      .loops_seq_phase_step  (loops_seq_phase_step),
      .seq_loops_state_valid (seq_loops_state_valid),
      .seq_loops_state       (seq_loops_state),
      .seq_loops_aid         (seq_loops_aid),
      .seq_loops_psp         (seq_loops_psp),
      .seq_loops_timing_hold (seq_loops_timing_hold),
      .seq_loops_update_valid(seq_loops_update_valid),
      .seq_loops_next_state  (seq_loops_next_state),
      .seq_loops_phase_clear (seq_loops_phase_clear),
      .seq_loops_timing_clear(seq_loops_timing_clear),
      .seq_loops_flush       (seq_loops_flush),
      .seq_loops_parity_flip (seq_loops_parity_flip),
      .seq_loops_slip        (seq_loops_slip),
      .seq_loops_psp_on      (seq_loops_psp_on),
      .seq_loops_psp_rate    (seq_loops_psp_rate),
      .loops_seq_est_valid   (loops_seq_est_valid),
      .loops_seq_est_steps   (loops_seq_est_steps),
      .loops_disc_request    (loops_disc_request),
      .loops_disc_count      (loops_disc_count),
      .disc_loops_step       (disc_loops_step),
      .disc_loops_est_steps  (disc_loops_est_steps),
      .loops_ingress_valid   (event_valid),
      .loops_ingress_event   (loops_ingress_event),
      .loops_bm_theta_valid  (theta_valid),
      .loops_bm_theta        (loops_bm_theta)
  );

  cw_acq_seq u_acq_seq (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_chan_pending_cfg (pending_cfg),
      .loops_seq_valid       (loops_seq_valid),
      .loops_seq_input       (loops_seq_input),
      .loops_seq_limit_valid (loops_seq_limit_valid),
      .loops_seq_over_limit  (loops_seq_over_limit),
      .loops_seq_phase_valid(loops_seq_phase_valid),
      .loops_seq_phase_step  (loops_seq_phase_step),
      .loops_seq_est_valid   (loops_seq_est_valid),
      .loops_seq_est_steps   (loops_seq_est_steps),
      .seq_loops_state_valid (seq_loops_state_valid),
      .seq_loops_state       (seq_loops_state),
      .seq_loops_aid         (seq_loops_aid),
      .seq_loops_psp         (seq_loops_psp),
      .seq_loops_timing_hold (seq_loops_timing_hold),
      .seq_loops_update_valid(seq_loops_update_valid),
      .seq_loops_next_state  (seq_loops_next_state),
      .seq_loops_phase_clear (seq_loops_phase_clear),
      .seq_loops_timing_clear(seq_loops_timing_clear),
      .seq_loops_flush       (seq_loops_flush),
      .seq_loops_parity_flip (seq_loops_parity_flip),
      .seq_loops_slip        (seq_loops_slip),
      .seq_loops_psp_on      (seq_loops_psp_on),
      .seq_loops_psp_rate    (seq_loops_psp_rate),
      .seq_surv_valid        (surv_valid),
      .seq_surv_locked       (surv_locked),
      .seq_ctrl_state        (seq_ctrl_state),
      .seq_ctrl_locked       (ctrl_locked),
      .seq_ctrl_parity       (ctrl_parity),
      .seq_ctrl_lock_loss    (ctrl_lock_loss),
      .seq_ctrl_reacquire    (ctrl_reacquire),
      .seq_ctrl_ebn0_valid   (ctrl_ebn0_valid),
      .seq_ctrl_ebn0         (ctrl_ebn0),
      .seq_ctrl_artm_est_result(seq_ctrl_artm_est_result)
  );

  // Stand-in for the discriminator's step table, answering a request on the next cycle
  always_ff @(posedge clk) begin
    if (loops_disc_request) begin
      disc_loops_step <= {~loops_disc_count, loops_disc_count};
    end
  end

  // Squared steps of the ARTM estimate, written by the test with each symbol and read by count
  always_ff @(posedge clk) begin
    if (est_write) begin
      est_table_q[est_write_count[3:0]] <= est_write_steps;
    end
  end

  always_ff @(posedge clk) begin
    if (loops_disc_request) begin
      disc_loops_est_steps <= est_table_q[loops_disc_count[3:0]];
    end
  end

  assign ctrl_state           = seq_ctrl_state;
  assign event_count          = loops_ingress_event.count;
  assign event_nco_frequency  = loops_ingress_event.nco_frequency;
  assign event_counter_step   = loops_ingress_event.counter_step;
  assign event_counter_kick   = loops_ingress_event.counter_kick;
  assign event_fll_step       = loops_ingress_event.fll_step;
  assign event_fll_enable     = loops_ingress_event.fll_enable;
  assign event_agc_subsample  = loops_ingress_event.agc_subsample;
  assign event_flush          = loops_ingress_event.flush;
  assign event_parity_flip    = loops_ingress_event.parity_flip;
  assign event_slip           = loops_ingress_event.slip;
  assign parity_flip          = seq_loops_parity_flip;
  assign theta_count          = loops_bm_theta.count;
  assign theta_value          = loops_bm_theta.value;
  assign theta_psp_on         = loops_bm_theta.psp_on;
  assign theta_psp_rate       = loops_bm_theta.psp_rate;
  assign ctrl_artm_est_result = seq_ctrl_artm_est_result;

endmodule
