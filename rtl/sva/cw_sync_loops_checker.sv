// Checker for cw_sync_loops
module cw_sync_loops_checker
  import cw_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 2,
    parameter int unsigned QUEUE_LEVEL_WIDTH = 2
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        bm_loops_valid,
    input logic                [QUEUE_LEVEL_WIDTH-1:0] queue_level_q,
    input logic                                        queue_pop,
    input logic                                        busy_q,
    input logic                                        loops_seq_valid,
    input logic                                        seq_loops_state_valid,
    input logic                                        seq_loops_update_valid,
    input cw_seq_state_e                               seq_loops_next_state,
    input logic                                        loops_seq_limit_valid,
    input logic                                        loops_seq_over_limit,
    input logic signed         [                 31:0] timing_integral,
    input logic                [                 30:0] timing_limit,
    input logic                                        timing_clear,
    input logic                                        aid_q,
    input logic                                        aid_issue,
    input logic                                        aid_term,
    input logic                                        freq_error_written,
    input logic                                        loops_ingress_valid,
    input cw_loop_correction_t                         loops_ingress_event,
    input logic                                        phase_clear,
    input logic                                        phase_on,
    input logic signed         [                 31:0] phase_step,
    input logic                                        loops_seq_phase_valid,
    input logic                                        loops_bm_theta_valid,
    input cw_theta_t                                   loops_bm_theta,
    input logic                                        psp_q,
    input logic                                        tracking_q,
    input logic                                        timing_hold_q,
    input logic                                        gain_valid,
    input logic                [                  2:0] gain_slot,
    input logic signed         [                 31:0] gain_value,
    input logic                                        loops_disc_request,
    input logic                                        est_request,
    input logic                                        freq_acq_state_valid
);

  logic armed;
  logic checks_on;

  cw_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  assign checks_on = rst_n & armed;

  localparam int unsigned OUTSTANDING_WIDTH = 8;

  logic [OUTSTANDING_WIDTH-1:0] outstanding_q;
  logic [CW_SYMBOL_WIDTH-1:0] last_count_q;
  logic event_seen_q;
  logic state_given_q;
  logic update_given_q;
  logic limit_given_q;

  // Symbols taken and events not yet sent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OUTSTANDING_WIDTH'(bm_loops_valid) -
          OUTSTANDING_WIDTH'(loops_ingress_valid);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_count_q <= '0;
      event_seen_q <= 1'b0;
    end else if (loops_ingress_valid) begin
      last_count_q <= loops_ingress_event.count;
      event_seen_q <= 1'b1;
    end
  end

  // Sequencer answers of the symbol in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_given_q  <= 1'b0;
      update_given_q <= 1'b0;
      limit_given_q  <= 1'b0;
    end else if (loops_seq_valid) begin
      state_given_q  <= 1'b0;
      update_given_q <= 1'b0;
      limit_given_q  <= 1'b0;
    end else begin
      state_given_q  <= state_given_q | seq_loops_state_valid;
      update_given_q <= update_given_q | seq_loops_update_valid;
      limit_given_q  <= limit_given_q | loops_seq_limit_valid;
    end
  end

  // |I_timing| without saturation, 2^31 for -2^31
  logic [32:0] timing_magnitude;
  logic signed [32:0] timing_wide;

  assign timing_wide = 33'(timing_integral);
  assign timing_magnitude = timing_wide < 0 ? -timing_wide : timing_wide;

  // Aid error of the symbol in flight
  logic freq_error_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_error_ready_q <= 1'b0;
    end else if (loops_seq_valid) begin
      freq_error_ready_q <= 1'b0;
    end else if (freq_error_written) begin
      freq_error_ready_q <= 1'b1;
    end
  end

  // Input queue
  QueueNoOverflow :
  assert property (@(posedge clk) disable iff (!checks_on)
    bm_loops_valid && (queue_level_q == QUEUE_LEVEL_WIDTH'(QUEUE_DEPTH)) |-> queue_pop);

  QueueLevelInRange :
  assert property (@(posedge clk) disable iff (!checks_on)
    queue_level_q <= QUEUE_LEVEL_WIDTH'(QUEUE_DEPTH));

  InputKnown :
  assert property (@(posedge clk) disable iff (!checks_on) !$isunknown(bm_loops_valid));

  // One symbol at a time through the sequencer
  SymbolOnlyWhenIdle :
  assert property (@(posedge clk) disable iff (!checks_on) queue_pop |-> !busy_q);

  StateOncePerSymbol :
  assert property (@(posedge clk) disable iff (!checks_on)
    seq_loops_state_valid |-> !state_given_q && !loops_seq_valid);

  UpdateAfterState :
  assert property (@(posedge clk) disable iff (!checks_on)
    seq_loops_update_valid |-> state_given_q && !update_given_q);

  // Timing limit, once per symbol and before the update that depends on it
  LimitOncePerSymbol :
  assert property (@(posedge clk) disable iff (!checks_on)
    loops_seq_limit_valid |-> state_given_q && !limit_given_q && !loops_seq_valid);

  UpdateAfterLimit :
  assert property (@(posedge clk) disable iff (!checks_on) seq_loops_update_valid |-> limit_given_q);

  LimitCompare :
  assert property (@(posedge clk) disable iff (!checks_on)
    loops_seq_limit_valid |-> loops_seq_over_limit ==
      (timing_limit != '0 && timing_magnitude > 33'(timing_limit)));

  TimingClearInEvent :
  assert property (@(posedge clk) disable iff (!checks_on)
    loops_ingress_valid && timing_clear |-> loops_ingress_event.counter_step == '0);

  // Frequency aid
  AidErrorReady :
  assert property (@(posedge clk) disable iff (!checks_on) aid_issue |-> freq_error_ready_q);

  AidTermOnlyWithFlag :
  assert property (@(posedge clk) disable iff (!checks_on) aid_term |-> aid_q || psp_q);

  NoAidInPsp :
  assert property (@(posedge clk) disable iff (!checks_on) !(aid_q && psp_q));

  // ARTM acquisition: no proportional step in PHASE_ACQ, and a held timing loop neither steps nor
  // integrates
  localparam logic [2:0] SlotTimingKp = 3'd0;
  localparam logic [2:0] SlotTimingKi = 3'd1;
  localparam logic [2:0] SlotPhaseKp = 3'd2;
  localparam logic [2:0] SlotPhaseKi = 3'd4;

  PspNoProportionalStep :
  assert property (@(posedge clk) disable iff (!checks_on)
    gain_valid && psp_q && (gain_slot == SlotPhaseKp || gain_slot == SlotPhaseKi) |-> gain_value == '0);

  TimingStillWhileHeld :
  assert property (@(posedge clk) disable iff (!checks_on)
    gain_valid && timing_hold_q && (gain_slot == SlotTimingKp || gain_slot == SlotTimingKi) |->
      gain_value == '0);

  logic timing_hold_event_q;
  logic signed [31:0] counter_step_previous_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_hold_event_q <= 1'b0;
    end else if (seq_loops_update_valid) begin
      timing_hold_event_q <= timing_hold_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_step_previous_q <= '0;
    end else if (loops_ingress_valid) begin
      counter_step_previous_q <= loops_ingress_event.counter_step;
    end
  end

  TimingHeldEvent :
  assert property (@(posedge clk) disable iff (!checks_on)
    loops_ingress_valid && timing_hold_event_q && event_seen_q |->
      loops_ingress_event.counter_kick == '0 &&
      loops_ingress_event.counter_step == (timing_clear ? '0 : counter_step_previous_q));

  // A slip always rides on a flush
  SlipOnlyWithFlush :
  assert property (@(posedge clk) disable iff (!checks_on)
    loops_ingress_valid && loops_ingress_event.slip != '0 |-> loops_ingress_event.flush);

  // The fine phases move only while the gear is on, and the rate is 0 while it is off
  GearRateOffWithGear :
  assert property (@(posedge clk) disable iff (!checks_on)
    loops_bm_theta_valid && !loops_bm_theta.psp_on |-> loops_bm_theta.psp_rate == '0);

  // Gear of the symbol in flight. From a cell the fine phases run on only into PHASE_ACQ, so TRACK entry
  // freezes them with the record three on. TRACK and LOCKED never turn them.
  cw_seq_state_e next_state_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_state_q <= CW_SEQ_FREQ_ACQ;
    end else if (seq_loops_update_valid) begin
      next_state_q <= seq_loops_next_state;
    end
  end

  GearFollowsCell :
  assert property (@(posedge clk) disable iff (!checks_on)
    loops_bm_theta_valid && psp_q |-> loops_bm_theta.psp_on == (next_state_q == CW_SEQ_PHASE_ACQ));

  GearOffInTracking :
  assert property (@(posedge clk) disable iff (!checks_on)
    loops_bm_theta_valid && tracking_q |-> !loops_bm_theta.psp_on);

  HandOverFreezesGear :
  cover property (@(posedge clk) disable iff (!checks_on)
    loops_bm_theta_valid && psp_q && next_state_q == CW_SEQ_TRACK && !loops_bm_theta.psp_on);

  EstimateRequestInFreqAcq :
  assert property (@(posedge clk) disable iff (!checks_on)
    est_request |-> loops_disc_request && freq_acq_state_valid);

  EventAfterUpdate :
  assert property (@(posedge clk) disable iff (!checks_on) loops_ingress_valid |-> update_given_q);

  // One event per symbol, in symbol order
  EventHasSymbol :
  assert property (@(posedge clk) disable iff (!checks_on) loops_ingress_valid |-> outstanding_q != '0);

  OutstandingBound :
  assert property (@(posedge clk) disable iff (!checks_on)
    outstanding_q <= OUTSTANDING_WIDTH'(QUEUE_DEPTH + 1));

  EventInOrder :
  assert property (@(posedge clk) disable iff (!checks_on)
    loops_ingress_valid && event_seen_q |->
      loops_ingress_event.count == last_count_q + 1'b1);

  EventKnown :
  assert property (@(posedge clk) disable iff (!checks_on) loops_ingress_valid |-> !$isunknown(
      loops_ingress_event
  ));

  EventIsPulse :
  assert property (@(posedge clk) disable iff (!checks_on)
    loops_ingress_valid |=> !loops_ingress_valid);

  // Carrier phase, one beat per symbol with its event
  logic [CW_THETA_WIDTH-1:0] theta_previous_q;
  logic step_given_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      theta_previous_q <= '0;
    end else if (loops_bm_theta_valid) begin
      theta_previous_q <= loops_bm_theta.value;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_given_q <= 1'b0;
    end else if (loops_seq_valid) begin
      step_given_q <= 1'b0;
    end else if (loops_seq_phase_valid) begin
      step_given_q <= 1'b1;
    end
  end

  ThetaWithEvent :
  assert property (@(posedge clk) disable iff (!checks_on)
    loops_bm_theta_valid == loops_ingress_valid);

  ThetaCount :
  assert property (@(posedge clk) disable iff (!checks_on)
    loops_bm_theta_valid |-> loops_bm_theta.count == loops_ingress_event.count);

  ThetaKnown :
  assert property (@(posedge clk) disable iff (!checks_on) loops_bm_theta_valid |-> !$isunknown(
      loops_bm_theta
  ));

  ThetaClearedWithIntegrator :
  assert property (@(posedge clk) disable iff (!checks_on)
    loops_bm_theta_valid && phase_clear |->
      loops_bm_theta.value == '0 && loops_ingress_event.nco_frequency == '0);

  ThetaStep :
  assert property (@(posedge clk) disable iff (!checks_on)
    loops_bm_theta_valid && !phase_clear |->
      loops_bm_theta.value == theta_previous_q + CW_THETA_WIDTH'(phase_step));

  ThetaHeldInFreqAcq :
  assert property (@(posedge clk) disable iff (!checks_on)
    loops_bm_theta_valid && !phase_on |-> phase_step == '0);

  // One phase step to the sequencer per symbol outside FREQ_ACQ, before its update
  PhaseStepOncePerSymbol :
  assert property (@(posedge clk) disable iff (!checks_on)
    loops_seq_phase_valid |-> phase_on && !step_given_q && !update_given_q);

  PhaseStepBeforeUpdate :
  assert property (@(posedge clk) disable iff (!checks_on)
    seq_loops_update_valid && phase_on |-> step_given_q);

endmodule

bind cw_sync_loops cw_sync_loops_checker #(
    .QUEUE_DEPTH      (QUEUE_DEPTH),
    .QUEUE_LEVEL_WIDTH(QUEUE_LEVEL_WIDTH)
) u_cw_sync_loops_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .bm_loops_valid        (bm_loops_valid),
    .queue_level_q         (queue_level_q),
    .queue_pop             (queue_pop),
    .busy_q                (busy_q),
    .loops_seq_valid       (loops_seq_valid),
    .seq_loops_state_valid (seq_loops_state_valid),
    .seq_loops_update_valid(seq_loops_update_valid),
    .seq_loops_next_state  (seq_loops_next_state),
    .loops_seq_limit_valid (loops_seq_limit_valid),
    .loops_seq_over_limit  (loops_seq_over_limit),
    .timing_integral       (timing_integral_q),
    .timing_limit          (timing_limit_q[30:0]),
    .timing_clear          (timing_clear_q),
    .aid_q                 (aid_q),
    .aid_issue             (issue_q && slot_q == SLOT_PHASE_KF),
    .aid_term              (valid_s3_q && slot_s3_q == SLOT_PHASE_KF),
    .freq_error_written    (valid_f4_q),
    .loops_ingress_valid   (loops_ingress_valid),
    .loops_ingress_event   (loops_ingress_event),
    .phase_clear           (phase_clear_q),
    .phase_on              (phase_on_q),
    .phase_step            (phase_step_q),
    .loops_seq_phase_valid (loops_seq_phase_valid),
    .loops_bm_theta_valid  (loops_bm_theta_valid),
    .loops_bm_theta        (loops_bm_theta),
    .psp_q                 (psp_q),
    .tracking_q            (tracking_q),
    .timing_hold_q         (timing_hold_q),
    .gain_valid            (valid_s3_q),
    .gain_slot             (slot_s3_q),
    .gain_value            (gain_s3_q),
    .loops_disc_request    (loops_disc_request),
    .est_request           (est_request),
    .freq_acq_state_valid  (seq_loops_state_valid && seq_loops_state == CW_SEQ_FREQ_ACQ)
);
