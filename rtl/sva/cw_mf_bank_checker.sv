// Checker for cw_mf_bank
module cw_mf_bank_checker
  import cw_pkg::*;
#(
    parameter int unsigned INDEX_WIDTH = 7,
    parameter int unsigned QUEUE_DEPTH = 10,
    parameter int unsigned QUEUE_COUNT_WIDTH = 4,
    parameter int unsigned LOAD_COUNT_WIDTH = 7,
    parameter int unsigned NUM_FILTERS = 4,
    localparam int unsigned LOAD_SET_WIDTH = CW_MODE_WIDTH + NUM_FILTERS + LOAD_COUNT_WIDTH
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  interp_mf_valid,
    input logic          [                  1:0] interp_mf_phase,
    input logic                                  mf_bm_valid,
    input logic                                  mf_bm_ready,
    input cw_mf_record_t                         mf_bm_record,
    input logic                                  interp_mf_apply_take,
    input logic                                  mf_coef_read_request,
    input logic                                  coef_mf_read_ready,
    input logic                                  coef_mf_read_valid,
    input logic                                  mf_ctrl_load_busy,
    input logic          [      INDEX_WIDTH-1:0] ring_fill,
    input logic          [QUEUE_COUNT_WIDTH-1:0] queue_count_q,
    input logic                                  queue_push,
    input logic                                  queue_pop,
    input logic                                  loading,
    input logic                                  loading_active,
    input logic                                  loading_staging,
    input logic                                  issuing,
    input logic                                  cache_valid_q,
    input logic                                  staging_valid_q,
    input logic                                  stage_start_q,
    input logic                                  cache_copy,
    input logic                                  head_new_epoch,
    input logic          [ LOAD_COUNT_WIDTH-1:0] load_issued_q,
    input logic          [ LOAD_COUNT_WIDTH-1:0] load_received_q,
    input logic          [ LOAD_COUNT_WIDTH-1:0] load_total_q,
    input logic          [   LOAD_SET_WIDTH-1:0] pending_load_set,
    input logic                                  record_start,
    input logic                                  reserve_free,
    input logic                                  result_commit,
    input logic                                  commit_reserved
);

  logic armed;
  logic checks_on;

  cw_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  assign checks_on = rst_n & armed;

  logic [1:0] phase_q;
  logic [CW_SYMBOL_WIDTH-1:0] record_count_q;

  // Expected sequences
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
      record_count_q <= '0;
    end else begin
      if (interp_mf_valid) begin
        phase_q <= phase_q + 1'b1;
      end
      if (mf_bm_valid && mf_bm_ready) begin
        record_count_q <= record_count_q + 1'b1;
      end
    end
  end

  // Interpolant ring and tag queue
  PhaseInOrder :
  assert property (@(posedge clk) disable iff (!checks_on)
    interp_mf_valid |-> interp_mf_phase == phase_q);

  RingNeverOverwritesNeeded :
  assert property (@(posedge clk) disable iff (!checks_on)
    interp_mf_valid |-> ring_fill < INDEX_WIDTH'(CW_RING_DEPTH));

  QueueNoOverflow :
  assert property (@(posedge clk) disable iff (!checks_on)
    queue_push && !queue_pop |-> queue_count_q < QUEUE_COUNT_WIDTH'(QUEUE_DEPTH));

  QueueNoUnderflow :
  assert property (@(posedge clk) disable iff (!checks_on) queue_pop |-> queue_count_q != '0);

  // Cache load
  ReadOnlyWhileLoading :
  assert property (@(posedge clk) disable iff (!checks_on)
    mf_coef_read_request |-> loading && mf_ctrl_load_busy);

  ReadIssuedWithinLoad :
  assert property (@(posedge clk) disable iff (!checks_on)
    mf_coef_read_request && coef_mf_read_ready |-> load_issued_q < load_total_q);

  ReturnExpected :
  assert property (@(posedge clk) disable iff (!checks_on)
    coef_mf_read_valid |-> loading && load_received_q < load_issued_q);

  LoadSetStable :
  assert property (@(posedge clk) disable iff (!checks_on) loading |=> !loading || $stable(
      pending_load_set
  ));

  IssueOnlyFromCache :
  assert property (@(posedge clk) disable iff (!checks_on)
    issuing |-> cache_valid_q && !loading_active);

  // Staging handshake. An epoch starts only after the start load, and only once the staging cache of the
  // epoch before has been copied, so a single load engine serves both.
  TakeAfterStartLoad :
  assert property (@(posedge clk) disable iff (!checks_on)
    interp_mf_apply_take |-> cache_valid_q && !loading);

  StagingStartsIdle :
  assert property (@(posedge clk) disable iff (!checks_on)
    stage_start_q |-> cache_valid_q && !loading && !staging_valid_q);

  StagingNotReloaded :
  assert property (@(posedge clk) disable iff (!checks_on) loading_staging |-> !staging_valid_q);

  CopyOnlyWhenLoaded :
  assert property (@(posedge clk) disable iff (!checks_on)
    cache_copy |-> staging_valid_q && !loading && !issuing);

  CopyOnlyAtNewEpoch :
  assert property (@(posedge clk) disable iff (!checks_on) cache_copy |-> head_new_epoch);

  NewEpochWaitsForCopy :
  assert property (@(posedge clk) disable iff (!checks_on) record_start |-> !head_new_epoch);

  // Output buffer
  ReserveFreeEntry :
  assert property (@(posedge clk) disable iff (!checks_on) record_start |-> reserve_free);

  CommitReservedEntry :
  assert property (@(posedge clk) disable iff (!checks_on) result_commit |-> commit_reserved);

  RecordHeld :
  assert property (@(posedge clk) disable iff (!checks_on)
    mf_bm_valid && !mf_bm_ready |=> mf_bm_valid && $stable(
      mf_bm_record
  ));

  RecordInOrder :
  assert property (@(posedge clk) disable iff (!checks_on)
    mf_bm_valid |-> mf_bm_record.tag.count == record_count_q);

  StrobesKnown :
  assert property (@(posedge clk) disable iff (!checks_on) !$isunknown(
      {mf_bm_valid, mf_coef_read_request, mf_ctrl_load_busy}
  ));

  RecordKnown :
  assert property (@(posedge clk) disable iff (!checks_on) mf_bm_valid |-> !$isunknown(
      mf_bm_record
  ));

endmodule

bind cw_mf_bank cw_mf_bank_checker #(
    .INDEX_WIDTH      (INDEX_WIDTH),
    .QUEUE_DEPTH      (QUEUE_DEPTH),
    .QUEUE_COUNT_WIDTH(QUEUE_COUNT_WIDTH),
    .LOAD_COUNT_WIDTH (LOAD_COUNT_WIDTH),
    .NUM_FILTERS      (NUM_FILTERS)
) u_cw_mf_bank_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .interp_mf_valid     (interp_mf_valid),
    .interp_mf_phase     (interp_mf_interpolant.phase),
    .mf_bm_valid         (mf_bm_valid),
    .mf_bm_ready         (mf_bm_ready),
    .mf_bm_record        (mf_bm_record),
    .interp_mf_apply_take(interp_mf_apply_take),
    .mf_coef_read_request(mf_coef_read_request),
    .coef_mf_read_ready  (coef_mf_read_ready),
    .coef_mf_read_valid  (coef_mf_read_valid),
    .mf_ctrl_load_busy   (mf_ctrl_load_busy),
    .ring_fill           (ring_fill),
    .queue_count_q       (queue_count_q),
    .queue_push          (queue_push),
    .queue_pop           (queue_pop),
    .loading             (load_state_q != LOAD_IDLE),
    .loading_active      (load_state_q == LOAD_ACTIVE),
    .loading_staging     (load_state_q == LOAD_STAGING),
    .issuing             (beat_valid),
    .cache_valid_q       (cache_valid_q),
    .staging_valid_q     (staging_valid_q),
    .stage_start_q       (stage_start_q),
    .cache_copy          (cache_copy),
    .head_new_epoch      (!queue_empty && head_new_epoch),
    .load_issued_q       (load_issued_q),
    .load_received_q     (load_received_q),
    .load_total_q        (load_total_q),
    .pending_load_set    ({pending_mode, pending_mask, pending_total}),
    .record_start        (record_start),
    .reserve_free        (!out_reserved_q[out_write_q]),
    .result_commit       (valid_d_q && result_d_q.commit),
    .commit_reserved     (out_reserved_q[result_d_q.entry] && !out_committed_q[result_d_q.entry])
);
