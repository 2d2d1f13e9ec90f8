// Checker for cw_acq_seq
module cw_acq_seq_checker
  import cw_pkg::*;
#(
    parameter int unsigned FILTER_WIDTH = 21,
    parameter int unsigned SLOPE_WIDTH  = 38
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             loops_seq_valid,
    input logic                             symbol_s1_q,
    input logic                             symbol_s2_q,
    input logic                             symbol_s3_q,
    input logic                             decide,
    input logic                             decided_q,
    input logic                             over_limit,
    input logic                             seq_loops_timing_clear,
    input logic                             window_end_s2_q,
    input logic          [             5:0] ebn0_stages,
    input cw_seq_state_e                    state_q,
    input cw_seq_state_e                    state_next,
    input logic          [            15:0] dwell_q,
    input logic          [            15:0] freq_aid_dwell,
    input logic          [            15:0] phase_dwell,
    input cw_mode_e                         mode,
    input logic                             lock_on,
    input logic                             parity_flip,
    input logic signed   [FILTER_WIDTH-1:0] filter_i_q,
    input logic signed   [FILTER_WIDTH-1:0] filter_q_q,
    input logic                             seq_loops_flush,
    input logic                             seq_ctrl_lock_loss,
    input logic                             seq_ctrl_reacquire,
    input logic                             seq_loops_parity_flip,
    input logic                             artm,
    input logic                             retry_q,
    input logic                             seq_surv_valid,
    input logic                             seq_surv_locked,
    input logic                             loops_seq_phase_valid,
    input logic                             slope_on,
    input logic                             slope_ok,
    input logic                             slope_ok_q,
    input logic signed   [ SLOPE_WIDTH-1:0] slope_sum_q,
    input logic          [             5:0] slope_count_q,
    input logic                             psp,
    input logic          [             1:0] cell_q,
    input logic          [             1:0] cell_next,
    input logic                             cell_enter,
    input logic                             passed_q,
    input logic                             passed_set,
    input logic                             cell_pass,
    input logic          [            15:0] cell_dwell,
    input logic                             psp_slope_ok,
    input logic                             psp_slope_ok_q,
    input logic                             psp_geared_q,
    input logic                             reacquire,
    input logic          [             1:0] seq_loops_slip,
    input logic                             seq_loops_psp_on,
    input logic          [             4:0] seq_loops_psp_rate,
    input logic                             seq_loops_psp,
    input logic                             seq_loops_state_valid,
    input logic                             seq_loops_timing_hold,
    input logic                             seq_loops_aid,
    input logic                             loops_seq_est_valid,
    input logic                             est_on_s2_q,
    input logic                             est_busy,
    input logic          [             1:0] cell_status
);

  logic armed;
  logic checks_on;

  cw_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  assign checks_on = rst_n & armed;

  localparam logic signed [FILTER_WIDTH-1:0] FILTER_MAX = FILTER_WIDTH'(1 << (CW_CORR_WIDTH - 1));
  localparam logic signed [FILTER_WIDTH-1:0] DISTANCE_MAX = FILTER_WIDTH'((1 << CW_LOCK_WIDTH) - 1);

  // Symbol taken and not yet decided
  logic awaiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awaiting_q <= 1'b0;
    end else if (loops_seq_valid) begin
      awaiting_q <= 1'b1;
    end else if (decide) begin
      awaiting_q <= 1'b0;
    end
  end

  logic busy;
  assign busy = symbol_s1_q | symbol_s2_q | symbol_s3_q | awaiting_q | decided_q;

  SymbolOnlyWhenIdle :
  assert property (@(posedge clk) disable iff (!checks_on) loops_seq_valid |-> !busy);

  // The transition needs the lock metric of the symbol
  DecideAfterMetric :
  assert property (@(posedge clk) disable iff (!checks_on)
    decide |-> awaiting_q && !symbol_s1_q && !symbol_s2_q && !symbol_s3_q);

  LimitLoss :
  assert property (@(posedge clk) disable iff (!checks_on)
    decide && over_limit && state_q inside {CW_SEQ_TRACK, CW_SEQ_LOCKED} |->
      state_next == CW_SEQ_FREQ_ACQ);

  TimingClearOnEntry :
  assert property (@(posedge clk) disable iff (!checks_on)
    decided_q |-> seq_loops_timing_clear == (seq_ctrl_lock_loss || seq_ctrl_reacquire));

  StateLegal :
  assert property (@(posedge clk) disable iff (!checks_on)
    state_q inside {CW_SEQ_FREQ_ACQ, CW_SEQ_PHASE_ACQ, CW_SEQ_TRACK, CW_SEQ_LOCKED});

  // Lock filters average magnitudes, so they stay between 0 and 2^19, or 2^20 - 1 for the ARTM distance
  LockFilterRange :
  assert property (@(posedge clk) disable iff (!checks_on)
    filter_i_q >= 0 && filter_i_q <= (artm ? DISTANCE_MAX : FILTER_MAX) &&
      filter_q_q >= 0 && filter_q_q <= FILTER_MAX);

  // TRACK waits for the frequency aid
  TrackAfterAid :
  assert property (@(posedge clk) disable iff (!checks_on)
    decide && !psp && state_q == CW_SEQ_PHASE_ACQ && state_next == CW_SEQ_TRACK |->
      dwell_q >= freq_aid_dwell);

  // Flush causes
  OneFlushCause :
  assert property (@(posedge clk) disable iff (!checks_on) $onehot0(
      {seq_ctrl_lock_loss, seq_ctrl_reacquire, seq_loops_parity_flip}
  ));

  LossEntersFreqAcq :
  assert property (@(posedge clk) disable iff (!checks_on)
    seq_ctrl_lock_loss |-> state_q == CW_SEQ_FREQ_ACQ &&
      $past(
      state_q
  ) inside {CW_SEQ_TRACK, CW_SEQ_LOCKED});

  ReacquireEntersFreqAcq :
  assert property (@(posedge clk) disable iff (!checks_on)
    seq_ctrl_reacquire |-> state_q == CW_SEQ_FREQ_ACQ && $past(
      state_q
  ) == CW_SEQ_PHASE_ACQ);

  // Flush causes of the symbol just decided
  logic cell_entered_q;
  logic retry_flip;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_entered_q <= 1'b0;
      retry_flip     <= 1'b0;
    end else begin
      cell_entered_q <= decide & cell_enter;
      retry_flip     <= decide & parity_flip;
    end
  end

  FlushHasCause :
  assert property (@(posedge clk) disable iff (!checks_on)
    decided_q && seq_loops_flush |->
      seq_ctrl_lock_loss || seq_ctrl_reacquire || retry_flip || cell_entered_q);

  FlipHasCause :
  assert property (@(posedge clk) disable iff (!checks_on)
    seq_loops_parity_flip |-> retry_flip || cell_entered_q);

  // Locked flags, one per symbol
  LockedFlagPerSymbol :
  assert property (@(posedge clk) disable iff (!checks_on) seq_surv_valid == symbol_s1_q);

  LockedFlagKnown :
  assert property (@(posedge clk) disable iff (!checks_on) seq_surv_valid |-> !$isunknown(
      seq_surv_locked
  ));

  // One parity retry per acquisition, in ARTM only, staying in PHASE_ACQ
  ParityFlipInArtmPhaseAcq :
  assert property (@(posedge clk) disable iff (!checks_on)
    retry_flip |-> artm && state_q == CW_SEQ_PHASE_ACQ && $past(
      state_q
  ) == CW_SEQ_PHASE_ACQ && dwell_q == '0);

  ParityFlipOnce :
  assert property (@(posedge clk) disable iff (!checks_on) retry_flip |-> retry_q && !$past(
      retry_q
  ));

  RetryOnlyInPhaseAcq :
  assert property (@(posedge clk) disable iff (!checks_on) retry_q |-> state_q == CW_SEQ_PHASE_ACQ);

  // The ARTM acquisition never retries the parity
  NoRetryInPsp :
  assert property (@(posedge clk) disable iff (!checks_on) psp |-> !retry_q && !retry_flip);

  // Slope window: the step of a PHASE_ACQ symbol is in before its transition
  localparam logic signed [SLOPE_WIDTH-1:0] SLOPE_SUM_MAX = SLOPE_WIDTH'(
      ((1 << CW_PHASE_SLOPE_LOG2) - 1) * (64'(1) << (CW_NCO_WIDTH - 1)));
  logic step_given_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_given_q <= 1'b0;
    end else if (loops_seq_valid) begin
      step_given_q <= 1'b0;
    end else if (loops_seq_phase_valid) begin
      step_given_q <= 1'b1;
    end
  end

  SlopeStepBeforeDecision :
  assert property (@(posedge clk) disable iff (!checks_on)
    decide && state_q == CW_SEQ_PHASE_ACQ |-> step_given_q);

  SlopeClearOnEntry :
  assert property (@(posedge clk) disable iff (!checks_on)
    decide && state_q != CW_SEQ_PHASE_ACQ && state_next == CW_SEQ_PHASE_ACQ |=>
      slope_sum_q == '0 && !slope_ok_q);

  SlopeClearOnParityFlip :
  assert property (@(posedge clk) disable iff (!checks_on)
    seq_loops_parity_flip |-> slope_sum_q == '0 && !slope_ok_q);

  TrackAfterSlope :
  assert property (@(posedge clk) disable iff (!checks_on)
    decide && !psp && state_q == CW_SEQ_PHASE_ACQ && state_next == CW_SEQ_TRACK |->
      !slope_on || slope_ok);

  // No window runs while the aid and its integrator events are in flight
  logic [16:0] aid_landed;
  assign aid_landed = 17'(freq_aid_dwell) + 17'(cw_loop_delay(mode));

  SlopeHeldDuringAid :
  assert property (@(posedge clk) disable iff (!checks_on)
    decide && state_q == CW_SEQ_PHASE_ACQ && 17'(dwell_q) < aid_landed |-> !slope_ok);

  SlopeClearDuringAid :
  assert property (@(posedge clk) disable iff (!checks_on)
    decide && state_q == CW_SEQ_PHASE_ACQ && 17'(dwell_q) < aid_landed |=>
      slope_sum_q == '0 && slope_count_q == '0 && !slope_ok_q);

  // Sw holds the steps the window count says
  SlopeEmptyWindow :
  assert property (@(posedge clk) disable iff (!checks_on) slope_count_q == '0 |-> slope_sum_q == '0);

  // A held lock keeps PHASE_ACQ for two more windows before a flip or a reacquisition
  DwellRowsWaitForLock :
  assert property (@(posedge clk) disable iff (!checks_on)
    decide && !psp && state_q == CW_SEQ_PHASE_ACQ && (parity_flip || state_next == CW_SEQ_FREQ_ACQ) |->
      17'(dwell_q) + 17'd1 >= 17'(phase_dwell) + (lock_on ? 17'd128 : 17'd0));

  // Sw holds at most 63 steps
  SlopeSumRange :
  assert property (@(posedge clk) disable iff (!checks_on)
    slope_sum_q <= SLOPE_SUM_MAX && slope_sum_q >= -SLOPE_SUM_MAX);

  // Cells of the ARTM acquisition
  logic [16:0] since_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_entry_q <= '0;
    end else if (decide) begin
      since_entry_q <= cell_enter ? '0 : since_entry_q + 17'(since_entry_q != '1);
    end
  end

  CellOnlyInPspPhaseAcq :
  assert property (@(posedge clk) disable iff (!checks_on)
    cell_q != '0 || passed_q |-> psp && state_q == CW_SEQ_PHASE_ACQ);

  CellStatusOnlyInPsp :
  assert property (@(posedge clk) disable iff (!checks_on)
    symbol_s1_q |=> cell_status == ((psp && state_q == CW_SEQ_PHASE_ACQ) ? cell_q : 2'd0));

  // A cell passes on its threshold at any time, and fails only after cell_dwell symbols of its own
  PassOnThreshold :
  assert property (@(posedge clk) disable iff (!checks_on)
    decide && passed_set |-> !passed_q && cell_pass);

  FailAfterCellDwell :
  assert property (@(posedge clk) disable iff (!checks_on)
    decide && psp && state_q == CW_SEQ_PHASE_ACQ && !passed_q && (cell_enter || reacquire) |->
      !cell_pass && since_entry_q + 17'd1 >= 17'(cell_dwell));

  CellEntryOrder :
  assert property (@(posedge clk) disable iff (!checks_on)
    decide && cell_enter |-> psp && (state_q == CW_SEQ_FREQ_ACQ ?
      cell_next == 2'd0 : state_q == CW_SEQ_PHASE_ACQ && !passed_q && cell_next == cell_q + 2'd1));

  // TRACK needs a passing window in the slow gear, after one in the fast gear
  PspTrackAfterPass :
  assert property (@(posedge clk) disable iff (!checks_on)
    decide && psp && state_q == CW_SEQ_PHASE_ACQ && state_next == CW_SEQ_TRACK |->
      passed_q && lock_on && psp_slope_ok);

  SlowGearBeforeSlope :
  assert property (@(posedge clk) disable iff (!checks_on) psp_slope_ok_q |-> psp_geared_q);

  GearOnlyInPassedCell :
  assert property (@(posedge clk) disable iff (!checks_on)
    psp_geared_q |-> psp && state_q == CW_SEQ_PHASE_ACQ && passed_q);

  PspReacquire :
  assert property (@(posedge clk) disable iff (!checks_on)
    decide && psp && state_q == CW_SEQ_PHASE_ACQ && reacquire |->
      passed_q ? 17'(dwell_q) + 17'd1 >= 17'(phase_dwell) + (lock_on ? 17'd512 : 17'd0) :
      cell_q == 2'd3 && 17'(dwell_q) + 17'd1 >= 17'(cell_dwell));

  // A slip always rides on a flush
  SlipWithFlush :
  assert property (@(posedge clk) disable iff (!checks_on)
    decided_q && seq_loops_slip != '0 |-> seq_loops_flush && cell_entered_q);

  // The gear turns the fine phases only in PHASE_ACQ of the ARTM acquisition
  GearOnlyInPspPhaseAcq :
  assert property (@(posedge clk) disable iff (!checks_on)
    decided_q |-> seq_loops_psp_on == (psp && state_q == CW_SEQ_PHASE_ACQ) &&
      (seq_loops_psp_on || seq_loops_psp_rate == '0));

  // The timing loop stands still in FREQ_ACQ and in a cell that has not passed, and the aid never runs
  TimingHeldUntilPassed :
  assert property (@(posedge clk) disable iff (!checks_on)
    seq_loops_state_valid |-> seq_loops_timing_hold == (psp && (state_q == CW_SEQ_FREQ_ACQ ||
      (state_q == CW_SEQ_PHASE_ACQ && !passed_q))));

  PspLoopFlags :
  assert property (@(posedge clk) disable iff (!checks_on)
    seq_loops_state_valid |-> seq_loops_psp == (psp && state_q == CW_SEQ_PHASE_ACQ) &&
      !(psp && seq_loops_aid));

  // Squared steps arrive for every FREQ_ACQ symbol of the ARTM acquisition and for no other
  EstimateOnlyInPspFreqAcq :
  assert property (@(posedge clk) disable iff (!checks_on)
    loops_seq_est_valid |-> est_on_s2_q && $past(
      symbol_s1_q
  ));

  // The decision of the symbol that leaves FREQ_ACQ is through its pipeline before the transition reads it
  DecisionReadyAtExit :
  assert property (@(posedge clk) disable iff (!checks_on)
    decide && psp && state_q == CW_SEQ_FREQ_ACQ |-> !est_busy && !loops_seq_est_valid);

  EstimateEverySymbol :
  assert property (@(posedge clk) disable iff (!checks_on)
    symbol_s1_q && psp && state_q == CW_SEQ_FREQ_ACQ |=> loops_seq_est_valid);

  // The Eb/N0 report of a window is done before the next window ends
  WindowAfterReport :
  assert property (@(posedge clk) disable iff (!checks_on)
    symbol_s2_q && window_end_s2_q |-> ebn0_stages == '0);

endmodule

bind cw_acq_seq cw_acq_seq_checker #(
    .FILTER_WIDTH(FILTER_WIDTH),
    .SLOPE_WIDTH (SLOPE_WIDTH)
) u_cw_acq_seq_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .loops_seq_valid       (loops_seq_valid),
    .symbol_s1_q           (symbol_s1_q),
    .symbol_s2_q           (symbol_s2_q),
    .symbol_s3_q           (symbol_s3_q),
    .decide                (decide),
    .decided_q             (decided_q),
    .over_limit            (loops_seq_over_limit),
    .seq_loops_timing_clear(seq_loops_timing_clear),
    .window_end_s2_q       (window_end_s2_q),
    .ebn0_stages           ({ebn0_t1_q, ebn0_t2_q, ebn0_t3_q, ebn0_t4_q, ebn0_t5_q, ebn0_t6_q}),
    .state_q               (state_q),
    .state_next            (state_next),
    .dwell_q               (dwell_q),
    .freq_aid_dwell        (config_q.freq_aid_dwell),
    .phase_dwell           (config_q.phase_dwell),
    .mode                  (config_q.restart_key.mode),
    .lock_on               (lock_on),
    .parity_flip           (parity_flip),
    .filter_i_q            (filter_i_q),
    .filter_q_q            (filter_q_q),
    .seq_loops_flush       (seq_loops_flush),
    .seq_ctrl_lock_loss    (seq_ctrl_lock_loss),
    .seq_ctrl_reacquire    (seq_ctrl_reacquire),
    .seq_loops_parity_flip (seq_loops_parity_flip),
    .artm                  (config_q.restart_key.mode == CW_MODE_ARTM),
    .retry_q               (retry_q),
    .seq_surv_valid        (seq_surv_valid),
    .seq_surv_locked       (seq_surv_locked),
    .loops_seq_phase_valid (loops_seq_phase_valid),
    .slope_on              (slope_on),
    .slope_ok              (slope_ok),
    .slope_ok_q            (slope_ok_q),
    .slope_sum_q           (slope_sum_q),
    .slope_count_q         (slope_count_q),
    .psp                   (config_psp),
    .cell_q                (cell_q),
    .cell_next             (cell_next),
    .cell_enter            (cell_enter),
    .passed_q              (passed_q),
    .passed_set            (passed_set),
    .cell_pass             (cell_pass),
    .cell_dwell            (config_q.cell_dwell),
    .psp_slope_ok          (psp_slope_ok),
    .psp_slope_ok_q        (psp_slope_ok_q),
    .psp_geared_q          (psp_geared_q),
    .reacquire             (reacquire),
    .seq_loops_slip        (seq_loops_slip),
    .seq_loops_psp_on      (seq_loops_psp_on),
    .seq_loops_psp_rate    (seq_loops_psp_rate),
    .seq_loops_psp         (seq_loops_psp),
    .seq_loops_state_valid (seq_loops_state_valid),
    .seq_loops_timing_hold (seq_loops_timing_hold),
    .seq_loops_aid         (seq_loops_aid),
    .loops_seq_est_valid   (loops_seq_est_valid),
    .est_on_s2_q           (est_on_s2_q),
    .est_busy              (est_s3_q | est_s4_q | est_s5_q | est_s6_q),
    .cell_status           (cell_status_q)
);
