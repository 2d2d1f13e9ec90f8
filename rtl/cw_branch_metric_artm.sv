// ARTM hypothesis table of one symbol on the shared multipliers. We rotate y2 by the tilt first, then
// y0 and y1 by the tilt and the candidate phase steps, and then the energy terms, so that the weighted
// y2 products of the last eight jobs can be summed straight into the table. Each weight job also gives
// the mirrored entry (3 - c, 3 - u), whose weight is the conjugate. The energy jobs carry the tail
// terms of the phase errors on their two idle multipliers, and each one also gives its mirrored, negated
// entry.
module cw_branch_metric_artm
  import cw_pkg::*;
  import cw_branch_metric_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                   prep_artm_take,
    input logic                                   prep_artm_adopt,
    // The table needs y0, y1, y2 and the flush and parity of the tag
    /* verilator lint_off UNUSEDSIGNAL */
    input cw_mf_record_t                          prep_artm_record,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [CW_ARTM_GAIN_WIDTH-1:0] ctrl_artm_energy_gain,

    output logic       artm_job_valid,
    output cw_bm_job_t artm_job,
    input  logic       job_artm_grant,

    input logic          multiply_result_valid,
    input cw_bm_result_t multiply_result,

    output cw_bm_table_write_t                        artm_table_write,
    output logic                                      artm_prep_done,
    output logic               [CW_BM_TILT_WIDTH-1:0] artm_slot_tilt
);

  localparam int unsigned STEP_TILT = 0;
  localparam int unsigned STEP_FIRST = 1;
  localparam int unsigned STEP_LOW = 5;
  localparam int unsigned STEP_HIGH = 7;
  localparam int unsigned STEP_ENERGY = 9;
  localparam int unsigned STEP_WEIGHT = 13;
  localparam int unsigned STEP_LAST = 20;
  localparam int unsigned WEIGHT_SHIFT = 12;
  localparam int unsigned ENERGY_SHIFT = 16;
  localparam int unsigned PARTIAL_WIDTH = CW_BM_ROTATED_WIDTH + 2;
  localparam int unsigned TOTAL_WIDTH = CW_BM_SUM_WIDTH - WEIGHT_SHIFT + 1;
  localparam int unsigned UNITS = 4;

  typedef struct packed {
    logic signed [PARTIAL_WIDTH-1:0] q;
    logic signed [PARTIAL_WIDTH-1:0] i;
  } partial_t;

  // Rotation index of a job as tau + multiple * k
  function automatic logic [CW_BM_TILT_WIDTH-1:0] tilt_index(logic [CW_BM_TILT_WIDTH-1:0] tilt,
                                                             logic parity, int multiple);
    return tilt + CW_BM_TILT_WIDTH'((4 + int'(parity)) * multiple);
  endfunction

  // A rotation of a record fits in 17 bits, so the top bits of the sums are not read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cw_bm_rotated_t rounded_rotation(logic [CW_BM_SUM_WIDTH-1:0] sum_i,
                                                      logic [CW_BM_SUM_WIDTH-1:0] sum_q);
    cw_bm_rotated_t value;
    value.i = $signed(sum_i[CW_BM_ROTATION_SHIFT+:CW_BM_ROTATED_WIDTH]);
    value.q = $signed(sum_q[CW_BM_ROTATION_SHIFT+:CW_BM_ROTATED_WIDTH]);
    return value;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic signed [CW_HYP_WIDTH-1:0] saturate(logic signed [TOTAL_WIDTH-1:0] value);
    if (value > TOTAL_WIDTH'((1 << (CW_HYP_WIDTH - 1)) - 1)) return (1 << (CW_HYP_WIDTH - 1)) - 1;
    if (value < -TOTAL_WIDTH'(1 << (CW_HYP_WIDTH - 1))) return -(1 << (CW_HYP_WIDTH - 1));
    return CW_HYP_WIDTH'(value);
  endfunction

  function automatic cw_bm_entry_t table_entry(partial_t partial,
                                               logic signed [CW_BM_SUM_WIDTH-1:0] sum_i,
                                               logic signed [CW_BM_SUM_WIDTH-1:0] sum_q);
    cw_bm_entry_t entry;
    entry.i = saturate(TOTAL_WIDTH'(partial.i) + TOTAL_WIDTH'(sum_i >>> WEIGHT_SHIFT));
    entry.q = saturate(TOTAL_WIDTH'(partial.q) + TOTAL_WIDTH'(sum_q >>> WEIGHT_SHIFT));
    return entry;
  endfunction

  // Symbol state
  logic           [  CW_BM_TILT_WIDTH-1:0] tilt_q;
  logic           [  CW_BM_TILT_WIDTH-1:0] take_tilt;
  logic                                    parity_q;
  cw_cplx16_t     [     CW_NUM_PULSES-1:0] record_q;
  logic           [CW_ARTM_GAIN_WIDTH-1:0] gain_q;
  logic                                    issuing_q;
  logic           [  CW_BM_STEP_WIDTH-1:0] step_q;

  // Jobs
  cw_cplx16_t                              rotate_value;
  int                                      rotate_multiple;
  cw_bm_trig_t                             rotate_trig;
  cw_cplx16_t                              weight;
  logic           [                   2:0] table_index;
  logic           [                   1:0] energy_pair;
  logic           [  CW_BM_BIAS_WIDTH-1:0] energy_even;
  logic           [  CW_BM_BIAS_WIDTH-1:0] energy_odd;
  logic signed    [  CW_BM_BIAS_WIDTH-1:0] tail_even;
  logic signed    [  CW_BM_BIAS_WIDTH-1:0] tail_odd;

  // Results
  logic                                    result_mine;
  logic           [  CW_BM_STEP_WIDTH-1:0] result_step;
  cw_bm_rotated_t                          result_rotated;
  cw_bm_rotated_t                          tilted_q;
  cw_bm_rotated_t [             UNITS-1:0] first_q;
  cw_bm_rotated_t [                   1:0] low_q;
  cw_bm_rotated_t [                   1:0] high_q;
  partial_t       [             UNITS-1:0] partial_q;
  logic           [ CW_BM_ENTRY_WIDTH-1:0] result_index;
  logic           [ CW_BM_ENTRY_WIDTH-1:0] energy_index;
  logic           [ CW_BM_ENTRY_WIDTH-1:0] energy_odd_index;
  logic           [  CW_BM_BIAS_WIDTH-1:0] energy_even_bias;
  logic           [  CW_BM_BIAS_WIDTH-1:0] energy_odd_bias;
  logic           [                   1:0] result_unit;
  logic           [                   1:0] result_pair;
  logic           [ CW_BM_ENTRY_WIDTH-1:0] tail_index;
  logic           [ CW_BM_ENTRY_WIDTH-1:0] tail_odd_index;
  // Twice each product plus its rounding constant, whose top bits are read only up to the bias width
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed    [   CW_BM_SUM_WIDTH-1:0] energy_even_sum;
  logic signed    [   CW_BM_SUM_WIDTH-1:0] energy_odd_sum;
  logic signed    [   CW_BM_SUM_WIDTH-1:0] tail_even_sum;
  logic signed    [   CW_BM_SUM_WIDTH-1:0] tail_odd_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed    [  CW_BM_BIAS_WIDTH-1:0] tail_even_bias;
  logic signed    [  CW_BM_BIAS_WIDTH-1:0] tail_odd_bias;

  // Tilt, zero at every flush, and the record of the symbol
  assign take_tilt = prep_artm_record.tag.flush ? '0 : tilt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tilt_q <= '0;
    end else if (prep_artm_take) begin
      tilt_q <= take_tilt - CW_BM_TILT_WIDTH'(prep_artm_record.tag.parity ? 15 : 12);
    end
  end

  always_ff @(posedge clk) begin
    if (prep_artm_take) begin
      artm_slot_tilt <= take_tilt;
      parity_q       <= prep_artm_record.tag.parity;
      record_q       <= prep_artm_record.y;
    end
    if (prep_artm_take && prep_artm_adopt) begin
      gain_q <= ctrl_artm_energy_gain;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing_q <= 1'b0;
      step_q    <= '0;
    end else if (prep_artm_take) begin
      issuing_q <= 1'b1;
      step_q    <= '0;
    end else if (issuing_q && job_artm_grant) begin
      issuing_q <= step_q != CW_BM_STEP_WIDTH'(STEP_LAST);
      step_q    <= step_q + 1'b1;
    end
  end

  // Job operands
  always_comb begin
    rotate_value    = record_q[0];
    rotate_multiple = 0;
    case (step_q)
      CW_BM_STEP_WIDTH'(0): rotate_value = record_q[2];
      CW_BM_STEP_WIDTH'(1): rotate_multiple = -3;
      CW_BM_STEP_WIDTH'(2): rotate_multiple = -1;
      CW_BM_STEP_WIDTH'(3): rotate_multiple = 1;
      CW_BM_STEP_WIDTH'(4): rotate_multiple = 3;
      CW_BM_STEP_WIDTH'(5): begin
        rotate_value    = record_q[1];
        rotate_multiple = -1;
      end
      CW_BM_STEP_WIDTH'(6): begin
        rotate_value    = record_q[1];
        rotate_multiple = 1;
      end
      CW_BM_STEP_WIDTH'(7): begin
        rotate_value    = record_q[1];
        rotate_multiple = -2;
      end
      CW_BM_STEP_WIDTH'(8): begin
        rotate_value    = record_q[1];
        rotate_multiple = 2;
      end
      default: ;
    endcase
  end

  assign rotate_trig = cw_bm_rotation(tilt_index(artm_slot_tilt, parity_q, rotate_multiple));
  assign table_index = 3'(step_q - CW_BM_STEP_WIDTH'(STEP_WEIGHT));
  assign weight = cw_bm_artm_weight({parity_q, table_index});
  assign energy_pair = 2'(step_q - CW_BM_STEP_WIDTH'(STEP_ENERGY));
  assign energy_even = cw_bm_artm_energy({parity_q, energy_pair, 1'b0});
  assign energy_odd = cw_bm_artm_energy({parity_q, energy_pair, 1'b1});
  assign tail_even = cw_bm_artm_psp_bias({parity_q, energy_pair, 1'b0});
  assign tail_odd = cw_bm_artm_psp_bias({parity_q, energy_pair, 1'b1});

  assign artm_job_valid = issuing_q;

  always_comb begin
    artm_job       = '0;
    artm_job.owner = CW_BM_OWNER_ARTM;
    artm_job.step  = step_q;
    if (step_q >= CW_BM_STEP_WIDTH'(STEP_WEIGHT)) begin
      artm_job.shift = CW_BM_SHIFT_WIDTH'(WEIGHT_SHIFT);
      artm_job.a[0]  = CW_BM_A_WIDTH'(tilted_q.i);
      artm_job.a[1]  = CW_BM_A_WIDTH'(tilted_q.q);
      artm_job.a[2]  = CW_BM_A_WIDTH'(tilted_q.q);
      artm_job.a[3]  = CW_BM_A_WIDTH'(tilted_q.i);
      artm_job.b[0]  = CW_BM_B_WIDTH'(weight.i);
      artm_job.b[1]  = CW_BM_B_WIDTH'(weight.q);
      artm_job.b[2]  = CW_BM_B_WIDTH'(weight.i);
      artm_job.b[3]  = CW_BM_B_WIDTH'(weight.q);
    end else if (step_q >= CW_BM_STEP_WIDTH'(STEP_ENERGY)) begin
      artm_job.shift = CW_BM_SHIFT_WIDTH'(ENERGY_SHIFT);
      artm_job.a[0]  = CW_BM_A_WIDTH'(energy_even);
      artm_job.a[1]  = CW_BM_A_WIDTH'(tail_even);
      artm_job.a[2]  = CW_BM_A_WIDTH'(energy_odd);
      artm_job.a[3]  = CW_BM_A_WIDTH'(tail_odd);
      artm_job.b[0]  = CW_BM_B_WIDTH'(gain_q);
      artm_job.b[1]  = CW_BM_B_WIDTH'(gain_q);
      artm_job.b[2]  = CW_BM_B_WIDTH'(gain_q);
      artm_job.b[3]  = CW_BM_B_WIDTH'(gain_q);
    end else begin
      artm_job.shift = CW_BM_SHIFT_WIDTH'(CW_BM_ROTATION_SHIFT);
      artm_job.a[0]  = CW_BM_A_WIDTH'(rotate_value.i);
      artm_job.a[1]  = CW_BM_A_WIDTH'(rotate_value.q);
      artm_job.a[2]  = CW_BM_A_WIDTH'(rotate_value.q);
      artm_job.a[3]  = CW_BM_A_WIDTH'(rotate_value.i);
      artm_job.b[0]  = CW_BM_B_WIDTH'(rotate_trig.cos);
      artm_job.b[1]  = CW_BM_B_WIDTH'(rotate_trig.sin);
      artm_job.b[2]  = CW_BM_B_WIDTH'(rotate_trig.cos);
      artm_job.b[3]  = CW_BM_B_WIDTH'(rotate_trig.sin);
    end
  end

  // Results in job order
  assign result_mine = multiply_result_valid && (multiply_result.owner == CW_BM_OWNER_ARTM);
  assign result_step = multiply_result.step;
  assign result_rotated = rounded_rotation(multiply_result.total[0], multiply_result.total[1]);

  always_ff @(posedge clk) begin
    if (result_mine) begin
      if (result_step == CW_BM_STEP_WIDTH'(STEP_TILT)) begin
        tilted_q <= result_rotated;
      end
      for (int unsigned unit = 0; unit < UNITS; unit++) begin
        if (result_step == CW_BM_STEP_WIDTH'(STEP_FIRST + unit)) begin
          first_q[unit] <= result_rotated;
        end
      end
      for (int unsigned sign = 0; sign < 2; sign++) begin
        if (result_step == CW_BM_STEP_WIDTH'(STEP_LOW + sign)) begin
          low_q[sign] <= result_rotated;
        end
        if (result_step == CW_BM_STEP_WIDTH'(STEP_HIGH + sign)) begin
          high_q[sign] <= result_rotated;
        end
      end
    end
  end

  // y0 and y1 terms of every u, once the last of them is in
  always_ff @(posedge clk) begin
    if (result_mine && (result_step == CW_BM_STEP_WIDTH'(STEP_ENERGY))) begin
      for (int unsigned unit = 0; unit < UNITS; unit++) begin
        partial_q[unit].i <= PARTIAL_WIDTH'(first_q[unit].i) + PARTIAL_WIDTH'(low_q[unit%2].i) +
            PARTIAL_WIDTH'(high_q[unit/2].i);
        partial_q[unit].q <= PARTIAL_WIDTH'(first_q[unit].q) + PARTIAL_WIDTH'(low_q[unit%2].q) +
            PARTIAL_WIDTH'(high_q[unit/2].q);
      end
    end
  end

  // Table entries and energy terms
  assign result_index = {1'b0, 3'(result_step - CW_BM_STEP_WIDTH'(STEP_WEIGHT))};
  assign result_unit = result_index[1:0];
  assign result_pair = 2'(result_step - CW_BM_STEP_WIDTH'(STEP_ENERGY));
  assign energy_index = {1'b0, result_pair, 1'b0};
  assign energy_odd_index = {1'b0, result_pair, 1'b1};

  // Energy and tail products of a job from its pair sums p0 + p1, p2 - p3, p0 - p1 and p2 + p3. The
  // sums carry the rounding constant once each, so the two that are added keep it twice and the two
  // that are subtracted get it back twice before the shift by one more bit.
  assign energy_even_sum = multiply_result.total[0] + multiply_result.total[2];
  assign energy_odd_sum = multiply_result.total[3] + multiply_result.total[1];
  assign tail_even_sum = multiply_result.total[0] - multiply_result.total[2] +
      CW_BM_SUM_WIDTH'(1 << ENERGY_SHIFT);
  assign tail_odd_sum = multiply_result.total[3] - multiply_result.total[1] +
      CW_BM_SUM_WIDTH'(1 << ENERGY_SHIFT);
  assign energy_even_bias = energy_even_sum[ENERGY_SHIFT+1+:CW_BM_BIAS_WIDTH];
  assign energy_odd_bias = energy_odd_sum[ENERGY_SHIFT+1+:CW_BM_BIAS_WIDTH];
  assign tail_even_bias = tail_even_sum[ENERGY_SHIFT+1+:CW_BM_BIAS_WIDTH];
  assign tail_odd_bias = tail_odd_sum[ENERGY_SHIFT+1+:CW_BM_BIAS_WIDTH];
  assign tail_index = {1'b0, result_pair, 1'b0};
  assign tail_odd_index = {1'b0, result_pair, 1'b1};

  // The mirrored tail term is rsh(-x, 16), which is -rsh(x, 16) except on an exact half, where it is
  // one more
  function automatic logic [CW_BM_BIAS_WIDTH-1:0] tail_mirror(
      logic [ENERGY_SHIFT+CW_BM_BIAS_WIDTH:0] sum);
    return CW_BM_BIAS_WIDTH'(-$signed(sum[ENERGY_SHIFT+1+:CW_BM_BIAS_WIDTH])) +
        CW_BM_BIAS_WIDTH'(sum[ENERGY_SHIFT:0] == '0);
  endfunction

  always_comb begin
    artm_table_write = '0;
    if (result_mine && (result_step >= CW_BM_STEP_WIDTH'(STEP_WEIGHT))) begin
      artm_table_write.entry_write[result_index] = 1'b1;
      artm_table_write.entry_write[~result_index] = 1'b1;
      artm_table_write.entry[result_index] =
          table_entry(partial_q[result_unit], multiply_result.total[0], multiply_result.total[1]);
      artm_table_write.entry[~result_index] =
          table_entry(partial_q[~result_unit], multiply_result.total[2], multiply_result.total[3]);
    end else if (result_mine && (result_step >= CW_BM_STEP_WIDTH'(STEP_ENERGY))) begin
      artm_table_write.bias_write[energy_index]      = 1'b1;
      artm_table_write.bias_write[~energy_index]     = 1'b1;
      artm_table_write.bias_write[energy_odd_index]  = 1'b1;
      artm_table_write.bias_write[~energy_odd_index] = 1'b1;
      artm_table_write.bias[energy_index]            = energy_even_bias;
      artm_table_write.bias[~energy_index]           = energy_even_bias;
      artm_table_write.bias[energy_odd_index]        = energy_odd_bias;
      artm_table_write.bias[~energy_odd_index]       = energy_odd_bias;
      artm_table_write.psp_bias_write[tail_index]    = 1'b1;
      artm_table_write.psp_bias_write[~tail_index]   = 1'b1;
      artm_table_write.psp_bias_write[tail_odd_index]  = 1'b1;
      artm_table_write.psp_bias_write[~tail_odd_index] = 1'b1;
      artm_table_write.psp_bias[tail_index]          = tail_even_bias;
      artm_table_write.psp_bias[~tail_index]         = tail_mirror(tail_even_sum[ENERGY_SHIFT+CW_BM_BIAS_WIDTH:0]);
      artm_table_write.psp_bias[tail_odd_index]      = tail_odd_bias;
      artm_table_write.psp_bias[~tail_odd_index]     = tail_mirror(tail_odd_sum[ENERGY_SHIFT+CW_BM_BIAS_WIDTH:0]);
    end
  end

  assign artm_prep_done = result_mine && (result_step == CW_BM_STEP_WIDTH'(STEP_LAST));

endmodule
