// Cover properties of the saturation arms of cw_freq_acq, which line coverage cannot count
module cw_freq_acq_cover
  import cw_pkg::*;
#(
    parameter int unsigned FLL_SUM_WIDTH = CW_NCO_WIDTH + 1,
    parameter int unsigned FREQUENCY_SUM_WIDTH = CW_NCO_WIDTH + 1,
    parameter logic signed [CW_NCO_WIDTH-1:0] FREQUENCY_MAX = {1'b0, {(CW_NCO_WIDTH - 1) {1'b1}}},
    parameter logic signed [CW_NCO_WIDTH-1:0] FREQUENCY_MIN = {1'b1, {(CW_NCO_WIDTH - 1) {1'b0}}}
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  update,
    input logic signed [      FLL_SUM_WIDTH-1:0] updated_sum,
    input logic signed [FREQUENCY_SUM_WIDTH-1:0] stepped_sum
);

  logic armed;

  cw_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  default disable iff (!(rst_n & armed));

  // saturate_frequency
  SaturateFrequencyHigh :
  cover property (@(posedge clk) update && updated_sum > FLL_SUM_WIDTH'(FREQUENCY_MAX));

  SaturateFrequencyLow :
  cover property (@(posedge clk) update && updated_sum < FLL_SUM_WIDTH'(FREQUENCY_MIN));

  // saturate_sum
  SaturateSumHigh :
  cover property (@(posedge clk) update && stepped_sum > FREQUENCY_SUM_WIDTH'(FREQUENCY_MAX));

  SaturateSumLow :
  cover property (@(posedge clk) update && stepped_sum < FREQUENCY_SUM_WIDTH'(FREQUENCY_MIN));

endmodule

bind cw_freq_acq cw_freq_acq_cover #(
    .FLL_SUM_WIDTH      (FLL_SUM_WIDTH),
    .FREQUENCY_SUM_WIDTH(FREQUENCY_SUM_WIDTH),
    .FREQUENCY_MAX      (FREQUENCY_MAX),
    .FREQUENCY_MIN      (FREQUENCY_MIN)
) u_cw_freq_acq_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .update     (fll_count_q != '0),
    .updated_sum(FLL_SUM_WIDTH'(fll_frequency_q) + FLL_SUM_WIDTH'(fll_head.update)),
    .stepped_sum(FREQUENCY_SUM_WIDTH'(fll_updated_q) + FREQUENCY_SUM_WIDTH'(fll_head.disc_step))
);
