// One demodulator channel: the core from the ingress to the bit output on a gated clock and its own reset,
// and the always-on part (coefficient RAM, output buffer, power control) on the free clock and the block
// reset. OFF and HOLD stop the core clock, and HOLD first lets a running cache load finish so the coefficient
// RAM is never left busy. Pulses leaving the core are qualified with the core clock enable, because a core
// flop frozen by the gate would otherwise repeat its last value every cycle. Every core value that reaches an
// always-on flop is also masked with the synchronous core_in_reset, because the core's own clear lands during
// the cycle after the reset request over untimed arcs.
module cw_channel
  import cw_pkg::*;
  import cw_trellis_pkg::*;
#(
    localparam int unsigned AXIS_DATA_WIDTH = 32,
    localparam int unsigned PENDING_WIDTH   = 4,
    localparam int unsigned SEQ_EBN0_WIDTH  = 10
) (
    input logic clk,
    input logic rst_n,

    input cw_power_e    ctrl_chan_power,
    input logic         ctrl_chan_core_reset,
    input cw_chan_cfg_t ctrl_chan_pending_cfg,
    input logic         ctrl_chan_apply_pending,
    input logic         ctrl_chan_apply_flushing,
    input logic         ctrl_chan_drop_clear,

    output cw_chan_status_t chan_ctrl_status,

    input  logic                          ctrl_coef_request,
    input  logic                          ctrl_coef_write,
    input  logic [CW_COEF_ADDR_WIDTH-1:0] ctrl_coef_address,
    input  logic [CW_COEF_DATA_WIDTH-1:0] ctrl_coef_write_data,
    output logic                          coef_ctrl_done,
    output logic [CW_COEF_DATA_WIDTH-1:0] coef_ctrl_read_data,

    input  logic                       s_axis_tvalid,
    input  logic [AXIS_DATA_WIDTH-1:0] s_axis_tdata,
    output logic                       s_axis_tready,

    output logic       m_axis_tvalid,
    input  logic       m_axis_tready,
    output logic [7:0] m_axis_tdata,
    output logic [1:0] m_axis_tuser
);

  // Power control
  logic core_reset_source_n;
  logic core_rst_n;
  logic core_clk;
  logic [1:0] core_release_q;
  logic core_in_reset;
  logic core_outputs_live;
  logic core_clock_enable_q;
  logic run_q;
  logic ingress_enable;
  logic start_set_adopted_q;
  logic chan_interp_apply_pending;

  // Sample path
  logic ingress_agc_valid;
  cw_sample_record_t ingress_agc_record;
  logic ingress_ctrl_input_saturation;
  logic ingress_ctrl_input_stall;
  logic agc_freq_valid;
  cw_sample_record_t agc_freq_record;
  logic agc_ctrl_output_saturation;
  logic [CW_GAIN_WIDTH-1:0] agc_ctrl_gain;
  logic freq_interp_valid;
  cw_sample_record_t freq_interp_record;
  logic signed [CW_NCO_WIDTH-1:0] freq_ctrl_fll_frequency;

  // Interpolator and matched filters
  logic interp_ctrl_apply_take;
  logic interp_ingress_taken;
  logic interp_ingress_symbol_valid;
  cw_symbol_report_t interp_ingress_symbol;
  logic interp_mf_valid;
  cw_interpolant_t interp_mf_interpolant;
  logic [PENDING_WIDTH-1:0] interp_mf_pending;
  logic mf_ingress_room;
  logic mf_bm_valid;
  logic mf_bm_ready;
  cw_mf_record_t mf_bm_record;
  logic mf_coef_read_request;
  logic [CW_COEF_ADDR_WIDTH-1:0] mf_coef_read_address;
  logic coef_mf_read_ready;
  logic coef_mf_read_valid;
  logic [CW_COEF_DATA_WIDTH-1:0] coef_mf_read_data;
  logic mf_ctrl_load_busy;

  // Frequency discriminator
  logic loops_disc_request;
  logic [CW_SYMBOL_WIDTH-1:0] loops_disc_count;
  logic signed [CW_NCO_WIDTH-1:0] disc_loops_step;
  cw_artm_est_steps_t disc_loops_est_steps;

  // Detector
  logic bm_acs_valid;
  logic bm_acs_slot;
  cw_symbol_tag_t bm_acs_tag;
  logic acs_bm_start;
  logic acs_bm_lookup_valid;
  logic acs_bm_lookup_slot;
  logic [CW_RADIX-1:0][CW_HYPOTHESIS_WIDTH-1:0] acs_bm_lookup_hypothesis;
  logic [CW_RADIX-1:0][CW_PHASE_WIDTH-1:0] acs_bm_lookup_phase;
  logic acs_bm_lookup_fresh;
  logic [CW_RADIX-1:0][CW_LANE_WIDTH-1:0] acs_bm_lookup_previous;
  logic [CW_RADIX-1:0][CW_PHASE_WIDTH-1:0] acs_bm_lookup_full_phase;
  logic [CW_RADIX-1:0][CW_BM_WIDTH-1:0] bm_acs_branch;
  logic [CW_RADIX-1:0][CW_PSP_STEP_WIDTH-1:0] bm_acs_step;
  logic acs_bm_decision_valid;
  logic acs_bm_decision_slot;
  logic [CW_STATE_WIDTH-1:0] acs_bm_decision_state;
  logic [CW_LANE_WIDTH-1:0] acs_bm_decision;
  logic [CW_HYPOTHESIS_WIDTH-1:0] acs_bm_decision_hypothesis;
  logic [CW_PHASE_WIDTH-1:0] acs_bm_decision_phase;
  logic [CW_STATE_WIDTH-1:0] acs_bm_decision_predecessor;
  logic [CW_LANE_WIDTH-1:0] acs_bm_decision_previous;
  logic [CW_LOCK_WIDTH-1:0] acs_bm_decision_distance;
  logic [CW_PSP_STEP_WIDTH-1:0] acs_bm_decision_step;
  logic acs_surv_start_valid;
  cw_symbol_tag_t acs_surv_start_tag;
  logic surv_acs_start_ready;
  logic acs_surv_decision_valid;
  logic [CW_STATE_WIDTH-1:0] acs_surv_decision_state;
  logic [CW_LANE_WIDTH-1:0] acs_surv_decision;
  logic [CW_MARGIN_WIDTH-1:0] acs_surv_margin;
  logic acs_surv_best_valid;
  logic [CW_STATE_WIDTH-1:0] acs_surv_best_state;

  // Loops and sequencer
  logic bm_loops_valid;
  cw_loop_input_t bm_loops_input;
  logic loops_seq_valid;
  cw_loop_input_t loops_seq_input;
  logic seq_loops_state_valid;
  cw_seq_state_e seq_loops_state;
  logic seq_loops_aid;
  logic seq_loops_psp;
  logic seq_loops_timing_hold;
  logic seq_loops_psp_geared;
  logic seq_loops_update_valid;
  cw_seq_state_e seq_loops_next_state;
  logic seq_loops_phase_clear;
  logic seq_loops_timing_clear;
  logic loops_seq_limit_valid;
  logic loops_seq_over_limit;
  logic loops_seq_phase_valid;
  logic signed [CW_NCO_WIDTH-1:0] loops_seq_phase_step;
  logic loops_bm_theta_valid;
  cw_theta_t loops_bm_theta;
  logic seq_loops_flush;
  logic seq_loops_parity_flip;
  logic [CW_SLIP_WIDTH-1:0] seq_loops_slip;
  logic seq_loops_psp_on;
  logic [CW_PSP_RATE_WIDTH-1:0] seq_loops_psp_rate;
  logic loops_seq_est_valid;
  cw_artm_est_steps_t loops_seq_est_steps;
  // The estimate is read whenever software asks
  /* verilator lint_off UNUSEDSIGNAL */
  logic seq_ctrl_ebn0_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic loops_ingress_valid;
  cw_loop_correction_t loops_ingress_event;
  logic seq_surv_valid;
  logic seq_surv_locked;
  cw_seq_state_e seq_ctrl_state;
  logic seq_ctrl_locked;
  logic seq_ctrl_parity;
  logic seq_ctrl_lock_loss;
  logic seq_ctrl_reacquire;
  logic signed [SEQ_EBN0_WIDTH-1:0] seq_ctrl_ebn0;
  cw_artm_est_result_t seq_ctrl_artm_est_result;

  // Output
  logic surv_bitout_valid;
  logic surv_bitout_ready;
  cw_traced_symbol_t surv_bitout_symbol;
  logic surv_bitout_block_last;
  logic bitout_outbuf_valid;
  cw_out_entry_t bitout_outbuf_entry;
  logic chan_outbuf_valid;

  // Epoch tracking
  logic epoch_wait_q;
  logic [CW_SYMBOL_WIDTH-1:0] epoch_target_q;
  logic epoch_reached;
  logic epoch_done_q;

  // Core reset, from the block reset, OFF or a soft reset
  assign core_reset_source_n = rst_n & ~ctrl_chan_core_reset;

  cw_reset_sync u_core_reset_sync (
      .clk       (clk),
      .rst_n     (core_reset_source_n),
      .rst_sync_n(core_rst_n)
  );

  // Synchronous copy of the core reset for everything that reads it as a level. It follows the request
  // through two flops exactly as the synchronizer releases, and it asserts with the request.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_release_q <= '0;
    end else if (ctrl_chan_core_reset) begin
      core_release_q <= '0;
    end else begin
      core_release_q <= {core_release_q[0], 1'b1};
    end
  end

  assign core_in_reset = ctrl_chan_core_reset | ~core_release_q[1];

  // Core pulses count only on a core edge and out of reset
  assign core_outputs_live = core_clock_enable_q & ~core_in_reset;

  // Core clock. HOLD keeps it running while a cache load is busy, and a load that starts on the last edge
  // before the gate closes reopens it a cycle later. The enable resets to 1 so the core sees edges during
  // the block reset, which also covers a simulated reset that starts low with no falling edge.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_clock_enable_q <= 1'b1;
    end else begin
      core_clock_enable_q <= ctrl_chan_power == CW_POWER_RUN
          || (ctrl_chan_power == CW_POWER_HOLD && mf_ctrl_load_busy && !core_in_reset);
    end
  end

  cw_clock_gate u_core_clock_gate (
      .clk_i        (clk),
      .enable_i     (core_clock_enable_q),
      .test_enable_i(1'b0),
      .clk_o        (core_clk)
  );

  // Input port opens only in RUN with the core out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= ctrl_chan_power == CW_POWER_RUN && !core_in_reset;
    end
  end

  // run_q still reads 1 in the first cycle of a core reset, when the ingress clear has not yet landed
  assign ingress_enable = run_q & core_outputs_live;

  // An APPLY waits through HOLD. The core clock can run on there, for a cache load or one last edge after the
  // write, and samples still in the core must not take the pending set.
  // After a core reset it also waits until record 0 has reached the sequencer, because every symbol-rate
  // unit takes the pending set with its first record and the sequencer is the last of them.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      start_set_adopted_q <= 1'b0;
    end else if (loops_seq_valid) begin
      start_set_adopted_q <= 1'b1;
    end
  end

  assign chan_interp_apply_pending = ctrl_chan_apply_pending & (ctrl_chan_power == CW_POWER_RUN)
      & start_set_adopted_q;

  // Sample path
  cw_ingress u_ingress (
      .clk                          (core_clk),
      .rst_n                        (core_rst_n),
      .ctrl_ingress_enable          (ingress_enable),
      .ctrl_chan_pending_cfg        (ctrl_chan_pending_cfg),
      .s_axis_tvalid                (s_axis_tvalid),
      .s_axis_tdata                 (s_axis_tdata),
      .s_axis_tready                (s_axis_tready),
      .interp_ingress_taken         (interp_ingress_taken),
      .interp_ingress_symbol_valid  (interp_ingress_symbol_valid),
      .interp_ingress_symbol        (interp_ingress_symbol),
      .loops_ingress_valid          (loops_ingress_valid),
      .loops_ingress_event          (loops_ingress_event),
      .mf_ingress_room              (mf_ingress_room),
      .ingress_agc_valid            (ingress_agc_valid),
      .ingress_agc_record           (ingress_agc_record),
      .ingress_ctrl_input_saturation(ingress_ctrl_input_saturation),
      .ingress_ctrl_input_stall     (ingress_ctrl_input_stall)
  );

  cw_agc u_agc (
      .clk                       (core_clk),
      .rst_n                     (core_rst_n),
      .ctrl_chan_pending_cfg     (ctrl_chan_pending_cfg),
      .ingress_agc_valid         (ingress_agc_valid),
      .ingress_agc_record        (ingress_agc_record),
      .agc_freq_valid            (agc_freq_valid),
      .agc_freq_record           (agc_freq_record),
      .agc_ctrl_output_saturation(agc_ctrl_output_saturation),
      .agc_ctrl_gain             (agc_ctrl_gain)
  );

  cw_freq_acq u_freq_acq (
      .clk                    (core_clk),
      .rst_n                  (core_rst_n),
      .ctrl_chan_pending_cfg  (ctrl_chan_pending_cfg),
      .agc_freq_valid         (agc_freq_valid),
      .agc_freq_record        (agc_freq_record),
      .freq_interp_valid      (freq_interp_valid),
      .freq_interp_record     (freq_interp_record),
      .freq_ctrl_fll_frequency(freq_ctrl_fll_frequency)
  );

  // Interpolator and matched filters
  cw_interp #(
      .PENDING_WIDTH(PENDING_WIDTH)
  ) u_interp (
      .clk                        (core_clk),
      .rst_n                      (core_rst_n),
      .ctrl_chan_pending_cfg      (ctrl_chan_pending_cfg),
      .ctrl_chan_apply_pending    (chan_interp_apply_pending),
      .ctrl_chan_apply_flushing   (ctrl_chan_apply_flushing),
      .interp_ctrl_apply_take     (interp_ctrl_apply_take),
      .freq_interp_valid          (freq_interp_valid),
      .freq_interp_record         (freq_interp_record),
      .interp_ingress_taken       (interp_ingress_taken),
      .interp_ingress_symbol_valid(interp_ingress_symbol_valid),
      .interp_ingress_symbol      (interp_ingress_symbol),
      .interp_mf_valid            (interp_mf_valid),
      .interp_mf_interpolant      (interp_mf_interpolant),
      .interp_mf_pending          (interp_mf_pending)
  );

  cw_mf_bank #(
      .PENDING_WIDTH(PENDING_WIDTH)
  ) u_mf_bank (
      .clk                  (core_clk),
      .rst_n                (core_rst_n),
      .ctrl_chan_pending_cfg(ctrl_chan_pending_cfg),
      .interp_mf_apply_take (interp_ctrl_apply_take),
      .interp_mf_valid      (interp_mf_valid),
      .interp_mf_interpolant(interp_mf_interpolant),
      .interp_mf_pending    (interp_mf_pending),
      .mf_ingress_room      (mf_ingress_room),
      .mf_bm_valid          (mf_bm_valid),
      .mf_bm_ready          (mf_bm_ready),
      .mf_bm_record         (mf_bm_record),
      .mf_coef_read_request (mf_coef_read_request),
      .mf_coef_read_address (mf_coef_read_address),
      .coef_mf_read_ready   (coef_mf_read_ready),
      .coef_mf_read_valid   (coef_mf_read_valid),
      .coef_mf_read_data    (coef_mf_read_data),
      .mf_ctrl_load_busy    (mf_ctrl_load_busy)
  );

  cw_freq_disc u_freq_disc (
      .clk                  (core_clk),
      .rst_n                (core_rst_n),
      .ctrl_chan_pending_cfg(ctrl_chan_pending_cfg),
      .freq_disc_valid      (freq_interp_valid),
      .freq_disc_record     (freq_interp_record),
      .interp_mf_valid      (interp_mf_valid),
      .interp_mf_interpolant(interp_mf_interpolant),
      .loops_disc_request   (loops_disc_request),
      .loops_disc_count     (loops_disc_count),
      .disc_loops_step      (disc_loops_step),
      .disc_loops_est_steps (disc_loops_est_steps)
  );

  // Always on, outside the core reset
  cw_coef_ram u_coef_ram (
      .clk                 (clk),
      .rst_n               (rst_n),
      .core_in_reset       (core_in_reset),
      .ctrl_coef_request   (ctrl_coef_request),
      .ctrl_coef_write     (ctrl_coef_write),
      .ctrl_coef_address   (ctrl_coef_address),
      .ctrl_coef_write_data(ctrl_coef_write_data),
      .coef_ctrl_done      (coef_ctrl_done),
      .coef_ctrl_read_data (coef_ctrl_read_data),
      .mf_coef_read_request(mf_coef_read_request & core_clock_enable_q),
      .mf_coef_read_address(mf_coef_read_address),
      .coef_mf_read_ready  (coef_mf_read_ready),
      .coef_mf_read_valid  (coef_mf_read_valid),
      .coef_mf_read_data   (coef_mf_read_data)
  );

  // Detector
  cw_branch_metric u_branch_metric (
      .clk                        (core_clk),
      .rst_n                      (core_rst_n),
      .ctrl_chan_pending_cfg      (ctrl_chan_pending_cfg),
      .mf_bm_valid                (mf_bm_valid),
      .mf_bm_ready                (mf_bm_ready),
      .mf_bm_record               (mf_bm_record),
      .bm_acs_valid               (bm_acs_valid),
      .bm_acs_slot                (bm_acs_slot),
      .bm_acs_tag                 (bm_acs_tag),
      .acs_bm_start               (acs_bm_start),
      .acs_bm_lookup_valid        (acs_bm_lookup_valid),
      .acs_bm_lookup_slot         (acs_bm_lookup_slot),
      .acs_bm_lookup_hypothesis   (acs_bm_lookup_hypothesis),
      .acs_bm_lookup_phase        (acs_bm_lookup_phase),
      .acs_bm_lookup_fresh        (acs_bm_lookup_fresh),
      .acs_bm_lookup_previous     (acs_bm_lookup_previous),
      .acs_bm_lookup_full_phase   (acs_bm_lookup_full_phase),
      .bm_acs_branch              (bm_acs_branch),
      .bm_acs_step                (bm_acs_step),
      .acs_bm_decision_valid      (acs_bm_decision_valid),
      .acs_bm_decision_slot       (acs_bm_decision_slot),
      .acs_bm_decision_state      (acs_bm_decision_state),
      .acs_bm_decision            (acs_bm_decision),
      .acs_bm_decision_hypothesis (acs_bm_decision_hypothesis),
      .acs_bm_decision_phase      (acs_bm_decision_phase),
      .acs_bm_decision_predecessor(acs_bm_decision_predecessor),
      .acs_bm_decision_previous   (acs_bm_decision_previous),
      .acs_bm_decision_distance   (acs_bm_decision_distance),
      .acs_bm_decision_step       (acs_bm_decision_step),
      .bm_loops_valid             (bm_loops_valid),
      .bm_loops_input             (bm_loops_input),
      .loops_bm_theta_valid       (loops_bm_theta_valid),
      .loops_bm_theta             (loops_bm_theta)
  );

  cw_acs u_acs (
      .clk                        (core_clk),
      .rst_n                      (core_rst_n),
      .ctrl_chan_pending_cfg      (ctrl_chan_pending_cfg),
      .bm_acs_valid               (bm_acs_valid),
      .bm_acs_slot                (bm_acs_slot),
      .bm_acs_tag                 (bm_acs_tag),
      .acs_bm_start               (acs_bm_start),
      .acs_bm_lookup_valid        (acs_bm_lookup_valid),
      .acs_bm_lookup_slot         (acs_bm_lookup_slot),
      .acs_bm_lookup_hypothesis   (acs_bm_lookup_hypothesis),
      .acs_bm_lookup_phase        (acs_bm_lookup_phase),
      .acs_bm_lookup_fresh        (acs_bm_lookup_fresh),
      .acs_bm_lookup_previous     (acs_bm_lookup_previous),
      .acs_bm_lookup_full_phase   (acs_bm_lookup_full_phase),
      .bm_acs_branch              (bm_acs_branch),
      .bm_acs_step                (bm_acs_step),
      .acs_bm_decision_valid      (acs_bm_decision_valid),
      .acs_bm_decision_slot       (acs_bm_decision_slot),
      .acs_bm_decision_state      (acs_bm_decision_state),
      .acs_bm_decision            (acs_bm_decision),
      .acs_bm_decision_hypothesis (acs_bm_decision_hypothesis),
      .acs_bm_decision_phase      (acs_bm_decision_phase),
      .acs_bm_decision_predecessor(acs_bm_decision_predecessor),
      .acs_bm_decision_previous   (acs_bm_decision_previous),
      .acs_bm_decision_distance   (acs_bm_decision_distance),
      .acs_bm_decision_step       (acs_bm_decision_step),
      .acs_surv_start_valid       (acs_surv_start_valid),
      .acs_surv_start_tag         (acs_surv_start_tag),
      .surv_acs_start_ready       (surv_acs_start_ready),
      .acs_surv_decision_valid    (acs_surv_decision_valid),
      .acs_surv_decision_state    (acs_surv_decision_state),
      .acs_surv_decision          (acs_surv_decision),
      .acs_surv_margin            (acs_surv_margin),
      .acs_surv_best_valid        (acs_surv_best_valid),
      .acs_surv_best_state        (acs_surv_best_state)
  );

  cw_survivor u_survivor (
      .clk                    (core_clk),
      .rst_n                  (core_rst_n),
      .ctrl_chan_pending_cfg  (ctrl_chan_pending_cfg),
      .acs_surv_start_valid   (acs_surv_start_valid),
      .acs_surv_start_tag     (acs_surv_start_tag),
      .surv_acs_start_ready   (surv_acs_start_ready),
      .acs_surv_decision_valid(acs_surv_decision_valid),
      .acs_surv_decision_state(acs_surv_decision_state),
      .acs_surv_decision      (acs_surv_decision),
      .acs_surv_margin        (acs_surv_margin),
      .acs_surv_best_valid    (acs_surv_best_valid),
      .acs_surv_best_state    (acs_surv_best_state),
      .seq_surv_valid         (seq_surv_valid),
      .seq_surv_locked        (seq_surv_locked),
      .surv_bitout_valid      (surv_bitout_valid),
      .surv_bitout_ready      (surv_bitout_ready),
      .surv_bitout_symbol     (surv_bitout_symbol),
      .surv_bitout_block_last (surv_bitout_block_last)
  );

  // Loops and sequencer
  cw_sync_loops u_sync_loops (
      .clk                   (core_clk),
      .rst_n                 (core_rst_n),
      .ctrl_chan_pending_cfg (ctrl_chan_pending_cfg),
      .bm_loops_valid        (bm_loops_valid),
      .bm_loops_input        (bm_loops_input),
      .loops_seq_valid       (loops_seq_valid),
      .loops_seq_input       (loops_seq_input),
      .loops_seq_limit_valid (loops_seq_limit_valid),
      .loops_seq_over_limit  (loops_seq_over_limit),
      .loops_seq_phase_valid (loops_seq_phase_valid),
      .loops_seq_phase_step  (loops_seq_phase_step),
      .seq_loops_state_valid (seq_loops_state_valid),
      .seq_loops_state       (seq_loops_state),
      .seq_loops_aid         (seq_loops_aid),
      .seq_loops_psp         (seq_loops_psp),
      .seq_loops_timing_hold (seq_loops_timing_hold),
      .seq_loops_psp_geared  (seq_loops_psp_geared),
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
      .loops_ingress_valid   (loops_ingress_valid),
      .loops_ingress_event   (loops_ingress_event),
      .loops_bm_theta_valid  (loops_bm_theta_valid),
      .loops_bm_theta        (loops_bm_theta)
  );

  cw_acq_seq u_acq_seq (
      .clk                     (core_clk),
      .rst_n                   (core_rst_n),
      .ctrl_chan_pending_cfg   (ctrl_chan_pending_cfg),
      .loops_seq_valid         (loops_seq_valid),
      .loops_seq_input         (loops_seq_input),
      .loops_seq_limit_valid   (loops_seq_limit_valid),
      .loops_seq_over_limit    (loops_seq_over_limit),
      .loops_seq_phase_valid   (loops_seq_phase_valid),
      .loops_seq_phase_step    (loops_seq_phase_step),
      .loops_seq_est_valid     (loops_seq_est_valid),
      .loops_seq_est_steps     (loops_seq_est_steps),
      .seq_loops_state_valid   (seq_loops_state_valid),
      .seq_loops_state         (seq_loops_state),
      .seq_loops_aid           (seq_loops_aid),
      .seq_loops_psp           (seq_loops_psp),
      .seq_loops_timing_hold   (seq_loops_timing_hold),
      .seq_loops_psp_geared    (seq_loops_psp_geared),
      .seq_loops_update_valid  (seq_loops_update_valid),
      .seq_loops_next_state    (seq_loops_next_state),
      .seq_loops_phase_clear   (seq_loops_phase_clear),
      .seq_loops_timing_clear  (seq_loops_timing_clear),
      .seq_loops_flush         (seq_loops_flush),
      .seq_loops_parity_flip   (seq_loops_parity_flip),
      .seq_loops_slip          (seq_loops_slip),
      .seq_loops_psp_on        (seq_loops_psp_on),
      .seq_loops_psp_rate      (seq_loops_psp_rate),
      .seq_surv_valid          (seq_surv_valid),
      .seq_surv_locked         (seq_surv_locked),
      .seq_ctrl_state          (seq_ctrl_state),
      .seq_ctrl_locked         (seq_ctrl_locked),
      .seq_ctrl_parity         (seq_ctrl_parity),
      .seq_ctrl_lock_loss      (seq_ctrl_lock_loss),
      .seq_ctrl_reacquire      (seq_ctrl_reacquire),
      .seq_ctrl_ebn0_valid     (seq_ctrl_ebn0_valid),
      .seq_ctrl_ebn0           (seq_ctrl_ebn0),
      .seq_ctrl_artm_est_result(seq_ctrl_artm_est_result)
  );

  // Output
  cw_bit_out u_bit_out (
      .clk                   (core_clk),
      .rst_n                 (core_rst_n),
      .surv_bitout_valid     (surv_bitout_valid),
      .surv_bitout_ready     (surv_bitout_ready),
      .surv_bitout_symbol    (surv_bitout_symbol),
      .surv_bitout_block_last(surv_bitout_block_last),
      .bitout_outbuf_valid   (bitout_outbuf_valid),
      .bitout_outbuf_entry   (bitout_outbuf_entry)
  );

  assign chan_outbuf_valid = bitout_outbuf_valid & core_outputs_live;

  cw_out_buffer u_out_buffer (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .chan_reset            (core_in_reset),
      .bitout_outbuf_valid   (chan_outbuf_valid),
      .bitout_outbuf_entry   (bitout_outbuf_entry),
      .ctrl_outbuf_drop_clear(ctrl_chan_drop_clear),
      .outbuf_ctrl_drop_count(chan_ctrl_status.drop_count),
      .outbuf_ctrl_overflow  (chan_ctrl_status.overflow),
      .m_axis_tvalid         (m_axis_tvalid),
      .m_axis_tready         (m_axis_tready),
      .m_axis_tdata          (m_axis_tdata),
      .m_axis_tuser          (m_axis_tuser)
  );

  // Epoch end. The survivor hands out the first symbol of the new epoch only after every unit has seen
  // it, so that hand-out closes the epoch.
  assign epoch_reached = epoch_wait_q & surv_bitout_valid & surv_bitout_ready
      & (surv_bitout_symbol.count == epoch_target_q);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      epoch_wait_q <= 1'b0;
      epoch_done_q <= 1'b0;
    end else begin
      epoch_done_q <= epoch_reached;
      if (interp_ctrl_apply_take) begin
        epoch_wait_q <= 1'b1;
      end else if (epoch_reached) begin
        epoch_wait_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      epoch_target_q <= '0;
    end else if (interp_ctrl_apply_take) begin
      epoch_target_q <= interp_ingress_symbol.count;
    end
  end

  // Towards the control unit. In reset the core values read as the core's reset values.
  assign chan_ctrl_status.core_in_reset = core_in_reset;
  assign chan_ctrl_status.core_clock = core_clock_enable_q;
  assign chan_ctrl_status.apply_take = interp_ctrl_apply_take & core_outputs_live;
  assign chan_ctrl_status.epoch_symbol = interp_ingress_symbol.count;
  assign chan_ctrl_status.epoch_done = epoch_done_q & core_outputs_live;
  assign chan_ctrl_status.seq_state = core_in_reset ? CW_SEQ_FREQ_ACQ : seq_ctrl_state;
  assign chan_ctrl_status.locked = seq_ctrl_locked & ~core_in_reset;
  assign chan_ctrl_status.parity = seq_ctrl_parity & ~core_in_reset;
  assign chan_ctrl_status.agc_gain = core_in_reset ? '0 : agc_ctrl_gain;
  assign chan_ctrl_status.fll_frequency = core_in_reset ? '0 : freq_ctrl_fll_frequency;
  assign chan_ctrl_status.ebn0 = core_in_reset ? '0 : CW_EBN0_WIDTH'(seq_ctrl_ebn0);
  assign chan_ctrl_status.input_stall = ingress_ctrl_input_stall & core_outputs_live;
  assign chan_ctrl_status.input_saturation = ingress_ctrl_input_saturation & core_outputs_live;
  assign chan_ctrl_status.agc_saturation = agc_ctrl_output_saturation & core_outputs_live;
  assign chan_ctrl_status.lock_loss = seq_ctrl_lock_loss & core_outputs_live;
  assign chan_ctrl_status.reacquire = seq_ctrl_reacquire & core_outputs_live;
  assign chan_ctrl_status.artm_est_result = core_in_reset ? '0 : seq_ctrl_artm_est_result;

endmodule
