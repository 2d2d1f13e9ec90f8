// Checker for cw_agc
module cw_agc_checker
  import cw_pkg::*;
#(
    parameter  int unsigned GAIN_QUEUE_DEPTH = 6,
    localparam int unsigned GAIN_COUNT_WIDTH = $clog2(GAIN_QUEUE_DEPTH + 1)
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        ingress_agc_valid,
    input logic [  CW_INDEX_WIDTH-1:0] input_index,
    input logic [  CW_INDEX_WIDTH-1:0] last_index,
    input logic [GAIN_COUNT_WIDTH-1:0] gain_count_q,
    input logic                        gain_push,
    input logic                        gain_pop,
    input logic [  CW_INDEX_WIDTH-1:0] gain_push_index,
    input logic [  CW_INDEX_WIDTH-1:0] gain_head_index,
    input logic [                 1:0] window_count_q,
    input logic                        window_push,
    input logic                        window_pop,
    input logic                        window_read,
    input logic                        restart,
    input logic                        first_add,
    input logic                        first_flag,
    input logic                        gain_update,
    input logic [   CW_GAIN_WIDTH-1:0] gain_update_value,
    input logic [   CW_GAIN_WIDTH-1:0] gain_min,
    input logic [   CW_GAIN_WIDTH-1:0] gain_max,
    input logic                        agc_freq_valid,
    input logic                        agc_ctrl_output_saturation
);

  localparam logic [GAIN_COUNT_WIDTH-1:0] GAIN_FULL = GAIN_COUNT_WIDTH'(GAIN_QUEUE_DEPTH);

  // Distance of a gain effective index ahead of a sample index, negative once passed
  logic signed [CW_INDEX_WIDTH-1:0] head_lead;
  logic signed [CW_INDEX_WIDTH-1:0] push_lead;

  assign head_lead = $signed(gain_head_index - input_index);
  assign push_lead = $signed(gain_push_index - last_index);

  logic armed;
  logic checks_on;

  cw_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  assign checks_on = rst_n & armed;

  default disable iff (!checks_on); InputSpacing :
  assert property (@(posedge clk)
    ingress_agc_valid |=> !ingress_agc_valid [* CW_SAMPLE_SPACING - 1]);

  // Gain queue
  GainQueueNoOverflow :
  assert property (@(posedge clk) gain_push |-> gain_count_q < GAIN_FULL || gain_pop);

  GainNotOverdue :
  assert property (@(posedge clk) ingress_agc_valid && gain_count_q != '0 |-> head_lead >= 0);

  // A new gain is queued before the sample that uses it reaches the multiply
  GainInTime :
  assert property (@(posedge clk) gain_push |-> push_lead > 0);

  // Window queue
  WindowQueueNoOverflow :
  assert property (@(posedge clk) window_push |-> window_count_q < 2'd2 || window_pop);

  WindowQueueNoUnderflow :
  assert property (@(posedge clk) window_read |-> window_count_q != '0);

  // Nothing from before a disable is left when the AGC starts again
  RestartFindsQueuesEmpty :
  assert property (@(posedge clk) ingress_agc_valid && restart |-> gain_count_q == '0 && window_count_q == '0);

  // The first sample of a window always enters the sum
  WindowStartAdds :
  assert property (@(posedge clk) first_flag |-> first_add);

  // Gain limits, where the maximum wins when the two cross
  GainAtMostMax :
  assert property (@(posedge clk) gain_update |-> gain_update_value <= gain_max);

  GainAtLeastMin :
  assert property (@(posedge clk) gain_update && gain_min <= gain_max |-> gain_update_value >= gain_min);

  OutputKnown :
  assert property (@(posedge clk) !$isunknown({agc_freq_valid, agc_ctrl_output_saturation}));

  CoverTwoWindows :
  cover property (@(posedge clk) window_count_q == 2'd2);

  CoverCrossedLimits :
  cover property (@(posedge clk) gain_update && gain_min > gain_max);

endmodule

bind cw_agc cw_agc_checker #(
    .GAIN_QUEUE_DEPTH(GAIN_QUEUE_DEPTH)
) u_cw_agc_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .ingress_agc_valid         (ingress_agc_valid),
    .input_index               (ingress_agc_record.index),
    .last_index                (meta_q.index),
    .gain_count_q              (gain_count_q),
    .gain_push                 (gain_push),
    .gain_pop                  (ingress_agc_valid & gain_due),
    .gain_push_index           (gain_push_entry.effective_index),
    .gain_head_index           (gain_head.effective_index),
    .window_count_q            (window_count_q),
    .window_push               (ingress_agc_valid & sample_end),
    .window_pop                (window_pop),
    .window_read               (end_s[6] | update_valid_s9),
    .restart                   (restart),
    .first_add                 (add_s[5]),
    .first_flag                (first_s[5]),
    .gain_update               (update_valid_s9),
    .gain_update_value         (gain_clamped),
    .gain_min                  (window_head.gain_min),
    .gain_max                  (window_head.gain_max),
    .agc_freq_valid            (agc_freq_valid),
    .agc_ctrl_output_saturation(agc_ctrl_output_saturation)
);
