// Checker for cw_branch_metric_lane
module cw_branch_metric_lane_checker
  import cw_pkg::*;
  import cw_trellis_pkg::*;
  import cw_branch_metric_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 lookup_lane_valid,
    input cw_mode_e                             lookup_lane_mode,
    input logic                                 lookup_lane_fine,
    input logic                                 lookup_lane_psp_on,
    input logic                                 lookup_lane_fresh,
    input logic         [CW_PSP_STEP_WIDTH-1:0] lane_acs_step,
    input cw_bm_entry_t                         error_operand_s1,
    input cw_bm_trig_t                          error_trig_s1,
    input logic         [ CW_BM_BIAS_WIDTH-1:0] error_bias_s1,
    input logic                                 step_valid,
    input logic                                 step_psp,
    input logic                                 step_clamped_high,
    input logic                                 step_clamped_low
);

  logic armed;
  logic checks_on;

  cw_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  assign checks_on = rst_n & armed;

  // Lookups with the fine phase running, delayed to their step on an own line
  logic                       psp_lookup;
  logic [CW_STEP_LATENCY-1:0] valid_line_q;
  logic [CW_STEP_LATENCY-1:0] psp_line_q;

  assign psp_lookup = lookup_lane_valid && lookup_lane_psp_on && !lookup_lane_fresh &&
      (lookup_lane_mode == CW_MODE_ARTM);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_line_q <= '0;
      psp_line_q   <= '0;
    end else begin
      valid_line_q <= {valid_line_q[CW_STEP_LATENCY-2:0], lookup_lane_valid};
      psp_line_q   <= {psp_line_q[CW_STEP_LATENCY-2:0], psp_lookup};
    end
  end

  // The fine phase runs only on ARTM records of an epoch with the acquisition on
  PspOnlyArtmAcquisition :
  assert property (@(posedge clk) disable iff (!checks_on)
    lookup_lane_valid && lookup_lane_psp_on |-> (lookup_lane_mode == CW_MODE_ARTM) && lookup_lane_fine);

  // Every step of a lookup without the fine phase, or in the first pass of a trellis, is 0
  StepZeroWithoutPsp :
  assert property (@(posedge clk) disable iff (!checks_on)
    valid_line_q[CW_STEP_LATENCY-1] && !psp_line_q[CW_STEP_LATENCY-1] |-> lane_acs_step == '0);

  // The lane rounds the step in the cycle before it leaves
  StepOnTime :
  assert property (@(posedge clk) disable iff (!checks_on)
    (step_valid == valid_line_q[CW_STEP_LATENCY-2]) && (step_psp == psp_line_q[CW_STEP_LATENCY-2]));

  // The two products of the step keep their operands while the fine phase is off
  ErrorOperandsHeld :
  assert property (@(posedge clk) disable iff (!checks_on) !psp_lookup |=> $stable(
      {error_operand_s1, error_trig_s1, error_bias_s1}
  ));

  PspLookup :
  cover property (@(posedge clk) disable iff (!checks_on) psp_lookup);

  PspFreshLookup :
  cover property (@(posedge clk) disable iff (!checks_on)
    lookup_lane_valid && lookup_lane_psp_on && lookup_lane_fresh);

  StepClampedHigh :
  cover property (@(posedge clk) disable iff (!checks_on) step_clamped_high);

  StepClampedLow :
  cover property (@(posedge clk) disable iff (!checks_on) step_clamped_low);

endmodule

bind cw_branch_metric_lane cw_branch_metric_lane_checker u_cw_branch_metric_lane_checker (
    .clk(clk),
    .rst_n(rst_n),
    .lookup_lane_valid(lookup_lane_valid),
    .lookup_lane_mode(lookup_lane_mode),
    .lookup_lane_fine(lookup_lane_fine),
    .lookup_lane_psp_on(lookup_lane_psp_on),
    .lookup_lane_fresh(lookup_lane_fresh),
    .lane_acs_step(lane_acs_step),
    .error_operand_s1(error_operand_s1),
    .error_trig_s1(error_trig_s1),
    .error_bias_s1(error_bias_s1),
    .step_valid(valid_q[CW_STEP_LATENCY-1]),
    .step_psp(psp_q[CW_STEP_LATENCY-1]),
    .step_clamped_high (valid_q[CW_STEP_LATENCY-1] && psp_q[CW_STEP_LATENCY-1] && (shifted_s4 >= STEP_HIGH)),
    .step_clamped_low  (valid_q[CW_STEP_LATENCY-1] && psp_q[CW_STEP_LATENCY-1] && (shifted_s4 < STEP_LOW))
);
