// Radix-4 add-compare-select with a feedback phase kept beside every path metric. One ending state
// enters per cycle, its predecessors are read from one bank of state records and the survivor is
// written to the other. The branch metric returns CW_BRANCH_LATENCY cycles after the lookup, so the
// next pass may start seven cycles after the last state entered, which makes a pass 11 cycles long
// for the 4 states of SOQPSK and PCM/FM and 39 for ARTM. In SOQPSK we lift every predecessor metric
// to the class floor below the best metric of the symbol before, so the class that does not fit the
// signal stays close enough to take over. An ARTM state keeps any 16-bit fine phase, which the lanes
// rotate by and which the winner's fine-phase step moves one cycle after its branch metric. The lanes
// take the phase error of each predecessor on its own decision of the pass before, which we read
// back from the decision bank with its phase. After the last state we hand the best state, its winner,
// its predecessor, that predecessor's previous decision, the ARTM lock distance and the change of the
// best state's fine phase over the pass to the branch-metric unit and the survivor.
module cw_acs
  import cw_pkg::*;
  import cw_trellis_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Only mode, margin_shift and pcmfm_phase_step are taken from the shared record
    /* verilator lint_off UNUSEDSIGNAL */
    input cw_chan_cfg_t ctrl_chan_pending_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic           bm_acs_valid,
    input  logic           bm_acs_slot,
    input  cw_symbol_tag_t bm_acs_tag,
    output logic           acs_bm_start,

    output logic                                         acs_bm_lookup_valid,
    output logic                                         acs_bm_lookup_slot,
    output logic [CW_RADIX-1:0][CW_HYPOTHESIS_WIDTH-1:0] acs_bm_lookup_hypothesis,
    output logic [CW_RADIX-1:0][     CW_PHASE_WIDTH-1:0] acs_bm_lookup_phase,
    output logic                                         acs_bm_lookup_fresh,
    output logic [CW_RADIX-1:0][      CW_LANE_WIDTH-1:0] acs_bm_lookup_previous,
    output logic [CW_RADIX-1:0][     CW_PHASE_WIDTH-1:0] acs_bm_lookup_full_phase,
    input  logic [CW_RADIX-1:0][        CW_BM_WIDTH-1:0] bm_acs_branch,
    input  logic [CW_RADIX-1:0][  CW_PSP_STEP_WIDTH-1:0] bm_acs_step,

    output logic                           acs_bm_decision_valid,
    output logic                           acs_bm_decision_slot,
    output logic [     CW_STATE_WIDTH-1:0] acs_bm_decision_state,
    output logic [      CW_LANE_WIDTH-1:0] acs_bm_decision,
    output logic [CW_HYPOTHESIS_WIDTH-1:0] acs_bm_decision_hypothesis,
    output logic [     CW_PHASE_WIDTH-1:0] acs_bm_decision_phase,
    output logic [     CW_STATE_WIDTH-1:0] acs_bm_decision_predecessor,
    output logic [      CW_LANE_WIDTH-1:0] acs_bm_decision_previous,
    output logic [      CW_LOCK_WIDTH-1:0] acs_bm_decision_distance,
    output logic [  CW_PSP_STEP_WIDTH-1:0] acs_bm_decision_step,

    output logic                                 acs_surv_start_valid,
    output cw_symbol_tag_t                       acs_surv_start_tag,
    input  logic                                 surv_acs_start_ready,
    output logic                                 acs_surv_decision_valid,
    output logic           [ CW_STATE_WIDTH-1:0] acs_surv_decision_state,
    output logic           [  CW_LANE_WIDTH-1:0] acs_surv_decision,
    output logic           [CW_MARGIN_WIDTH-1:0] acs_surv_margin,
    output logic                                 acs_surv_best_valid,
    output logic           [ CW_STATE_WIDTH-1:0] acs_surv_best_state
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned WRITE_DISTANCE = CW_BRANCH_LATENCY + 3;
  localparam int unsigned GAP_WIDTH = $clog2(CW_MAX_STATES + WRITE_DISTANCE);
  localparam int unsigned PAIRS = CW_RADIX * (CW_RADIX - 1) / 2;

  typedef struct packed {
    cw_mode_e                  mode;
    logic                      parity;
    logic                      fresh;
    logic                      slot;
    logic [3:0]                margin_shift;
    logic [CW_PHASE_WIDTH-1:0] phase_step;
  } pass_context_t;

  typedef logic [CW_PM_WIDTH-1:0] metric_t;
  typedef logic [CW_PHASE_WIDTH-1:0] phase_t;
  typedef logic [CW_STATE_WIDTH-1:0] state_t;
  typedef logic [CW_LANE_WIDTH-1:0] lane_t;
  typedef logic [CW_PSP_STEP_WIDTH-1:0] step_t;

  function automatic int unsigned pair_index(int unsigned low, int unsigned high);
    return low * (2 * CW_RADIX - low - 1) / 2 + high - low - 1;
  endfunction

  function automatic logic metric_beats(metric_t a, metric_t b);
    metric_t difference;
    difference = a - b;
    return !difference[CW_PM_WIDTH-1] && (difference != '0);
  endfunction

  // Feedback phase step of a candidate, ARTM takes its new phase from Th instead
  function automatic phase_t candidate_step(cw_mode_e mode, phase_t pcmfm_step, logic state_bit,
                                            lane_t lane);
    phase_t step;
    if (mode == CW_MODE_PCMFM) step = lane[0] ? pcmfm_step : -pcmfm_step;
    else step = phase_step(mode, state_bit, lane);
    return step;
  endfunction

  // Active configuration
  logic                          configured_q;
  logic                          epoch_q;
  cw_mode_e                      mode_q;
  logic          [          3:0] margin_shift_q;
  phase_t                        phase_step_q;
  logic                          adopt;
  cw_mode_e                      start_mode;
  logic          [          3:0] start_margin_shift;
  phase_t                        start_phase_step;

  // Pass control
  logic                          pass_start;
  logic                          pass_q;
  logic                          started_q;
  logic          [GAP_WIDTH-1:0] gap_q;
  pass_context_t                 context_q          [BANKS];

  // Index stage
  logic                          index_valid_q;
  logic                          index_pass_q;
  state_t                        index_state_q;
  cw_mode_e                      index_mode;
  logic                          index_parity;
  logic                          index_last;

  // Stage registers
  logic valid_s1, valid_s2, valid_s3, valid_s4, valid_s5, valid_s6, valid_s7, valid_s8, valid_s9;
  logic pass_s1, pass_s2, pass_s3, pass_s4, pass_s5, pass_s6, pass_s7, pass_s8, pass_s9;
  logic last_s1, last_s2, last_s3, last_s4, last_s5, last_s6, last_s7, last_s8, last_s9;
  state_t state_s1, state_s2, state_s3, state_s4, state_s5, state_s6, state_s7, state_s8, state_s9;
  logic [CW_RADIX-1:0]
      lane_valid_s1,
      lane_valid_s2,
      lane_valid_s3,
      lane_valid_s4,
      lane_valid_s5,
      lane_valid_s6,
      lane_valid_s7,
      lane_valid_s8;
  state_t [CW_RADIX-1:0] predecessor_s1, predecessor_s2, predecessor_s3, predecessor_s4;
  logic [CW_RADIX-1:0][CW_HYPOTHESIS_WIDTH-1:0] hypothesis_s1, hypothesis_s2;
  phase_t [CW_RADIX-1:0] step_s1, step_s2;
  step_t [CW_RADIX-1:0] fine_step_s7;
  phase_t new_phase_s9;
  phase_t [CW_RADIX-1:0] phase_record;
  phase_t [CW_RADIX-1:0] phase_s2;
  lane_t [CW_RADIX-1:0] previous_s2;
  phase_t [CW_RADIX-1:0] full_phase_s2;
  phase_t [CW_RADIX-1:0]
      new_phase_s3, new_phase_s4, new_phase_s5, new_phase_s6, new_phase_s7, new_phase_s8;
  metric_t [CW_RADIX-1:0] metric_s5, metric_s6;
  metric_t [CW_RADIX-1:0] candidate_s7, candidate_s8;
  logic [PAIRS-1:0] above_s8, below_s8;
  metric_t metric_s9, runner_metric_s9;
  lane_t decision_s9;

  // State records. The decisions are kept for the ARTM phase errors and loop input only.
  metric_t metric_bank_q[BANKS][CW_MAX_STATES];
  phase_t phase_bank_q[BANKS][CW_MAX_STATES];
  lane_t decision_bank_q[BANKS][CW_MAX_STATES];

  // Select
  logic [CW_RADIX-1:0][CW_RADIX-1:0] beats;
  logic [CW_RADIX-1:0] winner_onehot, runner_onehot;
  lane_t winner, runner;

  // Margin and best state
  metric_t margin_difference;
  metric_t margin_shifted;
  logic [CW_LOCK_WIDTH-1:0] margin_clamped;
  logic best_replace;
  metric_t best_metric_q;
  state_t scan_predecessor;

  // Fine phase of the best state, this pass and the one before
  phase_t best_phase_q;
  phase_t previous_best_phase_q;
  // The change is wrapped to the step width
  /* verilator lint_off UNUSEDSIGNAL */
  phase_t best_change;
  /* verilator lint_on UNUSEDSIGNAL */

  // Class floor
  metric_t floor_q;
  logic floor_enable_s5;
  metric_t [CW_RADIX-1:0] floor_difference_s5;

  // Configuration taken with the first symbol of every epoch
  assign adopt = !configured_q || (bm_acs_tag.epoch != epoch_q);
  assign start_mode = adopt ? ctrl_chan_pending_cfg.mode : mode_q;
  assign start_margin_shift = adopt ? ctrl_chan_pending_cfg.margin_shift : margin_shift_q;
  assign start_phase_step = adopt ? ctrl_chan_pending_cfg.pcmfm_phase_step : phase_step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      configured_q   <= 1'b0;
      epoch_q        <= 1'b0;
      mode_q         <= CW_MODE_SOQPSK_MIL;
      margin_shift_q <= '0;
      phase_step_q   <= '0;
    end else if (pass_start && adopt) begin
      configured_q   <= 1'b1;
      epoch_q        <= bm_acs_tag.epoch;
      mode_q         <= ctrl_chan_pending_cfg.mode;
      margin_shift_q <= ctrl_chan_pending_cfg.margin_shift;
      phase_step_q   <= ctrl_chan_pending_cfg.pcmfm_phase_step;
    end
  end

  // Pass start
  assign acs_surv_start_valid = bm_acs_valid && (gap_q == '0);
  assign acs_surv_start_tag = bm_acs_tag;
  assign pass_start = acs_surv_start_valid && surv_acs_start_ready;
  assign acs_bm_start = pass_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_q    <= 1'b0;
      started_q <= 1'b0;
      gap_q     <= '0;
    end else if (pass_start) begin
      pass_q    <= !pass_q;
      started_q <= 1'b1;
      gap_q     <= GAP_WIDTH'(last_state(start_mode)) + GAP_WIDTH'(WRITE_DISTANCE);
    end else if (gap_q != '0) begin
      gap_q <= gap_q - 1'b1;
    end
  end

  // The first pass after reset always starts fresh, so stale bank contents are never read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        context_q[bank] <= '0;
      end
    end else if (pass_start) begin
      context_q[pass_q] <= '{
          mode: start_mode,
          parity: bm_acs_tag.parity,
          fresh: bm_acs_tag.flush || !started_q,
          slot: bm_acs_slot,
          margin_shift: start_margin_shift,
          phase_step: (start_mode == CW_MODE_PCMFM) ? start_phase_step : '0
      };
    end
  end

  // Ending state counter
  assign index_mode   = context_q[index_pass_q].mode;
  assign index_parity = context_q[index_pass_q].parity;
  assign index_last   = index_state_q == last_state(index_mode);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_valid_q <= 1'b0;
      index_pass_q  <= 1'b0;
      index_state_q <= '0;
    end else if (pass_start) begin
      index_valid_q <= 1'b1;
      index_pass_q  <= pass_q;
      index_state_q <= '0;
    end else if (index_valid_q) begin
      index_valid_q <= !index_last;
      index_state_q <= index_state_q + 1'b1;
    end
  end

  // Stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
      valid_s7 <= 1'b0;
      valid_s8 <= 1'b0;
      valid_s9 <= 1'b0;
    end else begin
      valid_s1 <= index_valid_q;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
      valid_s7 <= valid_s6;
      valid_s8 <= valid_s7;
      valid_s9 <= valid_s8;
    end
  end

  // Connectivity
  always_ff @(posedge clk) begin
    if (index_valid_q) begin
      pass_s1  <= index_pass_q;
      last_s1  <= index_last;
      state_s1 <= index_state_q;
      for (int unsigned lane = 0; lane < CW_RADIX; lane++) begin
        lane_valid_s1[lane] <= lane_valid(index_mode, lane_t'(lane));
        predecessor_s1[lane] <= predecessor(index_mode, index_parity, index_state_q, lane_t'(lane));
        hypothesis_s1[lane] <= hypothesis(index_mode, index_state_q, lane_t'(lane));
        step_s1[lane] <= candidate_step(
            index_mode, context_q[index_pass_q].phase_step, index_state_q[0], lane_t'(lane)
        );
      end
    end
  end

  // Predecessor phase and decision read. ARTM looks up with the rotation angle A_c, every other mode
  // with the phase record itself. ARTM also sends each predecessor's full phase and its decision of the
  // pass before for its phase error.
  always_comb begin
    for (int unsigned lane = 0; lane < CW_RADIX; lane++) begin
      phase_record[lane] = context_q[pass_s1].fresh ?
          start_phase(context_q[pass_s1].mode, predecessor_s1[lane]) :
          phase_bank_q[pass_s1][predecessor_s1[lane]];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      pass_s2       <= pass_s1;
      last_s2       <= last_s1;
      state_s2      <= state_s1;
      lane_valid_s2 <= lane_valid_s1;
    end
    for (int unsigned lane = 0; lane < CW_RADIX; lane++) begin
      if (valid_s1 && lane_valid_s1[lane]) begin
        predecessor_s2[lane] <= predecessor_s1[lane];
        hypothesis_s2[lane]  <= hypothesis_s1[lane];
        step_s2[lane]        <= step_s1[lane];
        if (context_q[pass_s1].mode == CW_MODE_ARTM) begin
          phase_s2[lane] <= artm_angle(
              context_q[pass_s1].parity,
              predecessor_s1[lane][CW_STATE_WIDTH-1-:3],
              phase_record[lane],
              lane_t'(lane)
          );
        end else begin
          phase_s2[lane] <= phase_record[lane];
        end
      end
      if (valid_s1 && lane_valid_s1[lane] && (context_q[pass_s1].mode == CW_MODE_ARTM)) begin
        previous_s2[lane] <= context_q[pass_s1].fresh ? '0
            : decision_bank_q[pass_s1][predecessor_s1[lane]];
        full_phase_s2[lane] <= {
          phase_record[lane][CW_PHASE_WIDTH-1:CW_ARTM_PHASE_SHIFT] +
              CW_ARTM_FULL_WIDTH'(predecessor_s1[lane][CW_STATE_WIDTH-1-:3]),
          phase_record[lane][CW_ARTM_PHASE_SHIFT-1:0]
        };
      end
    end
  end

  // Branch metric lookup
  assign acs_bm_lookup_valid = valid_s2;
  assign acs_bm_lookup_slot = context_q[pass_s2].slot;
  assign acs_bm_lookup_hypothesis = hypothesis_s2;
  assign acs_bm_lookup_phase = phase_s2;
  assign acs_bm_lookup_fresh = context_q[pass_s2].fresh;
  assign acs_bm_lookup_previous = previous_s2;
  assign acs_bm_lookup_full_phase = full_phase_s2;

  // New phase of every candidate before its fine-phase step, for ARTM A_c - 2^12 phi
  always_ff @(posedge clk) begin
    if (valid_s2) begin
      pass_s3       <= pass_s2;
      last_s3       <= last_s2;
      state_s3      <= state_s2;
      lane_valid_s3 <= lane_valid_s2;
    end
    for (int unsigned lane = 0; lane < CW_RADIX; lane++) begin
      if (valid_s2 && lane_valid_s2[lane]) begin
        predecessor_s3[lane] <= predecessor_s2[lane];
        if (context_q[pass_s2].mode == CW_MODE_ARTM) begin
          new_phase_s3[lane] <= {
            phase_s2[lane][CW_PHASE_WIDTH-1:CW_ARTM_PHASE_SHIFT] -
                CW_ARTM_FULL_WIDTH'(state_s2[CW_STATE_WIDTH-1-:3]),
            phase_s2[lane][CW_ARTM_PHASE_SHIFT-1:0]
          };
        end else begin
          new_phase_s3[lane] <= phase_s2[lane] + step_s2[lane];
        end
      end
    end
  end

  // Wait for the branch metric
  always_ff @(posedge clk) begin
    if (valid_s3) begin
      pass_s4       <= pass_s3;
      last_s4       <= last_s3;
      state_s4      <= state_s3;
      lane_valid_s4 <= lane_valid_s3;
    end
    for (int unsigned lane = 0; lane < CW_RADIX; lane++) begin
      if (valid_s3 && lane_valid_s3[lane]) begin
        predecessor_s4[lane] <= predecessor_s3[lane];
        new_phase_s4[lane]   <= new_phase_s3[lane];
      end
    end
  end

  // Predecessor metric read. The metric is read after the lookup to save carrying it, which is safe
  // because the bank is written again only by the pass after next.
  always_ff @(posedge clk) begin
    if (valid_s4) begin
      pass_s5       <= pass_s4;
      last_s5       <= last_s4;
      state_s5      <= state_s4;
      lane_valid_s5 <= lane_valid_s4;
    end
    for (int unsigned lane = 0; lane < CW_RADIX; lane++) begin
      if (valid_s4 && lane_valid_s4[lane]) begin
        new_phase_s5[lane] <= new_phase_s4[lane];
        metric_s5[lane] <= context_q[pass_s4].fresh ? '0
            : metric_bank_q[pass_s4][predecessor_s4[lane]];
      end
    end
  end

  // F = lambda_best - CW_CLASS_FLOOR is loaded the cycle after the scan, two cycles before the next
  // pass can reach s5. A fresh trellis reads every metric as 0, which is never below its own floor,
  // so it skips the compare rather than use the stale F of the trellis before.
  always_ff @(posedge clk) begin
    if (acs_bm_decision_valid && is_soqpsk(context_q[pass_s9].mode)) begin
      floor_q <= best_metric_q - CW_PM_WIDTH'(CW_CLASS_FLOOR);
    end
  end

  assign floor_enable_s5 = is_soqpsk(context_q[pass_s5].mode) && !context_q[pass_s5].fresh;

  always_comb begin
    for (int unsigned lane = 0; lane < CW_RADIX; lane++) begin
      floor_difference_s5[lane] = metric_s5[lane] - floor_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      pass_s6       <= pass_s5;
      last_s6       <= last_s5;
      state_s6      <= state_s5;
      lane_valid_s6 <= lane_valid_s5;
    end
    for (int unsigned lane = 0; lane < CW_RADIX; lane++) begin
      if (valid_s5 && lane_valid_s5[lane]) begin
        new_phase_s6[lane] <= new_phase_s5[lane];
        metric_s6[lane] <= (floor_enable_s5 && floor_difference_s5[lane][CW_PM_WIDTH-1]) ? floor_q
            : metric_s5[lane];
      end
    end
  end

  // Add
  always_ff @(posedge clk) begin
    if (valid_s6) begin
      pass_s7       <= pass_s6;
      last_s7       <= last_s6;
      state_s7      <= state_s6;
      lane_valid_s7 <= lane_valid_s6;
    end
    for (int unsigned lane = 0; lane < CW_RADIX; lane++) begin
      if (valid_s6 && lane_valid_s6[lane]) begin
        new_phase_s7[lane] <= new_phase_s6[lane];
        candidate_s7[lane] <= metric_s6[lane] + $unsigned(
            CW_PM_WIDTH'($signed(bm_acs_branch[lane]))
        );
      end
    end
  end

  // Fine-phase steps, one cycle after the branch metrics. Only ARTM has them.
  always_comb begin
    for (int unsigned lane = 0; lane < CW_RADIX; lane++) begin
      fine_step_s7[lane] = (context_q[pass_s7].mode == CW_MODE_ARTM) ? bm_acs_step[lane] : '0;
    end
  end

  // Compare, every pair, and the fine-phase step
  always_ff @(posedge clk) begin
    if (valid_s7) begin
      pass_s8       <= pass_s7;
      last_s8       <= last_s7;
      state_s8      <= state_s7;
      lane_valid_s8 <= lane_valid_s7;
      for (int unsigned low = 0; low < CW_RADIX; low++) begin
        for (int unsigned high = low + 1; high < CW_RADIX; high++) begin
          above_s8[pair_index(low, high)] <= metric_beats(candidate_s7[low], candidate_s7[high]);
          below_s8[pair_index(low, high)] <= metric_beats(candidate_s7[high], candidate_s7[low]);
        end
      end
    end
    for (int unsigned lane = 0; lane < CW_RADIX; lane++) begin
      if (valid_s7 && lane_valid_s7[lane]) begin
        new_phase_s8[lane] <= new_phase_s7[lane] + phase_t'($signed(fine_step_s7[lane]));
        candidate_s8[lane] <= candidate_s7[lane];
      end
    end
  end

  // Select, ties to the lower lane
  always_comb begin
    beats = '0;
    for (int unsigned low = 0; low < CW_RADIX; low++) begin
      for (int unsigned high = low + 1; high < CW_RADIX; high++) begin
        beats[low][high] = above_s8[pair_index(low, high)];
        beats[high][low] = below_s8[pair_index(low, high)];
      end
    end

    for (int unsigned lane = 0; lane < CW_RADIX; lane++) begin
      winner_onehot[lane] = lane_valid_s8[lane];
      for (int unsigned other = 0; other < CW_RADIX; other++) begin
        if (other != lane && lane_valid_s8[other]) begin
          if (other < lane) begin
            winner_onehot[lane] &= beats[lane][other];
          end else begin
            winner_onehot[lane] &= !beats[other][lane];
          end
        end
      end
    end

    for (int unsigned lane = 0; lane < CW_RADIX; lane++) begin
      runner_onehot[lane] = lane_valid_s8[lane] && !winner_onehot[lane];
      for (int unsigned other = 0; other < CW_RADIX; other++) begin
        if (other != lane && lane_valid_s8[other] && !winner_onehot[other]) begin
          if (other < lane) begin
            runner_onehot[lane] &= beats[lane][other];
          end else begin
            runner_onehot[lane] &= !beats[other][lane];
          end
        end
      end
    end

    winner = '0;
    for (int lane = CW_RADIX - 1; lane >= 0; lane--) begin
      if (winner_onehot[lane]) winner = lane_t'(unsigned'(lane));
    end
    runner = winner;
    for (int lane = CW_RADIX - 1; lane >= 0; lane--) begin
      if (runner_onehot[lane]) runner = lane_t'(unsigned'(lane));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s8) begin
      metric_bank_q[!pass_s8][state_s8] <= candidate_s8[winner];
      phase_bank_q[!pass_s8][state_s8]  <= new_phase_s8[winner];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s8 && (context_q[pass_s8].mode == CW_MODE_ARTM)) begin
      decision_bank_q[!pass_s8][state_s8] <= winner;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s8) begin
      pass_s9          <= pass_s8;
      last_s9          <= last_s8;
      state_s9         <= state_s8;
      metric_s9        <= candidate_s8[winner];
      runner_metric_s9 <= candidate_s8[runner];
      decision_s9      <= winner;
    end
    if (valid_s8 && (context_q[pass_s8].mode == CW_MODE_ARTM)) begin
      new_phase_s9 <= new_phase_s8[winner];
    end
  end

  // Margin
  assign margin_difference = metric_s9 - runner_metric_s9;
  assign margin_shifted = margin_difference >> context_q[pass_s9].margin_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acs_surv_decision_valid <= 1'b0;
      acs_surv_best_valid     <= 1'b0;
      acs_bm_decision_valid   <= 1'b0;
    end else begin
      acs_surv_decision_valid <= valid_s9;
      acs_surv_best_valid     <= valid_s9 && last_s9;
      acs_bm_decision_valid   <= valid_s9 && last_s9;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s9) begin
      acs_surv_decision_state <= state_s9;
      acs_surv_decision       <= decision_s9;
      acs_surv_margin         <= (margin_shifted >= CW_PM_WIDTH'(15)) ? 4'd15 : margin_shifted[3:0];
    end
  end

  // ARTM lock distance, taken before the margin shift
  assign margin_clamped = (margin_difference[CW_PM_WIDTH-1:CW_LOCK_WIDTH] != '0) ? '1
      : margin_difference[CW_LOCK_WIDTH-1:0];

  // Best state scan. The predecessor's phase record and previous decision are read back from the
  // bank this pass reads, which only the pass after next overwrites.
  assign best_replace = (state_s9 == '0) || metric_beats(metric_s9, best_metric_q);
  assign scan_predecessor = predecessor(
      context_q[pass_s9].mode, context_q[pass_s9].parity, state_s9, decision_s9
  );

  always_ff @(posedge clk) begin
    if (valid_s9 && best_replace) begin
      best_metric_q <= metric_s9;
      acs_bm_decision_state <= state_s9;
      acs_bm_decision <= decision_s9;
      acs_bm_decision_hypothesis <= hypothesis(context_q[pass_s9].mode, state_s9, decision_s9);
      acs_bm_decision_predecessor <= scan_predecessor;
      acs_bm_decision_phase <= context_q[pass_s9].fresh ? start_phase(
          context_q[pass_s9].mode, scan_predecessor
      ) : phase_bank_q[pass_s9][scan_predecessor];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s9 && best_replace && (context_q[pass_s9].mode == CW_MODE_ARTM)) begin
      acs_bm_decision_previous <= context_q[pass_s9].fresh ? '0
          : decision_bank_q[pass_s9][scan_predecessor];
      acs_bm_decision_distance <= margin_clamped;
      best_phase_q <= new_phase_s9;
    end
  end

  // Fine-phase change of the best state, read by the loop input with the decision. The phase of the
  // best state before is kept across passes and is not read after a fresh start.
  always_ff @(posedge clk) begin
    if (acs_bm_decision_valid && (context_q[pass_s9].mode == CW_MODE_ARTM)) begin
      previous_best_phase_q <= best_phase_q;
    end
  end

  assign best_change = best_phase_q - previous_best_phase_q;
  assign acs_bm_decision_step = ((context_q[pass_s9].mode == CW_MODE_ARTM) &&
      !context_q[pass_s9].fresh) ? best_change[CW_PSP_STEP_WIDTH-1:0] : '0;

  always_ff @(posedge clk) begin
    if (valid_s9 && last_s9) begin
      acs_bm_decision_slot <= context_q[pass_s9].slot;
    end
  end

  assign acs_surv_best_state = acs_bm_decision_state;

endmodule
