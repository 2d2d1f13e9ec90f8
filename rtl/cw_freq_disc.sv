// Frequency discriminator of SOQPSK acquisition and sample side of the ARTM timing and parity estimate.
// Each interpolant is summed with the three before it, a vectoring CORDIC takes the angle of that sum, and
// its turn since the same interpolant phase one symbol earlier is kept per phase. In SOQPSK we take four
// times the turn of the quietest phase, fold it, scale it by the FREQ_DISC gain and park the step in a table
// indexed by symbol count, where the loops ask for it. In an ARTM epoch with the acquisition enabled we square
// the turn of every phase instead and park the four values of the symbol one earlier in the same table.
// A symbol runs the stage when its epoch enables it and the FLL run flag is set at its basepoint, and
// nothing in the datapath loads for any other symbol. The stage clears its boxcar, angles and quality filters
// when it starts or the sequencer restarts, and gives 0 until refilled.
module cw_freq_disc
  import cw_pkg::*;
#(
    parameter int unsigned SYMBOL_QUEUE_DEPTH = 4,
    parameter int unsigned STEP_TABLE_DEPTH   = 16
) (
    input logic clk,
    input logic rst_n,

    // Only the mode and the discriminator fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cw_chan_cfg_t ctrl_chan_pending_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Only the index and the FLL flag of the event are used
    input logic freq_disc_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input cw_sample_record_t freq_disc_record,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic interp_mf_valid,
    // The symbol tag other than count and epoch is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input cw_interpolant_t interp_mf_interpolant,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                                     loops_disc_request,
    input  logic               [CW_SYMBOL_WIDTH-1:0] loops_disc_count,
    output logic signed        [   CW_NCO_WIDTH-1:0] disc_loops_step,
    output cw_artm_est_steps_t                       disc_loops_est_steps
);

  // Angle of the estimate: 1 takes the boxcar sum of the discriminator, 0 the interpolant itself
  localparam bit ESTIMATE_ON_BOXCAR = 1'b0;

  localparam int unsigned PHASES = 4;
  localparam int unsigned PREFILTER_WIDTH = CW_SAMPLE_WIDTH + $clog2(CW_FREQ_DISC_TAPS);
  localparam int unsigned ANGLE_WIDTH = 16;
  localparam int unsigned TURN_WIDTH = 16;
  localparam int unsigned QUALITY_WIDTH = 16;
  localparam int unsigned QUALITY_SUM_WIDTH = QUALITY_WIDTH + 2;
  localparam int unsigned PRODUCT_WIDTH = TURN_WIDTH + CW_GAIN_MANT_WIDTH + 1;
  localparam int unsigned SCALED_WIDTH = PRODUCT_WIDTH + 16;
  localparam int unsigned QUEUE_POINTER_WIDTH = $clog2(SYMBOL_QUEUE_DEPTH);
  localparam int unsigned TABLE_INDEX_WIDTH = $clog2(STEP_TABLE_DEPTH);
  localparam int unsigned FLAG_CHANGES = 2;
  localparam int unsigned FILL_SYMBOLS = 2;
  localparam int unsigned SQUARE_WIDTH = 2 * TURN_WIDTH;
  localparam int unsigned ENERGY_WIDTH = SQUARE_WIDTH - CW_ARTM_EST_SQUARE_SHIFT;
  localparam int unsigned TAG_WIDTH = 4;

  localparam logic signed [TURN_WIDTH:0] FOLD_LIMIT = (TURN_WIDTH + 1)'(1 << (TURN_WIDTH - 2));
  localparam logic signed [TURN_WIDTH:0] HALF_TURN = (TURN_WIDTH + 1)'(1 << (TURN_WIDTH - 1));
  localparam logic signed [CW_NCO_WIDTH-1:0] STEP_MAX = {1'b0, {(CW_NCO_WIDTH - 1) {1'b1}}};
  localparam logic signed [CW_NCO_WIDTH-1:0] STEP_MIN = {1'b1, {(CW_NCO_WIDTH - 1) {1'b0}}};
  localparam logic [CW_ARTM_EST_WIDTH-1:0] ENERGY_MAX = '1;

  // round(2^16 * atan(2^-i) / (2 * pi)), i = 0 in the low word
  localparam logic [CW_FREQ_DISC_ITERATIONS-1:0][ANGLE_WIDTH-1:0] ARCTANGENT = {
    16'd1,
    16'd3,
    16'd5,
    16'd10,
    16'd20,
    16'd41,
    16'd81,
    16'd163,
    16'd326,
    16'd651,
    16'd1297,
    16'd2555,
    16'd4836,
    16'd8192
  };

  typedef struct packed {
    logic                           run;
    logic                           estimate;
    logic [CW_GAIN_MANT_WIDTH-1:0]  mant;
    logic [CW_GAIN_SHIFT_WIDTH-1:0] shift;
  } disc_cfg_t;

  typedef struct packed {
    logic [CW_SYMBOL_WIDTH-1:0]     count;
    logic [CW_GAIN_MANT_WIDTH-1:0]  mant;
    logic [CW_GAIN_SHIFT_WIDTH-1:0] shift;
  } symbol_entry_t;

  if (SYMBOL_QUEUE_DEPTH != (1 << QUEUE_POINTER_WIDTH) || STEP_TABLE_DEPTH != (1 << TABLE_INDEX_WIDTH))
  begin : g_bad_depth
    $error("the symbol queue and the step table need a power-of-two depth");
  end

  if (CW_NCO_WIDTH != 2 * CW_ARTM_EST_WIDTH || TURN_WIDTH != CW_ARTM_EST_WIDTH) begin : g_bad_entry
    $error("a table entry holds one step or four squared turns");
  end

  function automatic logic signed [CW_NCO_WIDTH-1:0] saturate_step(
      logic signed [SCALED_WIDTH-1:0] value);
    logic signed [CW_NCO_WIDTH-1:0] step;
    if (value > SCALED_WIDTH'(STEP_MAX)) begin
      step = STEP_MAX;
    end else if (value < SCALED_WIDTH'(STEP_MIN)) begin
      step = STEP_MIN;
    end else begin
      step = CW_NCO_WIDTH'(value);
    end
    return step;
  endfunction

  // Epoch and gate
  logic configured_q;
  logic epoch_q;
  disc_cfg_t active_cfg_q;
  logic pending_run;
  logic pending_estimate;
  disc_cfg_t pending_disc_cfg;
  disc_cfg_t symbol_cfg;
  logic symbol_start;
  logic epoch_switch;
  logic take;
  cw_restart_key_t restart_key_q;
  cw_restart_key_t pending_restart_key;
  logic restart;

  // FLL run flag at the basepoint of each symbol
  logic fll_run_q;
  logic fll_event_run;
  logic fll_change;
  logic [FLAG_CHANGES-1:0] change_valid_q;
  logic [FLAG_CHANGES-1:0][CW_INDEX_WIDTH-1:0] change_index_q;
  logic [FLAG_CHANGES-1:0] change_after;
  logic [FLAG_CHANGES-1:0] change_free;
  logic run_at_basepoint;
  logic symbol_run;
  logic symbol_run_q;
  logic symbol_estimate;
  logic symbol_estimate_q;
  logic symbol_clear;

  // Prefilter
  logic boxcar_take;
  logic boxcar_clear;
  logic boxcar_used;
  cw_sample_t [CW_FREQ_DISC_TAPS-2:0] history_q;
  logic signed [PREFILTER_WIDTH-1:0] prefilter_i;
  logic signed [PREFILTER_WIDTH-1:0] prefilter_q;
  logic signed [PREFILTER_WIDTH-1:0] prefilter_i_p1;
  logic signed [PREFILTER_WIDTH-1:0] prefilter_q_p1;
  logic [1:0] phase_p1;
  logic clear_p1;
  logic estimate_p1;
  logic valid_p1;

  // CORDIC
  logic cordic_valid;
  logic [ANGLE_WIDTH-1:0] cordic_angle;
  logic [1:0] cordic_phase;
  logic cordic_clear;
  logic cordic_estimate;
  logic [TAG_WIDTH-1:0] cordic_tag;
  logic cordic_disc;
  logic cordic_est;

  // Turn per phase
  logic [PHASES-1:0][ANGLE_WIDTH-1:0] angle_history_q;
  logic [ANGLE_WIDTH-1:0] angle_reference;
  logic signed [TURN_WIDTH-1:0] angle_turn;
  logic signed [TURN_WIDTH-1:0] turn;
  logic signed [TURN_WIDTH-1:0] turn_t1;
  logic [QUALITY_WIDTH-1:0] magnitude_t1;
  logic [1:0] phase_t1;
  logic valid_t1;
  logic clear_t1;
  logic cleared_q;
  logic symbol_done;
  logic signed [PHASES-1:0][TURN_WIDTH-1:0] turns_q;
  logic [PHASES-1:0][QUALITY_WIDTH-1:0] magnitudes_q;
  logic valid_t2;
  logic clear_t2;
  logic [1:0] filled_q;
  logic filled;

  // Phase choice and fold
  logic [PHASES-1:0][QUALITY_WIDTH-1:0] quality_q;
  logic [1:0] first_pair_best;
  logic [1:0] second_pair_best;
  logic [1:0] best_phase;
  logic signed [TURN_WIDTH-1:0] chosen_c1;
  logic valid_c1;
  logic signed [TURN_WIDTH:0] chosen_wide;
  logic signed [TURN_WIDTH-1:0] folded;
  logic signed [TURN_WIDTH-1:0] value_d1;
  logic valid_d1;

  // Squared turns of the estimate
  logic signed [TURN_WIDTH-1:0] angle_turn_e1;
  logic [1:0] phase_e1;
  logic clear_e1;
  logic valid_e1;
  logic fresh_q;
  logic estimate_done;
  logic signed [SQUARE_WIDTH-1:0] square_e2;
  logic [1:0] phase_e2;
  logic [CW_SYMBOL_WIDTH-1:0] count_e2;
  logic keep_e2;
  logic valid_e2;
  logic [ENERGY_WIDTH-1:0] energy_wide;
  logic [CW_ARTM_EST_WIDTH-1:0] energy;
  logic [2:0][CW_ARTM_EST_WIDTH-1:0] energies_q;
  logic estimate_write;
  cw_artm_est_steps_t estimate_record;
  logic [TABLE_INDEX_WIDTH-1:0] estimate_index;

  // Symbol queue
  symbol_entry_t queue_q[SYMBOL_QUEUE_DEPTH];
  logic [QUEUE_POINTER_WIDTH-1:0] queue_write_q;
  logic [QUEUE_POINTER_WIDTH-1:0] queue_read_q;
  symbol_entry_t symbol_t2;
  symbol_entry_t symbol_c1;
  symbol_entry_t symbol_d1;

  // Gain and step table
  logic signed [PRODUCT_WIDTH-1:0] product_g1;
  logic [CW_GAIN_SHIFT_WIDTH-1:0] shift_g1;
  logic [CW_SYMBOL_WIDTH-1:0] count_g1;
  logic valid_g1;
  logic signed [SCALED_WIDTH-1:0] scaled;
  logic signed [CW_NCO_WIDTH-1:0] step_value;
  cw_artm_est_steps_t table_q[STEP_TABLE_DEPTH];
  logic [STEP_TABLE_DEPTH-1:0] step_known_q;
  logic [STEP_TABLE_DEPTH-1:0] estimate_known_q;
  logic [TABLE_INDEX_WIDTH-1:0] start_index;
  logic [TABLE_INDEX_WIDTH-1:0] previous_index;
  logic [TABLE_INDEX_WIDTH-1:0] read_index;
  logic estimate_follows;

  // Configuration of the epoch, taken with the first interpolant of its first symbol
  assign pending_estimate = (ctrl_chan_pending_cfg.mode == CW_MODE_ARTM) &&
      ctrl_chan_pending_cfg.artm_acq_enable;
  assign pending_run = pending_estimate || cw_freq_disc_runs(
      ctrl_chan_pending_cfg.mode, ctrl_chan_pending_cfg.freq_disc_enable
  );
  assign pending_disc_cfg = '{
          run: pending_run,
          estimate: pending_estimate,
          mant: ctrl_chan_pending_cfg.freq_disc_mant,
          shift: ctrl_chan_pending_cfg.freq_disc_shift
      };

  assign symbol_start = interp_mf_valid && (interp_mf_interpolant.phase == 2'd0);
  assign epoch_switch = symbol_start &&
      (!configured_q || (interp_mf_interpolant.tag.epoch != epoch_q));
  assign symbol_cfg = epoch_switch ? pending_disc_cfg : active_cfg_q;

  // Restart of the sequencer
  assign pending_restart_key = cw_restart_key(ctrl_chan_pending_cfg);
  assign restart = epoch_switch && configured_q && (pending_restart_key != restart_key_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      configured_q  <= 1'b0;
      epoch_q       <= 1'b0;
      active_cfg_q  <= '0;
      restart_key_q <= '0;
    end else if (epoch_switch) begin
      configured_q  <= 1'b1;
      epoch_q       <= interp_mf_interpolant.tag.epoch;
      active_cfg_q  <= pending_disc_cfg;
      restart_key_q <= pending_restart_key;
    end
  end

  // The flag follows the events on the samples into the interpolator. A symbol's basepoint sample has
  // always passed when its first interpolant arrives, but up to two later changes may have too, so we keep
  // their indices until a basepoint at or past them shows up.
  assign fll_event_run = freq_disc_record.feedback.correction.fll_enable;
  assign fll_change = freq_disc_valid && freq_disc_record.feedback.correction_valid &&
      (fll_event_run != fll_run_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fll_run_q <= 1'b1;
    end else if (fll_change) begin
      fll_run_q <= fll_event_run;
    end
  end

  for (genvar slot = 0; slot < FLAG_CHANGES; slot++) begin : g_change
    assign change_after[slot] = change_valid_q[slot] && $signed(
        CW_INDEX_WIDTH'(change_index_q[slot] - interp_mf_interpolant.tag.sample_index)
    ) > 0;
    assign change_free[slot] = !change_valid_q[slot] || (symbol_start && !change_after[slot]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      change_valid_q <= '0;
      change_index_q <= '0;
    end else begin
      for (int slot = 0; slot < FLAG_CHANGES; slot++) begin
        if (symbol_start && change_valid_q[slot] && !change_after[slot]) begin
          change_valid_q[slot] <= 1'b0;
        end
      end
      if (fll_change) begin
        if (change_free[0]) begin
          change_valid_q[0] <= 1'b1;
          change_index_q[0] <= freq_disc_record.index;
        end else if (change_free[1]) begin
          change_valid_q[1] <= 1'b1;
          change_index_q[1] <= freq_disc_record.index;
        end
      end
    end
  end

  // Every change not yet in effect at the basepoint flips the flag back
  assign run_at_basepoint = fll_run_q ^ (^change_after);
  assign symbol_run = symbol_start ? (symbol_cfg.run && run_at_basepoint) : symbol_run_q;
  assign symbol_estimate = symbol_start ? symbol_cfg.estimate : symbol_estimate_q;
  assign symbol_clear = symbol_start && symbol_run && (!symbol_run_q || restart);
  assign take = interp_mf_valid && symbol_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbol_run_q      <= 1'b0;
      symbol_estimate_q <= 1'b0;
    end else if (symbol_start) begin
      symbol_run_q      <= symbol_run;
      symbol_estimate_q <= symbol_estimate;
    end
  end

  // Boxcar over the interpolant and the last three taken, empty at a clear
  assign boxcar_used  = ESTIMATE_ON_BOXCAR || !symbol_estimate;
  assign boxcar_take  = take && boxcar_used;
  assign boxcar_clear = symbol_clear && boxcar_used;

  always_comb begin
    prefilter_i = PREFILTER_WIDTH'(interp_mf_interpolant.sample.i);
    prefilter_q = PREFILTER_WIDTH'(interp_mf_interpolant.sample.q);
    if (boxcar_used && !symbol_clear) begin
      for (int tap = 0; tap < CW_FREQ_DISC_TAPS - 1; tap++) begin
        prefilter_i = prefilter_i + PREFILTER_WIDTH'(history_q[tap].i);
        prefilter_q = prefilter_q + PREFILTER_WIDTH'(history_q[tap].q);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
    end else if (boxcar_clear) begin
      history_q <= {{(CW_FREQ_DISC_TAPS - 2) {cw_sample_t'('0)}}, interp_mf_interpolant.sample};
    end else if (boxcar_take) begin
      history_q <= {history_q[CW_FREQ_DISC_TAPS-3:0], interp_mf_interpolant.sample};
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      prefilter_i_p1 <= prefilter_i;
      prefilter_q_p1 <= prefilter_q;
      phase_p1       <= interp_mf_interpolant.phase;
      clear_p1       <= symbol_clear;
      estimate_p1    <= symbol_estimate;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
    end else begin
      valid_p1 <= take;
    end
  end

  // Angle
  cw_cordic_vectoring #(
      .INPUT_WIDTH(PREFILTER_WIDTH),
      .GUARD      (CW_FREQ_DISC_GUARD),
      .WORK_WIDTH (CW_FREQ_DISC_CORDIC_WIDTH),
      .ANGLE_WIDTH(ANGLE_WIDTH),
      .ITERATIONS (CW_FREQ_DISC_ITERATIONS),
      .TAG_WIDTH  (TAG_WIDTH),
      .ARCTANGENT (ARCTANGENT)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_p1),
      .in_x     (prefilter_i_p1),
      .in_y     (prefilter_q_p1),
      .in_tag   ({estimate_p1, clear_p1, phase_p1}),
      .out_valid(cordic_valid),
      .out_angle(cordic_angle),
      .out_tag  (cordic_tag)
  );

  assign {cordic_estimate, cordic_clear, cordic_phase} = cordic_tag;
  assign cordic_disc = cordic_valid && !cordic_estimate;
  assign cordic_est = cordic_valid && cordic_estimate;

  // Turn against the same phase one symbol earlier, wrapped, and four times that for SOQPSK. A clear
  // empties the angles with the first interpolant after it, which travels with the clear through the CORDIC.
  assign angle_reference = cordic_clear ? '0 : angle_history_q[cordic_phase];
  assign angle_turn = TURN_WIDTH'(cordic_angle - angle_reference);
  assign turn = angle_turn <<< 2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      angle_history_q <= '0;
    end else if (cordic_valid && cordic_clear) begin
      angle_history_q <= '0;
      angle_history_q[cordic_phase] <= cordic_angle;
    end else if (cordic_valid) begin
      angle_history_q[cordic_phase] <= cordic_angle;
    end
  end

  always_ff @(posedge clk) begin
    if (cordic_disc) begin
      turn_t1      <= turn;
      magnitude_t1 <= turn[TURN_WIDTH-1] ? QUALITY_WIDTH'(-turn) : QUALITY_WIDTH'(turn);
      phase_t1     <= cordic_phase;
      clear_t1     <= cordic_clear;
    end
  end

  assign symbol_done = valid_t1 && (phase_t1 == 2'(PHASES - 1));

  // A clear is seen on phase 0 and acted on at the end of its symbol
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleared_q <= 1'b0;
    end else if (valid_t1 && clear_t1) begin
      cleared_q <= 1'b1;
    end else if (symbol_done) begin
      cleared_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (symbol_done) begin
      clear_t2 <= cleared_q;
    end
  end

  // Symbols since the clear, two at most
  assign filled = (filled_q == 2'(FILL_SYMBOLS)) && !clear_t2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_q <= '0;
    end else if (valid_t2 && clear_t2) begin
      filled_q <= 2'd1;
    end else if (valid_t2 && !filled) begin
      filled_q <= filled_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_t1) begin
      turns_q[phase_t1]      <= turn_t1;
      magnitudes_q[phase_t1] <= magnitude_t1;
    end
  end

  // Quietest phase by its filter before this symbol, the lowest phase on a tie
  assign first_pair_best = (quality_q[1] < quality_q[0]) ? 2'd1 : 2'd0;
  assign second_pair_best = (quality_q[3] < quality_q[2]) ? 2'd3 : 2'd2;
  assign best_phase = (quality_q[second_pair_best] < quality_q[first_pair_best]) ?
      second_pair_best : first_pair_best;

  always_ff @(posedge clk) begin
    if (valid_t2) begin
      chosen_c1 <= filled ? turns_q[best_phase] : '0;
    end
  end

  for (genvar p = 0; p < PHASES; p++) begin : g_quality
    logic signed [QUALITY_SUM_WIDTH-1:0] quality_wide;
    logic signed [QUALITY_SUM_WIDTH-1:0] magnitude_wide;
    logic signed [QUALITY_SUM_WIDTH-1:0] difference;
    logic signed [QUALITY_SUM_WIDTH-1:0] correction;
    logic        [    QUALITY_WIDTH-1:0] updated;

    assign quality_wide = QUALITY_SUM_WIDTH'(quality_q[p]);
    assign magnitude_wide = QUALITY_SUM_WIDTH'(magnitudes_q[p]);
    assign difference = magnitude_wide - quality_wide;
    assign correction = difference >>> CW_FREQ_DISC_QUALITY_SHIFT;
    assign updated = QUALITY_WIDTH'(quality_wide + correction);

    // Cleared with the first symbol after a clear and held through the second
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        quality_q[p] <= '0;
      end else if (valid_t2 && clear_t2) begin
        quality_q[p] <= '0;
      end else if (valid_t2 && filled) begin
        quality_q[p] <= updated;
      end
    end
  end

  // Fold a turn near the wrap back towards 0
  assign chosen_wide = (TURN_WIDTH + 1)'(chosen_c1);

  always_comb begin
    if (chosen_wide > FOLD_LIMIT) begin
      folded = TURN_WIDTH'(HALF_TURN - chosen_wide);
    end else if (chosen_wide < -FOLD_LIMIT) begin
      folded = TURN_WIDTH'(-HALF_TURN - chosen_wide);
    end else begin
      folded = chosen_c1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_c1) begin
      value_d1 <= folded;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_t1 <= 1'b0;
      valid_t2 <= 1'b0;
      valid_c1 <= 1'b0;
      valid_d1 <= 1'b0;
      valid_g1 <= 1'b0;
    end else begin
      valid_t1 <= cordic_disc;
      valid_t2 <= symbol_done;
      valid_c1 <= valid_t2;
      valid_d1 <= valid_c1;
      valid_g1 <= valid_d1;
    end
  end

  // Count and gain of every symbol in flight
  always_ff @(posedge clk) begin
    if (take && symbol_start) begin
      queue_q[queue_write_q] <= '{
          count: interp_mf_interpolant.tag.count,
          mant: symbol_cfg.mant,
          shift: symbol_cfg.shift
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
    end else begin
      if (take && symbol_start) begin
        queue_write_q <= queue_write_q + 1'b1;
      end
      if (symbol_done || estimate_done) begin
        queue_read_q <= queue_read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (symbol_done) begin
      symbol_t2 <= queue_q[queue_read_q];
    end
    if (valid_t2) begin
      symbol_c1 <= symbol_t2;
    end
    if (valid_c1) begin
      symbol_d1 <= symbol_c1;
    end
  end

  // Gain, g(D, mant, shift)
  always_ff @(posedge clk) begin
    if (valid_d1) begin
      product_g1 <= value_d1 * $signed({1'b0, symbol_d1.mant});
      shift_g1   <= symbol_d1.shift;
      count_g1   <= symbol_d1.count;
    end
  end

  assign scaled = (SCALED_WIDTH'(product_g1) <<< 16) >>> shift_g1;
  assign step_value = saturate_step(scaled);

  // Squared turn per phase, e = min(d^2 >> 14, 65535). The multiply has a stage of its own.
  always_ff @(posedge clk) begin
    if (cordic_est) begin
      angle_turn_e1 <= angle_turn;
      phase_e1      <= cordic_phase;
      clear_e1      <= cordic_clear;
    end
  end

  assign estimate_done = valid_e1 && (phase_e1 == 2'(PHASES - 1));

  // The turns of a symbol right after a clear are against nothing, so the symbol before it gets no values
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= 1'b0;
    end else if (valid_e1 && (phase_e1 == 2'd0)) begin
      fresh_q <= clear_e1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_e1) begin
      square_e2 <= angle_turn_e1 * angle_turn_e1;
      phase_e2  <= phase_e1;
    end
    if (estimate_done) begin
      count_e2 <= queue_q[queue_read_q].count - 1'b1;
      keep_e2  <= !fresh_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_e1 <= 1'b0;
      valid_e2 <= 1'b0;
    end else begin
      valid_e1 <= cordic_est;
      valid_e2 <= valid_e1;
    end
  end

  assign energy_wide = ENERGY_WIDTH'(square_e2 >>> CW_ARTM_EST_SQUARE_SHIFT);
  assign energy = (energy_wide > ENERGY_WIDTH'(ENERGY_MAX)) ? ENERGY_MAX : CW_ARTM_EST_WIDTH'(energy_wide);

  always_ff @(posedge clk) begin
    if (valid_e2 && (phase_e2 != 2'(PHASES - 1))) begin
      energies_q[phase_e2] <= energy;
    end
  end

  assign estimate_write  = valid_e2 && (phase_e2 == 2'(PHASES - 1)) && keep_e2;
  assign estimate_record = {energy, energies_q};
  assign estimate_index  = count_e2[TABLE_INDEX_WIDTH-1:0];

  // The loops read an entry several symbols after it is written. A SOQPSK step fills the low half of its
  // entry and the four squared turns of an ARTM symbol the whole entry. The two never write one entry.
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < STEP_TABLE_DEPTH; entry++) begin
      if (valid_g1 && (count_g1[TABLE_INDEX_WIDTH-1:0] == TABLE_INDEX_WIDTH'(entry))) begin
        table_q[entry][1:0] <= step_value;
      end else if (estimate_write && (estimate_index == TABLE_INDEX_WIDTH'(entry))) begin
        table_q[entry][1:0] <= estimate_record[1:0];
      end
      if (estimate_write && (estimate_index == TABLE_INDEX_WIDTH'(entry))) begin
        table_q[entry][3:2] <= estimate_record[3:2];
      end
    end
  end

  // A symbol that did not run the stage reads 0. Its entry is marked on its first interpolant, which loads
  // a bit only while marked entries remain. The estimate of the symbol before is marked there as well
  // unless this symbol completes it.
  assign start_index = interp_mf_interpolant.tag.count[TABLE_INDEX_WIDTH-1:0];
  assign previous_index = start_index - 1'b1;
  assign estimate_follows = symbol_run && symbol_estimate && !symbol_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_known_q <= '0;
    end else begin
      if (symbol_start && !(symbol_run && !symbol_estimate) && step_known_q[start_index]) begin
        step_known_q[start_index] <= 1'b0;
      end
      if (valid_g1) begin
        step_known_q[count_g1[TABLE_INDEX_WIDTH-1:0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      estimate_known_q <= '0;
    end else begin
      if (symbol_start && !estimate_follows && estimate_known_q[previous_index]) begin
        estimate_known_q[previous_index] <= 1'b0;
      end
      if (symbol_start && !(symbol_run && symbol_estimate) && estimate_known_q[start_index]) begin
        estimate_known_q[start_index] <= 1'b0;
      end
      if (estimate_write) begin
        estimate_known_q[estimate_index] <= 1'b1;
      end
    end
  end

  assign read_index = loops_disc_count[TABLE_INDEX_WIDTH-1:0];

  always_ff @(posedge clk) begin
    if (loops_disc_request) begin
      disc_loops_step <= step_known_q[read_index] ? $signed(table_q[read_index][1:0]) : '0;
      disc_loops_est_steps <= estimate_known_q[read_index] ? table_q[read_index] : '0;
    end
  end

  // Only the low bits of the count index the table
  logic unused_count;
  assign unused_count = ^{
          count_g1[CW_SYMBOL_WIDTH-1:TABLE_INDEX_WIDTH],
          count_e2[CW_SYMBOL_WIDTH-1:TABLE_INDEX_WIDTH],
          interp_mf_interpolant.tag.count[CW_SYMBOL_WIDTH-1:TABLE_INDEX_WIDTH],
          loops_disc_count[CW_SYMBOL_WIDTH-1:TABLE_INDEX_WIDTH]
      };

endmodule
