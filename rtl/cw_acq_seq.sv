// Acquisition sequencer of one channel. The loops hand us each symbol after they have read its
// state st(n), and we then run the lock filters, the state machine with its dwell counter and the
// Eb/N0 estimator for that symbol. The transition waits for the timing limit check of the symbol from
// the loops, and in PHASE_ACQ also uses the phase step of the symbol, which we sum over windows of 64
// symbols so that TRACK waits until the carrier phase stops moving. A reacquisition, a loss of lock or
// an ARTM parity flip clears the lock filters and returns a flush to the loops for the event of the
// symbol, and the state after the symbol decides the FLL and AGC flags of that event. With the ARTM
// acquisition on, FREQ_ACQ also sums the squared phase steps of the estimate per window phase and parity,
// and PHASE_ACQ runs up to four cells of timing and parity, each entered with its slip, its parity and a flush.
module cw_acq_seq
  import cw_pkg::*;
#(
    localparam int unsigned EBN0_WIDTH = 10
) (
    input logic clk,
    input logic rst_n,

    input cw_chan_cfg_t ctrl_chan_pending_cfg,

    input logic                                  loops_seq_valid,
    input cw_loop_input_t                        loops_seq_input,
    input logic                                  loops_seq_limit_valid,
    input logic                                  loops_seq_over_limit,
    input logic                                  loops_seq_phase_valid,
    input logic signed        [CW_NCO_WIDTH-1:0] loops_seq_phase_step,
    input logic                                  loops_seq_est_valid,
    input cw_artm_est_steps_t                    loops_seq_est_steps,

    output logic                                  seq_loops_state_valid,
    output cw_seq_state_e                         seq_loops_state,
    output logic                                  seq_loops_aid,
    output logic                                  seq_loops_psp,
    output logic                                  seq_loops_timing_hold,
    output logic                                  seq_loops_psp_geared,
    output logic                                  seq_loops_update_valid,
    output cw_seq_state_e                         seq_loops_next_state,
    output logic                                  seq_loops_phase_clear,
    output logic                                  seq_loops_timing_clear,
    output logic                                  seq_loops_flush,
    output logic                                  seq_loops_parity_flip,
    output logic          [    CW_SLIP_WIDTH-1:0] seq_loops_slip,
    output logic                                  seq_loops_psp_on,
    output logic          [CW_PSP_RATE_WIDTH-1:0] seq_loops_psp_rate,

    output logic seq_surv_valid,
    output logic seq_surv_locked,

    output cw_seq_state_e                        seq_ctrl_state,
    output logic                                 seq_ctrl_locked,
    output logic                                 seq_ctrl_parity,
    output logic                                 seq_ctrl_lock_loss,
    output logic                                 seq_ctrl_reacquire,
    output logic                                 seq_ctrl_ebn0_valid,
    output logic signed         [EBN0_WIDTH-1:0] seq_ctrl_ebn0,
    output cw_artm_est_result_t                  seq_ctrl_artm_est_result
);

  localparam int unsigned DWELL_WIDTH = 16;
  localparam int unsigned FILTER_WIDTH = CW_LOCK_WIDTH + 1;
  localparam int unsigned MAGNITUDE_WIDTH = CW_CORR_WIDTH;
  localparam int unsigned SQUARE_WIDTH = 2 * MAGNITUDE_WIDTH;
  localparam int unsigned WINDOW_LOG2_WIDTH = 4;
  localparam int unsigned WINDOW_COUNT_WIDTH = (1 << WINDOW_LOG2_WIDTH) - 1;
  localparam int unsigned MEAN_SUM_WIDTH = MAGNITUDE_WIDTH + WINDOW_COUNT_WIDTH;
  localparam int unsigned POWER_SUM_WIDTH = SQUARE_WIDTH + WINDOW_COUNT_WIDTH;
  localparam int unsigned EXPONENT_WIDTH = $clog2(SQUARE_WIDTH);
  localparam int unsigned FRACTION_WIDTH = 3;
  localparam int unsigned LOG_WIDTH = EXPONENT_WIDTH + FRACTION_WIDTH;
  localparam int unsigned SLOPE_WIDTH = CW_NCO_WIDTH + CW_PHASE_SLOPE_LOG2;
  localparam int unsigned LIMIT_WIDTH = DWELL_WIDTH + 1;
  localparam int unsigned LOCK_SHIFT_WIDTH = 4;
  localparam int unsigned SHIFT_WIDTH = LOCK_SHIFT_WIDTH + 1;
  localparam logic [LIMIT_WIDTH-1:0] DWELL_EXTENSION = LIMIT_WIDTH'(1 << (CW_PHASE_SLOPE_LOG2 + 1));
  localparam logic [LIMIT_WIDTH-1:0] PSP_DWELL_EXTENSION = LIMIT_WIDTH'(CW_PSP_DWELL_EXTENSION);
  localparam int unsigned PHASES = 4;
  localparam int unsigned PHASE_INDEX_WIDTH = 2;
  localparam int unsigned DIFFERENCE_WIDTH = CW_ARTM_EST_SUM_WIDTH + 1;
  localparam int unsigned PSP_WINDOW_WIDTH = CW_PSP_SLOPE_LOG2;
  localparam logic [CW_CELL_WIDTH-1:0] LAST_CELL = CW_CELL_WIDTH'(CW_ARTM_CELLS - 1);
  localparam logic [CW_ARTM_EST_SUM_WIDTH-1:0] SUM_MAX = '1;
  localparam logic [CW_PSP_RATE_WIDTH-1:0] RATE_MAX = '1;
  localparam int unsigned RANKS = 3;

  typedef struct packed {
    cw_restart_key_t              restart_key;
    logic [DWELL_WIDTH-1:0]       freq_dwell;
    logic [DWELL_WIDTH-1:0]       phase_dwell;
    logic [DWELL_WIDTH-1:0]       freq_aid_dwell;
    logic [DWELL_WIDTH-1:0]       track_dwell;
    logic [LOCK_SHIFT_WIDTH-1:0]  lock_shift;
    logic [CW_LOCK_WIDTH-1:0]     lock_on_threshold;
    logic [CW_LOCK_WIDTH-1:0]     lock_off_threshold;
    logic [WINDOW_LOG2_WIDTH-1:0] ebn0_window_log2;
    logic [DWELL_WIDTH-1:0]       cell_dwell;
    logic [CW_LOCK_WIDTH-1:0]     cell_threshold;
  } seq_config_t;

  typedef logic [CW_ARTM_EST_SUM_WIDTH-1:0] est_sum_t;

  typedef struct packed {
    logic [CW_SLIP_WIDTH-1:0] slip;
    logic                     flip;
  } cell_entry_t;

  // Slip and flip from the timing and parity of one cell to those of the next
  function automatic cell_entry_t cell_step(input cell_entry_t from, input cell_entry_t to,
                                            input logic other_parity);
    return
    '{slip: to.slip - from.slip, flip: to.flip ^ from.flip ^ other_parity ^ (to.slip < from.slip)}
    ;
  endfunction

  // log2 approximation: eight times the exponent, then the three bits below the leading one
  function automatic logic [LOG_WIDTH-1:0] log2_eighths(input logic [SQUARE_WIDTH-1:0] value);
    logic [EXPONENT_WIDTH-1:0] exponent;
    logic [FRACTION_WIDTH-1:0] fraction;
    exponent = '0;
    for (int b = 1; b < SQUARE_WIDTH; b++) begin
      if (value[b]) begin
        exponent = EXPONENT_WIDTH'(b);
      end
    end
    fraction = FRACTION_WIDTH'({value, FRACTION_WIDTH'(0)} >> exponent);
    return {exponent, fraction};
  endfunction

  seq_config_t pending_config;
  seq_config_t config_q;
  logic configured_q;
  logic epoch_q;
  logic config_artm;
  logic config_psp;
  logic epoch_switch;
  logic restart;
  logic restarted_q;

  cw_seq_state_e state_q;
  cw_seq_state_e state_next;
  logic [DWELL_WIDTH-1:0] dwell_q;
  logic retry_q;
  logic [CW_CELL_WIDTH-1:0] cell_q;
  logic [CW_CELL_WIDTH-1:0] cell_next;
  logic passed_q;
  logic passed_set;
  logic cell_enter;
  logic cell_dwell_done;
  logic cell_pass;
  logic [CW_SLIP_WIDTH-1:0] cell_slip;
  logic cell_flip;

  logic symbol_s1_q;
  logic symbol_s2_q;
  logic symbol_s3_q;
  logic decide;
  logic decided_q;

  logic signed [CW_CORR_WIDTH-1:0] correlation_i;
  logic signed [CW_CORR_WIDTH-1:0] correlation_q;
  logic [MAGNITUDE_WIDTH-1:0] magnitude_i_s1_q;
  logic [MAGNITUDE_WIDTH-1:0] magnitude_q_s1_q;
  cw_mode_e symbol_mode;
  logic symbol_artm;
  logic [CW_LOCK_WIDTH-1:0] distance_s1_q;
  logic [MAGNITUDE_WIDTH-1:0] lock_input_s1;

  logic signed [FILTER_WIDTH-1:0] filter_i_q;
  logic signed [FILTER_WIDTH-1:0] filter_q_q;
  logic signed [FILTER_WIDTH-1:0] difference_i_s2_q;
  logic signed [FILTER_WIDTH-1:0] difference_q_s2_q;
  logic signed [FILTER_WIDTH-1:0] metric_s4_q;
  logic [SHIFT_WIDTH-1:0] filter_shift;

  logic dwell_done;
  logic aid_done;
  logic lock_on;
  logic lock_off;
  logic [DWELL_WIDTH-1:0] dwell_limit;
  logic [LIMIT_WIDTH-1:0] dwell_next;
  logic [LIMIT_WIDTH-1:0] phase_dwell_extended_q;
  logic phase_dwell_done;
  logic reacquire;
  logic lock_loss;
  logic parity_flip;
  logic state_change;

  logic slope_on;
  logic signed [SLOPE_WIDTH-1:0] slope_limit_q;
  logic signed [SLOPE_WIDTH-1:0] slope_limit_negated_q;
  logic signed [SLOPE_WIDTH-1:0] slope_sum_q;
  logic signed [SLOPE_WIDTH-1:0] slope_total_q;
  logic [CW_LOOP_DELAY_WIDTH-1:0] pending_loop_delay;
  logic [LIMIT_WIDTH-1:0] pending_slope_start;
  logic [LIMIT_WIDTH-1:0] slope_start_q;
  logic [CW_PHASE_SLOPE_LOG2-1:0] slope_count_q;
  logic slope_ok_q;
  logic slope_hold;
  logic slope_window_end;
  logic slope_ok;
  logic slope_pass;
  logic slope_clear;

  logic [LIMIT_WIDTH-1:0] psp_dwell_extended_q;
  logic psp_dwell_done;
  logic signed [CW_PSP_SLOPE_SUM_WIDTH-1:0] psp_slope_sum_q;
  logic signed [CW_PSP_SLOPE_SUM_WIDTH-1:0] psp_slope_total_s1_q;
  logic [PSP_WINDOW_WIDTH-1:0] psp_slope_count_q;
  logic psp_slope_ok_q;
  logic psp_geared_q;
  logic psp_within_s2_q;
  logic psp_slope_hold;
  logic psp_window_end;
  logic psp_window_pass;
  logic psp_slope_ok;
  logic psp_geared;
  logic psp_slope_clear;

  logic [DWELL_WIDTH-1:0] pending_est_start;
  logic [DWELL_WIDTH-1:0] est_start_q;
  logic est_on_s2_q;
  logic est_clear_s2_q;
  logic est_add_s2_q;
  logic est_parity_q;
  logic est_update;
  est_sum_t est_sum_q[PHASES][2];
  logic est_s3_q;
  logic est_s4_q;
  logic est_s5_q;
  logic est_s6_q;
  logic signed [DIFFERENCE_WIDTH-1:0] est_difference_s4_q[PHASES];
  est_sum_t est_magnitude_s5_q[PHASES];
  logic [PHASES-1:0] est_positive_s5_q;
  logic [PHASES-1:0] est_positive_s6_q;
  logic [PHASES-1:0][PHASES-1:0] est_beats_s6_q;
  logic [PHASE_INDEX_WIDTH-1:0] est_rank[RANKS];
  cell_entry_t est_pick[RANKS];
  cell_entry_t est_pick_s7_q[RANKS];
  cell_entry_t est_entry_s7_q[1:LAST_CELL];
  cell_entry_t result_pick_q[RANKS];
  cell_entry_t cell_entry_q[1:LAST_CELL];
  cell_entry_t cell_entry[CW_ARTM_CELLS];
  logic [CW_CELL_WIDTH-1:0] cell_status_q;

  logic [DWELL_WIDTH-1:0] gear_time_q;
  logic [CW_PSP_RATE_WIDTH-1:0] rate_base_q;
  logic [CW_PSP_RATE_WIDTH-1:0] rate_geared_q;
  logic [CW_PSP_RATE_WIDTH:0] pending_rate_geared;

  logic reacquire_q;
  logic lock_loss_q;
  logic flip_q;
  logic [CW_SLIP_WIDTH-1:0] slip_q;
  logic flush_q;
  logic phase_clear_q;
  logic timing_clear_q;

  logic [SQUARE_WIDTH-1:0] square_s2_q;
  logic [WINDOW_COUNT_WIDTH-1:0] window_count_q;
  logic [WINDOW_COUNT_WIDTH-1:0] window_last;
  logic window_end_s2_q;
  logic [MEAN_SUM_WIDTH-1:0] mean_sum_q;
  logic [POWER_SUM_WIDTH-1:0] power_sum_q;
  logic [MEAN_SUM_WIDTH-1:0] mean_sum_next;
  logic [POWER_SUM_WIDTH-1:0] power_sum_next;

  logic ebn0_t1_q;
  logic ebn0_t2_q;
  logic ebn0_t3_q;
  logic ebn0_t4_q;
  logic ebn0_t5_q;
  logic ebn0_t6_q;
  logic [MEAN_SUM_WIDTH-1:0] window_mean_sum_t1_q;
  logic [POWER_SUM_WIDTH-1:0] window_power_sum_t1_q;
  logic [WINDOW_LOG2_WIDTH-1:0] window_log2_t1_q;
  logic [MAGNITUDE_WIDTH-1:0] mean_t2_q;
  logic [SQUARE_WIDTH-1:0] power_t2_q;
  logic [SQUARE_WIDTH-1:0] mean_square_t3_q;
  logic [SQUARE_WIDTH-1:0] variance_t4_q;
  logic [LOG_WIDTH-1:0] mean_square_log_t5_q;
  logic [LOG_WIDTH-1:0] variance_log_t5_q;
  logic signed [EBN0_WIDTH-1:0] ebn0_q;
  logic locked_q;
  logic parity_q;

  // Configuration epochs
  assign pending_config = '{
          restart_key: cw_restart_key(ctrl_chan_pending_cfg),
          freq_dwell: ctrl_chan_pending_cfg.freq_dwell,
          phase_dwell: ctrl_chan_pending_cfg.phase_dwell,
          freq_aid_dwell: ctrl_chan_pending_cfg.freq_aid_dwell,
          track_dwell: ctrl_chan_pending_cfg.track_dwell,
          lock_shift: ctrl_chan_pending_cfg.lock_shift,
          lock_on_threshold: ctrl_chan_pending_cfg.lock_on_threshold,
          lock_off_threshold: ctrl_chan_pending_cfg.lock_off_threshold,
          ebn0_window_log2: ctrl_chan_pending_cfg.ebn0_window_log2,
          cell_dwell: ctrl_chan_pending_cfg.cell_dwell,
          cell_threshold: ctrl_chan_pending_cfg.cell_threshold
      };

  assign epoch_switch = loops_seq_valid & (!configured_q | (loops_seq_input.tag.epoch != epoch_q));
  assign restart = epoch_switch & configured_q & (pending_config.restart_key != config_q.restart_key);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      config_q     <= '0;
      configured_q <= 1'b0;
      epoch_q      <= 1'b0;
    end else if (epoch_switch) begin
      config_q     <= pending_config;
      configured_q <= 1'b1;
      epoch_q      <= loops_seq_input.tag.epoch;
    end
  end

  assign config_artm = config_q.restart_key.mode == CW_MODE_ARTM;
  assign config_psp  = config_artm & config_q.restart_key.artm_acq_enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restarted_q <= 1'b0;
    end else if (loops_seq_valid) begin
      restarted_q <= restart;
    end
  end

  // Symbol stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbol_s1_q <= 1'b0;
      symbol_s2_q <= 1'b0;
      symbol_s3_q <= 1'b0;
    end else begin
      symbol_s1_q <= loops_seq_valid;
      symbol_s2_q <= symbol_s1_q;
      symbol_s3_q <= symbol_s2_q;
    end
  end

  // The limit check arrives about five cycles after the lock metric, which holds until the next symbol
  assign decide = loops_seq_limit_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided_q <= 1'b0;
    end else begin
      decided_q <= decide;
    end
  end

  // Correlation magnitudes
  assign correlation_i = loops_seq_input.correlation.i;
  assign correlation_q = loops_seq_input.correlation.q;

  always_ff @(posedge clk) begin
    if (loops_seq_valid) begin
      magnitude_i_s1_q <= correlation_i[CW_CORR_WIDTH-1] ?
          MAGNITUDE_WIDTH'(-correlation_i) : MAGNITUDE_WIDTH'(correlation_i);
      magnitude_q_s1_q <= correlation_q[CW_CORR_WIDTH-1] ?
          MAGNITUDE_WIDTH'(-correlation_q) : MAGNITUDE_WIDTH'(correlation_q);
    end
  end

  // ARTM lock distance
  assign symbol_mode = epoch_switch ? pending_config.restart_key.mode : config_q.restart_key.mode;
  assign symbol_artm = symbol_mode == CW_MODE_ARTM;

  always_ff @(posedge clk) begin
    if (loops_seq_valid && symbol_artm) begin
      distance_s1_q <= loops_seq_input.best_distance;
    end
  end

  // Lock filters. ARTM filters the ACS distance of the best state in place of |C_i|, because the
  // trellis finds an equally large C_i on the wrong parity or a slipped timing.
  assign lock_input_s1 = config_artm ? MAGNITUDE_WIDTH'(distance_s1_q) : magnitude_i_s1_q;

  always_ff @(posedge clk) begin
    if (symbol_s1_q) begin
      difference_i_s2_q <= $signed({1'b0, lock_input_s1}) - filter_i_q;
      difference_q_s2_q <= $signed({1'b0, magnitude_q_s1_q}) - filter_q_q;
    end
  end

  // A held ARTM lock filters over twice as many symbols, because d* dips with the data for a few hundred
  // symbols at a time. state_q is still the state of this symbol here.
  assign filter_shift = SHIFT_WIDTH'(config_q.lock_shift) +
      SHIFT_WIDTH'(config_artm & (state_q == CW_SEQ_LOCKED));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filter_i_q <= '0;
      filter_q_q <= '0;
    end else if ((loops_seq_valid & restart) |
                 (decide & (reacquire | lock_loss | parity_flip | cell_enter))) begin
      filter_i_q <= '0;
      filter_q_q <= '0;
    end else if (symbol_s2_q) begin
      filter_i_q <= filter_i_q + (difference_i_s2_q >>> filter_shift);
      filter_q_q <= filter_q_q + (difference_q_s2_q >>> filter_shift);
    end
  end

  always_ff @(posedge clk) begin
    if (symbol_s3_q) begin
      metric_s4_q <= filter_i_q - filter_q_q;
    end
  end

  // Slope window of PHASE_ACQ. The limit, its negation, the first window start and the extended phase
  // dwell are taken at the epoch, so the checks at the transition are compares on registers.
  assign pending_loop_delay = cw_loop_delay(pending_config.restart_key.mode);
  assign pending_slope_start = LIMIT_WIDTH'(pending_config.freq_aid_dwell) + LIMIT_WIDTH'(pending_loop_delay);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slope_limit_q          <= '0;
      slope_limit_negated_q  <= '0;
      slope_start_q          <= '0;
      phase_dwell_extended_q <= '0;
    end else if (epoch_switch) begin
      slope_limit_q <= $signed(SLOPE_WIDTH'(ctrl_chan_pending_cfg.phase_slope_limit));
      slope_limit_negated_q <= -$signed(SLOPE_WIDTH'(ctrl_chan_pending_cfg.phase_slope_limit));
      slope_start_q <= pending_slope_start;
      phase_dwell_extended_q <= LIMIT_WIDTH'(pending_config.phase_dwell) + DWELL_EXTENSION;
    end
  end

  // The phase step arrives a cycle before the timing limit check, so Sw + P(n) is ready for the transition
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slope_total_q <= '0;
    end else if (loops_seq_phase_valid) begin
      slope_total_q <= slope_sum_q + SLOPE_WIDTH'(loops_seq_phase_step);
    end
  end

  // The aid's integrator steps reach the NCO L symbols late, so no window starts before t = aid dwell + L.
  // An ARTM epoch with the acquisition on has its own fine-phase windows, so these stay cleared there.
  assign slope_hold = config_psp | (LIMIT_WIDTH'(dwell_q) < slope_start_q);
  assign slope_window_end = slope_count_q == '1;
  assign slope_ok = !slope_hold && (slope_window_end ?
      (slope_total_q <= slope_limit_q) && (slope_total_q >= slope_limit_negated_q) : slope_ok_q);
  assign slope_on = slope_limit_q != '0;
  assign slope_pass = !slope_on | slope_ok;
  assign slope_clear = parity_flip | ((state_q != CW_SEQ_PHASE_ACQ) & (state_next == CW_SEQ_PHASE_ACQ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slope_sum_q   <= '0;
      slope_count_q <= '0;
      slope_ok_q    <= 1'b0;
    end else if (decide && slope_clear) begin
      slope_sum_q   <= '0;
      slope_count_q <= '0;
      slope_ok_q    <= 1'b0;
    end else if (decide && state_q == CW_SEQ_PHASE_ACQ) begin
      slope_sum_q   <= (slope_hold || slope_window_end) ? '0 : slope_total_q;
      slope_count_q <= slope_hold ? '0 : slope_count_q + 1'b1;
      slope_ok_q    <= slope_ok;
    end
  end

  // Timing and parity estimate. The sums restart at the start of FREQ_ACQ and at t = freq_dwell - 2^k, and
  // from there on every FREQ_ACQ symbol adds its squared steps into the sums of its tag parity.
  always_comb begin
    logic [DWELL_WIDTH:0] start;
    start = {1'b0, ctrl_chan_pending_cfg.freq_dwell} -
        (DWELL_WIDTH + 1)'(1 << ctrl_chan_pending_cfg.artm_est_length_log2);
    pending_est_start = start[DWELL_WIDTH] ? '0 : start[DWELL_WIDTH-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_start_q <= '0;
    end else if (epoch_switch) begin
      est_start_q <= pending_est_start;
    end
  end

  always_ff @(posedge clk) begin
    if (loops_seq_valid) begin
      est_parity_q <= loops_seq_input.tag.parity;
    end
  end

  always_ff @(posedge clk) begin
    if (symbol_s1_q) begin
      est_on_s2_q    <= config_psp & (state_q == CW_SEQ_FREQ_ACQ);
      est_clear_s2_q <= (dwell_q == '0) | (dwell_q == est_start_q);
      est_add_s2_q   <= dwell_q >= est_start_q;
    end
  end

  assign est_update = loops_seq_est_valid & est_on_s2_q & (est_add_s2_q | est_clear_s2_q);

  for (genvar phase = 0; phase < PHASES; phase++) begin : g_est_sum
    for (genvar parity = 0; parity < 2; parity++) begin : g_parity
      logic [CW_ARTM_EST_SUM_WIDTH:0] sum;

      assign sum = (CW_ARTM_EST_SUM_WIDTH + 1)'(est_clear_s2_q ? '0 : est_sum_q[phase][parity]) +
          (CW_ARTM_EST_SUM_WIDTH + 1)'((est_add_s2_q && est_parity_q == 1'(parity)) ?
          loops_seq_est_steps[phase] : '0);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          est_sum_q[phase][parity] <= '0;
        end else if (est_update) begin
          est_sum_q[phase][parity] <= sum[CW_ARTM_EST_SUM_WIDTH] ? SUM_MAX :
              sum[CW_ARTM_EST_SUM_WIDTH-1:0];
        end
      end
    end
  end

  // Decision on every update, latched at the symbol that leaves FREQ_ACQ
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_s3_q <= 1'b0;
      est_s4_q <= 1'b0;
      est_s5_q <= 1'b0;
      est_s6_q <= 1'b0;
    end else begin
      est_s3_q <= est_update;
      est_s4_q <= est_s3_q;
      est_s5_q <= est_s4_q;
      est_s6_q <= est_s5_q;
    end
  end

  for (genvar phase = 0; phase < PHASES; phase++) begin : g_est_difference
    always_ff @(posedge clk) begin
      if (est_s3_q) begin
        est_difference_s4_q[phase] <= $signed({1'b0, est_sum_q[phase][0]}) -
            $signed({1'b0, est_sum_q[phase][1]});
      end
    end

    always_ff @(posedge clk) begin
      if (est_s4_q) begin
        est_magnitude_s5_q[phase] <= est_difference_s4_q[phase][DIFFERENCE_WIDTH-1] ?
            CW_ARTM_EST_SUM_WIDTH'(-est_difference_s4_q[phase]) :
            CW_ARTM_EST_SUM_WIDTH'(est_difference_s4_q[phase]);
        est_positive_s5_q[phase] <= est_difference_s4_q[phase] > 0;
      end
    end
  end

  // Phase a beats phase b on a larger |D|, and the lower phase wins a tie
  always_ff @(posedge clk) begin
    if (est_s5_q) begin
      for (int a = 0; a < PHASES; a++) begin
        for (int b = 0; b < PHASES; b++) begin
          est_beats_s6_q[a][b] <= (a < b) ? est_magnitude_s5_q[a] >= est_magnitude_s5_q[b] :
              (a > b) && (est_magnitude_s5_q[a] > est_magnitude_s5_q[b]);
        end
      end
      est_positive_s6_q <= est_positive_s5_q;
    end
  end

  // p*, p2 and p3 beat three, two and one of the others
  always_comb begin
    for (int rank = 0; rank < RANKS; rank++) begin
      est_rank[rank] = '0;
      for (int phase = 0; phase < PHASES; phase++) begin
        if ($countones(est_beats_s6_q[phase]) == PHASES - 1 - rank) begin
          est_rank[rank] = PHASE_INDEX_WIDTH'(phase);
        end
      end
      est_pick[rank] = '{
          slip: CW_SLIP_WIDTH'(est_rank[rank]) + CW_ARTM_EST_SLIP_OFFSET,
          flip: est_positive_s6_q[est_rank[rank]] ^ CW_ARTM_EST_FLIP_SENSE
      };
    end
  end

  // Each cell slips and flips from the timing and parity of the cell before. A slip that wraps past the
  // previous one moves the symbols on by one, which takes a flip of its own.
  always_ff @(posedge clk) begin
    if (est_s6_q) begin
      est_pick_s7_q <= est_pick;
      for (int entered = 1; entered < CW_ARTM_CELLS; entered++) begin
        est_entry_s7_q[entered] <= (entered < RANKS) ?
            cell_step(est_pick[entered-1], est_pick[entered], 1'b0) :
            cell_step(est_pick[RANKS-1], est_pick[0], 1'b1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_pick_q <= '{default: '0};
      cell_entry_q  <= '{default: '0};
    end else if (decide && cell_enter && cell_next == '0) begin
      result_pick_q <= est_pick_s7_q;
      cell_entry_q  <= est_entry_s7_q;
    end
  end

  // Cells of PHASE_ACQ. The dwell extension and the gear are taken at the epoch like the other limits.
  assign pending_rate_geared = (CW_PSP_RATE_WIDTH + 1)'(ctrl_chan_pending_cfg.psp_shift) +
      (CW_PSP_RATE_WIDTH + 1)'(ctrl_chan_pending_cfg.psp_gear_shift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      psp_dwell_extended_q <= '0;
      gear_time_q          <= '0;
      rate_base_q          <= '0;
      rate_geared_q        <= '0;
    end else if (epoch_switch) begin
      psp_dwell_extended_q <= LIMIT_WIDTH'(pending_config.phase_dwell) + PSP_DWELL_EXTENSION;
      gear_time_q <= ctrl_chan_pending_cfg.psp_gear_time;
      rate_base_q <= ctrl_chan_pending_cfg.psp_shift;
      rate_geared_q        <= pending_rate_geared[CW_PSP_RATE_WIDTH] ? RATE_MAX :
          pending_rate_geared[CW_PSP_RATE_WIDTH-1:0];
    end
  end

  // Fine-phase slope windows. The step comes with the loop input, so Sp + step and its test against the
  // limit are ready long before the transition. A window that passes in the fast gear gears down, and one
  // that passes in the slow gear lets TRACK start. The rule is always on, and a limit of 0 passes only a sum
  // of exactly 0.
  always_ff @(posedge clk) begin
    if (loops_seq_valid) begin
      psp_slope_total_s1_q <= psp_slope_sum_q + CW_PSP_SLOPE_SUM_WIDTH'(loops_seq_input.psp_step);
    end
  end

  always_ff @(posedge clk) begin
    if (symbol_s1_q) begin
      psp_within_s2_q <= SLOPE_WIDTH'(psp_slope_total_s1_q) <= slope_limit_q &&
          SLOPE_WIDTH'(psp_slope_total_s1_q) >= slope_limit_negated_q;
    end
  end

  assign psp_slope_hold = !passed_q || (dwell_q < gear_time_q);
  assign psp_window_end = psp_slope_count_q == '1;
  assign psp_window_pass = psp_window_end && psp_within_s2_q && lock_on;
  assign psp_geared = !psp_slope_hold && (psp_geared_q || psp_window_pass);
  assign psp_slope_ok = !psp_slope_hold &&
      ((psp_window_end && psp_geared_q) ? psp_window_pass : psp_slope_ok_q);
  assign psp_slope_clear = cell_enter | (state_next != CW_SEQ_PHASE_ACQ);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      psp_slope_sum_q   <= '0;
      psp_slope_count_q <= '0;
      psp_slope_ok_q    <= 1'b0;
      psp_geared_q      <= 1'b0;
    end else if ((loops_seq_valid && restart) || (decide && psp_slope_clear)) begin
      psp_slope_sum_q   <= '0;
      psp_slope_count_q <= '0;
      psp_slope_ok_q    <= 1'b0;
      psp_geared_q      <= 1'b0;
    end else if (decide && config_psp && state_q == CW_SEQ_PHASE_ACQ) begin
      psp_slope_sum_q   <= (psp_slope_hold || psp_window_end) ? '0 : psp_slope_total_s1_q;
      psp_slope_count_q <= psp_slope_hold ? '0 : psp_slope_count_q + 1'b1;
      psp_slope_ok_q    <= psp_slope_ok;
      psp_geared_q      <= psp_geared;
    end
  end

  assign cell_dwell_done = dwell_next >= {1'b0, config_q.cell_dwell};
  assign cell_pass = metric_s4_q > $signed({1'b0, config_q.cell_threshold});
  assign psp_dwell_done = lock_on ? (dwell_next >= psp_dwell_extended_q) : dwell_done;

  // Slip and flip of the cell being entered. Cell 0 takes the decision of this very symbol.
  always_comb begin
    cell_entry[0] = est_pick_s7_q[0];
    for (int entered = 1; entered < CW_ARTM_CELLS; entered++) begin
      cell_entry[entered] = cell_entry_q[entered];
    end
  end

  assign cell_slip = cell_entry[cell_next].slip;
  assign cell_flip = cell_entry[cell_next].flip;

  // Transition
  always_comb begin
    unique case (state_q)
      CW_SEQ_PHASE_ACQ: dwell_limit = config_q.phase_dwell;
      CW_SEQ_TRACK:     dwell_limit = config_q.track_dwell;
      default:          dwell_limit = config_q.freq_dwell;
    endcase
  end

  assign dwell_next = {1'b0, dwell_q} + 1'b1;
  assign dwell_done = dwell_next >= {1'b0, dwell_limit};
  assign aid_done = dwell_q >= config_q.freq_aid_dwell;
  assign lock_on = metric_s4_q > $signed({1'b0, config_q.lock_on_threshold});
  assign lock_off = metric_s4_q < $signed({1'b0, config_q.lock_off_threshold});

  // A lock held back only by the slope rule keeps PHASE_ACQ for two more windows
  assign phase_dwell_done = lock_on ? (dwell_next >= phase_dwell_extended_q) : dwell_done;

  always_comb begin
    state_next  = state_q;
    reacquire   = 1'b0;
    lock_loss   = 1'b0;
    parity_flip = 1'b0;
    passed_set  = 1'b0;
    cell_enter  = 1'b0;
    cell_next   = cell_q;
    unique case (state_q)
      CW_SEQ_PHASE_ACQ: begin
        if (config_psp) begin
          // A cell passes as soon as the lock metric clears the cell threshold, and fails at its dwell
          if (!passed_q) begin
            if (cell_pass) begin
              passed_set = 1'b1;
            end else if (cell_dwell_done) begin
              if (cell_q != LAST_CELL) begin
                cell_enter = 1'b1;
                cell_next  = cell_q + 1'b1;
              end else begin
                state_next = CW_SEQ_FREQ_ACQ;
                reacquire  = 1'b1;
              end
            end
          end else if (lock_on && psp_slope_ok) begin
            state_next = CW_SEQ_TRACK;
          end else if (psp_dwell_done) begin
            state_next = CW_SEQ_FREQ_ACQ;
            reacquire  = 1'b1;
          end
        end else if (lock_on && aid_done && slope_pass) begin
          state_next = CW_SEQ_TRACK;
        end else if (phase_dwell_done) begin
          if (config_artm && !retry_q) begin
            parity_flip = 1'b1;
          end else begin
            state_next = CW_SEQ_FREQ_ACQ;
            reacquire  = 1'b1;
          end
        end
      end
      CW_SEQ_TRACK: begin
        if (lock_off || loops_seq_over_limit) begin
          state_next = CW_SEQ_FREQ_ACQ;
          lock_loss  = 1'b1;
        end else if (dwell_done) begin
          state_next = CW_SEQ_LOCKED;
        end
      end
      CW_SEQ_LOCKED: begin
        if (lock_off || loops_seq_over_limit) begin
          state_next = CW_SEQ_FREQ_ACQ;
          lock_loss  = 1'b1;
        end
      end
      default: begin
        state_next = dwell_done ? CW_SEQ_PHASE_ACQ : CW_SEQ_FREQ_ACQ;
        cell_enter = config_psp & dwell_done;
        cell_next  = '0;
      end
    endcase
  end

  assign state_change = (state_next != state_q) | parity_flip | cell_enter;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CW_SEQ_FREQ_ACQ;
      dwell_q <= '0;
      retry_q <= 1'b0;
    end else if (loops_seq_valid & restart) begin
      state_q <= CW_SEQ_FREQ_ACQ;
      dwell_q <= '0;
      retry_q <= 1'b0;
    end else if (decide) begin
      state_q <= state_next;
      dwell_q <= state_change ? '0 : dwell_q + DWELL_WIDTH'(dwell_q != '1);
      retry_q <= parity_flip | (retry_q & (state_next == CW_SEQ_PHASE_ACQ));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_q   <= '0;
      passed_q <= 1'b0;
    end else if (loops_seq_valid & restart) begin
      cell_q   <= '0;
      passed_q <= 1'b0;
    end else if (decide) begin
      cell_q   <= (state_next == CW_SEQ_PHASE_ACQ) ? cell_next : '0;
      passed_q <= !state_change & (passed_q | passed_set);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reacquire_q    <= 1'b0;
      lock_loss_q    <= 1'b0;
      flip_q         <= 1'b0;
      slip_q         <= '0;
      flush_q        <= 1'b0;
      phase_clear_q  <= 1'b0;
      timing_clear_q <= 1'b0;
    end else if (decide) begin
      reacquire_q    <= reacquire;
      lock_loss_q    <= lock_loss;
      flip_q         <= parity_flip | (cell_enter & cell_flip);
      slip_q         <= cell_enter ? cell_slip : '0;
      flush_q        <= reacquire | lock_loss | parity_flip | cell_enter;
      phase_clear_q  <= restarted_q | reacquire | lock_loss | cell_enter;
      timing_clear_q <= reacquire | lock_loss;
    end
  end

  // Eb/N0 window sums
  always_ff @(posedge clk) begin
    if (symbol_s1_q) begin
      square_s2_q <= magnitude_i_s1_q * magnitude_i_s1_q;
    end
  end

  assign window_last = WINDOW_COUNT_WIDTH'((1 << config_q.ebn0_window_log2) - 1);
  assign mean_sum_next = mean_sum_q + MEAN_SUM_WIDTH'(magnitude_i_s1_q);
  assign power_sum_next = power_sum_q + POWER_SUM_WIDTH'(square_s2_q);

  always_ff @(posedge clk) begin
    if (symbol_s1_q) begin
      window_end_s2_q <= window_count_q == window_last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_count_q <= '0;
      mean_sum_q     <= '0;
      power_sum_q    <= '0;
    end else if (epoch_switch | (symbol_s2_q & window_end_s2_q)) begin
      window_count_q <= '0;
      mean_sum_q     <= '0;
      power_sum_q    <= '0;
    end else if (symbol_s2_q) begin
      window_count_q <= window_count_q + 1'b1;
      mean_sum_q     <= mean_sum_next;
      power_sum_q    <= power_sum_next;
    end
  end

  // Eb/N0 report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ebn0_t1_q <= 1'b0;
      ebn0_t2_q <= 1'b0;
      ebn0_t3_q <= 1'b0;
      ebn0_t4_q <= 1'b0;
      ebn0_t5_q <= 1'b0;
      ebn0_t6_q <= 1'b0;
    end else begin
      ebn0_t1_q <= symbol_s2_q & window_end_s2_q;
      ebn0_t2_q <= ebn0_t1_q;
      ebn0_t3_q <= ebn0_t2_q;
      ebn0_t4_q <= ebn0_t3_q;
      ebn0_t5_q <= ebn0_t4_q;
      ebn0_t6_q <= ebn0_t5_q;
    end
  end

  always_ff @(posedge clk) begin
    if (symbol_s2_q & window_end_s2_q) begin
      window_mean_sum_t1_q  <= mean_sum_next;
      window_power_sum_t1_q <= power_sum_next;
      window_log2_t1_q      <= config_q.ebn0_window_log2;
    end
  end

  // The window mean is at most 2^19 and the mean square at most 2^38, so the cut bits are zero
  always_ff @(posedge clk) begin
    if (ebn0_t1_q) begin
      mean_t2_q  <= MAGNITUDE_WIDTH'(window_mean_sum_t1_q >> window_log2_t1_q);
      power_t2_q <= SQUARE_WIDTH'(window_power_sum_t1_q >> window_log2_t1_q);
    end
  end

  always_ff @(posedge clk) begin
    if (ebn0_t2_q) begin
      mean_square_t3_q <= mean_t2_q * mean_t2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (ebn0_t3_q) begin
      variance_t4_q <= (power_t2_q > mean_square_t3_q) ? power_t2_q - mean_square_t3_q : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (ebn0_t4_q) begin
      mean_square_log_t5_q <= log2_eighths(mean_square_t3_q);
      variance_log_t5_q    <= log2_eighths(variance_t4_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ebn0_q <= '0;
    end else if (ebn0_t5_q) begin
      ebn0_q <= $signed({1'b0, mean_square_log_t5_q}) - $signed({1'b0, variance_log_t5_q});
    end
  end

  // Locked flag of the latest symbol
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q <= 1'b0;
    end else if (symbol_s1_q) begin
      locked_q <= state_q == CW_SEQ_LOCKED;
    end
  end

  // Cell of the latest symbol
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_status_q <= '0;
    end else if (symbol_s1_q) begin
      cell_status_q <= (config_psp && state_q == CW_SEQ_PHASE_ACQ) ? cell_q : '0;
    end
  end

  // Active parity offset of the latest symbol, read back from its tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_q <= 1'b0;
    end else if (loops_seq_valid) begin
      parity_q <= loops_seq_input.tag.parity ^ loops_seq_input.tag.count[0];
    end
  end

  // Outputs
  assign seq_loops_state_valid = symbol_s1_q;
  assign seq_loops_state = state_q;
  assign seq_loops_aid = (state_q == CW_SEQ_PHASE_ACQ) & !aid_done & !config_psp;
  assign seq_loops_psp = config_psp & (state_q == CW_SEQ_PHASE_ACQ);
  assign seq_loops_psp_geared = psp_geared_q;
  assign seq_loops_timing_hold  = config_psp &
      ((state_q == CW_SEQ_FREQ_ACQ) | ((state_q == CW_SEQ_PHASE_ACQ) & !passed_q));
  assign seq_loops_update_valid = decided_q;
  assign seq_loops_next_state = state_q;
  assign seq_loops_phase_clear = phase_clear_q;
  assign seq_loops_timing_clear = timing_clear_q;
  assign seq_loops_flush = flush_q;
  assign seq_loops_parity_flip = decided_q & flip_q;
  assign seq_loops_slip = slip_q;

  // Gear of the record three symbols on, from the state and time that the next symbol will have
  assign seq_loops_psp_on = config_psp & (state_q == CW_SEQ_PHASE_ACQ);
  assign seq_loops_psp_rate = !seq_loops_psp_on ? '0 : psp_geared_q ? rate_geared_q : rate_base_q;

  assign seq_surv_valid = symbol_s1_q;
  assign seq_surv_locked = state_q == CW_SEQ_LOCKED;

  assign seq_ctrl_state = state_q;
  assign seq_ctrl_locked = locked_q;
  assign seq_ctrl_parity = parity_q;
  assign seq_ctrl_lock_loss = decided_q & lock_loss_q;
  assign seq_ctrl_reacquire = decided_q & reacquire_q;
  assign seq_ctrl_ebn0_valid = ebn0_t6_q;
  assign seq_ctrl_ebn0 = ebn0_q;
  assign seq_ctrl_artm_est_result = '{
          third_flip: result_pick_q[2].flip,
          third_slip: result_pick_q[2].slip,
          cell_index: cell_status_q,
          runner_up_flip: result_pick_q[1].flip,
          runner_up_slip: result_pick_q[1].slip,
          flip: result_pick_q[0].flip,
          slip: result_pick_q[0].slip
      };

  // The sequencer reads only the epoch and parity bits, the correlation, the lock distance and the fine-phase
  // step of a symbol
  logic unused_input;
  assign unused_input = ^{
          loops_seq_input.tag.sample_index,
          loops_seq_input.tag.count[CW_SYMBOL_WIDTH-1:1],
          loops_seq_input.tag.flush,
          loops_seq_input.best_state,
          loops_seq_input.decision,
          loops_seq_input.timing_error,
          ctrl_chan_pending_cfg
      };

endmodule
