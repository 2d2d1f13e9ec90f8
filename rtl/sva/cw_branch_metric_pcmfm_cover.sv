// Cover properties of the saturation arms of cw_branch_metric_pcmfm, which line coverage cannot count
module cw_branch_metric_pcmfm_cover
  import cw_pkg::*;
  import cw_branch_metric_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              table_write,
    input logic signed [CW_BM_SUM_WIDTH-1:0] entry_i,
    input logic signed [CW_BM_SUM_WIDTH-1:0] entry_q,
    input logic signed [CW_BM_SUM_WIDTH-1:0] filter_i,
    input logic signed [CW_BM_SUM_WIDTH-1:0] filter_q
);

  localparam logic signed [CW_BM_SUM_WIDTH-1:0] ENTRY_HIGH = CW_BM_SUM_WIDTH'((1 << (CW_HYP_WIDTH - 1)) - 1);
  localparam logic signed [CW_BM_SUM_WIDTH-1:0] ENTRY_LOW = -CW_BM_SUM_WIDTH'(1 << (CW_HYP_WIDTH - 1));
  localparam logic signed [CW_BM_SUM_WIDTH-1:0] FILTER_HIGH = CW_BM_SUM_WIDTH'((1 << (CW_MF_WIDTH - 1)) - 1);
  localparam logic signed [CW_BM_SUM_WIDTH-1:0] FILTER_LOW = -CW_BM_SUM_WIDTH'(1 << (CW_MF_WIDTH - 1));

  logic armed;

  cw_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  default disable iff (!(rst_n & armed));

  // saturate_entry, on both parts of a table write
  SaturateEntryHigh :
  cover property (@(posedge clk) table_write && (entry_i > ENTRY_HIGH || entry_q > ENTRY_HIGH));

  SaturateEntryLow :
  cover property (@(posedge clk) table_write && (entry_i < ENTRY_LOW || entry_q < ENTRY_LOW));

  // saturate_filter, on both filter outputs
  SaturateFilterHigh :
  cover property (@(posedge clk) filter_i > FILTER_HIGH || filter_q > FILTER_HIGH);

  SaturateFilterLow :
  cover property (@(posedge clk) filter_i < FILTER_LOW || filter_q < FILTER_LOW);

endmodule

bind cw_branch_metric_pcmfm cw_branch_metric_pcmfm_cover u_cw_branch_metric_pcmfm_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .table_write(result_mine && (result_step >= CW_BM_STEP_WIDTH'(FILTER_JOBS))),
    .entry_i    ($signed(multiply_result.total[0]) >>> EXPECTED_SHIFT),
    .entry_q    ($signed(multiply_result.total[1]) >>> EXPECTED_SHIFT),
    .filter_i   (filter_i_q >>> FILTER_SHIFT),
    .filter_q   (filter_q_q >>> FILTER_SHIFT)
);
