// Test harness: frequency discriminator with flat ports, each step and estimate read back as it is written
module cw_freq_disc_tb
  import cw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [      CW_MODE_WIDTH-1:0] cfg_mode,
    input logic                           cfg_enable,
    input logic                           cfg_artm_acq_enable,
    input logic [ CW_GAIN_MANT_WIDTH-1:0] cfg_mant,
    input logic [CW_GAIN_SHIFT_WIDTH-1:0] cfg_shift,
    input logic [                   31:0] cfg_filler,
    input logic [   CW_COUNTER_WIDTH-1:0] cfg_counter_step,
    input logic [CW_RECIPROCAL_WIDTH-1:0] cfg_counter_reciprocal,

    input logic                      sample_valid,
    input logic [CW_INDEX_WIDTH-1:0] sample_index,
    input logic                      sample_event,
    input logic                      sample_fll_enable,

    input logic                              in_valid,
    input logic signed [CW_SAMPLE_WIDTH-1:0] in_i,
    input logic signed [CW_SAMPLE_WIDTH-1:0] in_q,
    input logic        [                1:0] in_phase,
    input logic        [CW_SYMBOL_WIDTH-1:0] in_count,
    input logic                              in_epoch,
    input logic        [ CW_INDEX_WIDTH-1:0] in_sample_index,
    input logic                              in_parity,
    input logic                              in_flush,

    input logic                       read_request,
    input logic [CW_SYMBOL_WIDTH-1:0] read_count,

    output logic                              step_valid,
    output logic        [CW_SYMBOL_WIDTH-1:0] step_count,
    output logic signed [   CW_NCO_WIDTH-1:0] step,
    output logic                              estimate_valid,
    output logic        [CW_SYMBOL_WIDTH-1:0] estimate_count,
    output cw_artm_est_steps_t                estimate,
    output logic                              read_valid,
    output logic        [CW_SYMBOL_WIDTH-1:0] read_step_count,
    output logic                              writes_met
);

  cw_chan_cfg_t pending_cfg;
  cw_sample_record_t sample_record;
  cw_interpolant_t interpolant;
  logic [CW_SYMBOL_WIDTH-1:0] loops_disc_count;
  logic signed [CW_NCO_WIDTH-1:0] disc_loops_step;
  cw_artm_est_steps_t disc_loops_est_steps;
  logic [1:0] written_q;
  logic [1:0][CW_SYMBOL_WIDTH-1:0] written_count_q;
  logic [1:0] estimate_written_q;
  logic [1:0][CW_SYMBOL_WIDTH-1:0] estimate_written_count_q;
  logic own_read;
  logic writes_met_q;
  logic read_valid_q;
  logic [CW_SYMBOL_WIDTH-1:0] read_count_q;

  // Fields the unit must not read carry a changing pattern
  always_comb begin
    pending_cfg = cw_chan_cfg_t'({($bits(cw_chan_cfg_t) + 31) / 32{cfg_filler}});
    pending_cfg.mode = cw_mode_e'(cfg_mode);
    pending_cfg.freq_disc_enable = cfg_enable;
    pending_cfg.artm_acq_enable = cfg_artm_acq_enable;
    pending_cfg.freq_disc_mant = cfg_mant;
    pending_cfg.freq_disc_shift = cfg_shift;
    pending_cfg.counter_step = cfg_counter_step;
    pending_cfg.counter_reciprocal = cfg_counter_reciprocal;
  end

  always_comb begin
    sample_record = cw_sample_record_t'({($bits(cw_sample_record_t) + 31) / 32{cfg_filler}});
    sample_record.index = sample_index;
    sample_record.feedback.correction_valid = sample_event;
    sample_record.feedback.correction.fll_enable = sample_fll_enable;
  end

  assign interpolant = '{
          sample : '{q: in_q, i: in_i},
          phase: in_phase,
          tag: '{
              sample_index: in_sample_index,
              count: in_count,
              parity: in_parity,
              epoch: in_epoch,
              flush: in_flush
          }
      };

  cw_freq_disc u_freq_disc (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctrl_chan_pending_cfg(pending_cfg),
      .freq_disc_valid      (sample_valid),
      .freq_disc_record     (sample_record),
      .interp_mf_valid      (in_valid),
      .interp_mf_interpolant(interpolant),
      .loops_disc_request   (own_read | read_request),
      .loops_disc_count     (loops_disc_count),
      .disc_loops_step      (disc_loops_step),
      .disc_loops_est_steps (disc_loops_est_steps)
  );

  // The table entry of a new step or estimate is asked for on the cycle after its write and seen one
  // cycle later. Steps and estimates are written in different modes, so their reads never meet.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
      estimate_written_q <= '0;
      writes_met_q <= 1'b0;
    end else begin
      written_q <= {written_q[0], u_freq_disc.valid_g1};
      estimate_written_q <= {estimate_written_q[0] & !written_q[0], u_freq_disc.estimate_write};
      writes_met_q <= writes_met_q | (written_q[0] & estimate_written_q[0]);
    end
  end

  always_ff @(posedge clk) begin
    written_count_q[0] <= u_freq_disc.count_g1;
    written_count_q[1] <= written_count_q[0];
    estimate_written_count_q[0] <= u_freq_disc.count_e2;
    estimate_written_count_q[1] <= estimate_written_count_q[0];
  end

  assign own_read = written_q[0] | estimate_written_q[0];

  // Other reads come from the bench, when no new entry is being read back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read_request & !own_read;
    end
  end

  always_ff @(posedge clk) begin
    read_count_q <= read_count;
  end

  assign loops_disc_count = written_q[0] ? written_count_q[0] :
      estimate_written_q[0] ? estimate_written_count_q[0] : read_count;
  assign estimate_valid = estimate_written_q[1];
  assign estimate_count = estimate_written_count_q[1];
  assign estimate = disc_loops_est_steps;
  assign writes_met = writes_met_q;
  assign read_valid = read_valid_q;
  assign read_step_count = read_count_q;
  assign step_valid = written_q[1];
  assign step_count = written_count_q[1];
  assign step = disc_loops_step;

endmodule
