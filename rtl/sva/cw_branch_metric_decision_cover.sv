// Cover properties of the return-only function arms of cw_branch_metric_decision, which line coverage
// cannot count
module cw_branch_metric_decision_cover
  import cw_trellis_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] alpha_code,
    input logic       quarter_decision,
    input logic [1:0] quarter,
    input logic [1:0] early_late_quarter
);

  logic armed;

  cw_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  default disable iff (!(rst_n & armed));

  // alpha_index
  AlphaIndexMinus :
  cover property (@(posedge clk) quarter_decision && alpha_code == CW_ALPHA_MINUS);

  AlphaIndexPlus :
  cover property (@(posedge clk) quarter_decision && alpha_code == CW_ALPHA_PLUS);

  AlphaIndexZero :
  cover property (@(posedge clk)
    quarter_decision && alpha_code != CW_ALPHA_MINUS && alpha_code != CW_ALPHA_PLUS);

  // rotate_real, on the quarter of the correlation and of the timing error
  RotateReal0 :
  cover property (@(posedge clk) quarter_decision && (quarter == 2'd0 || early_late_quarter == 2'd0));

  RotateReal1 :
  cover property (@(posedge clk) quarter_decision && (quarter == 2'd1 || early_late_quarter == 2'd1));

  RotateReal2 :
  cover property (@(posedge clk) quarter_decision && (quarter == 2'd2 || early_late_quarter == 2'd2));

  RotateReal3 :
  cover property (@(posedge clk) quarter_decision && (quarter == 2'd3 || early_late_quarter == 2'd3));

endmodule

bind cw_branch_metric_decision cw_branch_metric_decision_cover u_cw_branch_metric_decision_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .alpha_code        (acs_bm_decision_hypothesis[1:0]),
    .quarter_decision  (acs_bm_decision_valid && (kind == DECIDE_QUARTER)),
    .quarter           (quarter),
    .early_late_quarter(early_late_quarter)
);
