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

  // Flops start random in simulation, and a reset synchronizer that powers up low holds its output low
  // for up to two edges without resetting gated flops. So the checks arm only on a reset that reaches
  // every flop: rst_n seen high and then low, or low at three edges in a row. The flags rely on their
  // declared start values and have no reset of their own.
  logic checks_on;
  /* verilator lint_off PROCASSINIT */
  logic reset_was_high = 1'b0;
  logic [1:0] reset_low_edges = 2'd0;
  logic armed = 1'b0;

  always @(posedge clk) begin
    reset_was_high <= rst_n;
    if (rst_n) begin
      reset_low_edges <= 2'd0;
    end else if (reset_low_edges != 2'd3) begin
      reset_low_edges <= reset_low_edges + 2'd1;
    end
    if (!rst_n && (reset_was_high || reset_low_edges == 2'd2)) begin
      armed <= 1'b1;
    end
  end
  /* verilator lint_on PROCASSINIT */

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
    .fll_push         (fll_valid_f3),
    .fll_pop          (fll_pop),
    .fll_push_index   (fll_push_entry.effective_index),
    .fll_head_index   (fll_head.effective_index),
    .nco_busy         (nco_valid_s1 | nco_valid_s2 | nco_valid_s3),
    .freq_interp_valid(freq_interp_valid)
);
