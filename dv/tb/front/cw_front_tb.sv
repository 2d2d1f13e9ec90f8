// Test wrapper: ingress, AGC and frequency acquisition in a chain, with flat ports for cocotb
module cw_front_tb
  import cw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctrl_ingress_enable,

    input logic        [              3:0] cfg_dc_shift,
    input logic                            cfg_agc_enable,
    input logic        [CW_GAIN_WIDTH-1:0] cfg_agc_gain_init,
    input logic        [CW_GAIN_WIDTH-1:0] cfg_agc_gain_min,
    input logic        [CW_GAIN_WIDTH-1:0] cfg_agc_gain_max,
    input logic        [             23:0] cfg_agc_reference,
    input logic        [              3:0] cfg_agc_window_log2,
    input logic        [              4:0] cfg_agc_attack_shift,
    input logic        [              4:0] cfg_agc_decay_shift,
    input logic        [              2:0] cfg_agc_track_subsample_log2,
    input logic signed [ CW_NCO_WIDTH-1:0] cfg_nco_frequency_init,
    input logic        [              4:0] cfg_fll_shift,
    input logic        [              2:0] cfg_mode,
    input logic                            cfg_freq_disc_enable,

    input  logic        s_axis_tvalid,
    input  logic [31:0] s_axis_tdata,
    output logic        s_axis_tready,

    input logic                        interp_ingress_taken,
    input logic                        symbol_valid,
    input logic [ CW_SYMBOL_WIDTH-1:0] symbol_count,
    input logic [  CW_INDEX_WIDTH-1:0] symbol_basepoint,
    input logic                        symbol_epoch_start,
    input logic                        event_valid,
    input logic [ CW_SYMBOL_WIDTH-1:0] event_count,
    input logic [    CW_NCO_WIDTH-1:0] event_nco_frequency,
    input logic [CW_COUNTER_WIDTH-1:0] event_counter_step,
    input logic [CW_COUNTER_WIDTH-1:0] event_counter_kick,
    input logic [    CW_NCO_WIDTH-1:0] event_fll_step,
    input logic                        event_fll_enable,
    input logic                        event_agc_subsample,
    input logic                        event_flush,
    input logic                        event_parity_flip,
    input logic [   CW_SLIP_WIDTH-1:0] event_slip,
    input logic                        mf_ingress_room,

    output logic                                ingress_valid,
    output logic [         CW_SAMPLE_WIDTH-1:0] ingress_sample_i,
    output logic [         CW_SAMPLE_WIDTH-1:0] ingress_sample_q,
    output logic [          CW_INDEX_WIDTH-1:0] ingress_index,
    output logic [$bits(cw_sample_event_t)-1:0] ingress_feedback,
    output logic                                agc_valid,
    output logic [         CW_SAMPLE_WIDTH-1:0] agc_sample_i,
    output logic [         CW_SAMPLE_WIDTH-1:0] agc_sample_q,
    output logic [          CW_INDEX_WIDTH-1:0] agc_index,
    output logic [$bits(cw_sample_event_t)-1:0] agc_feedback,
    output logic                                freq_valid,
    output logic [         CW_SAMPLE_WIDTH-1:0] freq_sample_i,
    output logic [         CW_SAMPLE_WIDTH-1:0] freq_sample_q,
    output logic [          CW_INDEX_WIDTH-1:0] freq_index,
    output logic [$bits(cw_sample_event_t)-1:0] freq_feedback,

    output logic                        freq_correction_valid,
    output logic                        freq_epoch_switch,
    output logic [ CW_SYMBOL_WIDTH-1:0] freq_event_count,
    output logic [    CW_NCO_WIDTH-1:0] freq_event_nco_frequency,
    output logic [CW_COUNTER_WIDTH-1:0] freq_event_counter_step,
    output logic [CW_COUNTER_WIDTH-1:0] freq_event_counter_kick,
    output logic                        freq_event_fll_enable,
    output logic                        freq_event_agc_subsample,
    output logic                        freq_event_flush,
    output logic                        freq_event_parity_flip,
    output logic [   CW_SLIP_WIDTH-1:0] freq_event_slip,

    output logic                     input_saturation,
    output logic                     input_stall,
    output logic                     agc_output_saturation,
    output logic [CW_GAIN_WIDTH-1:0] agc_gain,
    output logic [ CW_NCO_WIDTH-1:0] fll_frequency
);

  cw_chan_cfg_t        pending_cfg;
  cw_symbol_report_t   symbol;
  cw_loop_correction_t loop_event;
  logic                ingress_agc_valid;
  cw_sample_record_t   ingress_agc_record;
  logic                agc_freq_valid;
  cw_sample_record_t   agc_freq_record;
  logic                freq_interp_valid;
  cw_sample_record_t   freq_interp_record;

  // Pending set, with every field the front end does not use left at zero
  always_comb begin
    pending_cfg = '0;
    pending_cfg.dc_shift = cfg_dc_shift;
    pending_cfg.agc_enable = cfg_agc_enable;
    pending_cfg.agc_gain_init = cfg_agc_gain_init;
    pending_cfg.agc_gain_min = cfg_agc_gain_min;
    pending_cfg.agc_gain_max = cfg_agc_gain_max;
    pending_cfg.agc_reference = cfg_agc_reference;
    pending_cfg.agc_window_log2 = cfg_agc_window_log2;
    pending_cfg.agc_attack_shift = cfg_agc_attack_shift;
    pending_cfg.agc_decay_shift = cfg_agc_decay_shift;
    pending_cfg.agc_track_subsample_log2 = cfg_agc_track_subsample_log2;
    pending_cfg.nco_frequency_init = cfg_nco_frequency_init;
    pending_cfg.fll_shift = cfg_fll_shift;
    pending_cfg.mode = cw_mode_e'(cfg_mode);
    pending_cfg.freq_disc_enable = cfg_freq_disc_enable;
  end

  assign symbol.count = symbol_count;
  assign symbol.basepoint = symbol_basepoint;
  assign symbol.epoch_start = symbol_epoch_start;

  assign loop_event.count = event_count;
  assign loop_event.nco_frequency = event_nco_frequency;
  assign loop_event.counter_step = event_counter_step;
  assign loop_event.counter_kick = event_counter_kick;
  assign loop_event.fll_step = event_fll_step;
  assign loop_event.fll_enable = event_fll_enable;
  assign loop_event.agc_subsample = event_agc_subsample;
  assign loop_event.flush = event_flush;
  assign loop_event.parity_flip = event_parity_flip;
  assign loop_event.slip = event_slip;

  cw_ingress u_ingress (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .ctrl_ingress_enable          (ctrl_ingress_enable),
      .ctrl_chan_pending_cfg        (pending_cfg),
      .s_axis_tvalid                (s_axis_tvalid),
      .s_axis_tdata                 (s_axis_tdata),
      .s_axis_tready                (s_axis_tready),
      .interp_ingress_taken         (interp_ingress_taken),
      .interp_ingress_symbol_valid  (symbol_valid),
      .interp_ingress_symbol        (symbol),
      .loops_ingress_valid          (event_valid),
      .loops_ingress_event          (loop_event),
      .mf_ingress_room              (mf_ingress_room),
      .ingress_agc_valid            (ingress_agc_valid),
      .ingress_agc_record           (ingress_agc_record),
      .ingress_ctrl_input_saturation(input_saturation),
      .ingress_ctrl_input_stall     (input_stall)
  );

  cw_agc u_agc (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ctrl_chan_pending_cfg     (pending_cfg),
      .ingress_agc_valid         (ingress_agc_valid),
      .ingress_agc_record        (ingress_agc_record),
      .agc_freq_valid            (agc_freq_valid),
      .agc_freq_record           (agc_freq_record),
      .agc_ctrl_output_saturation(agc_output_saturation),
      .agc_ctrl_gain             (agc_gain)
  );

  cw_freq_acq u_freq_acq (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_chan_pending_cfg  (pending_cfg),
      .agc_freq_valid         (agc_freq_valid),
      .agc_freq_record        (agc_freq_record),
      .freq_interp_valid      (freq_interp_valid),
      .freq_interp_record     (freq_interp_record),
      .freq_ctrl_fll_frequency(fll_frequency)
  );

  // Flat views of the three records
  assign ingress_valid = ingress_agc_valid;
  assign ingress_sample_i = ingress_agc_record.sample.i;
  assign ingress_sample_q = ingress_agc_record.sample.q;
  assign ingress_index = ingress_agc_record.index;
  assign ingress_feedback = ingress_agc_record.feedback;
  assign agc_valid = agc_freq_valid;
  assign agc_sample_i = agc_freq_record.sample.i;
  assign agc_sample_q = agc_freq_record.sample.q;
  assign agc_index = agc_freq_record.index;
  assign agc_feedback = agc_freq_record.feedback;
  assign freq_valid = freq_interp_valid;
  assign freq_sample_i = freq_interp_record.sample.i;
  assign freq_sample_q = freq_interp_record.sample.q;
  assign freq_index = freq_interp_record.index;
  assign freq_feedback = freq_interp_record.feedback;

  assign freq_correction_valid = freq_interp_record.feedback.correction_valid;
  assign freq_epoch_switch = freq_interp_record.feedback.epoch_switch;
  assign freq_event_count = freq_interp_record.feedback.correction.count;
  assign freq_event_nco_frequency = freq_interp_record.feedback.correction.nco_frequency;
  assign freq_event_counter_step = freq_interp_record.feedback.correction.counter_step;
  assign freq_event_counter_kick = freq_interp_record.feedback.correction.counter_kick;
  assign freq_event_fll_enable = freq_interp_record.feedback.correction.fll_enable;
  assign freq_event_agc_subsample = freq_interp_record.feedback.correction.agc_subsample;
  assign freq_event_flush = freq_interp_record.feedback.correction.flush;
  assign freq_event_parity_flip = freq_interp_record.feedback.correction.parity_flip;
  assign freq_event_slip = freq_interp_record.feedback.correction.slip;

endmodule
