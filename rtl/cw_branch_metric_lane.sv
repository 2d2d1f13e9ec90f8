// One lane of the pass: the looked-up hypothesis rotated by the predecessor phase, less its bias. ARTM
// and PCM/FM take cos and sin from their tables in the lookup cycle and multiply in the next, SOQPSK
// rotates by whole quarter turns without a multiplier and is delayed to the same latency. PCM/FM adds
// the carrier phase of the record to the predecessor phase first. Each lane has its own copy of the
// tables, because every lane reads a different phase in every cycle of a pass.
module cw_branch_metric_lane
  import cw_pkg::*;
  import cw_trellis_pkg::*;
  import cw_branch_metric_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                lookup_lane_valid,
    input cw_mode_e                            lookup_lane_mode,
    input cw_bm_entry_t                        lookup_lane_entry,
    input logic         [CW_BM_BIAS_WIDTH-1:0] lookup_lane_bias,
    input logic         [  CW_PHASE_WIDTH-1:0] lookup_lane_phase,
    input logic         [  CW_PHASE_WIDTH-1:0] lookup_lane_turn,

    output logic [CW_BM_WIDTH-1:0] lane_acs_branch
);

  localparam int unsigned PRODUCT_WIDTH = CW_HYP_WIDTH + CW_BM_TRIG_WIDTH;
  localparam int unsigned SUM_WIDTH = PRODUCT_WIDTH + 1;

  typedef enum logic [1:0] {
    LANE_ZERO,
    LANE_QUARTER,
    LANE_ROTATE
  } lane_kind_e;

  lane_kind_e                           lookup_kind;
  cw_bm_trig_t                          artm_trig;
  logic         [   CW_PHASE_WIDTH-1:0] pcmfm_phase;
  cw_bm_trig_t                          pcmfm_trig;
  logic signed  [      CW_BM_WIDTH-1:0] quarter;

  logic         [CW_BRANCH_LATENCY-1:1] valid_q;
  lane_kind_e                           kind_s1;
  lane_kind_e                           kind_s2;
  lane_kind_e                           kind_s3;
  logic signed  [      CW_BM_WIDTH-1:0] quarter_s1;
  logic signed  [      CW_BM_WIDTH-1:0] quarter_s2;
  logic signed  [      CW_BM_WIDTH-1:0] quarter_s3;
  cw_bm_entry_t                         operand_s1;
  cw_bm_trig_t                          trig_s1;
  logic         [ CW_BM_BIAS_WIDTH-1:0] bias_s1;
  logic         [ CW_BM_BIAS_WIDTH-1:0] bias_s2;
  logic         [ CW_BM_BIAS_WIDTH-1:0] bias_s3;
  logic signed  [    PRODUCT_WIDTH-1:0] product_cos_s2;
  logic signed  [    PRODUCT_WIDTH-1:0] product_sin_s2;
  logic signed  [      CW_BM_WIDTH-1:0] rotated_s3;
  // Every branch metric fits in 20 bits after the rounding shift
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed  [        SUM_WIDTH-1:0] rotated_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  // The stages below are lookup, multiply, sum and bias
  if (CW_BRANCH_LATENCY != 4) begin : g_latency
    $error("cw_branch_metric_lane has four stages");
  end

  // Operand select and table lookup
  always_comb begin
    case (lookup_lane_mode)
      CW_MODE_SOQPSK_MIL, CW_MODE_SOQPSK_TG: lookup_kind = LANE_QUARTER;
      CW_MODE_PCMFM, CW_MODE_ARTM: lookup_kind = LANE_ROTATE;
      default: lookup_kind = LANE_ZERO;
    endcase
  end

  assign artm_trig   = cw_bm_rotation(lookup_lane_phase[CW_PHASE_WIDTH-1-:CW_BM_TILT_WIDTH]);

  assign pcmfm_phase = lookup_lane_phase + lookup_lane_turn;

  cw_branch_metric_sine u_sine (
      .sine_phase(pcmfm_phase),
      .sine_trig (pcmfm_trig)
  );

  always_comb begin
    case (lookup_lane_phase[CW_PHASE_WIDTH-1-:2])
      2'd0: quarter = CW_BM_WIDTH'(lookup_lane_entry.i);
      2'd1: quarter = CW_BM_WIDTH'(lookup_lane_entry.q);
      2'd2: quarter = -CW_BM_WIDTH'(lookup_lane_entry.i);
      default: quarter = -CW_BM_WIDTH'(lookup_lane_entry.q);
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[CW_BRANCH_LATENCY-2:1], lookup_lane_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_lane_valid) begin
      kind_s1 <= lookup_kind;
    end
    if (lookup_lane_valid && (lookup_kind == LANE_QUARTER)) begin
      quarter_s1 <= quarter;
    end
    if (lookup_lane_valid && (lookup_kind == LANE_ROTATE)) begin
      operand_s1 <= lookup_lane_entry;
      bias_s1    <= lookup_lane_bias;
      trig_s1    <= (lookup_lane_mode == CW_MODE_ARTM) ? artm_trig : pcmfm_trig;
    end
  end

  // Multiply
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      kind_s2 <= kind_s1;
    end
    if (valid_q[1] && (kind_s1 == LANE_QUARTER)) begin
      quarter_s2 <= quarter_s1;
    end
    if (valid_q[1] && (kind_s1 == LANE_ROTATE)) begin
      bias_s2        <= bias_s1;
      product_cos_s2 <= PRODUCT_WIDTH'(operand_s1.i * trig_s1.cos);
      product_sin_s2 <= PRODUCT_WIDTH'(operand_s1.q * trig_s1.sin);
    end
  end

  // Sum and round
  assign rotated_sum = SUM_WIDTH'(product_cos_s2) + SUM_WIDTH'(product_sin_s2) +
      SUM_WIDTH'(1 << (CW_BM_ROTATION_SHIFT - 1));

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      kind_s3 <= kind_s2;
    end
    if (valid_q[2] && (kind_s2 == LANE_QUARTER)) begin
      quarter_s3 <= quarter_s2;
    end
    if (valid_q[2] && (kind_s2 == LANE_ROTATE)) begin
      bias_s3    <= bias_s2;
      rotated_s3 <= rotated_sum[CW_BM_ROTATION_SHIFT+:CW_BM_WIDTH];
    end
  end

  // Bias
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      case (kind_s3)
        LANE_QUARTER: lane_acs_branch <= $unsigned(quarter_s3);
        LANE_ROTATE:
        lane_acs_branch <= $unsigned(rotated_s3 - CW_BM_WIDTH'($signed({1'b0, bias_s3})));
        default: lane_acs_branch <= '0;
      endcase
    end
  end

endmodule
