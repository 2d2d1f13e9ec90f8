// Shared widths, codes and records of the Coldwater-DEMOD channel
package cw_pkg;

  // Block size
  localparam int unsigned CW_NUM_CHANNELS = 4;

  // Waveform modes
  localparam int unsigned CW_MODE_WIDTH = 3;
  typedef enum logic [CW_MODE_WIDTH-1:0] {
    CW_MODE_SOQPSK_MIL = 3'd0,
    CW_MODE_SOQPSK_TG  = 3'd1,
    CW_MODE_PCMFM      = 3'd2,
    CW_MODE_ARTM       = 3'd3
  } cw_mode_e;

  // Per-channel power states
  typedef enum logic [1:0] {
    CW_POWER_OFF  = 2'd0,
    CW_POWER_HOLD = 2'd1,
    CW_POWER_RUN  = 2'd2
  } cw_power_e;

  // Acquisition sequencer states
  typedef enum logic [2:0] {
    CW_SEQ_IDLE       = 3'd0,
    CW_SEQ_FREQ_ACQ   = 3'd1,
    CW_SEQ_PHASE_ACQ  = 3'd2,
    CW_SEQ_TRACK      = 3'd3,
    CW_SEQ_LOCKED     = 3'd4
  } cw_seq_state_e;

  // Rates and feedback timing (numerics specification, "Feedback timing")
  localparam int unsigned CW_SAMPLE_SPACING   = 5;
  localparam int unsigned CW_INFLIGHT_MAX     = 3;
  localparam int unsigned CW_FEEDBACK_GAP     = 6;
  localparam int unsigned CW_FLL_DELAY        = 4;
  localparam int unsigned CW_AGC_DELAY        = 4;

  // Loop delay L of each mode, in symbols
  localparam int unsigned CW_LOOP_DELAY_SOQPSK_MIL = 8;
  localparam int unsigned CW_LOOP_DELAY_SOQPSK_TG  = 10;
  localparam int unsigned CW_LOOP_DELAY_PCMFM      = 12;
  localparam int unsigned CW_LOOP_DELAY_ARTM       = 8;
  localparam int unsigned CW_LOOP_DELAY_MAX        = 12;
  localparam int unsigned CW_LOOP_DELAY_WIDTH      = 4;

  function automatic logic [CW_LOOP_DELAY_WIDTH-1:0] cw_loop_delay(cw_mode_e mode);
    case (mode)
      CW_MODE_SOQPSK_TG: return CW_LOOP_DELAY_WIDTH'(CW_LOOP_DELAY_SOQPSK_TG);
      CW_MODE_PCMFM:     return CW_LOOP_DELAY_WIDTH'(CW_LOOP_DELAY_PCMFM);
      CW_MODE_ARTM:      return CW_LOOP_DELAY_WIDTH'(CW_LOOP_DELAY_ARTM);
      default:           return CW_LOOP_DELAY_WIDTH'(CW_LOOP_DELAY_SOQPSK_MIL);
    endcase
  endfunction

  // Sample path widths
  localparam int unsigned CW_SAMPLE_WIDTH      = 12;
  localparam int unsigned CW_INDEX_WIDTH       = 16;
  localparam int unsigned CW_SYMBOL_WIDTH      = 16;
  localparam int unsigned CW_GAIN_WIDTH        = 16;
  localparam int unsigned CW_NCO_WIDTH         = 32;
  localparam int unsigned CW_SINE_WIDTH        = 15;
  localparam int unsigned CW_COUNTER_WIDTH     = 32;
  localparam int unsigned CW_MU_WIDTH          = 16;
  localparam int unsigned CW_RECIPROCAL_WIDTH  = 16;

  // Matched filters
  localparam int unsigned CW_TAP_WIDTH         = 16;
  localparam int unsigned CW_MAX_TAPS          = 32;
  localparam int unsigned CW_TAP_COUNT_WIDTH   = 6;
  localparam int unsigned CW_TAP_START_WIDTH   = 4;
  localparam int unsigned CW_RING_DEPTH        = 40;
  localparam int unsigned CW_CACHE_TAPS        = 128;
  localparam int unsigned CW_NUM_PULSES        = 3;
  localparam int unsigned CW_MF_WIDTH          = 16;
  localparam int unsigned CW_COEF_SLOTS        = 16;
  localparam int unsigned CW_COEF_DEPTH        = 256;
  localparam int unsigned CW_COEF_ADDR_WIDTH   = 8;
  localparam int unsigned CW_COEF_DATA_WIDTH   = 32;

  // Trellis
  localparam int unsigned CW_MAX_STATES        = 32;
  localparam int unsigned CW_STATE_WIDTH       = 5;
  localparam int unsigned CW_RADIX             = 4;
  localparam int unsigned CW_HYP_WIDTH         = 18;
  localparam int unsigned CW_BM_WIDTH          = 20;
  localparam int unsigned CW_PM_WIDTH          = 24;
  localparam int unsigned CW_CLASS_FLOOR       = 1 << 18;
  localparam int unsigned CW_MARGIN_WIDTH      = 4;
  localparam int unsigned CW_PHASE_WIDTH       = 16;
  localparam int unsigned CW_CORR_WIDTH        = 20;
  localparam int unsigned CW_BLOCK_LENGTH      = 8;
  localparam int unsigned CW_DEPTH_MIN         = 16;
  localparam int unsigned CW_DEPTH_MAX         = 48;
  localparam int unsigned CW_DEPTH_WIDTH       = 6;
  localparam int unsigned CW_SURV_DEPTH        = 64;
  localparam int unsigned CW_SURV_WIDTH        = 256;

  // PCM/FM feed-forward filter and ARTM energy term
  localparam int unsigned CW_PCMFM_TAPS        = 7;
  localparam int unsigned CW_PCMFM_HYPOTHESES  = 8;
  localparam int unsigned CW_ARTM_GAIN_WIDTH   = 16;

  // Output
  localparam int unsigned CW_OUT_FIFO_DEPTH    = 128;
  localparam int unsigned CW_RELIABILITY_WIDTH = 4;
  localparam int unsigned CW_COUNTER32_WIDTH   = 32;
  localparam int unsigned CW_EBN0_WIDTH        = 16;

  // Loops
  localparam int unsigned CW_GAIN_MANT_WIDTH   = 8;
  localparam int unsigned CW_GAIN_SHIFT_WIDTH  = 5;
  localparam int unsigned CW_LOCK_WIDTH        = 20;
  localparam int unsigned CW_FREQ_OPERAND_SHIFT = 4;
  localparam int unsigned CW_FREQ_ERROR_SHIFT  = 6;
  localparam int unsigned CW_FREQ_ERROR_WIDTH  = 20;

  // Frequency discriminator
  localparam int unsigned CW_FREQ_DISC_TAPS          = 4;
  localparam int unsigned CW_FREQ_DISC_GUARD         = 2;
  localparam int unsigned CW_FREQ_DISC_ITERATIONS    = 14;
  localparam int unsigned CW_FREQ_DISC_CORDIC_WIDTH  = 18;
  localparam int unsigned CW_FREQ_DISC_QUALITY_SHIFT = 4;

  // symbol-domain carrier phase: width, delay from decision to turn, slope window of the TRACK entry
  localparam int unsigned CW_THETA_WIDTH      = 32;
  localparam int unsigned CW_THETA_DELAY      = 3;
  localparam int unsigned CW_PHASE_SLOPE_LOG2 = 6;

  // ARTM acquisition: timing and parity estimate, cells and per-survivor phase
  localparam int unsigned CW_ARTM_EST_WIDTH         = 16;
  localparam int unsigned CW_ARTM_EST_SQUARE_SHIFT  = 14;
  localparam int unsigned CW_ARTM_EST_SUM_WIDTH     = 32;
  localparam int unsigned CW_ARTM_EST_LENGTH_WIDTH  = 4;
  localparam int unsigned CW_ARTM_CELLS             = 4;
  localparam int unsigned CW_CELL_WIDTH             = 2;
  localparam int unsigned CW_SLIP_WIDTH             = 2;
  localparam int unsigned CW_PSP_STEP_WIDTH         = 12;
  localparam int unsigned CW_PSP_RATE_WIDTH         = 5;
  localparam int unsigned CW_PSP_GEAR_WIDTH         = 4;
  localparam int unsigned CW_PSP_SLOPE_LOG2         = 8;
  localparam int unsigned CW_PSP_SLOPE_SUM_WIDTH    = 24;
  localparam int unsigned CW_PSP_DWELL_EXTENSION    = 512;

  // Window phase of the estimate to interpolant slip, and a positive parity difference to parity flip
  localparam logic [CW_SLIP_WIDTH-1:0] CW_ARTM_EST_SLIP_OFFSET = '0;
  localparam logic                     CW_ARTM_EST_FLIP_SENSE  = 1'b1;

  // Complex sample after ingress, AGC, derotator and interpolator
  typedef struct packed {
    logic signed [CW_SAMPLE_WIDTH-1:0] q;
    logic signed [CW_SAMPLE_WIDTH-1:0] i;
  } cw_sample_t;

  typedef struct packed {
    logic signed [CW_MF_WIDTH-1:0] q;
    logic signed [CW_MF_WIDTH-1:0] i;
  } cw_cplx16_t;

  typedef struct packed {
    logic signed [CW_CORR_WIDTH-1:0] q;
    logic signed [CW_CORR_WIDTH-1:0] i;
  } cw_cplx20_t;

  // Symbol tag, set by the interpolator on the on-time interpolant
  typedef struct packed {
    logic [CW_INDEX_WIDTH-1:0]  sample_index;
    logic [CW_SYMBOL_WIDTH-1:0] count;
    logic                       parity;
    logic                       epoch;
    logic                       flush;
  } cw_symbol_tag_t;

  // Interpolant stream into the matched-filter bank
  typedef struct packed {
    cw_sample_t     sample;
    logic [1:0]     phase;
    cw_symbol_tag_t tag;
  } cw_interpolant_t;

  // One matched-filter record per symbol
  typedef struct packed {
    cw_symbol_tag_t                  tag;
    cw_cplx16_t [CW_NUM_PULSES-1:0]  y;
    cw_cplx16_t                      y_el;
  } cw_mf_record_t;

  // Zero-delay decision, its correlations and the ARTM lock distance, once per symbol, into the loops
  typedef struct packed {
    cw_symbol_tag_t                 tag;
    logic [CW_STATE_WIDTH-1:0]      best_state;
    logic [1:0]                     decision;
    cw_cplx20_t                     correlation;
    logic signed [CW_CORR_WIDTH-1:0] timing_error;
    logic [CW_LOCK_WIDTH-1:0]        best_distance;
    logic signed [CW_PSP_STEP_WIDTH-1:0] psp_step;
  } cw_loop_input_t;

  // Carrier phase Theta(n) after symbol n, from the loops to the branch metrics
  typedef struct packed {
    logic [CW_SYMBOL_WIDTH-1:0] count;
    logic [CW_THETA_WIDTH-1:0]  value;
    logic                       psp_on;
    logic [CW_PSP_RATE_WIDTH-1:0] psp_rate;
  } cw_theta_t;

  // Loop corrections of one symbol, applied at a sample index
  typedef struct packed {
    logic [CW_SYMBOL_WIDTH-1:0]      count;
    logic signed [CW_NCO_WIDTH-1:0]  nco_frequency;
    logic signed [CW_COUNTER_WIDTH-1:0] counter_step;
    logic signed [CW_COUNTER_WIDTH-1:0] counter_kick;
    logic signed [CW_NCO_WIDTH-1:0]  fll_step;
    logic                            fll_enable;
    logic                            agc_subsample;
    logic                            flush;
    logic                            parity_flip;
    logic [CW_SLIP_WIDTH-1:0]        slip;
  } cw_loop_correction_t;

  // Event riding on the released sample at its application index
  typedef struct packed {
    logic                 correction_valid;
    cw_loop_correction_t  correction;
    logic                 epoch_switch;
  } cw_sample_event_t;

  // Released sample with its index and event, through the sample-rate units
  typedef struct packed {
    cw_sample_t                 sample;
    logic [CW_INDEX_WIDTH-1:0]  index;
    cw_sample_event_t           feedback;
  } cw_sample_record_t;

  // Symbol strobe report from the interpolator to the ingress meter
  typedef struct packed {
    logic [CW_SYMBOL_WIDTH-1:0] count;
    logic [CW_INDEX_WIDTH-1:0]  basepoint;
    logic                       epoch_start;
  } cw_symbol_report_t;

  // Traced-back symbol into the bit output
  typedef struct packed {
    logic [CW_SYMBOL_WIDTH-1:0]       count;
    logic [CW_STATE_WIDTH-1:0]        state;
    logic [1:0]                       decision;
    logic [CW_MARGIN_WIDTH-1:0]       margin;
    logic                             locked;
    logic                             trellis_first;
    cw_mode_e                         mode;
  } cw_traced_symbol_t;

  // Output FIFO entry and m_axis beat
  typedef struct packed {
    logic                             locked;
    logic                             discontinuity;
    logic [CW_RELIABILITY_WIDTH-1:0]  reliability;
    logic                             bit_value;
  } cw_out_entry_t;

  // Decision of the ARTM timing and parity estimate and the cell in use, read in ARTM_EST_RESULT
  typedef struct packed {
    logic                     third_flip;
    logic [CW_SLIP_WIDTH-1:0] third_slip;
    logic [CW_CELL_WIDTH-1:0] cell_index;
    logic                     runner_up_flip;
    logic [CW_SLIP_WIDTH-1:0] runner_up_slip;
    logic                     flip;
    logic [CW_SLIP_WIDTH-1:0] slip;
  } cw_artm_est_result_t;

  // Squared phase steps of one symbol at the four window phases, from the estimate to the sequencer
  typedef logic [3:0][CW_ARTM_EST_WIDTH-1:0] cw_artm_est_steps_t;

  // Channel status into the register bank, events qualified with the core clock enable
  typedef struct packed {
    logic                             core_in_reset;
    logic                             core_clock;
    logic                             apply_take;
    logic [CW_SYMBOL_WIDTH-1:0]       epoch_symbol;
    logic                             epoch_done;
    cw_seq_state_e                    seq_state;
    logic                             locked;
    logic                             parity;
    logic [CW_GAIN_WIDTH-1:0]         agc_gain;
    logic [CW_NCO_WIDTH-1:0]          fll_frequency;
    logic [CW_EBN0_WIDTH-1:0]         ebn0;
    logic                             overflow;
    logic                             input_stall;
    logic                             input_saturation;
    logic                             agc_saturation;
    logic                             lock_loss;
    logic                             reacquire;
    logic [CW_COUNTER32_WIDTH-1:0]    drop_count;
    cw_artm_est_result_t              artm_est_result;
  } cw_chan_status_t;

  // Channel configuration, one copy per epoch
  typedef struct packed {
    cw_mode_e                                  mode;
    // ingress and AGC
    logic [3:0]                                dc_shift;
    logic                                      agc_enable;
    logic [CW_GAIN_WIDTH-1:0]                  agc_gain_init;
    logic [CW_GAIN_WIDTH-1:0]                  agc_gain_min;
    logic [CW_GAIN_WIDTH-1:0]                  agc_gain_max;
    logic [23:0]                               agc_reference;
    logic [3:0]                                agc_window_log2;
    logic [4:0]                                agc_attack_shift;
    logic [4:0]                                agc_decay_shift;
    logic [2:0]                                agc_track_subsample_log2;
    // frequency acquisition
    logic signed [CW_NCO_WIDTH-1:0]            nco_frequency_init;
    logic [CW_GAIN_SHIFT_WIDTH-1:0]            fll_shift;
    // interpolator
    logic [CW_COUNTER_WIDTH-1:0]               counter_step;
    logic [CW_RECIPROCAL_WIDTH-1:0]            counter_reciprocal;
    logic                                      parity_offset;
    // matched filters
    logic [CW_NUM_PULSES:0][CW_TAP_COUNT_WIDTH-1:0] tap_count;
    logic [CW_NUM_PULSES:0][CW_TAP_START_WIDTH-1:0] tap_start;
    logic [3:0]                                mf_shift;
    // detector
    logic [CW_DEPTH_WIDTH-1:0]                 traceback_depth;
    logic [3:0]                                margin_shift;
    // ARTM energy gain and the PCM/FM tables that depend on the index
    logic [CW_ARTM_GAIN_WIDTH-1:0]             artm_energy_gain;
    logic [CW_PCMFM_TAPS-1:0][CW_TAP_WIDTH-1:0] pcmfm_feed_forward;
    cw_cplx16_t [CW_PCMFM_HYPOTHESES-1:0]      pcmfm_expected;
    logic [CW_PCMFM_HYPOTHESES-1:0][CW_MF_WIDTH-1:0] pcmfm_energy;
    logic [CW_PHASE_WIDTH-1:0]                 pcmfm_phase_step;
    // loops: acquisition and tracking gains, mantissa and shift
    logic [CW_GAIN_MANT_WIDTH-1:0]             phase_kp_acq_mant;
    logic [CW_GAIN_SHIFT_WIDTH-1:0]            phase_kp_acq_shift;
    logic [CW_GAIN_MANT_WIDTH-1:0]             phase_ki_acq_mant;
    logic [CW_GAIN_SHIFT_WIDTH-1:0]            phase_ki_acq_shift;
    logic [CW_GAIN_MANT_WIDTH-1:0]             phase_kf_acq_mant;
    logic [CW_GAIN_SHIFT_WIDTH-1:0]            phase_kf_acq_shift;
    logic [CW_GAIN_MANT_WIDTH-1:0]             phase_kp_trk_mant;
    logic [CW_GAIN_SHIFT_WIDTH-1:0]            phase_kp_trk_shift;
    logic [CW_GAIN_MANT_WIDTH-1:0]             phase_ki_trk_mant;
    logic [CW_GAIN_SHIFT_WIDTH-1:0]            phase_ki_trk_shift;
    logic [CW_GAIN_MANT_WIDTH-1:0]             timing_kp_acq_mant;
    logic [CW_GAIN_SHIFT_WIDTH-1:0]            timing_kp_acq_shift;
    logic [CW_GAIN_MANT_WIDTH-1:0]             timing_ki_acq_mant;
    logic [CW_GAIN_SHIFT_WIDTH-1:0]            timing_ki_acq_shift;
    logic [CW_GAIN_MANT_WIDTH-1:0]             timing_kp_trk_mant;
    logic [CW_GAIN_SHIFT_WIDTH-1:0]            timing_kp_trk_shift;
    logic [CW_GAIN_MANT_WIDTH-1:0]             timing_ki_trk_mant;
    logic [CW_GAIN_SHIFT_WIDTH-1:0]            timing_ki_trk_shift;
    // sequencer
    logic [15:0]                               freq_dwell;
    logic [15:0]                               phase_dwell;
    logic [15:0]                               freq_aid_dwell;
    logic [15:0]                               track_dwell;
    logic [3:0]                                lock_shift;
    logic [CW_LOCK_WIDTH-1:0]                  lock_on_threshold;
    logic [CW_LOCK_WIDTH-1:0]                  lock_off_threshold;
    logic [3:0]                                ebn0_window_log2;
    // timing limit and frequency discriminator
    logic [30:0]                               timing_limit;
    logic                                      freq_disc_enable;
    logic [CW_GAIN_MANT_WIDTH-1:0]             freq_disc_mant;
    logic [CW_GAIN_SHIFT_WIDTH-1:0]            freq_disc_shift;
    // TRACK entry: limit on the carrier-phase movement over one slope window
    logic [CW_THETA_WIDTH-1:0]                 phase_slope_limit;
    // ARTM acquisition: estimate length, cells, per-survivor phase rate and gear
    logic                                      artm_acq_enable;
    logic [CW_ARTM_EST_LENGTH_WIDTH-1:0]       artm_est_length_log2;
    logic [CW_PSP_RATE_WIDTH-1:0]              psp_shift;
    logic [CW_PSP_GEAR_WIDTH-1:0]              psp_gear_shift;
    logic [15:0]                               cell_dwell;
    logic [15:0]                               psp_gear_time;
    logic [CW_LOCK_WIDTH-1:0]                  cell_threshold;
  } cw_chan_cfg_t;

  // The fields whose change in a new epoch restarts acquisition
  typedef struct packed {
    cw_mode_e                       mode;
    logic [CW_COUNTER_WIDTH-1:0]    counter_step;
    logic [CW_RECIPROCAL_WIDTH-1:0] counter_reciprocal;
    logic                           artm_acq_enable;
  } cw_restart_key_t;

  // Only the restart fields of the configuration are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cw_restart_key_t cw_restart_key(cw_chan_cfg_t chan_cfg);
  /* verilator lint_on UNUSEDSIGNAL */
    return '{
        mode: chan_cfg.mode,
        counter_step: chan_cfg.counter_step,
        counter_reciprocal: chan_cfg.counter_reciprocal,
        artm_acq_enable: chan_cfg.artm_acq_enable
    };
  endfunction

  // The frequency discriminator runs in a SOQPSK epoch with its enable set
  function automatic logic cw_freq_disc_runs(cw_mode_e mode, logic enable);
    return ((mode == CW_MODE_SOQPSK_MIL) || (mode == CW_MODE_SOQPSK_TG)) && enable;
  endfunction

endpackage
