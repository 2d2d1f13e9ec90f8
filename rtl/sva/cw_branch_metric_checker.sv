// Checker for cw_branch_metric
module cw_branch_metric_checker
  import cw_pkg::*;
  import cw_branch_metric_pkg::*;
#(
    parameter int unsigned LOOPS_SPACING = 6
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  mf_bm_valid,
    input logic                                  mf_bm_ready,
    input cw_mf_record_t                         mf_bm_record,
    input logic          [                  1:0] buffer_count_q,
    input logic                                  bm_acs_valid,
    input logic                                  acs_bm_start,
    input logic                                  acs_bm_lookup_valid,
    input logic                                  acs_bm_lookup_slot,
    input logic                                  acs_bm_decision_valid,
    input logic                                  acs_bm_decision_slot,
    input cw_mode_e                              decision_mode,
    input logic                                  result_valid,
    input cw_bm_owner_e                          result_owner,
    input logic          [ CW_BM_STEP_WIDTH-1:0] result_step,
    input logic          [                  1:0] slot_full_q,
    input logic          [                  1:0] slot_busy_q,
    input logic                                  prep_take,
    input logic                                  prep_done,
    input logic                                  prep_busy_q,
    input logic                                  fill_slot_q,
    input logic                                  pass_slot_q,
    input logic                                  artm_take,
    input logic          [                  4:0] artm_tilt,
    input logic                                  artm_flush,
    input logic          [  CW_SYMBOL_WIDTH-1:0] head_count,
    input logic                                  take_psp_epoch,
    input logic                                  loops_bm_theta_valid,
    input logic          [  CW_SYMBOL_WIDTH-1:0] loops_bm_theta_count,
    input cw_bm_gear_t                           loops_bm_theta_gear,
    input cw_bm_gear_t                           popped_gear,
    input cw_bm_gear_t                           work_gear_q,
    input logic                                  work_fine_q,
    input cw_mode_e                              work_mode_q,
    input cw_mode_e                              lookup_mode,
    input logic                                  lookup_fine,
    input logic                                  lookup_psp_on,
    input logic                                  decision_fine,
    input logic                                  decision_flush,
    input logic                                  previous_take,
    input logic          [CW_PSP_STEP_WIDTH-1:0] loops_psp_step,
    input logic                                  theta_pop,
    input logic          [                  2:0] theta_count_q,
    input logic                                  turn_issue_q,
    input logic                                  turn_done_q,
    input logic                                  bm_loops_valid,
    input logic          [  CW_SYMBOL_WIDTH-1:0] loops_count
);

  logic armed;
  logic checks_on;

  cw_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  assign checks_on = rst_n & armed;

  logic                       loops_seen_q;
  logic [CW_SYMBOL_WIDTH-1:0] loops_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loops_seen_q  <= 1'b0;
      loops_count_q <= '0;
    end else if (bm_loops_valid) begin
      loops_seen_q  <= 1'b1;
      loops_count_q <= loops_count;
    end
  end

  // Matched-filter input
  MfRecordHeld :
  assert property (@(posedge clk) disable iff (!checks_on)
    mf_bm_valid && !mf_bm_ready |=> mf_bm_valid && $stable(
      mf_bm_record
  ));

  BufferBound :
  assert property (@(posedge clk) disable iff (!checks_on) buffer_count_q <= 2'd2);

  // Slots
  StartOnPreparedSlot :
  assert property (@(posedge clk) disable iff (!checks_on) acs_bm_start |-> bm_acs_valid);

  LookupOnPassSlot :
  assert property (@(posedge clk) disable iff (!checks_on)
    acs_bm_lookup_valid |-> slot_busy_q[acs_bm_lookup_slot]);

  DecisionOnPassSlot :
  assert property (@(posedge clk) disable iff (!checks_on)
    acs_bm_decision_valid |-> slot_busy_q[acs_bm_decision_slot]);

  // The lanes read the carrier phase of the slot of the latest start
  LookupOnLatestPass :
  assert property (@(posedge clk) disable iff (!checks_on)
    acs_bm_lookup_valid |-> acs_bm_lookup_slot != pass_slot_q);

  BusySlotIsFull :
  assert property (@(posedge clk) disable iff (!checks_on) (slot_busy_q & ~slot_full_q) == '0);

  // One symbol in preparation at a time, into a free slot
  TakeIntoFreeSlot :
  assert property (@(posedge clk) disable iff (!checks_on)
    prep_take |-> !prep_busy_q && !slot_full_q[fill_slot_q]);

  DoneWhileBusy :
  assert property (@(posedge clk) disable iff (!checks_on) prep_done |-> prep_busy_q);

  // The tilt restarts at every flush
  TiltZeroAtFlush :
  assert property (@(posedge clk) disable iff (!checks_on)
    artm_take && artm_flush |=> artm_tilt == '0);

  // Carrier-phase queue. The loops send Theta(n) only after the decision of symbol n, which needs the
  // record of symbol n prepared, so the queue never holds more than three entries.
  localparam int unsigned THETA_DEPTH = 4;
  localparam int unsigned MIRROR_DEPTH = 8;
  localparam int unsigned COUNTER_WIDTH = 32;
  localparam int unsigned LOOPS_LATENCY = 7;

  logic        [CW_SYMBOL_WIDTH-1:0] mirror_q        [MIRROR_DEPTH];
  cw_bm_gear_t                       mirror_gear_q   [MIRROR_DEPTH];
  cw_bm_gear_t                       expected_gear_q;
  logic                              decision_psp;
  logic        [                2:0] mirror_write_q;
  logic        [                2:0] mirror_read_q;
  logic        [  COUNTER_WIDTH-1:0] records_q;
  logic        [  COUNTER_WIDTH-1:0] pops_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mirror_write_q <= '0;
      mirror_read_q  <= '0;
      records_q      <= '0;
      pops_q         <= '0;
    end else begin
      if (loops_bm_theta_valid) begin
        mirror_write_q <= mirror_write_q + 1'b1;
      end
      if (theta_pop) begin
        mirror_read_q <= mirror_read_q + 1'b1;
        pops_q        <= pops_q + 1'b1;
      end
      if (prep_take) begin
        records_q <= records_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (loops_bm_theta_valid) begin
      mirror_q[mirror_write_q]      <= loops_bm_theta_count;
      mirror_gear_q[mirror_write_q] <= loops_bm_theta_gear;
    end
  end

  // Gear that the record in preparation came with, off for the first three records
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_gear_q <= '0;
    end else if (prep_take) begin
      expected_gear_q <= theta_pop ? mirror_gear_q[mirror_read_q] : '0;
    end
  end

  assign decision_psp = acs_bm_decision_valid && decision_fine && !decision_flush;

  ThetaQueueNoOverflow :
  assert property (@(posedge clk) disable iff (!checks_on)
    loops_bm_theta_valid |-> theta_count_q < 3'(THETA_DEPTH));

  ThetaQueueBound :
  assert property (@(posedge clk) disable iff (!checks_on) theta_count_q <= 3'(THETA_DEPTH));

  ThetaPopNotEmpty :
  assert property (@(posedge clk) disable iff (!checks_on) theta_pop |-> theta_count_q != '0);

  ThetaPopWithRecord :
  assert property (@(posedge clk) disable iff (!checks_on) theta_pop |-> prep_take);

  ThetaPopCount :
  assert property (@(posedge clk) disable iff (!checks_on)
    pops_q == ((records_q > COUNTER_WIDTH'(CW_THETA_DELAY)) ?
        records_q - COUNTER_WIDTH'(CW_THETA_DELAY) : '0));

  // The mirror has no reset, so a pop must find an entry written since the reset
  ThetaPopMirrored :
  assert property (@(posedge clk) disable iff (!checks_on) theta_pop |-> mirror_write_q != mirror_read_q);

  ThetaPopSymbol :
  assert property (@(posedge clk) disable iff (!checks_on)
    theta_pop |-> mirror_q[mirror_read_q] == head_count - CW_SYMBOL_WIDTH'(CW_THETA_DELAY));

  // The gear sent with Theta(n) reaches record n + 3 exactly as Theta(n) does, and only an ARTM record of
  // an epoch with the acquisition on keeps it
  GearWithTheta :
  assert property (@(posedge clk) disable iff (!checks_on)
    theta_pop |-> popped_gear == mirror_gear_q[mirror_read_q]);

  GearOfRecordPlusThree :
  assert property (@(posedge clk) disable iff (!checks_on)
    prep_done |-> work_gear_q == (work_fine_q ? expected_gear_q : '0));

  FineOnlyArtm :
  assert property (@(posedge clk) disable iff (!checks_on)
    prep_done && work_fine_q |-> work_mode_q == CW_MODE_ARTM);

  PspOnlyArtmAcquisition :
  assert property (@(posedge clk) disable iff (!checks_on)
    acs_bm_lookup_valid && lookup_psp_on |-> (lookup_mode == CW_MODE_ARTM) && lookup_fine);

  // The fine-phase change of a loop input, which leaves seven cycles after its decision, is 0 on the
  // first pass of a trellis and on every record without the fine phase, whose phases are multiples of
  // pi/8
  LoopStepZeroWithoutPsp :
  assert property (@(posedge clk) disable iff (!checks_on) bm_loops_valid && !$past(
      decision_psp, LOOPS_LATENCY
  ) |-> loops_psp_step == '0);

  PspRecord :
  cover property (@(posedge clk) disable iff (!checks_on) prep_done && work_gear_q.psp_on);

  // The first lookup of a pass that follows straight on reads the record before past its copy
  PreviousBypassed :
  cover property (@(posedge clk) disable iff (!checks_on)
    acs_bm_lookup_valid && previous_take && lookup_psp_on);

  // A gear that the loops sent before they saw a new epoch is dropped
  GearDropped :
  cover property (@(posedge clk) disable iff (!checks_on)
    theta_pop && popped_gear.psp_on && !take_psp_epoch);

  // One record is turned at a time, and the mode waits for it
  TurnWhileBusy :
  assert property (@(posedge clk) disable iff (!checks_on) turn_issue_q || turn_done_q |-> prep_busy_q);

  // A decision is held until its loop input leaves
  DecisionsSpaced :
  assert property (@(posedge clk) disable iff (!checks_on)
    acs_bm_decision_valid |=> !acs_bm_decision_valid [* (LOOPS_SPACING - 1)]);

  // The loop inputs read their two multiplier results four and five cycles after the decision
  DecisionResultsOnTime :
  assert property (@(posedge clk) disable iff (!checks_on)
    acs_bm_decision_valid && ((decision_mode == CW_MODE_PCMFM) || (decision_mode == CW_MODE_ARTM))
    |-> ##4 result_valid && (result_owner == CW_BM_OWNER_DECISION) && (result_step == '0)
    ##1 result_valid && (result_owner == CW_BM_OWNER_DECISION) && (result_step == 5'd1));

  // The loops have no ready and take one input per symbol, in symbol order
  LoopsSpaced :
  assert property (@(posedge clk) disable iff (!checks_on)
    bm_loops_valid |=> !bm_loops_valid [* (LOOPS_SPACING - 1)]);

  LoopsInOrder :
  assert property (@(posedge clk) disable iff (!checks_on)
    bm_loops_valid && loops_seen_q |-> loops_count == loops_count_q + 1'b1);

endmodule

bind cw_branch_metric cw_branch_metric_checker u_cw_branch_metric_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .mf_bm_valid          (mf_bm_valid),
    .mf_bm_ready          (mf_bm_ready),
    .mf_bm_record         (mf_bm_record),
    .buffer_count_q       (buffer_count_q),
    .bm_acs_valid         (bm_acs_valid),
    .acs_bm_start         (acs_bm_start),
    .acs_bm_lookup_valid  (acs_bm_lookup_valid),
    .acs_bm_lookup_slot   (acs_bm_lookup_slot),
    .acs_bm_decision_valid(acs_bm_decision_valid),
    .acs_bm_decision_slot (acs_bm_decision_slot),
    .decision_mode        (slot_q[acs_bm_decision_slot].mode),
    .result_valid         (result_valid),
    .result_owner         (result.owner),
    .result_step          (result.step),
    .slot_full_q          (slot_full_q),
    .slot_busy_q          (slot_busy_q),
    .prep_take            (prep_take),
    .prep_done            (prep_done),
    .prep_busy_q          (prep_busy_q),
    .fill_slot_q          (fill_slot_q),
    .pass_slot_q          (pass_slot_q),
    .artm_take            (artm_take),
    .artm_tilt            (artm_tilt),
    .artm_flush           (work_q.tag.flush),
    .head_count           (head.tag.count),
    .take_psp_epoch       ((take_mode == CW_MODE_ARTM) && take_acq_enable),
    .loops_bm_theta_valid (loops_bm_theta_valid),
    .loops_bm_theta_count (loops_bm_theta.count),
    .loops_bm_theta_gear  ('{psp_on: loops_bm_theta.psp_on, psp_rate: loops_bm_theta.psp_rate}),
    .popped_gear          (gear_q[theta_read_q]),
    .work_gear_q          (work_gear_q),
    .work_fine_q          (work_fine_q),
    .work_mode_q          (work_mode_q),
    .lookup_mode          (slot_q[acs_bm_lookup_slot].mode),
    .lookup_fine          (slot_q[acs_bm_lookup_slot].fine),
    .lookup_psp_on        (slot_q[acs_bm_lookup_slot].gear.psp_on),
    .decision_fine        (slot_q[acs_bm_decision_slot].fine),
    .decision_flush       (slot_q[acs_bm_decision_slot].tag.flush),
    .previous_take        (previous_take),
    .loops_psp_step       (bm_loops_input.psp_step),
    .theta_pop            (theta_pop),
    .theta_count_q        (theta_count_q),
    .turn_issue_q         (turn_issue_q),
    .turn_done_q          (turn_done_q),
    .bm_loops_valid       (bm_loops_valid),
    .loops_count          (bm_loops_input.tag.count)
);
