// Phase and timing PI loops of one channel. Each symbol is taken from a small queue, handed to the
// sequencer for its state st(n), and then run through one shared gain multiplier in up to five slots
// (timing kp and ki, phase kp, the frequency aid and phase ki). The aid error comes from the turn between
// this decided correlation and the previous one, worked out in its own pipeline while the timing slots
// run. The phase step goes to the sequencer for its slope window, and the updated timing integrator is
// compared with timing_limit for it. When the sequencer has finished the symbol we clear what it asks for,
// add the phase step into the carrier phase Theta, and send one event to the ingress meter and Theta to
// the branch metrics. In PHASE_ACQ of the ARTM acquisition the proportional step is 0 and the integrator
// takes the trellis's fine-phase step through the aid's slot instead.
module cw_sync_loops
  import cw_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,

    input cw_chan_cfg_t ctrl_chan_pending_cfg,

    input logic           bm_loops_valid,
    input cw_loop_input_t bm_loops_input,

    output logic                              loops_seq_valid,
    output cw_loop_input_t                    loops_seq_input,
    output logic                              loops_seq_limit_valid,
    output logic                              loops_seq_over_limit,
    output logic                              loops_seq_phase_valid,
    output logic signed    [CW_NCO_WIDTH-1:0] loops_seq_phase_step,
    input  logic                              seq_loops_state_valid,
    input  cw_seq_state_e                     seq_loops_state,
    input  logic                              seq_loops_aid,
    input  logic                              seq_loops_psp,
    input  logic                              seq_loops_timing_hold,
    input  logic                              seq_loops_psp_geared,
    input  logic                              seq_loops_update_valid,
    input  cw_seq_state_e                     seq_loops_next_state,
    input  logic                              seq_loops_phase_clear,
    input  logic                              seq_loops_timing_clear,
    input  logic                              seq_loops_flush,
    input  logic                              seq_loops_parity_flip,
    input  logic          [  CW_SLIP_WIDTH-1:0] seq_loops_slip,
    input  logic                              seq_loops_psp_on,
    input  logic          [CW_PSP_RATE_WIDTH-1:0] seq_loops_psp_rate,
    output logic                              loops_seq_est_valid,
    output cw_artm_est_steps_t                loops_seq_est_steps,

    output logic                              loops_disc_request,
    output logic        [CW_SYMBOL_WIDTH-1:0] loops_disc_count,
    input  logic signed [   CW_NCO_WIDTH-1:0] disc_loops_step,
    input  cw_artm_est_steps_t                disc_loops_est_steps,

    output logic                loops_ingress_valid,
    output cw_loop_correction_t loops_ingress_event,

    output logic      loops_bm_theta_valid,
    output cw_theta_t loops_bm_theta
);

  localparam int unsigned QUEUE_INDEX_WIDTH = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;
  localparam int unsigned QUEUE_LEVEL_WIDTH = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned PRODUCT_WIDTH = CW_CORR_WIDTH + CW_GAIN_MANT_WIDTH + 1;
  localparam int unsigned SCALED_WIDTH = PRODUCT_WIDTH + 16;
  localparam int unsigned GAIN_WIDTH = 32;
  localparam logic signed [GAIN_WIDTH-1:0] GAIN_MAX = {1'b0, {(GAIN_WIDTH - 1) {1'b1}}};
  localparam logic signed [GAIN_WIDTH-1:0] GAIN_MIN = {1'b1, {(GAIN_WIDTH - 1) {1'b0}}};
  localparam int unsigned OPERAND_WIDTH = CW_CORR_WIDTH - CW_FREQ_OPERAND_SHIFT;
  localparam int unsigned TURN_PRODUCT_WIDTH = 2 * OPERAND_WIDTH;
  localparam int unsigned TURN_WIDTH = TURN_PRODUCT_WIDTH + 1;
  localparam int unsigned ROUNDED_WIDTH = TURN_WIDTH + 1;
  localparam logic signed [ROUNDED_WIDTH-1:0] FREQ_ERROR_MAX = ROUNDED_WIDTH'(
      (1 << (CW_FREQ_ERROR_WIDTH - 1)) - 1);
  localparam logic signed [ROUNDED_WIDTH-1:0] FREQ_ERROR_MIN = -ROUNDED_WIDTH'(
      1 << (CW_FREQ_ERROR_WIDTH - 1));

  typedef enum logic [2:0] {
    SLOT_TIMING_KP = 3'd0,
    SLOT_TIMING_KI = 3'd1,
    SLOT_PHASE_KP  = 3'd2,
    SLOT_PHASE_KF  = 3'd3,
    SLOT_PHASE_KI  = 3'd4
  } slot_e;

  typedef struct packed {
    logic [CW_GAIN_MANT_WIDTH-1:0]  mant;
    logic [CW_GAIN_SHIFT_WIDTH-1:0] shift;
  } gain_t;

  typedef struct packed {
    gain_t phase_kp_acq;
    gain_t phase_ki_acq;
    gain_t phase_kf_acq;
    gain_t phase_kf_geared;
    gain_t phase_kp_trk;
    gain_t phase_ki_trk;
    gain_t timing_kp_acq;
    gain_t timing_ki_acq;
    gain_t timing_kp_trk;
    gain_t timing_ki_trk;
  } gain_set_t;

  if (QUEUE_DEPTH < 1) begin : g_bad_depth
    $error("cw_sync_loops needs a queue of at least one entry");
  end

  if (CW_FREQ_ERROR_WIDTH > CW_CORR_WIDTH) begin : g_bad_error_width
    $error("the aid error must fit the gain multiplier operand");
  end

  function automatic logic signed [GAIN_WIDTH-1:0] saturate(
      input logic signed [SCALED_WIDTH:0] value);
    if (value > (SCALED_WIDTH + 1)'(GAIN_MAX)) begin
      return GAIN_MAX;
    end else if (value < (SCALED_WIDTH + 1)'(GAIN_MIN)) begin
      return GAIN_MIN;
    end
    return value[GAIN_WIDTH-1:0];
  endfunction

  cw_loop_input_t queue_q[QUEUE_DEPTH];
  logic [QUEUE_INDEX_WIDTH-1:0] queue_write_q;
  logic [QUEUE_INDEX_WIDTH-1:0] queue_read_q;
  logic [QUEUE_LEVEL_WIDTH-1:0] queue_level_q;
  logic queue_push;
  logic queue_pop;

  cw_loop_input_t symbol_q;
  logic busy_q;
  logic start_q;
  logic configured_q;
  logic epoch_q;
  logic epoch_switch;
  gain_set_t pending_gains;
  gain_set_t gains_q;
  logic pending_disc_run;
  logic pending_est_run;
  logic disc_run_q;
  logic est_run_q;
  logic step_request;
  logic est_request;
  logic disc_wait_q;
  logic est_wait_q;
  logic timing_limit_on_q;
  logic signed [GAIN_WIDTH-1:0] timing_limit_q;
  logic signed [GAIN_WIDTH-1:0] timing_limit_negated_q;

  logic tracking_q;
  logic phase_on_q;
  logic aid_q;
  logic psp_q;
  logic timing_hold_q;
  logic geared_q;
  logic [CW_GAIN_SHIFT_WIDTH:0] kf_geared_shift;
  logic issue_q;
  logic issue_last;
  slot_e slot_q;
  logic loops_done_q;
  logic update_seen_q;
  logic emit;
  logic event_valid_q;

  logic signed [OPERAND_WIDTH-1:0] current_i;
  logic signed [OPERAND_WIDTH-1:0] current_q;
  logic signed [OPERAND_WIDTH-1:0] previous_i_q;
  logic signed [OPERAND_WIDTH-1:0] previous_q_q;
  logic signed [TURN_PRODUCT_WIDTH-1:0] product_qi_f1_q;
  logic signed [TURN_PRODUCT_WIDTH-1:0] product_iq_f1_q;
  logic signed [TURN_PRODUCT_WIDTH-1:0] product_ii_f1_q;
  logic signed [TURN_PRODUCT_WIDTH-1:0] product_qq_f1_q;
  logic signed [TURN_WIDTH-1:0] cross_f2_q;
  logic signed [TURN_WIDTH-1:0] dot_f2_q;
  logic signed [TURN_WIDTH-1:0] cross_f3_q;
  logic signed [TURN_WIDTH-1:0] cross_negated_f3_q;
  logic signed [TURN_WIDTH-1:0] dot_f3_q;
  logic signed [TURN_WIDTH-1:0] dot_negated_f3_q;
  logic signed [TURN_WIDTH-1:0] cross_magnitude;
  logic signed [TURN_WIDTH-1:0] dot_magnitude;
  logic signed [TURN_WIDTH-1:0] folded;
  logic signed [TURN_WIDTH-1:0] folded_f4_q;
  logic signed [ROUNDED_WIDTH-1:0] rounded;
  logic signed [CW_FREQ_ERROR_WIDTH-1:0] freq_error_f5_q;
  logic valid_f1_q;
  logic valid_f2_q;
  logic valid_f3_q;
  logic valid_f4_q;

  logic signed [CW_CORR_WIDTH-1:0] operand_error_s1_q;
  logic [CW_GAIN_MANT_WIDTH-1:0] operand_mant_s1_q;
  logic [CW_GAIN_SHIFT_WIDTH-1:0] shift_s1_q;
  slot_e slot_s1_q;
  logic last_s1_q;
  logic valid_s1_q;
  logic signed [PRODUCT_WIDTH-1:0] product_s2_q;
  logic [CW_GAIN_SHIFT_WIDTH-1:0] shift_s2_q;
  slot_e slot_s2_q;
  logic last_s2_q;
  logic valid_s2_q;
  logic signed [SCALED_WIDTH-1:0] scaled;
  logic signed [GAIN_WIDTH-1:0] gain_s3_q;
  slot_e slot_s3_q;
  logic last_s3_q;
  logic valid_s3_q;
  logic phase_integral_update;
  gain_t slot_gain;
  logic signed [CW_CORR_WIDTH-1:0] slot_error;

  logic signed [GAIN_WIDTH-1:0] phase_step_q;
  logic [CW_THETA_WIDTH-1:0] theta_q;
  logic signed [GAIN_WIDTH-1:0] phase_integral_q;
  logic signed [GAIN_WIDTH-1:0] timing_step_q;
  logic signed [GAIN_WIDTH-1:0] timing_integral_q;
  logic signed [GAIN_WIDTH:0] integral_sum;
  logic timing_updated_q;
  logic limit_valid_q;
  logic over_limit_q;

  logic signed [CW_NCO_WIDTH-1:0] fll_step_q;
  logic fll_enable_q;
  logic agc_subsample_q;
  logic flush_q;
  logic parity_flip_q;
  logic [CW_SLIP_WIDTH-1:0] slip_q;
  logic psp_on_q;
  logic [CW_PSP_RATE_WIDTH-1:0] psp_rate_q;
  logic phase_clear_q;
  logic timing_clear_q;

  // Input queue
  assign queue_push = bm_loops_valid;
  assign queue_pop  = !busy_q && (queue_level_q != '0);

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue_q[queue_write_q] <= bm_loops_input;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
      queue_level_q <= '0;
    end else begin
      if (queue_push) begin
        queue_write_q <= (queue_write_q == QUEUE_INDEX_WIDTH'(QUEUE_DEPTH - 1)) ?
            '0 : queue_write_q + 1'b1;
      end
      if (queue_pop) begin
        queue_read_q <= (queue_read_q == QUEUE_INDEX_WIDTH'(QUEUE_DEPTH - 1)) ?
            '0 : queue_read_q + 1'b1;
      end
      queue_level_q <= queue_level_q + QUEUE_LEVEL_WIDTH'(queue_push) -
          QUEUE_LEVEL_WIDTH'(queue_pop);
    end
  end

  // Symbol in flight. One symbol is handled at a time, 12 cycles from pop to pop, which keeps up
  // with the 18-cycle shortest symbol. The queue only absorbs symbols that arrive in a burst.
  always_ff @(posedge clk) begin
    if (queue_pop) begin
      symbol_q <= queue_q[queue_read_q];
    end
  end

  assign emit = loops_done_q & update_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q        <= 1'b0;
      start_q       <= 1'b0;
      event_valid_q <= 1'b0;
    end else begin
      busy_q        <= queue_pop | (busy_q & !emit);
      start_q       <= queue_pop;
      event_valid_q <= emit;
    end
  end

  // Gains of the epoch. Once the fine phases gear down, the integrator gears down by the same shift.
  assign kf_geared_shift = (CW_GAIN_SHIFT_WIDTH + 1)'(ctrl_chan_pending_cfg.phase_kf_acq_shift) +
      (CW_GAIN_SHIFT_WIDTH + 1)'(ctrl_chan_pending_cfg.psp_gear_shift);

  assign pending_gains = '{
          phase_kp_acq: '{
              ctrl_chan_pending_cfg.phase_kp_acq_mant,
              ctrl_chan_pending_cfg.phase_kp_acq_shift
          },
          phase_ki_acq: '{
              ctrl_chan_pending_cfg.phase_ki_acq_mant,
              ctrl_chan_pending_cfg.phase_ki_acq_shift
          },
          phase_kf_acq: '{
              ctrl_chan_pending_cfg.phase_kf_acq_mant,
              ctrl_chan_pending_cfg.phase_kf_acq_shift
          },
          phase_kf_geared: '{
              ctrl_chan_pending_cfg.phase_kf_acq_mant,
              kf_geared_shift[CW_GAIN_SHIFT_WIDTH] ? '1 : kf_geared_shift[CW_GAIN_SHIFT_WIDTH-1:0]
          },
          phase_kp_trk: '{
              ctrl_chan_pending_cfg.phase_kp_trk_mant,
              ctrl_chan_pending_cfg.phase_kp_trk_shift
          },
          phase_ki_trk: '{
              ctrl_chan_pending_cfg.phase_ki_trk_mant,
              ctrl_chan_pending_cfg.phase_ki_trk_shift
          },
          timing_kp_acq: '{
              ctrl_chan_pending_cfg.timing_kp_acq_mant,
              ctrl_chan_pending_cfg.timing_kp_acq_shift
          },
          timing_ki_acq: '{
              ctrl_chan_pending_cfg.timing_ki_acq_mant,
              ctrl_chan_pending_cfg.timing_ki_acq_shift
          },
          timing_kp_trk: '{
              ctrl_chan_pending_cfg.timing_kp_trk_mant,
              ctrl_chan_pending_cfg.timing_kp_trk_shift
          },
          timing_ki_trk: '{
              ctrl_chan_pending_cfg.timing_ki_trk_mant,
              ctrl_chan_pending_cfg.timing_ki_trk_shift
          }
      };

  assign epoch_switch = start_q & (!configured_q | (symbol_q.tag.epoch != epoch_q));
  assign pending_disc_run = cw_freq_disc_runs(
      ctrl_chan_pending_cfg.mode, ctrl_chan_pending_cfg.freq_disc_enable
  );
  assign pending_est_run = (ctrl_chan_pending_cfg.mode == CW_MODE_ARTM) &
      ctrl_chan_pending_cfg.artm_acq_enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gains_q      <= '0;
      disc_run_q   <= 1'b0;
      est_run_q    <= 1'b0;
      configured_q <= 1'b0;
      epoch_q      <= 1'b0;
    end else if (epoch_switch) begin
      gains_q      <= pending_gains;
      disc_run_q   <= pending_disc_run;
      est_run_q    <= pending_est_run;
      configured_q <= 1'b1;
      epoch_q      <= symbol_q.tag.epoch;
    end
  end

  // Discriminator step of the symbol, taken only in FREQ_ACQ of an epoch that runs the stage. The squared
  // steps of the ARTM estimate come the same way and go on to the sequencer.
  assign step_request = seq_loops_state_valid && (seq_loops_state == CW_SEQ_FREQ_ACQ) && disc_run_q;
  assign est_request = seq_loops_state_valid && (seq_loops_state == CW_SEQ_FREQ_ACQ) && est_run_q;
  assign loops_disc_request = step_request | est_request;
  assign loops_disc_count = symbol_q.tag.count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disc_wait_q <= 1'b0;
      est_wait_q  <= 1'b0;
    end else begin
      disc_wait_q <= step_request;
      est_wait_q  <= est_request;
    end
  end

  always_ff @(posedge clk) begin
    if (disc_wait_q) begin
      fll_step_q <= disc_loops_step;
    end else if (seq_loops_state_valid && !step_request) begin
      fll_step_q <= '0;
    end
  end

  assign loops_seq_est_valid = est_wait_q;
  assign loops_seq_est_steps = disc_loops_est_steps;

  // Timing limit of the epoch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_limit_on_q      <= 1'b0;
      timing_limit_q         <= '0;
      timing_limit_negated_q <= '0;
    end else if (epoch_switch) begin
      timing_limit_on_q      <= ctrl_chan_pending_cfg.timing_limit != '0;
      timing_limit_q         <= $signed({1'b0, ctrl_chan_pending_cfg.timing_limit});
      timing_limit_negated_q <= -$signed({1'b0, ctrl_chan_pending_cfg.timing_limit});
    end
  end

  // Turn products, started with the symbol. Both operands are registers, symbol_q and the previous
  // correlation, and hold until the next symbol.
  assign current_i = OPERAND_WIDTH'(symbol_q.correlation.i >>> CW_FREQ_OPERAND_SHIFT);
  assign current_q = OPERAND_WIDTH'(symbol_q.correlation.q >>> CW_FREQ_OPERAND_SHIFT);

  always_ff @(posedge clk) begin
    if (start_q) begin
      product_qi_f1_q <= current_q * previous_i_q;
      product_iq_f1_q <= current_i * previous_q_q;
      product_ii_f1_q <= current_i * previous_i_q;
      product_qq_f1_q <= current_q * previous_q_q;
    end
  end

  // C(n - 1) is 0 only for the first symbol after reset and is kept across epochs and flushes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_i_q <= '0;
      previous_q_q <= '0;
    end else if (start_q) begin
      previous_i_q <= current_i;
      previous_q_q <= current_q;
    end
  end

  // Cross and dot
  always_ff @(posedge clk) begin
    if (valid_f1_q) begin
      cross_f2_q <= TURN_WIDTH'(product_qi_f1_q) - TURN_WIDTH'(product_iq_f1_q);
      dot_f2_q   <= TURN_WIDTH'(product_ii_f1_q) + TURN_WIDTH'(product_qq_f1_q);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_f2_q) begin
      cross_f3_q         <= cross_f2_q;
      cross_negated_f3_q <= -cross_f2_q;
      dot_f3_q           <= dot_f2_q;
      dot_negated_f3_q   <= -dot_f2_q;
    end
  end

  // Fold into +-45 degrees
  assign cross_magnitude = cross_f3_q[TURN_WIDTH-1] ? cross_negated_f3_q : cross_f3_q;
  assign dot_magnitude   = dot_f3_q[TURN_WIDTH-1] ? dot_negated_f3_q : dot_f3_q;

  always_comb begin
    if (cross_magnitude <= dot_magnitude) begin
      folded = dot_f3_q[TURN_WIDTH-1] ? cross_negated_f3_q : cross_f3_q;
    end else begin
      folded = cross_f3_q[TURN_WIDTH-1] ? dot_f3_q : dot_negated_f3_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_f3_q) begin
      folded_f4_q <= folded;
    end
  end

  // Rounding shift and saturation
  assign rounded = (ROUNDED_WIDTH'(folded_f4_q) + ROUNDED_WIDTH'(1 << (CW_FREQ_ERROR_SHIFT - 1))) >>>
      CW_FREQ_ERROR_SHIFT;

  always_ff @(posedge clk) begin
    if (valid_f4_q) begin
      if (rounded > FREQ_ERROR_MAX) begin
        freq_error_f5_q <= CW_FREQ_ERROR_WIDTH'(FREQ_ERROR_MAX);
      end else if (rounded < FREQ_ERROR_MIN) begin
        freq_error_f5_q <= CW_FREQ_ERROR_WIDTH'(FREQ_ERROR_MIN);
      end else begin
        freq_error_f5_q <= CW_FREQ_ERROR_WIDTH'(rounded);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_f1_q <= 1'b0;
      valid_f2_q <= 1'b0;
      valid_f3_q <= 1'b0;
      valid_f4_q <= 1'b0;
    end else begin
      valid_f1_q <= start_q;
      valid_f2_q <= valid_f1_q;
      valid_f3_q <= valid_f2_q;
      valid_f4_q <= valid_f3_q;
    end
  end

  // Slot issue, starting once the sequencer has given st(n). The timing slots go first, so the aid
  // error is ready when its slot comes up four cycles after the state.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q    <= 1'b0;
      phase_on_q    <= 1'b0;
      aid_q         <= 1'b0;
      psp_q         <= 1'b0;
      timing_hold_q <= 1'b0;
      geared_q      <= 1'b0;
      issue_q       <= 1'b0;
      slot_q        <= SLOT_TIMING_KP;
    end else if (seq_loops_state_valid) begin
      tracking_q    <= (seq_loops_state == CW_SEQ_TRACK) | (seq_loops_state == CW_SEQ_LOCKED);
      phase_on_q    <= seq_loops_state != CW_SEQ_FREQ_ACQ;
      aid_q         <= seq_loops_aid;
      psp_q         <= seq_loops_psp;
      timing_hold_q <= seq_loops_timing_hold;
      geared_q      <= seq_loops_psp_geared;
      issue_q       <= 1'b1;
      slot_q        <= SLOT_TIMING_KP;
    end else if (issue_q) begin
      issue_q <= !issue_last;
      unique case (slot_q)
        SLOT_TIMING_KP: slot_q <= SLOT_TIMING_KI;
        SLOT_TIMING_KI: slot_q <= SLOT_PHASE_KP;
        SLOT_PHASE_KP:  slot_q <= (aid_q | psp_q) ? SLOT_PHASE_KF : SLOT_PHASE_KI;
        default:        slot_q <= SLOT_PHASE_KI;
      endcase
    end
  end

  assign issue_last = (slot_q == SLOT_PHASE_KI) | ((slot_q == SLOT_TIMING_KI) & !phase_on_q);

  // Gain multiplier, operands held between slots. A held timing loop and the ARTM fine-phase acquisition
  // run their slots on an error of 0, which leaves the step at 0 and the integrator as it is.
  always_comb begin
    unique case (slot_q)
      SLOT_TIMING_KP: begin
        slot_gain  = tracking_q ? gains_q.timing_kp_trk : gains_q.timing_kp_acq;
        slot_error = timing_hold_q ? '0 : symbol_q.timing_error;
      end
      SLOT_TIMING_KI: begin
        slot_gain  = tracking_q ? gains_q.timing_ki_trk : gains_q.timing_ki_acq;
        slot_error = timing_hold_q ? '0 : symbol_q.timing_error;
      end
      SLOT_PHASE_KP: begin
        slot_gain  = tracking_q ? gains_q.phase_kp_trk : gains_q.phase_kp_acq;
        slot_error = psp_q ? '0 : symbol_q.correlation.q;
      end
      SLOT_PHASE_KF: begin
        slot_gain  = (psp_q && geared_q) ? gains_q.phase_kf_geared : gains_q.phase_kf_acq;
        slot_error = psp_q ? CW_CORR_WIDTH'(symbol_q.psp_step) : CW_CORR_WIDTH'(freq_error_f5_q);
      end
      default: begin
        slot_gain  = tracking_q ? gains_q.phase_ki_trk : gains_q.phase_ki_acq;
        slot_error = psp_q ? '0 : symbol_q.correlation.q;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (issue_q) begin
      operand_error_s1_q <= slot_error;
      operand_mant_s1_q  <= slot_gain.mant;
      shift_s1_q         <= slot_gain.shift;
      slot_s1_q          <= slot_q;
      last_s1_q          <= issue_last;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      product_s2_q <= operand_error_s1_q * $signed({1'b0, operand_mant_s1_q});
      shift_s2_q   <= shift_s1_q;
      slot_s2_q    <= slot_s1_q;
      last_s2_q    <= last_s1_q;
    end
  end

  assign scaled = (SCALED_WIDTH'(product_s2_q) <<< 16) >>> shift_s2_q;

  always_ff @(posedge clk) begin
    if (valid_s2_q) begin
      gain_s3_q <= saturate((SCALED_WIDTH + 1)'(scaled));
      slot_s3_q <= slot_s2_q;
      last_s3_q <= last_s2_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
      valid_s3_q <= 1'b0;
    end else begin
      valid_s1_q <= issue_q;
      valid_s2_q <= valid_s1_q;
      valid_s3_q <= valid_s2_q;
    end
  end

  // Steps and integrators
  assign phase_integral_update = valid_s3_q &
      ((slot_s3_q == SLOT_PHASE_KF) | (slot_s3_q == SLOT_PHASE_KI));

  // The aid term lands one cycle before the ki term, so the ki sum already sees it
  assign integral_sum = phase_integral_update ?
      (GAIN_WIDTH + 1)'(phase_integral_q) + (GAIN_WIDTH + 1)'(gain_s3_q) :
      (GAIN_WIDTH + 1)'(timing_integral_q) + (GAIN_WIDTH + 1)'(gain_s3_q);

  always_ff @(posedge clk) begin
    if (seq_loops_state_valid && seq_loops_state == CW_SEQ_FREQ_ACQ) begin
      phase_step_q <= '0;
    end else if (valid_s3_q && slot_s3_q == SLOT_PHASE_KP) begin
      phase_step_q <= gain_s3_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3_q && slot_s3_q == SLOT_TIMING_KP) begin
      timing_step_q <= gain_s3_q;
    end
  end

  // Carrier phase, cleared exactly where the phase integrator is. The step is 0 in FREQ_ACQ.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      theta_q <= '0;
    end else if (emit && phase_clear_q) begin
      theta_q <= '0;
    end else if (emit) begin
      theta_q <= theta_q + CW_THETA_WIDTH'(phase_step_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_integral_q <= '0;
    end else if (emit && phase_clear_q) begin
      phase_integral_q <= '0;
    end else if (phase_integral_update) begin
      phase_integral_q <= saturate((SCALED_WIDTH + 1)'(integral_sum));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_integral_q <= '0;
    end else if (emit && timing_clear_q) begin
      timing_integral_q <= '0;
    end else if (valid_s3_q && slot_s3_q == SLOT_TIMING_KI) begin
      timing_integral_q <= saturate((SCALED_WIDTH + 1)'(integral_sum));
    end
  end

  // Timing limit, checked on the integrator that this symbol has just updated. Comparing with the limit
  // and its negation keeps the check to one stage, and -2^31 still counts as beyond every limit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_updated_q <= 1'b0;
      limit_valid_q    <= 1'b0;
    end else begin
      timing_updated_q <= valid_s3_q && slot_s3_q == SLOT_TIMING_KI;
      limit_valid_q    <= timing_updated_q;
    end
  end

  always_ff @(posedge clk) begin
    if (timing_updated_q) begin
      over_limit_q <= timing_limit_on_q &&
          (timing_integral_q > timing_limit_q || timing_integral_q < timing_limit_negated_q);
    end
  end

  // Completion of both halves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loops_done_q  <= 1'b0;
      update_seen_q <= 1'b0;
    end else begin
      loops_done_q  <= !emit & (loops_done_q | (valid_s3_q & last_s3_q));
      update_seen_q <= !emit & (update_seen_q | seq_loops_update_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (seq_loops_update_valid) begin
      fll_enable_q <= seq_loops_next_state == CW_SEQ_FREQ_ACQ;
      agc_subsample_q <= (seq_loops_next_state == CW_SEQ_TRACK) |
          (seq_loops_next_state == CW_SEQ_LOCKED);
      flush_q <= seq_loops_flush;
      parity_flip_q <= seq_loops_parity_flip;
      slip_q <= seq_loops_slip;
      psp_on_q <= seq_loops_psp_on;
      psp_rate_q <= seq_loops_psp_rate;
      phase_clear_q <= seq_loops_phase_clear;
      timing_clear_q <= seq_loops_timing_clear;
    end
  end

  // Outputs
  assign loops_seq_valid = start_q;
  assign loops_seq_input = symbol_q;
  assign loops_seq_limit_valid = limit_valid_q;
  assign loops_seq_over_limit = over_limit_q;
  assign loops_seq_phase_valid = valid_s3_q && slot_s3_q == SLOT_PHASE_KP;
  assign loops_seq_phase_step = gain_s3_q;

  assign loops_ingress_valid = event_valid_q;
  assign loops_ingress_event = '{
          count: symbol_q.tag.count,
          nco_frequency: phase_integral_q,
          counter_step: timing_integral_q,
          counter_kick: timing_step_q,
          fll_step: fll_step_q,
          fll_enable: fll_enable_q,
          agc_subsample: agc_subsample_q,
          flush: flush_q,
          parity_flip: parity_flip_q,
          slip: slip_q
      };

  assign loops_bm_theta_valid = event_valid_q;
  assign loops_bm_theta = '{
          count: symbol_q.tag.count,
          value: theta_q,
          psp_on: psp_on_q,
          psp_rate: psp_rate_q
      };

  // Only the gains, the timing limit and the run flags of the configuration are read here
  logic unused_config;
  assign unused_config = ^ctrl_chan_pending_cfg;

endmodule
