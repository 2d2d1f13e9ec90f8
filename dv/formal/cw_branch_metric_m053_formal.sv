// Formal harness for the configuration epoch of cw_branch_metric against mutant m053
module cw_branch_metric_m053_formal
  import cw_pkg::*;
  import cw_trellis_pkg::*;
  import cw_branch_metric_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input cw_chan_cfg_t ctrl_chan_pending_cfg,

    input logic          mf_bm_valid,
    input cw_mf_record_t mf_bm_record,

    input logic      loops_bm_theta_valid,
    input cw_theta_t loops_bm_theta,

    input logic acs_bm_start,

    input logic                                         acs_bm_lookup_valid,
    input logic                                         acs_bm_lookup_slot,
    input logic [CW_RADIX-1:0][CW_HYPOTHESIS_WIDTH-1:0] acs_bm_lookup_hypothesis,
    input logic [CW_RADIX-1:0][     CW_PHASE_WIDTH-1:0] acs_bm_lookup_phase,

    input logic                           acs_bm_decision_valid,
    input logic                           acs_bm_decision_slot,
    input logic [     CW_STATE_WIDTH-1:0] acs_bm_decision_state,
    input logic [      CW_LANE_WIDTH-1:0] acs_bm_decision,
    input logic [CW_HYPOTHESIS_WIDTH-1:0] acs_bm_decision_hypothesis,
    input logic [     CW_PHASE_WIDTH-1:0] acs_bm_decision_phase,
    input logic [     CW_STATE_WIDTH-1:0] acs_bm_decision_predecessor,
    input logic [      CW_LANE_WIDTH-1:0] acs_bm_decision_previous,
    input logic [      CW_LOCK_WIDTH-1:0] acs_bm_decision_distance
);

  logic                                           mf_bm_ready;
  logic                                           bm_acs_valid;
  logic                                           bm_acs_slot;
  cw_symbol_tag_t                                 bm_acs_tag;
  logic           [CW_RADIX-1:0][CW_BM_WIDTH-1:0] bm_acs_branch;
  logic                                           bm_loops_valid;
  cw_loop_input_t                                 bm_loops_input;

  // Every input free, no environment assumed
  cw_branch_metric u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .ctrl_chan_pending_cfg      (ctrl_chan_pending_cfg),
      .mf_bm_valid                (mf_bm_valid),
      .mf_bm_ready                (mf_bm_ready),
      .mf_bm_record               (mf_bm_record),
      .loops_bm_theta_valid       (loops_bm_theta_valid),
      .loops_bm_theta             (loops_bm_theta),
      .bm_acs_valid               (bm_acs_valid),
      .bm_acs_slot                (bm_acs_slot),
      .bm_acs_tag                 (bm_acs_tag),
      .acs_bm_start               (acs_bm_start),
      .acs_bm_lookup_valid        (acs_bm_lookup_valid),
      .acs_bm_lookup_slot         (acs_bm_lookup_slot),
      .acs_bm_lookup_hypothesis   (acs_bm_lookup_hypothesis),
      .acs_bm_lookup_phase        (acs_bm_lookup_phase),
      .bm_acs_branch              (bm_acs_branch),
      .acs_bm_decision_valid      (acs_bm_decision_valid),
      .acs_bm_decision_slot       (acs_bm_decision_slot),
      .acs_bm_decision_state      (acs_bm_decision_state),
      .acs_bm_decision            (acs_bm_decision),
      .acs_bm_decision_hypothesis (acs_bm_decision_hypothesis),
      .acs_bm_decision_phase      (acs_bm_decision_phase),
      .acs_bm_decision_predecessor(acs_bm_decision_predecessor),
      .acs_bm_decision_previous   (acs_bm_decision_previous),
      .acs_bm_decision_distance   (acs_bm_decision_distance),
      .bm_loops_valid             (bm_loops_valid),
      .bm_loops_input             (bm_loops_input)
  );

  // One clock edge every two solver steps
  cw_formal_clock u_clock (.clk(clk));

  // Reset at the start, then any reset sequence
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // The epoch register as mutant m053 holds it, reset to 1. Its update is that of the unit with the
  // adopt of the mutant.
  logic mutant_epoch_q;
  logic mutant_adopt;

  assign mutant_adopt = !u_dut.configured_q || (u_dut.head.tag.epoch != mutant_epoch_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mutant_epoch_q <= 1'b1;
    end else if (u_dut.prep_take && mutant_adopt) begin
      mutant_epoch_q <= u_dut.head.tag.epoch;
    end
  end

  // epoch_q is read only by adopt, so an equal adopt leaves every other register of the mutant equal
  always_comb begin
    SameAdopt : assert (mutant_adopt == u_dut.adopt);
  end

  // Reachability: a record taken after reset with the epoch that the mutant's reset value hides
  always_comb begin
    if (started && rst_n) begin
      FirstRecordEpochZero :
      cover (u_dut.prep_take && !u_dut.configured_q && !u_dut.head.tag.epoch);
      RecordSameEpoch : cover (u_dut.prep_take && u_dut.configured_q && !u_dut.adopt);
    end
  end

endmodule
