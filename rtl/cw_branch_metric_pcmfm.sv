// PCM/FM hypothesis table of one record on the shared multipliers. Four jobs run the 7-tap feed-forward
// filter over the record and its delay line, and once v is summed eight jobs give w[e] = v conj(Z[e]).
// Both delay lines shift when the table is done and are cleared only by reset, because a flush does not
// change the record stream.
module cw_branch_metric_pcmfm
  import cw_pkg::*;
  import cw_branch_metric_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          prep_pcmfm_take,
    input logic          prep_pcmfm_adopt,
    // Only y0 and y_el of the record are used
    /* verilator lint_off UNUSEDSIGNAL */
    input cw_mf_record_t prep_pcmfm_record,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic       [      CW_PCMFM_TAPS-1:0][CW_TAP_WIDTH-1:0] ctrl_pcmfm_feed_forward,
    input cw_cplx16_t [CW_PCMFM_HYPOTHESES-1:0]                   ctrl_pcmfm_expected,
    input logic       [CW_PCMFM_HYPOTHESES-1:0][ CW_MF_WIDTH-1:0] ctrl_pcmfm_energy,
    input logic       [     CW_PHASE_WIDTH-1:0]                   ctrl_pcmfm_phase_step,

    output logic       pcmfm_job_valid,
    output cw_bm_job_t pcmfm_job,
    input  logic       job_pcmfm_grant,

    input logic          multiply_result_valid,
    input cw_bm_result_t multiply_result,

    output cw_bm_table_write_t                      pcmfm_table_write,
    output logic                                    pcmfm_prep_done,
    output cw_cplx16_t                              pcmfm_slot_early_late,
    output logic               [CW_PHASE_WIDTH-1:0] pcmfm_slot_phase_step
);

  localparam int unsigned RECORD_DELAY = CW_PCMFM_TAPS - 1;
  localparam int unsigned EARLY_LATE_DELAY = 5;
  localparam int unsigned FILTER_JOBS = (CW_PCMFM_TAPS + 1) / 2;
  localparam int unsigned STEP_LAST = FILTER_JOBS + CW_PCMFM_HYPOTHESES - 1;
  localparam int unsigned FILTER_SHIFT = 13;
  localparam int unsigned EXPECTED_SHIFT = 13;

  function automatic logic signed [CW_HYP_WIDTH-1:0] saturate_entry(
      logic signed [CW_BM_SUM_WIDTH-1:0] sum);
    logic signed [CW_BM_SUM_WIDTH-1:0] value;
    value = sum >>> EXPECTED_SHIFT;
    if (value > CW_BM_SUM_WIDTH'((1 << (CW_HYP_WIDTH - 1)) - 1))
      return (1 << (CW_HYP_WIDTH - 1)) - 1;
    if (value < -CW_BM_SUM_WIDTH'(1 << (CW_HYP_WIDTH - 1))) return -(1 << (CW_HYP_WIDTH - 1));
    return CW_HYP_WIDTH'(value);
  endfunction

  function automatic logic signed [CW_MF_WIDTH-1:0] saturate_filter(
      logic signed [CW_BM_SUM_WIDTH-1:0] sum);
    logic signed [CW_BM_SUM_WIDTH-1:0] value;
    value = sum >>> FILTER_SHIFT;
    if (value > CW_BM_SUM_WIDTH'((1 << (CW_MF_WIDTH - 1)) - 1)) return (1 << (CW_MF_WIDTH - 1)) - 1;
    if (value < -CW_BM_SUM_WIDTH'(1 << (CW_MF_WIDTH - 1))) return -(1 << (CW_MF_WIDTH - 1));
    return CW_MF_WIDTH'(value);
  endfunction

  // Tables of the epoch
  logic        [      CW_PCMFM_TAPS-1:0][CW_TAP_WIDTH-1:0] feed_forward_q;
  cw_cplx16_t  [CW_PCMFM_HYPOTHESES-1:0]                   expected_q;
  logic        [CW_PCMFM_HYPOTHESES-1:0][ CW_MF_WIDTH-1:0] energy_q;

  // Records
  cw_cplx16_t  [      CW_PCMFM_TAPS-1:0]                   history;
  cw_cplx16_t                                              record_q;
  cw_cplx16_t                                              early_late_q;
  cw_cplx16_t  [       RECORD_DELAY-1:0]                   record_line_q;
  cw_cplx16_t  [   EARLY_LATE_DELAY-1:0]                   early_late_line_q;

  // Jobs
  logic                                                    issuing_q;
  logic        [   CW_BM_STEP_WIDTH-1:0]                   step_q;
  logic                                                    filter_step;
  logic        [                    1:0]                   pair;
  logic        [                    2:0]                   hypothesis;
  cw_cplx16_t                                              newer;
  cw_cplx16_t                                              older;
  logic        [       CW_TAP_WIDTH-1:0]                   newer_tap;
  logic        [       CW_TAP_WIDTH-1:0]                   older_tap;

  // Results
  logic                                                    result_mine;
  logic        [   CW_BM_STEP_WIDTH-1:0]                   result_step;
  logic                                                    filtered_q;
  logic signed [    CW_BM_SUM_WIDTH-1:0]                   filter_i_q;
  logic signed [    CW_BM_SUM_WIDTH-1:0]                   filter_q_q;
  cw_cplx16_t                                              filtered;
  logic        [  CW_BM_ENTRY_WIDTH-1:0]                   result_hypothesis;

  // Tables of the epoch
  always_ff @(posedge clk) begin
    if (prep_pcmfm_take && prep_pcmfm_adopt) begin
      feed_forward_q        <= ctrl_pcmfm_feed_forward;
      expected_q            <= ctrl_pcmfm_expected;
      energy_q              <= ctrl_pcmfm_energy;
      pcmfm_slot_phase_step <= ctrl_pcmfm_phase_step;
    end
  end

  // Record and delay lines, y(m - 1) to y(m - 6) and y_el(m - 1) to y_el(m - 5)
  always_ff @(posedge clk) begin
    if (prep_pcmfm_take) begin
      record_q     <= prep_pcmfm_record.y[0];
      early_late_q <= prep_pcmfm_record.y_el;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_line_q     <= '0;
      early_late_line_q <= '0;
    end else if (pcmfm_prep_done) begin
      record_line_q     <= {record_line_q[RECORD_DELAY-2:0], record_q};
      early_late_line_q <= {early_late_line_q[EARLY_LATE_DELAY-2:0], early_late_q};
    end
  end

  assign history = {record_line_q, record_q};
  assign pcmfm_slot_early_late = early_late_line_q[EARLY_LATE_DELAY-1];

  // Job sequence, the hypotheses only once v is summed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing_q <= 1'b0;
      step_q    <= '0;
    end else if (prep_pcmfm_take) begin
      issuing_q <= 1'b1;
      step_q    <= '0;
    end else if (pcmfm_job_valid && job_pcmfm_grant) begin
      issuing_q <= step_q != CW_BM_STEP_WIDTH'(STEP_LAST);
      step_q    <= step_q + 1'b1;
    end
  end

  assign filter_step = step_q < CW_BM_STEP_WIDTH'(FILTER_JOBS);
  assign pcmfm_job_valid = issuing_q && (filter_step || filtered_q);

  // Feed-forward taps f[2j] and f[2j + 1] of job j
  assign pair = step_q[1:0];
  assign newer = history[{pair, 1'b0}];
  assign older = ({pair, 1'b1} < 3'(CW_PCMFM_TAPS)) ? history[{pair, 1'b1}] : '0;
  assign newer_tap = feed_forward_q[{pair, 1'b0}];
  assign older_tap = ({pair, 1'b1} < 3'(CW_PCMFM_TAPS)) ? feed_forward_q[{pair, 1'b1}] : '0;
  assign hypothesis = 3'(step_q - CW_BM_STEP_WIDTH'(FILTER_JOBS));
  assign filtered.i = saturate_filter(filter_i_q);
  assign filtered.q = saturate_filter(filter_q_q);

  always_comb begin
    pcmfm_job       = '0;
    pcmfm_job.owner = CW_BM_OWNER_PCMFM;
    pcmfm_job.step  = step_q;
    if (filter_step) begin
      pcmfm_job.shift = (step_q == '0) ? CW_BM_SHIFT_WIDTH'(FILTER_SHIFT) : '0;
      pcmfm_job.a[0]  = CW_BM_A_WIDTH'(newer.i);
      pcmfm_job.a[1]  = CW_BM_A_WIDTH'(older.i);
      pcmfm_job.a[2]  = CW_BM_A_WIDTH'(newer.q);
      pcmfm_job.a[3]  = CW_BM_A_WIDTH'(older.q);
      pcmfm_job.b[0]  = CW_BM_B_WIDTH'($signed(newer_tap));
      pcmfm_job.b[1]  = CW_BM_B_WIDTH'($signed(older_tap));
      pcmfm_job.b[2]  = CW_BM_B_WIDTH'($signed(newer_tap));
      pcmfm_job.b[3]  = CW_BM_B_WIDTH'($signed(older_tap));
    end else begin
      pcmfm_job.shift = CW_BM_SHIFT_WIDTH'(EXPECTED_SHIFT);
      pcmfm_job.a[0]  = CW_BM_A_WIDTH'(filtered.i);
      pcmfm_job.a[1]  = CW_BM_A_WIDTH'(filtered.q);
      pcmfm_job.a[2]  = CW_BM_A_WIDTH'(filtered.q);
      pcmfm_job.a[3]  = CW_BM_A_WIDTH'(filtered.i);
      pcmfm_job.b[0]  = CW_BM_B_WIDTH'(expected_q[hypothesis].i);
      pcmfm_job.b[1]  = CW_BM_B_WIDTH'(expected_q[hypothesis].q);
      pcmfm_job.b[2]  = CW_BM_B_WIDTH'(expected_q[hypothesis].i);
      pcmfm_job.b[3]  = CW_BM_B_WIDTH'(expected_q[hypothesis].q);
    end
  end

  // Filter sum, exact until v is rounded
  assign result_mine = multiply_result_valid && (multiply_result.owner == CW_BM_OWNER_PCMFM);
  assign result_step = multiply_result.step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filtered_q <= 1'b0;
    end else if (prep_pcmfm_take) begin
      filtered_q <= 1'b0;
    end else if (result_mine && (result_step == CW_BM_STEP_WIDTH'(FILTER_JOBS - 1))) begin
      filtered_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (result_mine && (result_step < CW_BM_STEP_WIDTH'(FILTER_JOBS))) begin
      filter_i_q <= ((result_step == '0) ? '0 : filter_i_q) + $signed(multiply_result.total[0]);
      filter_q_q <= ((result_step == '0) ? '0 : filter_q_q) + $signed(multiply_result.total[3]);
    end
  end

  // Hypotheses and their energy terms
  assign result_hypothesis = {1'b0, 3'(result_step - CW_BM_STEP_WIDTH'(FILTER_JOBS))};

  always_comb begin
    pcmfm_table_write = '0;
    if (result_mine && (result_step >= CW_BM_STEP_WIDTH'(FILTER_JOBS))) begin
      pcmfm_table_write.entry_write[result_hypothesis] = 1'b1;
      pcmfm_table_write.entry[result_hypothesis].i = saturate_entry(multiply_result.total[0]);
      pcmfm_table_write.entry[result_hypothesis].q = saturate_entry(multiply_result.total[1]);
      if (result_step == CW_BM_STEP_WIDTH'(FILTER_JOBS)) begin
        pcmfm_table_write.bias_write = CW_BM_ENTRIES'({CW_PCMFM_HYPOTHESES{1'b1}});
        for (int unsigned entry = 0; entry < CW_PCMFM_HYPOTHESES; entry++) begin
          pcmfm_table_write.bias[entry] = energy_q[entry];
        end
      end
    end
  end

  assign pcmfm_prep_done = result_mine && (result_step == CW_BM_STEP_WIDTH'(STEP_LAST));

endmodule
