// Formal harness for the loop inputs of cw_branch_metric on the shared multipliers
module cw_branch_metric_decision_formal
  import cw_pkg::*;
  import cw_trellis_pkg::*;
  import cw_branch_metric_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                  acs_bm_decision_valid,
    input logic        [     CW_STATE_WIDTH-1:0] acs_bm_decision_state,
    input logic        [      CW_LANE_WIDTH-1:0] acs_bm_decision,
    input logic        [CW_HYPOTHESIS_WIDTH-1:0] acs_bm_decision_hypothesis,
    input logic        [     CW_PHASE_WIDTH-1:0] acs_bm_decision_phase,
    input logic        [     CW_STATE_WIDTH-1:0] acs_bm_decision_predecessor,
    input logic        [      CW_LANE_WIDTH-1:0] acs_bm_decision_previous,
    input logic        [      CW_LOCK_WIDTH-1:0] acs_bm_decision_distance,
    input logic        [  CW_PSP_STEP_WIDTH-1:0] acs_bm_decision_step,
    input cw_bm_slot_t                           slot_decision_slot,
    input cw_bm_entry_t [   CW_BM_ENTRIES-1:0]   previous_decision_entry,
    input logic        [   CW_BM_ENTRIES-1:0][CW_BM_BIAS_WIDTH-1:0] previous_decision_bias,

    // Preparation jobs of any mode, each waiting while the loop inputs use the multipliers
    input logic       prep_job_valid,
    input cw_bm_job_t prep_job
);

  localparam int unsigned DecisionSpacing = 6;
  localparam int unsigned ReadStage = 6;
  localparam int unsigned SpacingWidth = 3;

  logic           decision_job_valid;
  cw_bm_job_t     decision_job;
  logic           job_valid;
  cw_bm_job_t     job;
  logic           result_valid;
  cw_bm_result_t  result;
  logic           bm_loops_valid;
  cw_loop_input_t bm_loops_input;

  cw_branch_metric_decision u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .acs_bm_decision_valid      (acs_bm_decision_valid),
      .acs_bm_decision_state      (acs_bm_decision_state),
      .acs_bm_decision            (acs_bm_decision),
      .acs_bm_decision_hypothesis (acs_bm_decision_hypothesis),
      .acs_bm_decision_phase      (acs_bm_decision_phase),
      .acs_bm_decision_predecessor(acs_bm_decision_predecessor),
      .acs_bm_decision_previous   (acs_bm_decision_previous),
      .acs_bm_decision_distance   (acs_bm_decision_distance),
      .acs_bm_decision_step       (acs_bm_decision_step),
      .slot_decision_slot         (slot_decision_slot),
      .previous_decision_entry    (previous_decision_entry),
      .previous_decision_bias     (previous_decision_bias),
      .decision_job_valid         (decision_job_valid),
      .decision_job               (decision_job),
      .multiply_result_valid      (result_valid),
      .multiply_result            (result),
      .bm_loops_valid             (bm_loops_valid),
      .bm_loops_input             (bm_loops_input)
  );

  // Multiplier arbitration as in cw_branch_metric
  assign job_valid = decision_job_valid || prep_job_valid;
  assign job = decision_job_valid ? decision_job : prep_job;

  cw_branch_metric_multiply u_multiply (
      .clk                  (clk),
      .rst_n                (rst_n),
      .job_multiply_valid   (job_valid),
      .job_multiply_job     (job),
      .multiply_result_valid(result_valid),
      .multiply_result      (result)
  );

  // One clock edge every two solver steps
  cw_formal_clock u_clock (.clk(clk));

  // Reset at the start, then run
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // Environment: the ACS decides at most once every six cycles, and only the loop inputs own the
  // decision results
  logic [SpacingWidth-1:0] since_decision_q;
  logic                    multiplied;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_decision_q <= SpacingWidth'(DecisionSpacing);
    end else if (acs_bm_decision_valid) begin
      since_decision_q <= SpacingWidth'(1);
    end else if (since_decision_q != SpacingWidth'(DecisionSpacing)) begin
      since_decision_q <= since_decision_q + 1'b1;
    end
  end

  always_comb begin
    if (started && rst_n) begin
      assume (!acs_bm_decision_valid || since_decision_q == SpacingWidth'(DecisionSpacing));
      assume (prep_job.owner != CW_BM_OWNER_DECISION);
    end
  end

  assign multiplied = (slot_decision_slot.mode == CW_MODE_PCMFM) ||
      (slot_decision_slot.mode == CW_MODE_ARTM);

  // Decisions that use the multipliers, by cycles since the decision
  logic [ReadStage:1] multiplied_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      multiplied_q <= '0;
    end else begin
      multiplied_q <= {multiplied_q[ReadStage-1:1], acs_bm_decision_valid && multiplied};
    end
  end

  // The correlation and timing registers as a mutant that takes any result of any owner would hold
  // them. Row m035 of the mutant table makes this change.
  logic signed [CW_CORR_WIDTH-1:0] any_owner_correlation_i_q;
  logic signed [CW_CORR_WIDTH-1:0] any_owner_correlation_q_q;
  logic signed [CW_CORR_WIDTH-1:0] any_owner_timing_q;

  always_ff @(posedge clk) begin
    if (result_valid || (result.owner == CW_BM_OWNER_DECISION)) begin
      if (result.step == CW_BM_STEP_WIDTH'(0)) begin
        any_owner_correlation_i_q <= result.total[0][CW_BM_ROTATION_SHIFT+:CW_CORR_WIDTH];
        any_owner_correlation_q_q <= result.total[1][CW_BM_ROTATION_SHIFT+:CW_CORR_WIDTH];
      end else begin
        any_owner_timing_q <= result.total[0][CW_BM_ROTATION_SHIFT+:CW_CORR_WIDTH];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // The two results of a decision come back four and five cycles after it
      if (multiplied_q[4]) begin
        CorrelationOnTime :
        assert (result_valid && (result.owner == CW_BM_OWNER_DECISION) && (result.step == '0));
      end
      if (multiplied_q[5]) begin
        TimingOnTime :
        assert (result_valid && (result.owner == CW_BM_OWNER_DECISION) && (result.step == 5'd1));
      end

      // Where the loop input is formed, the mutant registers hold the same values
      if (multiplied_q[ReadStage]) begin
        SameCorrelation :
        assert (any_owner_correlation_i_q == u_dut.correlation_q.i
            && any_owner_correlation_q_q == u_dut.correlation_q.q);
        SameTiming : assert (any_owner_timing_q == u_dut.timing_q);
      end

      // Reachability
      PrepAfterDecision :
      cover (multiplied_q[ReadStage] && result_valid && (result.owner != CW_BM_OWNER_DECISION));
    end
  end

endmodule
