// Cover properties of the return-only function arms of cw_branch_metric, which line coverage cannot count
module cw_branch_metric_cover
  import cw_pkg::*;
  import cw_trellis_pkg::*;
(
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             lookup_valid,
    input cw_mode_e                                         lookup_mode,
    input logic     [CW_RADIX-1:0][CW_HYPOTHESIS_WIDTH-1:0] lookup_hypothesis
);

  logic soqpsk_lookup;
  logic alpha_minus;
  logic alpha_plus;
  logic alpha_zero;

  // The SOQPSK arm of entry_index calls alpha_index on the code of every lane
  assign soqpsk_lookup = lookup_valid && (lookup_mode != CW_MODE_PCMFM) && (lookup_mode != CW_MODE_ARTM);

  always_comb begin
    alpha_minus = 1'b0;
    alpha_plus  = 1'b0;
    alpha_zero  = 1'b0;
    for (int lane = 0; lane < CW_RADIX; lane++) begin
      alpha_minus |= lookup_hypothesis[lane][1:0] == CW_ALPHA_MINUS;
      alpha_plus |= lookup_hypothesis[lane][1:0] == CW_ALPHA_PLUS;
      alpha_zero  |= (lookup_hypothesis[lane][1:0] != CW_ALPHA_MINUS)
          && (lookup_hypothesis[lane][1:0] != CW_ALPHA_PLUS);
    end
  end

  logic armed;

  cw_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  default disable iff (!(rst_n & armed));

  // alpha_index
  AlphaIndexMinus :
  cover property (@(posedge clk) soqpsk_lookup && alpha_minus);

  AlphaIndexPlus :
  cover property (@(posedge clk) soqpsk_lookup && alpha_plus);

  AlphaIndexZero :
  cover property (@(posedge clk) soqpsk_lookup && alpha_zero);

  // entry_index
  EntryIndexPcmfm :
  cover property (@(posedge clk) lookup_valid && lookup_mode == CW_MODE_PCMFM);

  EntryIndexArtm :
  cover property (@(posedge clk) lookup_valid && lookup_mode == CW_MODE_ARTM);

  EntryIndexSoqpsk :
  cover property (@(posedge clk) soqpsk_lookup);

endmodule

bind cw_branch_metric cw_branch_metric_cover u_cw_branch_metric_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .lookup_valid     (acs_bm_lookup_valid),
    .lookup_mode      (lookup_mode),
    .lookup_hypothesis(acs_bm_lookup_hypothesis)
);
