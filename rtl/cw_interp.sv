// Timing interpolator. The modulo-1 counter works on each sample as it arrives, so the step, the
// interpolant count and both fractional intervals of a basepoint are ready when the sample two places
// later completes the four-sample window and issues them into the cubic Farrow datapath. I and Q share
// that datapath as two beats, so two interpolants take four of the five cycles a sample is given, and
// symbol tags and reports are decided at issue. An event with a slip drops the next few interpolants
// before they reach the Farrow datapath, so they are neither counted nor seen downstream.
module cw_interp
  import cw_pkg::*;
#(
    parameter int unsigned PENDING_WIDTH = 4
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    // Only the interpolator fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cw_chan_cfg_t                          ctrl_chan_pending_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                  ctrl_chan_apply_pending,
    input  logic                                  ctrl_chan_apply_flushing,
    output logic                                  interp_ctrl_apply_take,
    input  logic                                  freq_interp_valid,
    // The sample index is counted here, and the NCO fields of the event are not ours
    /* verilator lint_off UNUSEDSIGNAL */
    input  cw_sample_record_t                     freq_interp_record,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                  interp_ingress_taken,
    output logic                                  interp_ingress_symbol_valid,
    output cw_symbol_report_t                     interp_ingress_symbol,
    output logic                                  interp_mf_valid,
    output cw_interpolant_t                       interp_mf_interpolant,
    output logic              [PENDING_WIDTH-1:0] interp_mf_pending
);

  localparam int unsigned ETA_WIDTH = CW_COUNTER_WIDTH - 1;
  localparam int unsigned SUM_WIDTH = CW_COUNTER_WIDTH + 3;
  localparam int unsigned ETA_LOW_WIDTH = 16;
  localparam int unsigned ETA_HIGH_WIDTH = ETA_WIDTH - ETA_LOW_WIDTH;
  localparam int unsigned MU_SHIFT = 29;
  localparam int unsigned SCALED_WIDTH = ETA_WIDTH + CW_RECIPROCAL_WIDTH - MU_SHIFT;
  localparam int unsigned VALUE_WIDTH = 16;
  localparam int unsigned TERM_WIDTH = 18;
  localparam int unsigned VALUE_PRODUCT_WIDTH = VALUE_WIDTH + CW_MU_WIDTH + 1;
  localparam int unsigned TERM_PRODUCT_WIDTH = TERM_WIDTH + CW_MU_WIDTH + 1;
  localparam int unsigned SCALE_WIDTH = 16;
  localparam int unsigned SCALE_PRODUCT_WIDTH = TERM_WIDTH + SCALE_WIDTH;
  localparam int unsigned ROUNDED_WIDTH = SCALE_PRODUCT_WIDTH - CW_MU_WIDTH + 1;
  localparam int unsigned FARROW_STAGES = 8;

  // Windows that end at 34 complete before the loop needs them only while interpolants are under 3 samples apart
  localparam logic [SUM_WIDTH-1:0] STEP_MIN = SUM_WIDTH'(32'h2C00_0000);
  localparam logic [SUM_WIDTH-1:0] STEP_MAX = SUM_WIDTH'(32'hC000_0000);
  localparam logic [CW_MU_WIDTH-1:0] MU_MAX = '1;
  localparam logic signed [CW_SAMPLE_WIDTH-1:0] SAMPLE_MAX = $signed(
      {1'b0, {(CW_SAMPLE_WIDTH - 1) {1'b1}}}
  );
  localparam logic signed [CW_SAMPLE_WIDTH-1:0] SAMPLE_MIN = ~SAMPLE_MAX;
  // 10923 / 65536 is 1/6, which undoes the scaling of V0..V3
  localparam logic signed [SCALE_WIDTH-1:0] ONE_SIXTH = 16'sd10923;

  typedef struct packed {
    logic [1:0]               count;
    logic [CW_MU_WIDTH-1:0]   mu_first;
    logic [CW_MU_WIDTH-1:0]   mu_second;
    logic                     flush;
    logic                     parity_flip;
    logic [CW_SLIP_WIDTH-1:0] slip;
  } basepoint_t;

  typedef struct packed {
    logic       component;
    logic [1:0] phase;
  } beat_t;

  // Arrival and counter stage strobes
  logic           [                                   3:0] stage_q;
  logic                                                    started_q;
  logic                                                    load_fields;

  // Active interpolator fields and the latest event
  logic           [                  CW_COUNTER_WIDTH-1:0] active_step_q;
  logic           [               CW_RECIPROCAL_WIDTH-1:0] active_reciprocal_q;
  logic signed    [                  CW_COUNTER_WIDTH-1:0] integrator_q;
  logic signed    [                  CW_COUNTER_WIDTH-1:0] kick_q;
  logic                                                    flush_request_q;
  logic                                                    flip_request_q;
  logic           [                     CW_SLIP_WIDTH-1:0] slip_request_q;

  // Counter pipeline
  logic signed    [                         SUM_WIDTH-1:0] step_sum_q;
  logic signed    [                         SUM_WIDTH-1:0] step_raw_q;
  logic           [                  CW_COUNTER_WIDTH-1:0] step_q;
  logic           [ETA_HIGH_WIDTH+CW_RECIPROCAL_WIDTH-1:0] product_high_q;
  // Only the product bits from 2^29 up make mu
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [ ETA_LOW_WIDTH+CW_RECIPROCAL_WIDTH-1:0] product_low_q;
  logic           [                  CW_COUNTER_WIDTH-1:0] product_upper;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [                      SCALED_WIDTH-1:0] scaled_q;
  logic           [                        SCALED_WIDTH:0] scaled_second;
  logic           [                       CW_MU_WIDTH-1:0] mu_first_q;
  logic           [                       CW_MU_WIDTH-1:0] mu_second_q;
  logic           [                         ETA_WIDTH-1:0] eta_q;
  logic           [                    CW_COUNTER_WIDTH:0] eta_difference;
  logic           [                                   1:0] interpolant_count;

  // Decided basepoints waiting for their window
  basepoint_t                                              older_q;
  basepoint_t                                              newer_q;
  logic                                                    older_valid_q;
  logic                                                    newer_valid_q;

  // Interpolants still to be dropped for a slip, and those dropped from the older basepoint
  logic                                                    decided_q;
  logic           [                     CW_SLIP_WIDTH-1:0] slip_left_q;
  logic           [                     CW_SLIP_WIDTH-1:0] slip_wanted;
  logic           [                                   1:0] discard;
  logic           [                                   1:0] discard_q;

  // Sample window x(b-1) .. x(b+2)
  cw_sample_t                                              window_q            [            4];

  // Issue
  logic           [                                   3:0] beat_q;
  logic                                                    first_active;
  logic                                                    second_active;
  logic                                                    interpolant_strobe;
  logic                                                    symbol_strobe;
  logic                                                    beat_valid;
  logic                                                    beat_component;
  logic           [                       CW_MU_WIDTH-1:0] beat_mu;
  logic           [                                   1:0] phase_q;
  logic           [                   CW_SYMBOL_WIDTH-1:0] symbol_count_q;
  logic           [                    CW_INDEX_WIDTH-1:0] basepoint_q;
  logic                                                    epoch_q;
  logic                                                    flush_pending_q;
  logic                                                    flush_pending;
  logic                                                    apply_armed_q;
  logic                                                    apply_take;
  logic                                                    flip_q;
  logic                                                    flip;
  logic                                                    apply_copied_q;
  logic           [                                   1:0] epoch_parity_q;
  cw_symbol_tag_t                                          strobe_tag;
  cw_symbol_tag_t                                          fifo_tag;

  // Tags between issue and output
  cw_symbol_tag_t                                          tag_fifo_q          [            2];
  logic                                                    tag_write_q;
  logic                                                    tag_read_q;
  logic           [                                   1:0] tag_count_q;
  logic                                                    tag_push;
  logic                                                    tag_pop;

  // Farrow coefficients of the selected component
  logic signed    [                   CW_SAMPLE_WIDTH-1:0] window_component    [            4];
  logic signed    [                       VALUE_WIDTH-1:0] sample_a;
  logic signed    [                       VALUE_WIDTH-1:0] sample_c0;
  logic signed    [                       VALUE_WIDTH-1:0] sample_c1;
  logic signed    [                       VALUE_WIDTH-1:0] sample_c2;
  logic signed    [                       VALUE_WIDTH-1:0] difference_01;
  logic signed    [                       VALUE_WIDTH-1:0] curvature;
  logic signed    [                       VALUE_WIDTH-1:0] value3;
  logic signed    [                       VALUE_WIDTH-1:0] value2;
  logic signed    [                       VALUE_WIDTH-1:0] value1;
  logic signed    [                       VALUE_WIDTH-1:0] value0;

  // Farrow pipeline
  logic           [                     FARROW_STAGES-1:0] farrow_valid_q;
  beat_t                                                   farrow_beat_q       [FARROW_STAGES];
  logic [CW_MU_WIDTH-1:0] mu_f0_q, mu_f1_q, mu_f2_q, mu_f3_q, mu_f4_q;
  logic signed [VALUE_WIDTH-1:0] value3_f0_q;
  logic signed [VALUE_WIDTH-1:0] value2_f0_q, value2_f1_q;
  logic signed [VALUE_WIDTH-1:0] value1_f0_q, value1_f1_q, value1_f2_q, value1_f3_q;
  logic signed [VALUE_WIDTH-1:0] value0_f0_q, value0_f1_q, value0_f2_q, value0_f3_q;
  logic signed [VALUE_WIDTH-1:0] value0_f4_q, value0_f5_q;
  logic signed [VALUE_PRODUCT_WIDTH-1:0] product3_f1_q;
  logic signed [TERM_WIDTH-1:0] term2_f2_q;
  logic signed [TERM_PRODUCT_WIDTH-1:0] product2_f3_q;
  logic signed [TERM_WIDTH-1:0] term1_f4_q;
  logic signed [TERM_PRODUCT_WIDTH-1:0] product1_f5_q;
  logic signed [TERM_WIDTH-1:0] term0_f6_q;
  logic signed [SCALE_PRODUCT_WIDTH-1:0] product0_f7_q;
  logic signed [ROUNDED_WIDTH-1:0] rounded_output;
  logic signed [CW_SAMPLE_WIDTH-1:0] farrow_output;
  logic signed [CW_SAMPLE_WIDTH-1:0] held_i_q;
  logic farrow_deliver;

  logic [PENDING_WIDTH-1:0] pending_q;

  // Arrival

  assign load_fields = freq_interp_valid & (!started_q | freq_interp_record.feedback.epoch_switch);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
      started_q <= 1'b0;
      interp_ingress_taken <= 1'b0;
      integrator_q <= '0;
      for (int index = 0; index < 4; index++) begin
        window_q[index] <= '0;
      end
    end else begin
      stage_q <= {stage_q[2:0], freq_interp_valid};
      interp_ingress_taken <= freq_interp_valid;
      if (freq_interp_valid) begin
        started_q   <= 1'b1;
        window_q[0] <= window_q[1];
        window_q[1] <= window_q[2];
        window_q[2] <= window_q[3];
        window_q[3] <= freq_interp_record.sample;
      end
      if (freq_interp_valid && freq_interp_record.feedback.correction_valid) begin
        integrator_q <= freq_interp_record.feedback.correction.counter_step;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_fields) begin
      active_step_q <= ctrl_chan_pending_cfg.counter_step;
      active_reciprocal_q <= ctrl_chan_pending_cfg.counter_reciprocal;
    end
    if (freq_interp_valid) begin
      if (freq_interp_record.feedback.correction_valid) begin
        kick_q <= freq_interp_record.feedback.correction.counter_kick;
      end else begin
        kick_q <= '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_request_q <= 1'b0;
      flip_request_q  <= 1'b0;
    end else if (freq_interp_valid) begin
      flush_request_q <= freq_interp_record.feedback.correction_valid &
          freq_interp_record.feedback.correction.flush;
      flip_request_q <= freq_interp_record.feedback.correction_valid &
          freq_interp_record.feedback.correction.parity_flip;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_request_q <= '0;
    end else if (freq_interp_valid) begin
      slip_request_q <= freq_interp_record.feedback.correction_valid ?
          freq_interp_record.feedback.correction.slip : '0;
    end
  end

  // Step and fractional interval

  assign product_upper = CW_COUNTER_WIDTH'(product_high_q) +
      CW_COUNTER_WIDTH'(product_low_q[ETA_LOW_WIDTH+CW_RECIPROCAL_WIDTH-1:ETA_LOW_WIDTH]);
  assign scaled_second = {1'b0, scaled_q} + (SCALED_WIDTH + 1)'({active_reciprocal_q, 2'b00});

  always_ff @(posedge clk) begin
    if (stage_q[0]) begin
      step_sum_q <= $signed({3'b000, active_step_q}) + SUM_WIDTH'(integrator_q);
      product_high_q <= eta_q[ETA_WIDTH-1:ETA_LOW_WIDTH] * active_reciprocal_q;
      product_low_q <= eta_q[ETA_LOW_WIDTH-1:0] * active_reciprocal_q;
    end
    if (stage_q[1]) begin
      step_raw_q <= step_sum_q + SUM_WIDTH'(kick_q);
      scaled_q   <= product_upper[MU_SHIFT-ETA_LOW_WIDTH+SCALED_WIDTH-1:MU_SHIFT-ETA_LOW_WIDTH];
    end
    if (stage_q[2]) begin
      if (step_raw_q < $signed(STEP_MIN)) begin
        step_q <= CW_COUNTER_WIDTH'(STEP_MIN);
      end else if (step_raw_q > $signed(STEP_MAX)) begin
        step_q <= CW_COUNTER_WIDTH'(STEP_MAX);
      end else begin
        step_q <= $unsigned(CW_COUNTER_WIDTH'(step_raw_q));
      end
      mu_first_q <= |scaled_q[SCALED_WIDTH-1:CW_MU_WIDTH] ? MU_MAX : scaled_q[CW_MU_WIDTH-1:0];
      mu_second_q <= |scaled_second[SCALED_WIDTH:CW_MU_WIDTH] ?
          MU_MAX : scaled_second[CW_MU_WIDTH-1:0];
    end
  end

  // Counter update

  assign eta_difference = {2'b00, eta_q} - {1'b0, step_q};
  assign interpolant_count = !eta_difference[CW_COUNTER_WIDTH] ? 2'd0 :
      eta_difference[CW_COUNTER_WIDTH-1] ? 2'd1 : 2'd2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eta_q <= '0;
      older_valid_q <= 1'b0;
      newer_valid_q <= 1'b0;
    end else if (stage_q[3]) begin
      eta_q <= eta_difference[ETA_WIDTH-1:0];
      older_valid_q <= newer_valid_q;
      newer_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q <= '0;
      newer_q <= '0;
    end else if (stage_q[3]) begin
      older_q <= newer_q;
      newer_q <= '{
          count: interpolant_count,
          mu_first: mu_first_q,
          mu_second: mu_second_q,
          flush: flush_request_q,
          parity_flip: flip_request_q,
          slip: slip_request_q
      };
    end
  end

  // Slip
  // Stage 3 makes a basepoint the older one at least two cycles before its first beat, so its drops are
  // worked out in the cycle between. A slip that comes while drops are left raises them to its own count.

  assign slip_wanted = (older_q.slip > slip_left_q) ? older_q.slip : slip_left_q;
  assign discard = (CW_SLIP_WIDTH'(older_q.count) < slip_wanted) ? older_q.count : 2'(slip_wanted);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided_q   <= 1'b0;
      slip_left_q <= '0;
      discard_q   <= '0;
    end else begin
      decided_q <= stage_q[3];
      if (decided_q) begin
        slip_left_q <= slip_wanted - CW_SLIP_WIDTH'(discard);
        discard_q   <= discard;
      end
    end
  end

  // Issue schedule
  // The older basepoint is read through beat 3, which is also the cycle in which stage 3 of the
  // new arrival replaces it. That holds because arrivals are at least five cycles apart.

  assign first_active = (older_q.count != 2'd0) && (discard_q == 2'd0);
  assign second_active = (older_q.count == 2'd2) && (discard_q != 2'd2);
  assign interpolant_strobe = (beat_q[0] & first_active) | (beat_q[2] & second_active);
  assign symbol_strobe = interpolant_strobe & (phase_q == 2'd0);
  assign beat_valid = ((beat_q[0] | beat_q[1]) & first_active) |
      ((beat_q[2] | beat_q[3]) & second_active);
  assign beat_component = beat_q[1] | beat_q[3];
  assign beat_mu = (beat_q[0] | beat_q[1]) ? older_q.mu_first : older_q.mu_second;

  assign flush_pending = flush_pending_q | (beat_q[0] & older_q.flush);
  assign apply_take = symbol_strobe & ctrl_chan_apply_pending & apply_armed_q;

  // A parity flip toggles from the first symbol of its basepoint, the one that also takes its flush
  assign flip = flip_q ^ (beat_q[0] & older_q.parity_flip);

  // The tag carries only the count and flip part of the parity here. The epoch's offset is added as the
  // tag leaves, because the pending set of a new epoch is copied two cycles after its first strobe.
  assign strobe_tag = '{
          sample_index: basepoint_q,
          count: symbol_count_q,
          parity: symbol_count_q[0] ^ flip,
          epoch: epoch_q ^ apply_take,
          flush: flush_pending | (apply_take & ctrl_chan_apply_flushing)
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
      phase_q <= '0;
      symbol_count_q <= '0;
      basepoint_q <= '0;
      epoch_q <= 1'b0;
      flush_pending_q <= 1'b1;
      flip_q <= 1'b0;
      apply_armed_q <= 1'b1;
      interp_ingress_symbol_valid <= 1'b0;
      interp_ctrl_apply_take <= 1'b0;
    end else begin
      beat_q <= {beat_q[2:0], freq_interp_valid & older_valid_q};
      if (interpolant_strobe) begin
        phase_q <= phase_q + 2'd1;
      end
      if (symbol_strobe) begin
        symbol_count_q <= symbol_count_q + 1'b1;
      end
      if (beat_q[3]) begin
        basepoint_q <= basepoint_q + 1'b1;
      end
      if (beat_q[0] || symbol_strobe) begin
        flush_pending_q <= flush_pending & !symbol_strobe;
      end
      if (beat_q[0]) begin
        flip_q <= flip;
      end
      epoch_q <= epoch_q ^ apply_take;
      if (apply_take) begin
        apply_armed_q <= 1'b0;
      end else if (!ctrl_chan_apply_pending) begin
        apply_armed_q <= 1'b1;
      end
      interp_ingress_symbol_valid <= symbol_strobe;
      interp_ctrl_apply_take <= apply_take;
    end
  end

  always_ff @(posedge clk) begin
    if (symbol_strobe) begin
      interp_ingress_symbol <= '{
          count: symbol_count_q,
          basepoint: basepoint_q,
          epoch_start: apply_take
      };
    end
  end

  // Parity offset of the current and the previous epoch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_copied_q <= 1'b0;
      epoch_parity_q <= '0;
    end else begin
      apply_copied_q <= interp_ctrl_apply_take;
      if ((freq_interp_valid && !started_q) || apply_copied_q) begin
        epoch_parity_q[epoch_q] <= ctrl_chan_pending_cfg.parity_offset;
      end
    end
  end

  // Tag FIFO

  assign tag_push = symbol_strobe;
  assign tag_pop  = farrow_deliver & (farrow_beat_q[FARROW_STAGES-1].phase == 2'd0);
  assign fifo_tag = tag_fifo_q[tag_read_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_write_q <= 1'b0;
      tag_read_q  <= 1'b0;
      tag_count_q <= '0;
    end else begin
      tag_write_q <= tag_write_q ^ tag_push;
      tag_read_q  <= tag_read_q ^ tag_pop;
      tag_count_q <= tag_count_q + {1'b0, tag_push} - {1'b0, tag_pop};
    end
  end

  always_ff @(posedge clk) begin
    if (tag_push) begin
      tag_fifo_q[tag_write_q] <= strobe_tag;
    end
  end

  // Farrow coefficients, scaled by 6

  always_comb begin
    for (int index = 0; index < 4; index++) begin
      window_component[index] = beat_component ? window_q[index].q : window_q[index].i;
    end
  end

  assign sample_a = VALUE_WIDTH'(window_component[0]);
  assign sample_c0 = VALUE_WIDTH'(window_component[1]);
  assign sample_c1 = VALUE_WIDTH'(window_component[2]);
  assign sample_c2 = VALUE_WIDTH'(window_component[3]);

  assign difference_01 = sample_c0 - sample_c1;
  assign curvature = sample_a - (sample_c0 <<< 1) + sample_c1;
  assign value3 = sample_c2 - sample_a + difference_01 + (difference_01 <<< 1);
  assign value2 = curvature + (curvature <<< 1);
  assign value1 = (sample_c1 <<< 2) + (sample_c1 <<< 1) - (sample_a <<< 1) - sample_c0 -
      (sample_c0 <<< 1) - sample_c2;
  assign value0 = (sample_c0 <<< 2) + (sample_c0 <<< 1);

  // Farrow pipeline

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      farrow_valid_q <= '0;
    end else begin
      farrow_valid_q <= {farrow_valid_q[FARROW_STAGES-2:0], beat_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      farrow_beat_q[0] <= '{
          component: beat_component,
          phase: beat_component ? phase_q - 2'd1 : phase_q
      };
    end
    for (int stage = 1; stage < FARROW_STAGES; stage++) begin
      if (farrow_valid_q[stage-1]) begin
        farrow_beat_q[stage] <= farrow_beat_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      value3_f0_q <= value3;
      value2_f0_q <= value2;
      value1_f0_q <= value1;
      value0_f0_q <= value0;
      mu_f0_q <= beat_mu;
    end

    if (farrow_valid_q[0]) begin
      product3_f1_q <= value3_f0_q * $signed({1'b0, mu_f0_q});
      value2_f1_q <= value2_f0_q;
      value1_f1_q <= value1_f0_q;
      value0_f1_q <= value0_f0_q;
      mu_f1_q <= mu_f0_q;
    end

    if (farrow_valid_q[1]) begin
      term2_f2_q <= TERM_WIDTH'(product3_f1_q >>> CW_MU_WIDTH) + TERM_WIDTH'(value2_f1_q) + $signed(
          TERM_WIDTH'(product3_f1_q[CW_MU_WIDTH-1])
      );
      value1_f2_q <= value1_f1_q;
      value0_f2_q <= value0_f1_q;
      mu_f2_q <= mu_f1_q;
    end

    if (farrow_valid_q[2]) begin
      product2_f3_q <= term2_f2_q * $signed({1'b0, mu_f2_q});
      value1_f3_q <= value1_f2_q;
      value0_f3_q <= value0_f2_q;
      mu_f3_q <= mu_f2_q;
    end

    if (farrow_valid_q[3]) begin
      term1_f4_q <= TERM_WIDTH'(product2_f3_q >>> CW_MU_WIDTH) + TERM_WIDTH'(value1_f3_q) + $signed(
          TERM_WIDTH'(product2_f3_q[CW_MU_WIDTH-1])
      );
      value0_f4_q <= value0_f3_q;
      mu_f4_q <= mu_f3_q;
    end

    if (farrow_valid_q[4]) begin
      product1_f5_q <= term1_f4_q * $signed({1'b0, mu_f4_q});
      value0_f5_q   <= value0_f4_q;
    end

    if (farrow_valid_q[5]) begin
      term0_f6_q <= TERM_WIDTH'(product1_f5_q >>> CW_MU_WIDTH) + TERM_WIDTH'(value0_f5_q) +
          $signed(TERM_WIDTH'(product1_f5_q[CW_MU_WIDTH-1]));
    end

    if (farrow_valid_q[6]) begin
      product0_f7_q <= term0_f6_q * ONE_SIXTH;
    end
  end

  // Output

  assign rounded_output = ROUNDED_WIDTH'(product0_f7_q >>> CW_MU_WIDTH) + $signed(
      ROUNDED_WIDTH'(product0_f7_q[CW_MU_WIDTH-1])
  );
  assign farrow_output = rounded_output > ROUNDED_WIDTH'(SAMPLE_MAX) ? SAMPLE_MAX :
      rounded_output < ROUNDED_WIDTH'(SAMPLE_MIN) ? SAMPLE_MIN : CW_SAMPLE_WIDTH'(rounded_output);
  assign farrow_deliver = farrow_valid_q[FARROW_STAGES-1] & farrow_beat_q[FARROW_STAGES-1].component;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interp_mf_valid <= 1'b0;
    end else begin
      interp_mf_valid <= farrow_deliver;
    end
  end

  always_ff @(posedge clk) begin
    if (farrow_valid_q[FARROW_STAGES-1] && !farrow_beat_q[FARROW_STAGES-1].component) begin
      held_i_q <= farrow_output;
    end
    if (farrow_deliver) begin
      interp_mf_interpolant.sample <= '{q: farrow_output, i: held_i_q};
      interp_mf_interpolant.phase  <= farrow_beat_q[FARROW_STAGES-1].phase;
    end
    if (tag_pop) begin
      interp_mf_interpolant.tag <= '{
          sample_index: fifo_tag.sample_index,
          count: fifo_tag.count,
          parity: fifo_tag.parity ^ epoch_parity_q[fifo_tag.epoch],
          epoch: fifo_tag.epoch,
          flush: fifo_tag.flush
      };
    end
  end

  // Interpolants decided but not yet handed to the MF bank
  // Each arrival books two for its own basepoint until stage 3 knows the real count, and drops are
  // returned in the cycle after.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + (freq_interp_valid ? PENDING_WIDTH'(2) : '0) -
          (stage_q[3] ? PENDING_WIDTH'(2'd2 - interpolant_count) : '0) -
          (decided_q ? PENDING_WIDTH'(discard) : '0) - PENDING_WIDTH'(interp_mf_valid);
    end
  end

  assign interp_mf_pending = pending_q;

endmodule
