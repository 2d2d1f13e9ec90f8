// Checker for cw_freq_acq
module cw_freq_acq_checker
  import cw_pkg::*;
#(
    parameter  int unsigned FLL_QUEUE_DEPTH = 4,
    localparam int unsigned FLL_COUNT_WIDTH = $clog2(FLL_QUEUE_DEPTH + 1)
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       agc_freq_valid,
    input logic [ CW_INDEX_WIDTH-1:0] input_index,
    input logic [ CW_INDEX_WIDTH-1:0] last_index,
    input logic [FLL_COUNT_WIDTH-1:0] fll_count_q,
    input logic [FLL_COUNT_WIDTH-1:0] fll_read_pointer,
    input logic [   CW_NCO_WIDTH-1:0] fll_frequency,
    input logic                       fll_push,
    input logic                       fll_pop,
    input logic [ CW_INDEX_WIDTH-1:0] fll_push_index,
    input logic [ CW_INDEX_WIDTH-1:0] fll_head_index,
    input logic                       nco_busy,
    input logic                       freq_interp_valid
);

  localparam logic [FLL_COUNT_WIDTH-1:0] FLL_FULL = FLL_COUNT_WIDTH'(FLL_QUEUE_DEPTH);

  // Distance of an FLL effective index ahead of a sample index, negative once passed
  logic signed [CW_INDEX_WIDTH-1:0] head_lead;
  logic signed [CW_INDEX_WIDTH-1:0] push_lead;

  assign head_lead = $signed(fll_head_index - input_index);
  assign push_lead = $signed(fll_push_index - last_index);

  logic armed;
  logic checks_on;

  cw_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  assign checks_on = rst_n & armed;

  default disable iff (!checks_on);

  // The single record register and the three-cycle phase update rely on this spacing
  InputSpacing :
  assert property (@(posedge clk) agc_freq_valid |=> !agc_freq_valid [* CW_SAMPLE_SPACING - 1]);

  PhaseReadyForSample :
  assert property (@(posedge clk) agc_freq_valid |-> !nco_busy);

  // FLL queue
  FllQueueNoOverflow :
  assert property (@(posedge clk) fll_push |-> fll_count_q < FLL_FULL || fll_pop);

  FllNotOverdue :
  assert property (@(posedge clk) agc_freq_valid && fll_count_q != '0 |-> head_lead >= 0);

  // An FLL update is queued before the sample that must see it reaches the NCO
  FllInTime :
  assert property (@(posedge clk) fll_push |-> push_lead > 0);

  // The two sums that a pop loads were worked out from this head entry and register value
  logic [FLL_COUNT_WIDTH-1:0] read_pointer_d1;
  logic [FLL_COUNT_WIDTH-1:0] read_pointer_d2;
  logic [   CW_NCO_WIDTH-1:0] frequency_d1;
  logic [   CW_NCO_WIDTH-1:0] frequency_d2;
  logic [                2:1] queued_d;
  logic                       sums_settled;

  always_ff @(posedge clk) begin
    read_pointer_d1 <= fll_read_pointer;
    read_pointer_d2 <= read_pointer_d1;
    frequency_d1    <= fll_frequency;
    frequency_d2    <= frequency_d1;
    queued_d        <= {queued_d[1], fll_count_q != '0};
  end

  assign sums_settled = (&queued_d) && (read_pointer_d2 == fll_read_pointer) &&
      (frequency_d2 == fll_frequency) && (frequency_d1 == fll_frequency);

  FllSumsSettled :
  assert property (@(posedge clk) fll_pop |-> sums_settled);

  OutputKnown :
  assert property (@(posedge clk) !$isunknown(freq_interp_valid));

endmodule

bind cw_freq_acq cw_freq_acq_checker #(
    .FLL_QUEUE_DEPTH(FLL_QUEUE_DEPTH)
) u_cw_freq_acq_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .agc_freq_valid   (agc_freq_valid),
    .input_index      (agc_freq_record.index),
    .last_index       (meta_q.index),
    .fll_count_q      (fll_count_q),
    .fll_read_pointer (FLL_COUNT_WIDTH'(fll_read_pointer_q)),
    .fll_frequency    (fll_frequency_q),
    .fll_push         (fll_valid_f3),
    .fll_pop          (fll_pop),
    .fll_push_index   (fll_push_entry.effective_index),
    .fll_head_index   (fll_head.effective_index),
    .nco_busy         (nco_valid_s1 | nco_valid_s2 | nco_valid_s3),
    .freq_interp_valid(freq_interp_valid)
);
