// Channel frequency acquisition: NCO, derotator and cross-product FLL
//
// Each sample is derotated by the NCO phase, and the phase then advances by the FLL register plus the
// phase-loop integrator of the latest event. The FLL works on the derotated samples and queues each update
// tagged with the index four samples on, where the register takes it. That keeps the loop delay exact in
// samples whatever the gaps between them. A discriminator step riding on an event joins the queue entry of
// its sample and is added after that sample's update.
module cw_freq_acq
  import cw_pkg::*;
#(
    parameter int unsigned FLL_QUEUE_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // Only nco_frequency_init, fll_shift and the discriminator enable are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cw_chan_cfg_t ctrl_chan_pending_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic              agc_freq_valid,
    input cw_sample_record_t agc_freq_record,

    output logic                                 freq_interp_valid,
    output cw_sample_record_t                    freq_interp_record,
    output logic signed       [CW_NCO_WIDTH-1:0] freq_ctrl_fll_frequency
);

  localparam int unsigned COMPONENTS = 2;
  localparam int unsigned TABLE_WIDTH = CW_SINE_WIDTH - 1;
  localparam int unsigned TABLE_ADDRESS_WIDTH = 8;
  localparam int unsigned PHASE_ADDRESS_WIDTH = TABLE_ADDRESS_WIDTH + 2;
  localparam int unsigned ROTATION_FRACTION = 14;
  localparam int unsigned PRODUCT_WIDTH = CW_SAMPLE_WIDTH + CW_SINE_WIDTH;
  localparam int unsigned ROTATION_SUM_WIDTH = PRODUCT_WIDTH + 1;
  localparam int unsigned CROSS_WIDTH = 2 * CW_SAMPLE_WIDTH;
  localparam int unsigned ERROR_WIDTH = CROSS_WIDTH + 1;
  localparam int unsigned FLL_FRACTION = 16;
  localparam int unsigned FLL_STEP_WIDTH = ERROR_WIDTH + FLL_FRACTION;
  localparam int unsigned FLL_SUM_WIDTH = FLL_STEP_WIDTH + 1;
  localparam int unsigned FREQUENCY_SUM_WIDTH = CW_NCO_WIDTH + 1;
  localparam int unsigned FLL_POINTER_WIDTH = $clog2(FLL_QUEUE_DEPTH);
  localparam int unsigned FLL_COUNT_WIDTH = $clog2(FLL_QUEUE_DEPTH + 1);

  localparam logic signed [CW_SAMPLE_WIDTH-1:0] SAMPLE_MAX = {1'b0, {(CW_SAMPLE_WIDTH - 1) {1'b1}}};
  localparam logic signed [CW_SAMPLE_WIDTH-1:0] SAMPLE_MIN = {1'b1, {(CW_SAMPLE_WIDTH - 1) {1'b0}}};
  localparam logic signed [CW_NCO_WIDTH-1:0] FREQUENCY_MAX = {1'b0, {(CW_NCO_WIDTH - 1) {1'b1}}};
  localparam logic signed [CW_NCO_WIDTH-1:0] FREQUENCY_MIN = {1'b1, {(CW_NCO_WIDTH - 1) {1'b0}}};
  localparam logic signed [ROTATION_SUM_WIDTH-1:0] ROUNDING = ROTATION_SUM_WIDTH'(1 << (ROTATION_FRACTION - 1));

  typedef struct packed {
    logic [CW_INDEX_WIDTH-1:0] index;
    cw_sample_event_t          feedback;
  } sample_meta_t;

  typedef struct packed {
    logic signed [FLL_STEP_WIDTH-1:0] update;
    logic signed [CW_NCO_WIDTH-1:0]   disc_step;
    logic [CW_INDEX_WIDTH-1:0]        effective_index;
  } fll_entry_t;

  function automatic logic [FLL_POINTER_WIDTH-1:0] next_fll_pointer(
      logic [FLL_POINTER_WIDTH-1:0] pointer);
    return (pointer == FLL_POINTER_WIDTH'(FLL_QUEUE_DEPTH - 1)) ? '0 : pointer + 1'b1;
  endfunction

  function automatic logic signed [CW_NCO_WIDTH-1:0] saturate_frequency(
      logic signed [FLL_SUM_WIDTH-1:0] value);
    if (value > FLL_SUM_WIDTH'(FREQUENCY_MAX)) begin
      return FREQUENCY_MAX;
    end else if (value < FLL_SUM_WIDTH'(FREQUENCY_MIN)) begin
      return FREQUENCY_MIN;
    end
    return CW_NCO_WIDTH'(value);
  endfunction

  function automatic logic signed [CW_NCO_WIDTH-1:0] saturate_sum(
      logic signed [FREQUENCY_SUM_WIDTH-1:0] value);
    if (value > FREQUENCY_SUM_WIDTH'(FREQUENCY_MAX)) begin
      return FREQUENCY_MAX;
    end else if (value < FREQUENCY_SUM_WIDTH'(FREQUENCY_MIN)) begin
      return FREQUENCY_MIN;
    end
    return CW_NCO_WIDTH'(value);
  endfunction

  // Input stage
  sample_meta_t                               meta_q;
  logic                                       seen_q;
  logic             [CW_GAIN_SHIFT_WIDTH-1:0] fll_shift_active_q;
  logic             [CW_GAIN_SHIFT_WIDTH-1:0] fll_shift;
  logic                                       fll_enable_q;
  logic                                       fll_run;
  logic                                       disc_on_q;
  logic                                       disc_on;
  cw_sample_event_t                           feedback;

  // NCO
  logic signed      [       CW_NCO_WIDTH-1:0] fll_frequency_q;
  logic signed      [       CW_NCO_WIDTH-1:0] fll_updated_q;
  logic signed      [       CW_NCO_WIDTH-1:0] fll_stepped_q;
  logic signed      [       CW_NCO_WIDTH-1:0] phase_integral_q;
  logic             [       CW_NCO_WIDTH-1:0] phase_q;
  logic                                       nco_valid_s1;
  logic                                       nco_valid_s2;
  logic                                       nco_valid_s3;
  logic signed      [FREQUENCY_SUM_WIDTH-1:0] frequency_sum;
  logic signed      [       CW_NCO_WIDTH-1:0] frequency_s2;

  // Derotator
  logic             [                    5:1] valid_s;
  logic signed      [    CW_SAMPLE_WIDTH-1:0] input_s1               [     COMPONENTS];
  logic signed      [    CW_SAMPLE_WIDTH-1:0] input_s2               [     COMPONENTS];
  logic             [PHASE_ADDRESS_WIDTH-1:0] phase_address_s1;
  logic             [        TABLE_WIDTH-1:0] sine_rising;
  logic             [        TABLE_WIDTH-1:0] sine_falling;
  logic signed      [      CW_SINE_WIDTH-1:0] cosine;
  logic signed      [      CW_SINE_WIDTH-1:0] sine;
  logic signed      [      CW_SINE_WIDTH-1:0] cosine_s2;
  logic signed      [      CW_SINE_WIDTH-1:0] sine_s2;
  logic signed      [      PRODUCT_WIDTH-1:0] product_cosine_s3      [     COMPONENTS];
  logic signed      [      PRODUCT_WIDTH-1:0] product_sine_s3        [     COMPONENTS];
  logic signed      [ ROTATION_SUM_WIDTH-1:0] rotation_sum_s4        [     COMPONENTS];
  logic signed      [    CW_SAMPLE_WIDTH-1:0] output_s5              [     COMPONENTS];

  // FLL
  logic                                       fll_run_s1;
  logic                                       disc_on_s1;
  logic             [CW_GAIN_SHIFT_WIDTH-1:0] fll_shift_s1;
  logic                                       fll_valid_f1;
  logic                                       fll_valid_f2;
  logic                                       fll_valid_f3;
  logic                                       fll_start;
  logic                                       cross_start;
  logic                                       disc_step_present;
  logic                                       cross_valid_f1;
  logic signed      [       CW_NCO_WIDTH-1:0] disc_step_f1;
  logic             [CW_GAIN_SHIFT_WIDTH-1:0] fll_shift_f1;
  logic             [     CW_INDEX_WIDTH-1:0] fll_effective_index_f1;
  logic signed      [    CW_SAMPLE_WIDTH-1:0] previous_q             [     COMPONENTS];
  logic signed      [        CROSS_WIDTH-1:0] cross_first_f1;
  logic signed      [        CROSS_WIDTH-1:0] cross_second_f1;
  logic signed      [        ERROR_WIDTH-1:0] error_f2;
  logic signed      [     FLL_STEP_WIDTH-1:0] step_f3;

  // FLL queue
  fll_entry_t                                 fll_entry_q            [FLL_QUEUE_DEPTH];
  logic             [  FLL_POINTER_WIDTH-1:0] fll_write_pointer_q;
  logic             [  FLL_POINTER_WIDTH-1:0] fll_read_pointer_q;
  logic             [    FLL_COUNT_WIDTH-1:0] fll_count_q;
  fll_entry_t                                 fll_head;
  logic                                       fll_due;
  logic                                       fll_pop;
  fll_entry_t                                 fll_push_entry;

  // Configuration and event in effect
  assign feedback = agc_freq_record.feedback;
  assign fll_shift = (!seen_q || feedback.epoch_switch) ? ctrl_chan_pending_cfg.fll_shift : fll_shift_active_q;
  assign fll_run = feedback.correction_valid ? feedback.correction.fll_enable : fll_enable_q;
  assign disc_on = (!seen_q || feedback.epoch_switch) ? cw_freq_disc_runs(
      ctrl_chan_pending_cfg.mode, ctrl_chan_pending_cfg.freq_disc_enable
  ) : disc_on_q;

  assign fll_head = fll_entry_q[fll_read_pointer_q];
  assign fll_due = (fll_count_q != '0) && (fll_head.effective_index == agc_freq_record.index);
  assign fll_pop = agc_freq_valid & fll_due;

  // Next FLL register value, worked out from the queue head one add per cycle. An entry is queued at least
  // two samples ahead of its index, and the register and the head change only with a pop, so both sums are
  // settled three cycles after a pop, before the next sample.
  always_ff @(posedge clk) begin
    if (fll_count_q != '0) begin
      fll_updated_q <= saturate_frequency(
          FLL_SUM_WIDTH'(fll_frequency_q) + FLL_SUM_WIDTH'(fll_head.update)
      );
      fll_stepped_q <= saturate_sum(
          FREQUENCY_SUM_WIDTH'(fll_updated_q) + FREQUENCY_SUM_WIDTH'(fll_head.disc_step)
      );
    end
  end

  // The FLL register loads the initial frequency until the first sample, which counts as an epoch start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q             <= 1'b0;
      fll_shift_active_q <= '0;
      fll_enable_q       <= 1'b1;
      disc_on_q          <= 1'b0;
      fll_frequency_q    <= '0;
      phase_integral_q   <= '0;
    end else begin
      if (agc_freq_valid) begin
        seen_q             <= 1'b1;
        fll_shift_active_q <= fll_shift;
        fll_enable_q       <= fll_run;
        disc_on_q          <= disc_on;
        if (feedback.correction_valid) begin
          phase_integral_q <= feedback.correction.nco_frequency;
        end
      end
      if (!seen_q) begin
        fll_frequency_q <= ctrl_chan_pending_cfg.nco_frequency_init;
      end else if (fll_pop) begin
        fll_frequency_q <= fll_stepped_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (agc_freq_valid) begin
      meta_q.index    <= agc_freq_record.index;
      meta_q.feedback <= feedback;
    end
  end

  // NCO phase, three cycles per update and at least five between samples
  assign frequency_sum = FREQUENCY_SUM_WIDTH'(fll_frequency_q) + FREQUENCY_SUM_WIDTH'(phase_integral_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_valid_s1 <= 1'b0;
      nco_valid_s2 <= 1'b0;
      nco_valid_s3 <= 1'b0;
      phase_q      <= '0;
    end else begin
      nco_valid_s1 <= agc_freq_valid;
      nco_valid_s2 <= nco_valid_s1;
      nco_valid_s3 <= nco_valid_s2;
      if (nco_valid_s3) begin
        phase_q <= phase_q + frequency_s2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (nco_valid_s1) begin
      frequency_s2 <= (frequency_sum > FREQUENCY_SUM_WIDTH'(FREQUENCY_MAX)) ? FREQUENCY_MAX :
          (frequency_sum < FREQUENCY_SUM_WIDTH'(FREQUENCY_MIN)) ? FREQUENCY_MIN :
          CW_NCO_WIDTH'(frequency_sum);
    end
  end

  // Phase and sample into the derotator
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s <= '0;
    end else begin
      valid_s <= {valid_s[4:1], agc_freq_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (agc_freq_valid) begin
      input_s1[0]      <= agc_freq_record.sample.i;
      input_s1[1]      <= agc_freq_record.sample.q;
      phase_address_s1 <= phase_q[CW_NCO_WIDTH-1-:PHASE_ADDRESS_WIDTH];
      fll_run_s1       <= fll_run;
      disc_on_s1       <= disc_on;
      fll_shift_s1     <= fll_shift;
    end
  end

  // Quarter-wave table, folded by quadrant
  cw_sine_table u_sine_rising (
      .sine_address(phase_address_s1[TABLE_ADDRESS_WIDTH-1:0]),
      .sine_value  (sine_rising)
  );

  cw_sine_table u_sine_falling (
      .sine_address(~phase_address_s1[TABLE_ADDRESS_WIDTH-1:0]),
      .sine_value  (sine_falling)
  );

  always_comb begin
    unique case (phase_address_s1[PHASE_ADDRESS_WIDTH-1-:2])
      2'd0: begin
        cosine = CW_SINE_WIDTH'(sine_falling);
        sine   = CW_SINE_WIDTH'(sine_rising);
      end
      2'd1: begin
        cosine = -CW_SINE_WIDTH'(sine_rising);
        sine   = CW_SINE_WIDTH'(sine_falling);
      end
      2'd2: begin
        cosine = -CW_SINE_WIDTH'(sine_falling);
        sine   = -CW_SINE_WIDTH'(sine_rising);
      end
      default: begin
        cosine = CW_SINE_WIDTH'(sine_rising);
        sine   = -CW_SINE_WIDTH'(sine_falling);
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (valid_s[1]) begin
      cosine_s2   <= cosine;
      sine_s2     <= sine;
      input_s2[0] <= input_s1[0];
      input_s2[1] <= input_s1[1];
    end
  end

  // Derotation by exp(-j*phi)
  for (genvar c = 0; c < COMPONENTS; c++) begin : g_rotate
    logic signed [CW_SAMPLE_WIDTH+2-1:0] rounded;

    always_ff @(posedge clk) begin
      if (valid_s[2]) begin
        product_cosine_s3[c] <= input_s2[c] * cosine_s2;
        product_sine_s3[c]   <= input_s2[c] * sine_s2;
      end
    end

    assign rounded = (CW_SAMPLE_WIDTH + 2)'((rotation_sum_s4[c] + ROUNDING) >>> ROTATION_FRACTION);

    always_ff @(posedge clk) begin
      if (valid_s[4]) begin
        output_s5[c] <= (rounded > (CW_SAMPLE_WIDTH + 2)'(SAMPLE_MAX)) ? SAMPLE_MAX :
            (rounded < (CW_SAMPLE_WIDTH + 2)'(SAMPLE_MIN)) ? SAMPLE_MIN : CW_SAMPLE_WIDTH'(rounded);
      end
    end
  end

  // y_i = x_i cos + x_q sin and y_q = x_q cos - x_i sin
  always_ff @(posedge clk) begin
    if (valid_s[3]) begin
      rotation_sum_s4[0] <= ROTATION_SUM_WIDTH'(product_cosine_s3[0]) + ROTATION_SUM_WIDTH'(product_sine_s3[1]);
      rotation_sum_s4[1] <= ROTATION_SUM_WIDTH'(product_cosine_s3[1]) - ROTATION_SUM_WIDTH'(product_sine_s3[0]);
    end
  end

  // Cross-product discriminator. The side registers of stage 1 still hold this sample, because the
  // derotator latency equals the minimum sample spacing. The previous sample is kept while the FLL is frozen.
  // An epoch that runs the frequency discriminator has no cross-product update, and a discriminator step
  // joins the queue whether the FLL runs or not.
  assign cross_start = valid_s[5] & fll_run_s1 & !disc_on_s1;
  assign disc_step_present = meta_q.feedback.correction_valid &&
      (meta_q.feedback.correction.fll_step != '0);
  assign fll_start = cross_start | (valid_s[5] & disc_step_present);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_q[0] <= '0;
      previous_q[1] <= '0;
      fll_valid_f1  <= 1'b0;
      fll_valid_f2  <= 1'b0;
      fll_valid_f3  <= 1'b0;
    end else begin
      if (valid_s[5]) begin
        previous_q[0] <= output_s5[0];
        previous_q[1] <= output_s5[1];
      end
      fll_valid_f1 <= fll_start;
      fll_valid_f2 <= fll_valid_f1;
      fll_valid_f3 <= fll_valid_f2;
    end
  end

  always_ff @(posedge clk) begin
    if (cross_start) begin
      cross_first_f1  <= output_s5[1] * previous_q[0];
      cross_second_f1 <= output_s5[0] * previous_q[1];
      fll_shift_f1    <= fll_shift_s1;
    end
    if (fll_start) begin
      cross_valid_f1         <= cross_start;
      disc_step_f1           <= disc_step_present ? meta_q.feedback.correction.fll_step : '0;
      fll_effective_index_f1 <= meta_q.index + CW_INDEX_WIDTH'(CW_FLL_DELAY);
    end
    if (fll_valid_f1 && cross_valid_f1) begin
      error_f2 <= ERROR_WIDTH'(cross_first_f1) - ERROR_WIDTH'(cross_second_f1);
    end
    if (fll_valid_f2 && cross_valid_f1) begin
      step_f3 <= $signed({error_f2, {FLL_FRACTION{1'b0}}}) >>> fll_shift_f1;
    end
  end

  // FLL queue
  // The stage 1 registers hold until the next sample, which is at least five cycles away
  assign fll_push_entry.update = cross_valid_f1 ? step_f3 : '0;
  assign fll_push_entry.disc_step = disc_step_f1;
  assign fll_push_entry.effective_index = fll_effective_index_f1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fll_write_pointer_q <= '0;
      fll_read_pointer_q  <= '0;
      fll_count_q         <= '0;
    end else begin
      if (fll_valid_f3) begin
        fll_write_pointer_q <= next_fll_pointer(fll_write_pointer_q);
      end
      if (fll_pop) begin
        fll_read_pointer_q <= next_fll_pointer(fll_read_pointer_q);
      end
      if (fll_valid_f3 && !fll_pop) begin
        fll_count_q <= fll_count_q + 1'b1;
      end else if (fll_pop && !fll_valid_f3) begin
        fll_count_q <= fll_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fll_valid_f3) begin
      fll_entry_q[fll_write_pointer_q] <= fll_push_entry;
    end
  end

  // Outputs
  assign freq_interp_valid = valid_s[5];
  assign freq_interp_record.sample.i = output_s5[0];
  assign freq_interp_record.sample.q = output_s5[1];
  assign freq_interp_record.index = meta_q.index;
  assign freq_interp_record.feedback = meta_q.feedback;
  assign freq_ctrl_fll_frequency = fll_frequency_q;

endmodule
