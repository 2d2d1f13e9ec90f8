// Checker for cw_branch_metric
module cw_branch_metric_checker
  import cw_pkg::*;
  import cw_branch_metric_pkg::*;
#(
    parameter int unsigned LOOPS_SPACING = 6
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 mf_bm_valid,
    input logic                                 mf_bm_ready,
    input cw_mf_record_t                        mf_bm_record,
    input logic          [                 1:0] buffer_count_q,
    input logic                                 bm_acs_valid,
    input logic                                 acs_bm_start,
    input logic                                 acs_bm_lookup_valid,
    input logic                                 acs_bm_lookup_slot,
    input logic                                 acs_bm_decision_valid,
    input logic                                 acs_bm_decision_slot,
    input cw_mode_e                             decision_mode,
    input logic                                 result_valid,
    input cw_bm_owner_e                         result_owner,
    input logic          [CW_BM_STEP_WIDTH-1:0] result_step,
    input logic          [                 1:0] slot_full_q,
    input logic          [                 1:0] slot_busy_q,
    input logic                                 prep_take,
    input logic                                 prep_done,
    input logic                                 prep_busy_q,
    input logic                                 fill_slot_q,
    input logic                                 artm_take,
    input logic          [                 4:0] artm_tilt,
    input logic                                 head_flush,
    input logic                                 bm_loops_valid,
    input logic          [ CW_SYMBOL_WIDTH-1:0] loops_count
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
    artm_take && head_flush |=> artm_tilt == '0);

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
    .artm_take            (artm_take),
    .artm_tilt            (artm_tilt),
    .head_flush           (head.tag.flush),
    .bm_loops_valid       (bm_loops_valid),
    .loops_count          (bm_loops_input.tag.count)
);
