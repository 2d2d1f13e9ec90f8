// One lane of the pass: the looked-up hypothesis rotated by the predecessor phase, less its bias. ARTM
// and PCM/FM take cos and sin from their tables in the lookup cycle and multiply in the next (PCM/FM
// adds the record's carrier phase first, ARTM with its acquisition on reads the NCO table at the full
// angle), and SOQPSK rotates by quarter turns and is delayed to the same latency. On an ARTM record
// with the fine phase running, two more products turn the predecessor's decided hypothesis of the
// symbol before by its full phase, and the imaginary part less the tail term leaves one cycle after the
// branch metric as the fine-phase step. Each lane has its own tables, because every lane reads a
// different phase in every cycle of a pass.
module cw_branch_metric_lane
  import cw_pkg::*;
  import cw_trellis_pkg::*;
  import cw_branch_metric_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                 lookup_lane_valid,
    input cw_mode_e                             lookup_lane_mode,
    input logic                                 lookup_lane_fine,
    input logic                                 lookup_lane_psp_on,
    input logic         [CW_PSP_RATE_WIDTH-1:0] lookup_lane_psp_rate,
    input cw_bm_entry_t                         lookup_lane_entry,
    input logic         [ CW_BM_BIAS_WIDTH-1:0] lookup_lane_bias,
    input logic         [   CW_PHASE_WIDTH-1:0] lookup_lane_phase,
    input logic         [   CW_PHASE_WIDTH-1:0] lookup_lane_turn,
    input logic                                 lookup_lane_fresh,
    input cw_bm_entry_t                         lookup_lane_error_entry,
    input logic         [ CW_BM_BIAS_WIDTH-1:0] lookup_lane_error_bias,
    input logic         [   CW_PHASE_WIDTH-1:0] lookup_lane_error_phase,

    output logic [      CW_BM_WIDTH-1:0] lane_acs_branch,
    output logic [CW_PSP_STEP_WIDTH-1:0] lane_acs_step
);

  localparam int unsigned PRODUCT_WIDTH = CW_HYP_WIDTH + CW_BM_TRIG_WIDTH;
  localparam int unsigned SUM_WIDTH = PRODUCT_WIDTH + 1;
  localparam int unsigned SHIFTED_WIDTH = CW_BM_WIDTH + 1;
  // Clamp limits of t = (2 e) >>> rate, whose step (t + 1) >>> 1 leaves the 12 bits beyond them
  localparam logic signed [SHIFTED_WIDTH-1:0] STEP_HIGH = SHIFTED_WIDTH'((1 << CW_PSP_STEP_WIDTH) - 1);
  localparam logic signed [SHIFTED_WIDTH-1:0] STEP_LOW = -SHIFTED_WIDTH'((1 << CW_PSP_STEP_WIDTH) + 1);

  typedef enum logic [1:0] {
    LANE_ZERO,
    LANE_QUARTER,
    LANE_ROTATE
  } lane_kind_e;

  lane_kind_e                           lookup_kind;
  logic                                 lookup_psp;
  cw_bm_trig_t                          artm_trig;
  logic         [   CW_PHASE_WIDTH-1:0] sine_phase;
  cw_bm_trig_t                          sine_trig;
  cw_bm_trig_t                          error_trig;
  logic signed  [      CW_BM_WIDTH-1:0] quarter;

  logic         [  CW_STEP_LATENCY-1:1] valid_q;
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
  // Every branch metric and every imaginary part fits in 20 bits after the rounding shift
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed  [        SUM_WIDTH-1:0] rotated_sum;
  logic signed  [        SUM_WIDTH-1:0] error_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  // Fine-phase step, its own operands so that they hold still while the fine phase does
  logic         [  CW_STEP_LATENCY-1:1] psp_q;
  logic         [CW_PSP_RATE_WIDTH-1:0] rate_s1;
  logic         [CW_PSP_RATE_WIDTH-1:0] rate_s2;
  logic         [CW_PSP_RATE_WIDTH-1:0] rate_s3;
  cw_bm_entry_t                         error_operand_s1;
  cw_bm_trig_t                          error_trig_s1;
  logic         [ CW_BM_BIAS_WIDTH-1:0] error_bias_s1;
  logic signed  [        SUM_WIDTH-1:0] error_offset_s2;
  logic signed  [    PRODUCT_WIDTH-1:0] error_cos_s2;
  logic signed  [    PRODUCT_WIDTH-1:0] error_sin_s2;
  logic signed  [      CW_BM_WIDTH-1:0] error_s3;
  logic signed  [    SHIFTED_WIDTH-1:0] error_doubled;
  logic signed  [    SHIFTED_WIDTH-1:0] shifted_s4;
  // The clamp keeps the rounded step inside its 12 bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed  [    SHIFTED_WIDTH-1:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  // The stages below are lookup, multiply, sum, bias and, for the step alone, its round and clamp
  if (CW_BRANCH_LATENCY != 4 || CW_STEP_LATENCY != 5) begin : g_latency
    $error("cw_branch_metric_lane has four stages to the branch metric and five to the step");
  end

  // Operand select and table lookup
  always_comb begin
    case (lookup_lane_mode)
      CW_MODE_SOQPSK_MIL, CW_MODE_SOQPSK_TG: lookup_kind = LANE_QUARTER;
      CW_MODE_PCMFM, CW_MODE_ARTM: lookup_kind = LANE_ROTATE;
      default: lookup_kind = LANE_ZERO;
    endcase
  end

  assign lookup_psp = lookup_lane_valid && lookup_lane_psp_on && !lookup_lane_fresh &&
      (lookup_lane_mode == CW_MODE_ARTM);
  assign artm_trig = cw_bm_rotation(lookup_lane_phase[CW_PHASE_WIDTH-1-:CW_BM_TILT_WIDTH]);
  assign sine_phase = lookup_lane_phase + lookup_lane_turn;

  cw_branch_metric_sine u_sine (
      .sine_phase(sine_phase),
      .sine_trig (sine_trig)
  );

  cw_branch_metric_sine u_error_sine (
      .sine_phase(lookup_lane_error_phase),
      .sine_trig (error_trig)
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
      psp_q   <= '0;
    end else begin
      valid_q <= {valid_q[CW_STEP_LATENCY-2:1], lookup_lane_valid};
      psp_q   <= {psp_q[CW_STEP_LATENCY-2:1], lookup_psp};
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
      bias_s1 <= lookup_lane_bias;
      trig_s1 <= ((lookup_lane_mode == CW_MODE_ARTM) && !lookup_lane_fine) ? artm_trig : sine_trig;
    end
    if (lookup_psp) begin
      rate_s1          <= lookup_lane_psp_rate;
      error_operand_s1 <= lookup_lane_error_entry;
      error_trig_s1    <= error_trig;
      error_bias_s1    <= lookup_lane_error_bias;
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
    if (psp_q[1]) begin
      rate_s2      <= rate_s1;
      error_cos_s2 <= PRODUCT_WIDTH'(error_operand_s1.q * error_trig_s1.cos);
      error_sin_s2 <= PRODUCT_WIDTH'(error_operand_s1.i * error_trig_s1.sin);
      error_offset_s2 <= SUM_WIDTH'(1 << (CW_BM_ROTATION_SHIFT - 1)) -
          (SUM_WIDTH'($signed(error_bias_s1)) <<< CW_BM_ROTATION_SHIFT);
    end
  end

  // Sum and round. The tail term is an integer after the shift, so it is taken off with the rounding
  // constant, and the error needs no stage of its own.
  assign rotated_sum = SUM_WIDTH'(product_cos_s2) + SUM_WIDTH'(product_sin_s2) +
      SUM_WIDTH'(1 << (CW_BM_ROTATION_SHIFT - 1));
  assign error_sum = SUM_WIDTH'(error_cos_s2) - SUM_WIDTH'(error_sin_s2) + error_offset_s2;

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
    if (psp_q[2]) begin
      rate_s3  <= rate_s2;
      error_s3 <= error_sum[CW_BM_ROTATION_SHIFT+:CW_BM_WIDTH];
    end
  end

  // Bias, and the phase error shifted by the rate with one fraction bit kept for the rounding
  assign error_doubled = {error_s3, 1'b0};

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      case (kind_s3)
        LANE_QUARTER: lane_acs_branch <= $unsigned(quarter_s3);
        LANE_ROTATE:
        lane_acs_branch <= $unsigned(rotated_s3 - CW_BM_WIDTH'($signed({1'b0, bias_s3})));
        default: lane_acs_branch <= '0;
      endcase
    end
    if (psp_q[3]) begin
      shifted_s4 <= error_doubled >>> rate_s3;
    end
  end

  // Round and clamp. The step is 0 on every other lookup.
  assign rounded = (shifted_s4 + SHIFTED_WIDTH'(1)) >>> 1;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      if (!psp_q[4]) begin
        lane_acs_step <= '0;
      end else if (shifted_s4 >= STEP_HIGH) begin
        lane_acs_step <= CW_PSP_STEP_WIDTH'((1 << (CW_PSP_STEP_WIDTH - 1)) - 1);
      end else if (shifted_s4 < STEP_LOW) begin
        lane_acs_step <= CW_PSP_STEP_WIDTH'(-(1 << (CW_PSP_STEP_WIDTH - 1)));
      end else begin
        lane_acs_step <= CW_PSP_STEP_WIDTH'(rounded);
      end
    end
  end

endmodule
