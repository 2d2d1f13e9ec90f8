// Loop inputs after every pass. SOQPSK rotates its decided hypothesis by quarter turns, and PCM/FM and
// ARTM run two jobs on the shared multipliers, the decided correlation and then the timing error. Every
// mode leaves here the same number of cycles after its decision.
module cw_branch_metric_decision
  import cw_pkg::*;
  import cw_trellis_pkg::*;
  import cw_branch_metric_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                                         acs_bm_decision_valid,
    input logic         [     CW_STATE_WIDTH-1:0]                       acs_bm_decision_state,
    input logic         [      CW_LANE_WIDTH-1:0]                       acs_bm_decision,
    // Each mode reads its own part of the hypothesis, the phase and the slot
    /* verilator lint_off UNUSEDSIGNAL */
    input logic         [CW_HYPOTHESIS_WIDTH-1:0]                       acs_bm_decision_hypothesis,
    input logic         [     CW_PHASE_WIDTH-1:0]                       acs_bm_decision_phase,
    input logic         [     CW_STATE_WIDTH-1:0]                       acs_bm_decision_predecessor,
    input cw_bm_slot_t                                                  slot_decision_slot,
    input cw_bm_entry_t [      CW_BM_ENTRIES-1:0]                       previous_decision_entry,
    input logic         [      CW_BM_ENTRIES-1:0][CW_BM_BIAS_WIDTH-1:0] previous_decision_bias,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [      CW_LANE_WIDTH-1:0]                       acs_bm_decision_previous,
    input logic         [      CW_LOCK_WIDTH-1:0]                       acs_bm_decision_distance,
    input logic         [  CW_PSP_STEP_WIDTH-1:0]                       acs_bm_decision_step,

    output logic       decision_job_valid,
    output cw_bm_job_t decision_job,

    input logic          multiply_result_valid,
    input cw_bm_result_t multiply_result,

    output logic           bm_loops_valid,
    output cw_loop_input_t bm_loops_input
);

  localparam int unsigned OUTPUT_DELAY = 6;
  localparam logic [CW_BM_STEP_WIDTH-1:0] STEP_CORRELATION = CW_BM_STEP_WIDTH'(0);
  localparam logic [CW_BM_STEP_WIDTH-1:0] STEP_TIMING = CW_BM_STEP_WIDTH'(1);

  typedef enum logic [1:0] {
    DECIDE_ZERO,
    DECIDE_QUARTER,
    DECIDE_PCMFM,
    DECIDE_ARTM
  } decide_kind_e;

  function automatic logic [1:0] alpha_index(logic [1:0] code);
    case (code)
      CW_ALPHA_MINUS: return 2'd0;
      CW_ALPHA_PLUS:  return 2'd2;
      default:        return 2'd1;
    endcase
  endfunction

  // Real part of exp(-j * quarter * pi / 2) * value
  function automatic logic signed [CW_CORR_WIDTH-1:0] rotate_real(
      logic signed [CW_CORR_WIDTH-1:0] value_i, logic signed [CW_CORR_WIDTH-1:0] value_q,
      logic [1:0] quarter);
    case (quarter)
      2'd0: return value_i;
      2'd1: return value_q;
      2'd2: return -value_i;
      default: return -value_q;
    endcase
  endfunction

  function automatic logic signed [CW_CORR_WIDTH-1:0] rounded(
      logic signed [CW_BM_SUM_WIDTH-1:0] sum);
    return CW_CORR_WIDTH'(sum >>> CW_BM_ROTATION_SHIFT);
  endfunction

  decide_kind_e                           kind;
  cw_bm_entry_t                           quarter_entry;
  logic           [                  1:0] quarter;
  logic           [                  1:0] early_late_quarter;
  logic           [                  1:0] ones;
  logic           [   CW_PHASE_WIDTH-1:0] timing_phase;
  logic           [                  3:0] previous_index;
  logic           [ CW_BM_TILT_WIDTH-1:0] artm_index;
  logic           [ CW_BM_TILT_WIDTH-1:0] artm_timing_index;
  logic           [   CW_PHASE_WIDTH-1:0] artm_phase;

  // Record of the symbol before, ARTM only
  cw_cplx16_t                             previous_early_late_q;
  logic           [ CW_BM_TILT_WIDTH-1:0] previous_tilt_q;
  logic                                   previous_parity_q;

  // Decision, held until its loop input leaves
  logic           [       OUTPUT_DELAY:1] valid_q;
  decide_kind_e                           kind_q;
  logic                                   first_q;
  cw_symbol_tag_t                         tag_q;
  logic           [   CW_STATE_WIDTH-1:0] state_q;
  logic           [    CW_LANE_WIDTH-1:0] decision_q;
  cw_cplx20_t                             quarter_correlation_q;
  logic signed    [    CW_CORR_WIDTH-1:0] quarter_timing_q;
  cw_bm_entry_t                           value_q;
  cw_cplx16_t                             early_late_q;
  logic           [   CW_PHASE_WIDTH-1:0] phase_q;
  logic           [   CW_PHASE_WIDTH-1:0] timing_phase_q;
  logic           [ CW_BM_TILT_WIDTH-1:0] artm_index_q;
  logic           [ CW_BM_TILT_WIDTH-1:0] artm_timing_q;
  logic           [    CW_LOCK_WIDTH-1:0] distance_q;
  logic                                   fine_q;
  logic           [CW_PSP_STEP_WIDTH-1:0] psp_step_q;
  logic signed    [ CW_BM_BIAS_WIDTH-1:0] tail_q;

  // Jobs and results
  logic                                   job_phase_timing;
  cw_bm_trig_t                            pcmfm_trig;
  cw_bm_trig_t                            artm_trig;
  cw_bm_trig_t                            job_trig;
  cw_cplx20_t                             correlation_q;
  logic signed    [    CW_CORR_WIDTH-1:0] timing_q;

  always_comb begin
    case (slot_decision_slot.mode)
      CW_MODE_SOQPSK_MIL, CW_MODE_SOQPSK_TG: kind = DECIDE_QUARTER;
      CW_MODE_PCMFM: kind = DECIDE_PCMFM;
      CW_MODE_ARTM: kind = DECIDE_ARTM;
      default: kind = DECIDE_ZERO;
    endcase
  end

  // SOQPSK, exact
  assign quarter_entry = slot_decision_slot.entry[alpha_index(acs_bm_decision_hypothesis[1:0])];
  assign quarter = acs_bm_decision_phase[CW_PHASE_WIDTH-1-:2];
  assign early_late_quarter = quarter + acs_bm_decision_hypothesis[1:0];

  // PCM/FM timing phase chi = psi + (2 ones(e) - 3) P
  assign ones = 2'(acs_bm_decision_hypothesis[0]) + 2'(acs_bm_decision_hypothesis[1]) +
      2'(acs_bm_decision_hypothesis[2]);

  always_comb begin
    case (ones)
      2'd0:
      timing_phase = acs_bm_decision_phase - CW_PHASE_WIDTH'(3) * slot_decision_slot.phase_step;
      2'd1: timing_phase = acs_bm_decision_phase - slot_decision_slot.phase_step;
      2'd2: timing_phase = acs_bm_decision_phase + slot_decision_slot.phase_step;
      default:
      timing_phase = acs_bm_decision_phase + CW_PHASE_WIDTH'(3) * slot_decision_slot.phase_step;
    endcase
  end

  // ARTM, one symbol late, on the table of the symbol before that the unit copies at the end of its pass.
  // The angle Phi* = 2^12 phi_S* + theta(S*), and tau + k (2 u' - 3) of the symbol before in pi/16 added
  // to it. Without the acquisition theta is 0 or 2^15, so the rotation index 2 Th' is bits 15:11 of the
  // angle.
  assign previous_index = {acs_bm_decision_previous, acs_bm_decision_predecessor[1:0]};
  assign artm_phase = {
    acs_bm_decision_phase[CW_PHASE_WIDTH-1:CW_ARTM_PHASE_SHIFT] +
        CW_ARTM_FULL_WIDTH'(acs_bm_decision_predecessor[CW_STATE_WIDTH-1-:3]),
    acs_bm_decision_phase[CW_ARTM_PHASE_SHIFT-1:0]
  };
  assign artm_index = artm_phase[CW_PHASE_WIDTH-1-:CW_BM_TILT_WIDTH];

  always_comb begin
    logic [CW_BM_TILT_WIDTH-1:0] step;
    step = CW_BM_TILT_WIDTH'(previous_parity_q ? 5 : 4);
    case (acs_bm_decision_predecessor[1:0])
      2'd0: artm_timing_index = previous_tilt_q - CW_BM_TILT_WIDTH'(3) * step;
      2'd1: artm_timing_index = previous_tilt_q - step;
      2'd2: artm_timing_index = previous_tilt_q + step;
      default: artm_timing_index = previous_tilt_q + CW_BM_TILT_WIDTH'(3) * step;
    endcase
  end

  always_ff @(posedge clk) begin
    if (acs_bm_decision_valid && (kind == DECIDE_ARTM)) begin
      previous_early_late_q <= slot_decision_slot.early_late;
      previous_tilt_q       <= slot_decision_slot.tilt;
      previous_parity_q     <= slot_decision_slot.tag.parity;
    end
  end

  // Decision capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q        <= '0;
      bm_loops_valid <= 1'b0;
    end else begin
      valid_q        <= {valid_q[OUTPUT_DELAY-1:1], acs_bm_decision_valid};
      bm_loops_valid <= valid_q[OUTPUT_DELAY];
    end
  end

  always_ff @(posedge clk) begin
    if (acs_bm_decision_valid) begin
      kind_q     <= kind;
      fine_q     <= slot_decision_slot.fine;
      first_q    <= slot_decision_slot.tag.flush;
      tag_q      <= slot_decision_slot.tag;
      state_q    <= acs_bm_decision_state;
      decision_q <= acs_bm_decision;
    end
    if (acs_bm_decision_valid && (kind == DECIDE_QUARTER)) begin
      quarter_correlation_q.i <= rotate_real(
          CW_CORR_WIDTH'(quarter_entry.i), CW_CORR_WIDTH'(quarter_entry.q), quarter
      );
      quarter_correlation_q.q <= rotate_real(
          CW_CORR_WIDTH'(quarter_entry.q), -CW_CORR_WIDTH'(quarter_entry.i), quarter
      );
      quarter_timing_q <= rotate_real(
          CW_CORR_WIDTH'(slot_decision_slot.early_late.i),
          CW_CORR_WIDTH'(slot_decision_slot.early_late.q),
          early_late_quarter
      );
    end
    // PCM/FM adds the carrier phase of its record to both phases
    if (acs_bm_decision_valid && (kind == DECIDE_PCMFM)) begin
      value_q        <= slot_decision_slot.entry[acs_bm_decision_hypothesis[2:0]];
      early_late_q   <= slot_decision_slot.early_late;
      phase_q        <= acs_bm_decision_phase + slot_decision_slot.turn;
      timing_phase_q <= timing_phase + slot_decision_slot.turn;
    end
    // With the acquisition on, C_q loses the tail that the best state's symbol adds to it, as the fine-phase
    // error does
    if (acs_bm_decision_valid && (kind == DECIDE_ARTM)) begin
      value_q <= previous_decision_entry[previous_index];
      early_late_q <= previous_early_late_q;
      distance_q <= acs_bm_decision_distance;
      psp_step_q <= acs_bm_decision_step;
      tail_q <= slot_decision_slot.fine ? $signed(
          previous_decision_bias[{acs_bm_decision_predecessor[1:0], acs_bm_decision_state[1:0]}]
      ) : '0;
    end
    if (acs_bm_decision_valid && (kind == DECIDE_ARTM) && !slot_decision_slot.fine) begin
      artm_index_q  <= artm_index;
      artm_timing_q <= artm_timing_index + artm_index;
    end
    // ARTM with the acquisition on rotates by the full angle from the NCO table, like PCM/FM
    if (acs_bm_decision_valid && (kind == DECIDE_ARTM) && slot_decision_slot.fine) begin
      phase_q        <= artm_phase;
      timing_phase_q <= artm_phase + {artm_timing_index, (CW_PHASE_WIDTH - CW_BM_TILT_WIDTH)'(0)};
    end
  end

  // Correlation job one cycle after the decision, timing job the cycle after
  assign job_phase_timing = valid_q[2];
  assign decision_job_valid = (valid_q[1] || valid_q[2]) &&
      ((kind_q == DECIDE_PCMFM) || (kind_q == DECIDE_ARTM));

  cw_branch_metric_sine u_sine (
      .sine_phase(job_phase_timing ? timing_phase_q : phase_q),
      .sine_trig (pcmfm_trig)
  );

  assign artm_trig = cw_bm_rotation(job_phase_timing ? artm_timing_q : artm_index_q);
  assign job_trig  = ((kind_q == DECIDE_ARTM) && !fine_q) ? artm_trig : pcmfm_trig;

  always_comb begin
    decision_job       = '0;
    decision_job.owner = CW_BM_OWNER_DECISION;
    decision_job.shift = CW_BM_SHIFT_WIDTH'(CW_BM_ROTATION_SHIFT);
    decision_job.b[0]  = CW_BM_B_WIDTH'(job_trig.cos);
    decision_job.b[1]  = CW_BM_B_WIDTH'(job_trig.sin);
    if (job_phase_timing) begin
      decision_job.step = STEP_TIMING;
      decision_job.a[0] = CW_BM_A_WIDTH'(early_late_q.i);
      decision_job.a[1] = CW_BM_A_WIDTH'(early_late_q.q);
    end else begin
      decision_job.step = STEP_CORRELATION;
      decision_job.a[0] = value_q.i;
      decision_job.a[1] = value_q.q;
      decision_job.a[2] = value_q.q;
      decision_job.a[3] = value_q.i;
      decision_job.b[2] = CW_BM_B_WIDTH'(job_trig.cos);
      decision_job.b[3] = CW_BM_B_WIDTH'(job_trig.sin);
    end
  end

  always_ff @(posedge clk) begin
    if (multiply_result_valid && (multiply_result.owner == CW_BM_OWNER_DECISION)) begin
      if (multiply_result.step == STEP_CORRELATION) begin
        correlation_q.i <= rounded(multiply_result.total[0]);
        correlation_q.q <= rounded(multiply_result.total[1]);
      end else begin
        timing_q <= rounded(multiply_result.total[0]);
      end
    end
  end

  // Loop input
  always_ff @(posedge clk) begin
    if (valid_q[OUTPUT_DELAY]) begin
      bm_loops_input.tag           <= tag_q;
      bm_loops_input.best_state    <= state_q;
      bm_loops_input.decision      <= decision_q;
      bm_loops_input.best_distance <= (kind_q == DECIDE_ARTM) ? distance_q : '0;
      bm_loops_input.psp_step      <= ((kind_q == DECIDE_ARTM) && !first_q) ? psp_step_q : '0;
      case (kind_q)
        DECIDE_QUARTER: begin
          bm_loops_input.correlation  <= quarter_correlation_q;
          bm_loops_input.timing_error <= quarter_timing_q;
        end
        DECIDE_PCMFM: begin
          bm_loops_input.correlation  <= correlation_q;
          bm_loops_input.timing_error <= timing_q;
        end
        DECIDE_ARTM: begin
          bm_loops_input.correlation.i <= first_q ? '0 : correlation_q.i;
          bm_loops_input.correlation.q <= first_q ? '0 : correlation_q.q - CW_CORR_WIDTH'(tail_q);
          bm_loops_input.timing_error  <= first_q ? '0 : timing_q;
        end
        default: begin
          bm_loops_input.correlation  <= '0;
          bm_loops_input.timing_error <= '0;
        end
      endcase
    end
  end

endmodule
