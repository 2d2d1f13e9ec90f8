// Channel AGC: gain multiply, power detector and attack/decay gain update
//
// Every sample is scaled by the gain in effect and passed on three cycles later. While the AGC is enabled
// the power of the scaled samples is summed over windows aligned to the sample index, and at the last
// sample j_e of a window the new gain is computed and queued, tagged with the index j_e + 5 from which it is
// used. The gain multiply picks a queued gain up when that index arrives, so the result never depends on
// how far apart the samples came.
module cw_agc
  import cw_pkg::*;
#(
    parameter int unsigned GAIN_QUEUE_DEPTH = 6
) (
    input logic clk,
    input logic rst_n,

    input cw_chan_cfg_t ctrl_chan_pending_cfg,

    input logic              ingress_agc_valid,
    input cw_sample_record_t ingress_agc_record,

    output logic                                  agc_freq_valid,
    output cw_sample_record_t                     agc_freq_record,
    output logic                                  agc_ctrl_output_saturation,
    output logic              [CW_GAIN_WIDTH-1:0] agc_ctrl_gain
);

  localparam int unsigned COMPONENTS = 2;
  localparam int unsigned GAIN_FRACTION = 12;
  localparam int unsigned PRODUCT_WIDTH = CW_SAMPLE_WIDTH + CW_GAIN_WIDTH + 1;
  localparam int unsigned SQUARE_WIDTH = 2 * CW_SAMPLE_WIDTH;
  localparam int unsigned POWER_WIDTH = 2 * CW_SAMPLE_WIDTH;
  localparam int unsigned WINDOW_LOG2_WIDTH = 4;
  localparam int unsigned WINDOW_LOG2_MAX = (1 << WINDOW_LOG2_WIDTH) - 1;
  localparam int unsigned POWER_SUM_WIDTH = POWER_WIDTH + WINDOW_LOG2_MAX;
  localparam int unsigned REFERENCE_WIDTH = 24;
  localparam int unsigned ERROR_WIDTH = REFERENCE_WIDTH + 1;
  localparam int unsigned GAIN_SUM_WIDTH = ERROR_WIDTH + 1;
  localparam int unsigned ADJUST_SHIFT_WIDTH = 5;
  localparam int unsigned SUBSAMPLE_LOG2_WIDTH = 3;
  localparam int unsigned GAIN_POINTER_WIDTH = $clog2(GAIN_QUEUE_DEPTH);
  localparam int unsigned GAIN_COUNT_WIDTH = $clog2(GAIN_QUEUE_DEPTH + 1);
  localparam int unsigned WINDOW_QUEUE_DEPTH = 2;

  localparam logic signed [CW_SAMPLE_WIDTH-1:0] SAMPLE_MAX = {1'b0, {(CW_SAMPLE_WIDTH - 1) {1'b1}}};
  localparam logic signed [CW_SAMPLE_WIDTH-1:0] SAMPLE_MIN = {1'b1, {(CW_SAMPLE_WIDTH - 1) {1'b0}}};
  localparam logic signed [PRODUCT_WIDTH-1:0] ROUNDING = PRODUCT_WIDTH'(1 << (GAIN_FRACTION - 1));

  typedef struct packed {
    logic                            enable;
    logic [CW_GAIN_WIDTH-1:0]        gain_init;
    logic [CW_GAIN_WIDTH-1:0]        gain_min;
    logic [CW_GAIN_WIDTH-1:0]        gain_max;
    logic [REFERENCE_WIDTH-1:0]      power_reference;
    logic [WINDOW_LOG2_WIDTH-1:0]    window_log2;
    logic [ADJUST_SHIFT_WIDTH-1:0]   attack_shift;
    logic [ADJUST_SHIFT_WIDTH-1:0]   decay_shift;
    logic [SUBSAMPLE_LOG2_WIDTH-1:0] subsample_log2;
  } agc_cfg_t;

  typedef struct packed {
    logic [CW_INDEX_WIDTH-1:0] index;
    cw_sample_event_t          feedback;
  } sample_meta_t;

  // Parameters of one finished window, read by the update stages
  typedef struct packed {
    logic [WINDOW_LOG2_WIDTH-1:0]  average_shift;
    logic [REFERENCE_WIDTH-1:0]    power_reference;
    logic [ADJUST_SHIFT_WIDTH-1:0] attack_shift;
    logic [ADJUST_SHIFT_WIDTH-1:0] decay_shift;
    logic [CW_GAIN_WIDTH-1:0]      gain_min;
    logic [CW_GAIN_WIDTH-1:0]      gain_max;
    logic [CW_INDEX_WIDTH-1:0]     effective_index;
  } window_entry_t;

  typedef struct packed {
    logic [CW_GAIN_WIDTH-1:0]  gain;
    logic [CW_INDEX_WIDTH-1:0] effective_index;
  } gain_entry_t;

  // Picks the AGC fields out of the whole set
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic agc_cfg_t agc_fields(cw_chan_cfg_t cfg);
    agc_cfg_t fields;
    fields.enable = cfg.agc_enable;
    fields.gain_init = cfg.agc_gain_init;
    fields.gain_min = cfg.agc_gain_min;
    fields.gain_max = cfg.agc_gain_max;
    fields.power_reference = cfg.agc_reference;
    fields.window_log2 = cfg.agc_window_log2;
    fields.attack_shift = cfg.agc_attack_shift;
    fields.decay_shift = cfg.agc_decay_shift;
    fields.subsample_log2 = cfg.agc_track_subsample_log2;
    return fields;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [GAIN_POINTER_WIDTH-1:0] next_gain_pointer(
      logic [GAIN_POINTER_WIDTH-1:0] pointer);
    return (pointer == GAIN_POINTER_WIDTH'(GAIN_QUEUE_DEPTH - 1)) ? '0 : pointer + 1'b1;
  endfunction

  function automatic logic is_full_scale(logic signed [CW_SAMPLE_WIDTH-1:0] value);
    return (value == SAMPLE_MAX) || (value == SAMPLE_MIN);
  endfunction

  // Input stage
  sample_meta_t                           meta_q;
  logic                                   seen_q;
  agc_cfg_t                               cfg_active_q;
  agc_cfg_t                               cfg;
  logic                                   epoch_switch;
  logic                                   subsample_q;
  logic                                   subsample;
  logic                                   enabled_q;
  logic                                   restart;
  logic                                   measuring_q;
  logic                                   measuring;
  logic          [ WINDOW_LOG2_WIDTH-1:0] subsample_shift_q;
  logic          [ WINDOW_LOG2_WIDTH-1:0] subsample_shift;
  logic          [ WINDOW_LOG2_WIDTH-1:0] subsample_limit;
  logic          [    CW_INDEX_WIDTH-1:0] window_mask;
  logic          [    CW_INDEX_WIDTH-1:0] subsample_mask;
  logic                                   window_first;
  logic                                   window_last;
  logic                                   sample_add;
  logic                                   sample_end;
  logic          [     CW_GAIN_WIDTH-1:0] gain_q;
  logic          [     CW_GAIN_WIDTH-1:0] gain;

  // Gain queue
  gain_entry_t                            gain_entry_q           [  GAIN_QUEUE_DEPTH];
  logic          [GAIN_POINTER_WIDTH-1:0] gain_write_pointer_q;
  logic          [GAIN_POINTER_WIDTH-1:0] gain_read_pointer_q;
  logic          [  GAIN_COUNT_WIDTH-1:0] gain_count_q;
  gain_entry_t                            gain_head;
  logic                                   gain_due;
  logic                                   gain_push;
  gain_entry_t                            gain_push_entry;

  // Window queue
  window_entry_t                          window_entry_q         [WINDOW_QUEUE_DEPTH];
  logic                                   window_write_pointer_q;
  logic                                   window_read_pointer_q;
  logic          [                   1:0] window_count_q;
  window_entry_t                          window_push_entry;
  window_entry_t                          window_head;
  logic                                   window_pop;

  // Gain multiply and detector pipeline
  logic          [                   3:1] valid_s;
  logic          [                   5:1] add_s;
  logic          [                   5:1] first_s;
  logic          [                   6:1] end_s;
  logic signed   [   CW_SAMPLE_WIDTH-1:0] operand_s1             [        COMPONENTS];
  logic          [     CW_GAIN_WIDTH-1:0] gain_s1;
  logic signed   [     PRODUCT_WIDTH-1:0] product_s2             [        COMPONENTS];
  logic signed   [   CW_SAMPLE_WIDTH-1:0] output_s3              [        COMPONENTS];
  logic          [      SQUARE_WIDTH-1:0] square_s4              [        COMPONENTS];
  logic          [       POWER_WIDTH-1:0] power_s5;
  logic          [   POWER_SUM_WIDTH-1:0] power_sum_q;

  // Gain update, stages 7 to 9 carry window ends only
  logic                                   update_valid_s7;
  logic                                   update_valid_s8;
  logic                                   update_valid_s9;
  logic          [   REFERENCE_WIDTH-1:0] average_s7;
  logic signed   [       ERROR_WIDTH-1:0] error_s8;
  logic signed   [    GAIN_SUM_WIDTH-1:0] gain_sum_s9;
  logic          [     CW_GAIN_WIDTH-1:0] gain_chain_q;
  logic signed   [    GAIN_SUM_WIDTH-1:0] gain_min_wide;
  logic signed   [    GAIN_SUM_WIDTH-1:0] gain_max_wide;
  logic signed   [    GAIN_SUM_WIDTH-1:0] gain_floored;
  logic          [ADJUST_SHIFT_WIDTH-1:0] adjust_shift;
  logic          [     CW_GAIN_WIDTH-1:0] gain_clamped;

  // Configuration in effect
  assign epoch_switch = ingress_agc_record.feedback.epoch_switch;
  assign cfg = (!seen_q || epoch_switch) ? agc_fields(ctrl_chan_pending_cfg) : cfg_active_q;

  // Sequencer flags carried by the event on this sample
  assign subsample = ingress_agc_record.feedback.correction_valid ?
      ingress_agc_record.feedback.correction.agc_subsample : subsample_q;

  // A restart is the first enabled sample after reset or after a disabled one. It finds no gain or
  // window pending, because two epoch switches are at least five samples apart at this unit.
  assign restart = cfg.enable & ~enabled_q;

  // Window position and subsampling
  assign window_mask = CW_INDEX_WIDTH'((32'd1 << cfg.window_log2) - 32'd1);
  assign window_first = (ingress_agc_record.index & window_mask) == '0;
  assign window_last = (ingress_agc_record.index & window_mask) == window_mask;
  assign subsample_limit = (WINDOW_LOG2_WIDTH'(cfg.subsample_log2) > cfg.window_log2) ?
      cfg.window_log2 : WINDOW_LOG2_WIDTH'(cfg.subsample_log2);

  always_comb begin
    measuring = measuring_q;
    subsample_shift = subsample_shift_q;
    if (!cfg.enable) begin
      measuring = 1'b0;
    end else if (window_first) begin
      measuring = 1'b1;
      subsample_shift = subsample ? subsample_limit : '0;
    end else if (epoch_switch) begin
      measuring = 1'b0;
    end
  end

  assign subsample_mask = CW_INDEX_WIDTH'((32'd1 << subsample_shift) - 32'd1);
  assign sample_add = measuring & ((ingress_agc_record.index & subsample_mask) == '0);
  assign sample_end = measuring & window_last;

  // Gain in effect for this sample
  assign gain_head = gain_entry_q[gain_read_pointer_q];
  assign gain_due = (gain_count_q != '0) && (gain_head.effective_index == ingress_agc_record.index);

  always_comb begin
    if (!cfg.enable || restart) begin
      gain = cfg.gain_init;
    end else if (gain_due) begin
      gain = gain_head.gain;
    end else begin
      gain = gain_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q            <= 1'b0;
      cfg_active_q      <= '0;
      subsample_q       <= 1'b0;
      enabled_q         <= 1'b0;
      measuring_q       <= 1'b0;
      subsample_shift_q <= '0;
      gain_q            <= '0;
    end else if (ingress_agc_valid) begin
      seen_q            <= 1'b1;
      cfg_active_q      <= cfg;
      subsample_q       <= subsample;
      enabled_q         <= cfg.enable;
      measuring_q       <= measuring;
      subsample_shift_q <= subsample_shift;
      gain_q            <= gain;
    end else if (!seen_q) begin
      cfg_active_q <= agc_fields(ctrl_chan_pending_cfg);
      gain_q       <= ctrl_chan_pending_cfg.agc_gain_init;
    end
  end

  always_ff @(posedge clk) begin
    if (ingress_agc_valid) begin
      meta_q.index    <= ingress_agc_record.index;
      meta_q.feedback <= ingress_agc_record.feedback;
    end
  end

  // Window queue, written at the last sample of a measured window
  always_comb begin
    window_push_entry.average_shift = cfg.window_log2 - subsample_shift;
    window_push_entry.power_reference = cfg.power_reference;
    window_push_entry.attack_shift = cfg.attack_shift;
    window_push_entry.decay_shift = cfg.decay_shift;
    window_push_entry.gain_min = cfg.gain_min;
    window_push_entry.gain_max = cfg.gain_max;
    window_push_entry.effective_index = ingress_agc_record.index + CW_INDEX_WIDTH'(CW_AGC_DELAY + 1);
  end

  assign window_head = window_entry_q[window_read_pointer_q];
  assign window_pop  = update_valid_s9;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_write_pointer_q <= 1'b0;
      window_read_pointer_q  <= 1'b0;
      window_count_q         <= '0;
    end else begin
      if (ingress_agc_valid && sample_end) begin
        window_write_pointer_q <= ~window_write_pointer_q;
      end
      if (window_pop) begin
        window_read_pointer_q <= ~window_read_pointer_q;
      end
      if (ingress_agc_valid && sample_end && !window_pop) begin
        window_count_q <= window_count_q + 1'b1;
      end else if (window_pop && !(ingress_agc_valid && sample_end)) begin
        window_count_q <= window_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ingress_agc_valid && sample_end) begin
      window_entry_q[window_write_pointer_q] <= window_push_entry;
    end
  end

  // Pipeline control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s <= '0;
      add_s   <= '0;
      first_s <= '0;
      end_s   <= '0;
    end else begin
      valid_s <= {valid_s[2:1], ingress_agc_valid};
      add_s   <= {add_s[4:1], ingress_agc_valid & sample_add};
      first_s <= {first_s[4:1], ingress_agc_valid & window_first & measuring};
      end_s   <= {end_s[5:1], ingress_agc_valid & sample_end};
    end
  end

  // Gain multiply
  always_ff @(posedge clk) begin
    if (ingress_agc_valid) begin
      operand_s1[0] <= ingress_agc_record.sample.i;
      operand_s1[1] <= ingress_agc_record.sample.q;
      gain_s1       <= gain;
    end
  end

  for (genvar c = 0; c < COMPONENTS; c++) begin : g_gain
    logic signed [PRODUCT_WIDTH-GAIN_FRACTION-1:0] scaled;
    logic signed [SQUARE_WIDTH-1:0] square;

    always_ff @(posedge clk) begin
      if (valid_s[1]) begin
        product_s2[c] <= operand_s1[c] * $signed({1'b0, gain_s1});
      end
    end

    assign scaled = (PRODUCT_WIDTH - GAIN_FRACTION)'((product_s2[c] + ROUNDING) >>> GAIN_FRACTION);
    assign square = output_s3[c] * output_s3[c];

    always_ff @(posedge clk) begin
      if (valid_s[2]) begin
        output_s3[c] <= (scaled > $signed((PRODUCT_WIDTH - GAIN_FRACTION)'(SAMPLE_MAX))) ?
            SAMPLE_MAX : (scaled < $signed((PRODUCT_WIDTH - GAIN_FRACTION)'(SAMPLE_MIN))) ?
            SAMPLE_MIN : CW_SAMPLE_WIDTH'(scaled);
      end
    end

    // Power detector squares
    always_ff @(posedge clk) begin
      if (add_s[3]) begin
        square_s4[c] <= square;
      end
    end
  end

  // Power sum over the window
  always_ff @(posedge clk) begin
    if (add_s[4]) begin
      power_s5 <= square_s4[0] + square_s4[1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_sum_q <= '0;
    end else if (add_s[5]) begin
      power_sum_q <= (first_s[5] ? '0 : power_sum_q) + POWER_SUM_WIDTH'(power_s5);
    end
  end

  // Gain update
  assign adjust_shift = error_s8[ERROR_WIDTH-1] ? window_head.attack_shift : window_head.decay_shift;

  // Minimum first and then maximum, so the maximum wins when software crosses the limits
  assign gain_min_wide = GAIN_SUM_WIDTH'(window_head.gain_min);
  assign gain_max_wide = GAIN_SUM_WIDTH'(window_head.gain_max);
  assign gain_floored = gain_sum_s9 < gain_min_wide ? gain_min_wide : gain_sum_s9;
  assign gain_clamped = gain_floored > gain_max_wide ? window_head.gain_max : CW_GAIN_WIDTH'(gain_floored);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_s7 <= 1'b0;
      update_valid_s8 <= 1'b0;
      update_valid_s9 <= 1'b0;
      gain_chain_q    <= '0;
    end else begin
      update_valid_s7 <= end_s[6];
      update_valid_s8 <= update_valid_s7;
      update_valid_s9 <= update_valid_s8;
      if (ingress_agc_valid && restart) begin
        gain_chain_q <= cfg.gain_init;
      end else if (update_valid_s9) begin
        gain_chain_q <= gain_clamped;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (end_s[6]) begin
      average_s7 <= REFERENCE_WIDTH'(power_sum_q >> window_head.average_shift);
    end
    if (update_valid_s7) begin
      error_s8 <= $signed({1'b0, window_head.power_reference}) - $signed({1'b0, average_s7});
    end
    if (update_valid_s8) begin
      gain_sum_s9 <= GAIN_SUM_WIDTH'(gain_chain_q) + GAIN_SUM_WIDTH'(error_s8 >>> adjust_shift);
    end
  end

  // Gain queue, read by index at the gain multiply
  assign gain_push = update_valid_s9;
  assign gain_push_entry.gain = gain_clamped;
  assign gain_push_entry.effective_index = window_head.effective_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_write_pointer_q <= '0;
      gain_read_pointer_q  <= '0;
      gain_count_q         <= '0;
    end else begin
      if (gain_push) begin
        gain_write_pointer_q <= next_gain_pointer(gain_write_pointer_q);
      end
      if (ingress_agc_valid && gain_due) begin
        gain_read_pointer_q <= next_gain_pointer(gain_read_pointer_q);
      end
      if (gain_push && !(ingress_agc_valid && gain_due)) begin
        gain_count_q <= gain_count_q + 1'b1;
      end else if (ingress_agc_valid && gain_due && !gain_push) begin
        gain_count_q <= gain_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (gain_push) begin
      gain_entry_q[gain_write_pointer_q] <= gain_push_entry;
    end
  end

  // Outputs
  assign agc_freq_valid = valid_s[3];
  assign agc_freq_record.sample.i = output_s3[0];
  assign agc_freq_record.sample.q = output_s3[1];
  assign agc_freq_record.index = meta_q.index;
  assign agc_freq_record.feedback = meta_q.feedback;
  assign agc_ctrl_output_saturation = valid_s[3] & (is_full_scale(
      output_s3[0]
  ) | is_full_scale(
      output_s3[1]
  ));
  assign agc_ctrl_gain = gain_q;

endmodule
