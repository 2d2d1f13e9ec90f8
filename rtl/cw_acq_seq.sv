// Acquisition sequencer of one channel. The loops hand us each symbol after they have read its
// state st(n), and we then run the lock filters, the state machine with its dwell counter and the
// Eb/N0 estimator for that symbol. The transition waits for the timing limit check of the symbol from
// the loops, and in PHASE_ACQ also uses the phase step of the symbol, which we sum over windows of 64
// symbols so that TRACK waits until the carrier phase stops moving. A reacquisition, a loss of lock or
// an ARTM parity flip clears the lock filters and returns a flush to the loops for the event of the
// symbol, and the state after the symbol decides the FLL and AGC flags of that event.
module cw_acq_seq
  import cw_pkg::*;
#(
    localparam int unsigned EBN0_WIDTH = 10
) (
    input logic clk,
    input logic rst_n,

    input cw_chan_cfg_t ctrl_chan_pending_cfg,

    input logic                              loops_seq_valid,
    input cw_loop_input_t                    loops_seq_input,
    input logic                              loops_seq_limit_valid,
    input logic                              loops_seq_over_limit,
    input logic                              loops_seq_phase_valid,
    input logic signed    [CW_NCO_WIDTH-1:0] loops_seq_phase_step,

    output logic          seq_loops_state_valid,
    output cw_seq_state_e seq_loops_state,
    output logic          seq_loops_aid,
    output logic          seq_loops_update_valid,
    output cw_seq_state_e seq_loops_next_state,
    output logic          seq_loops_phase_clear,
    output logic          seq_loops_timing_clear,
    output logic          seq_loops_flush,
    output logic          seq_loops_parity_flip,

    output logic seq_surv_valid,
    output logic seq_surv_locked,

    output cw_seq_state_e                  seq_ctrl_state,
    output logic                           seq_ctrl_locked,
    output logic                           seq_ctrl_parity,
    output logic                           seq_ctrl_lock_loss,
    output logic                           seq_ctrl_reacquire,
    output logic                           seq_ctrl_ebn0_valid,
    output logic signed   [EBN0_WIDTH-1:0] seq_ctrl_ebn0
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
  } seq_config_t;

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

  seq_config_t                             pending_config;
  seq_config_t                             config_q;
  logic                                    configured_q;
  logic                                    epoch_q;
  logic                                    config_artm;
  logic                                    epoch_switch;
  logic                                    restart;
  logic                                    restarted_q;

  cw_seq_state_e                           state_q;
  cw_seq_state_e                           state_next;
  logic          [        DWELL_WIDTH-1:0] dwell_q;
  logic                                    retry_q;

  logic                                    symbol_s1_q;
  logic                                    symbol_s2_q;
  logic                                    symbol_s3_q;
  logic                                    decide;
  logic                                    decided_q;

  logic signed   [      CW_CORR_WIDTH-1:0] correlation_i;
  logic signed   [      CW_CORR_WIDTH-1:0] correlation_q;
  logic          [    MAGNITUDE_WIDTH-1:0] magnitude_i_s1_q;
  logic          [    MAGNITUDE_WIDTH-1:0] magnitude_q_s1_q;
  cw_mode_e                                symbol_mode;
  logic                                    symbol_artm;
  logic          [      CW_LOCK_WIDTH-1:0] distance_s1_q;
  logic          [    MAGNITUDE_WIDTH-1:0] lock_input_s1;

  logic signed   [       FILTER_WIDTH-1:0] filter_i_q;
  logic signed   [       FILTER_WIDTH-1:0] filter_q_q;
  logic signed   [       FILTER_WIDTH-1:0] difference_i_s2_q;
  logic signed   [       FILTER_WIDTH-1:0] difference_q_s2_q;
  logic signed   [       FILTER_WIDTH-1:0] metric_s4_q;
  logic          [        SHIFT_WIDTH-1:0] filter_shift;

  logic                                    dwell_done;
  logic                                    aid_done;
  logic                                    lock_on;
  logic                                    lock_off;
  logic          [        DWELL_WIDTH-1:0] dwell_limit;
  logic          [        LIMIT_WIDTH-1:0] dwell_next;
  logic          [        LIMIT_WIDTH-1:0] phase_dwell_extended_q;
  logic                                    phase_dwell_done;
  logic                                    reacquire;
  logic                                    lock_loss;
  logic                                    parity_flip;
  logic                                    state_change;

  logic                                    slope_on;
  logic signed   [        SLOPE_WIDTH-1:0] slope_limit_q;
  logic signed   [        SLOPE_WIDTH-1:0] slope_limit_negated_q;
  logic signed   [        SLOPE_WIDTH-1:0] slope_sum_q;
  logic signed   [        SLOPE_WIDTH-1:0] slope_total_q;
  logic          [CW_LOOP_DELAY_WIDTH-1:0] pending_loop_delay;
  logic          [        LIMIT_WIDTH-1:0] pending_slope_start;
  logic          [        LIMIT_WIDTH-1:0] slope_start_q;
  logic          [CW_PHASE_SLOPE_LOG2-1:0] slope_count_q;
  logic                                    slope_ok_q;
  logic                                    slope_hold;
  logic                                    slope_window_end;
  logic                                    slope_ok;
  logic                                    slope_pass;
  logic                                    slope_clear;

  logic                                    reacquire_q;
  logic                                    lock_loss_q;
  logic                                    parity_flip_q;
  logic                                    flush_q;
  logic                                    phase_clear_q;
  logic                                    timing_clear_q;

  logic          [       SQUARE_WIDTH-1:0] square_s2_q;
  logic          [ WINDOW_COUNT_WIDTH-1:0] window_count_q;
  logic          [ WINDOW_COUNT_WIDTH-1:0] window_last;
  logic                                    window_end_s2_q;
  logic          [     MEAN_SUM_WIDTH-1:0] mean_sum_q;
  logic          [    POWER_SUM_WIDTH-1:0] power_sum_q;
  logic          [     MEAN_SUM_WIDTH-1:0] mean_sum_next;
  logic          [    POWER_SUM_WIDTH-1:0] power_sum_next;

  logic                                    ebn0_t1_q;
  logic                                    ebn0_t2_q;
  logic                                    ebn0_t3_q;
  logic                                    ebn0_t4_q;
  logic                                    ebn0_t5_q;
  logic                                    ebn0_t6_q;
  logic          [     MEAN_SUM_WIDTH-1:0] window_mean_sum_t1_q;
  logic          [    POWER_SUM_WIDTH-1:0] window_power_sum_t1_q;
  logic          [  WINDOW_LOG2_WIDTH-1:0] window_log2_t1_q;
  logic          [    MAGNITUDE_WIDTH-1:0] mean_t2_q;
  logic          [       SQUARE_WIDTH-1:0] power_t2_q;
  logic          [       SQUARE_WIDTH-1:0] mean_square_t3_q;
  logic          [       SQUARE_WIDTH-1:0] variance_t4_q;
  logic          [          LOG_WIDTH-1:0] mean_square_log_t5_q;
  logic          [          LOG_WIDTH-1:0] variance_log_t5_q;
  logic signed   [         EBN0_WIDTH-1:0] ebn0_q;
  logic                                    locked_q;
  logic                                    parity_q;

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
          ebn0_window_log2: ctrl_chan_pending_cfg.ebn0_window_log2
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
    end else if ((loops_seq_valid & restart) | (decide & (reacquire | lock_loss | parity_flip))) begin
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

  // The aid's integrator steps reach the NCO L symbols late, so no window starts before t = aid dwell + L
  assign slope_hold = LIMIT_WIDTH'(dwell_q) < slope_start_q;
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
    unique case (state_q)
      CW_SEQ_PHASE_ACQ: begin
        if (lock_on && aid_done && slope_pass) begin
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
      end
    endcase
  end

  assign state_change = (state_next != state_q) | parity_flip;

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
      reacquire_q    <= 1'b0;
      lock_loss_q    <= 1'b0;
      parity_flip_q  <= 1'b0;
      flush_q        <= 1'b0;
      phase_clear_q  <= 1'b0;
      timing_clear_q <= 1'b0;
    end else if (decide) begin
      reacquire_q    <= reacquire;
      lock_loss_q    <= lock_loss;
      parity_flip_q  <= parity_flip;
      flush_q        <= reacquire | lock_loss | parity_flip;
      phase_clear_q  <= restarted_q | reacquire | lock_loss;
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

  // Active parity offset of the latest symbol, read back from its tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_q <= 1'b0;
    end else if (loops_seq_valid) begin
      parity_q <= loops_seq_input.tag.parity ^ loops_seq_input.tag.count[0];
    end
  end

  // Outputs
  assign seq_loops_state_valid  = symbol_s1_q;
  assign seq_loops_state        = state_q;
  assign seq_loops_aid          = (state_q == CW_SEQ_PHASE_ACQ) & !aid_done;
  assign seq_loops_update_valid = decided_q;
  assign seq_loops_next_state   = state_q;
  assign seq_loops_phase_clear  = phase_clear_q;
  assign seq_loops_timing_clear = timing_clear_q;
  assign seq_loops_flush        = flush_q;
  assign seq_loops_parity_flip  = decided_q & parity_flip_q;

  assign seq_surv_valid         = symbol_s1_q;
  assign seq_surv_locked        = state_q == CW_SEQ_LOCKED;

  assign seq_ctrl_state         = state_q;
  assign seq_ctrl_locked        = locked_q;
  assign seq_ctrl_parity        = parity_q;
  assign seq_ctrl_lock_loss     = decided_q & lock_loss_q;
  assign seq_ctrl_reacquire     = decided_q & reacquire_q;
  assign seq_ctrl_ebn0_valid    = ebn0_t6_q;
  assign seq_ctrl_ebn0          = ebn0_q;

  // The sequencer reads only the epoch and parity bits, the correlation and the lock distance of a symbol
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
