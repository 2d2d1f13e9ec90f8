// Branch metrics, ACS and survivor memory joined as in the channel, with flat ports for the testbench
module cw_detector_harness
  import cw_pkg::*;
  import cw_trellis_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [ CW_MODE_WIDTH-1:0] cfg_mode,
    input logic [CW_DEPTH_WIDTH-1:0] cfg_traceback_depth,
    input logic [               3:0] cfg_margin_shift,
    input logic                      cfg_parity_offset,
    input logic                      cfg_artm_acq_enable,

    input  logic                       mf_valid,
    output logic                       mf_ready,
    input  logic [ CW_INDEX_WIDTH-1:0] mf_sample_index,
    input  logic [CW_SYMBOL_WIDTH-1:0] mf_count,
    input  logic                       mf_parity,
    input  logic                       mf_epoch,
    input  logic                       mf_flush,
    input  logic [    CW_MF_WIDTH-1:0] mf_y0_i,
    input  logic [    CW_MF_WIDTH-1:0] mf_y0_q,
    input  logic [    CW_MF_WIDTH-1:0] mf_y1_i,
    input  logic [    CW_MF_WIDTH-1:0] mf_y1_q,
    input  logic [    CW_MF_WIDTH-1:0] mf_y2_i,
    input  logic [    CW_MF_WIDTH-1:0] mf_y2_q,
    input  logic [    CW_MF_WIDTH-1:0] mf_el_i,
    input  logic [    CW_MF_WIDTH-1:0] mf_el_q,

    output logic                         loops_valid,
    output logic [   CW_INDEX_WIDTH-1:0] loops_sample_index,
    output logic [  CW_SYMBOL_WIDTH-1:0] loops_count,
    output logic                         loops_parity,
    output logic                         loops_epoch,
    output logic                         loops_flush,
    output logic [   CW_STATE_WIDTH-1:0] loops_best_state,
    output logic [                  1:0] loops_decision,
    output logic [    CW_CORR_WIDTH-1:0] loops_correlation_i,
    output logic [    CW_CORR_WIDTH-1:0] loops_correlation_q,
    output logic [    CW_CORR_WIDTH-1:0] loops_timing_error,
    output logic [    CW_LOCK_WIDTH-1:0] loops_best_distance,
    output logic [CW_PSP_STEP_WIDTH-1:0] loops_psp_step,

    input logic seq_valid,
    input logic seq_locked,

    input logic                         theta_valid,
    input logic [  CW_SYMBOL_WIDTH-1:0] theta_count,
    input logic [   CW_THETA_WIDTH-1:0] theta_value,
    input logic                         theta_psp_on,
    input logic [CW_PSP_RATE_WIDTH-1:0] theta_psp_rate,

    output logic                       bitout_valid,
    input  logic                       bitout_ready,
    output logic [CW_SYMBOL_WIDTH-1:0] bitout_count,
    output logic [ CW_STATE_WIDTH-1:0] bitout_state,
    output logic [                1:0] bitout_decision,
    output logic [CW_MARGIN_WIDTH-1:0] bitout_margin,
    output logic                       bitout_locked,
    output logic                       bitout_trellis_first,
    output logic [  CW_MODE_WIDTH-1:0] bitout_mode,
    output logic                       bitout_block_last
);

  cw_chan_cfg_t                                                         ctrl_chan_pending_cfg;
  cw_mf_record_t                                                        mf_bm_record;
  cw_loop_input_t                                                       bm_loops_input;
  cw_theta_t                                                            loops_bm_theta;
  cw_traced_symbol_t                                                    surv_bitout_symbol;

  logic                                                                 bm_acs_valid;
  logic                                                                 bm_acs_slot;
  cw_symbol_tag_t                                                       bm_acs_tag;
  logic                                                                 acs_bm_start;
  logic                                                                 acs_bm_lookup_valid;
  logic                                                                 acs_bm_lookup_slot;
  logic              [           CW_RADIX-1:0][CW_HYPOTHESIS_WIDTH-1:0] acs_bm_lookup_hypothesis;
  logic              [           CW_RADIX-1:0][     CW_PHASE_WIDTH-1:0] acs_bm_lookup_phase;
  logic acs_bm_lookup_fresh;
  logic [CW_RADIX-1:0][CW_LANE_WIDTH-1:0] acs_bm_lookup_previous;
  logic [CW_RADIX-1:0][CW_PHASE_WIDTH-1:0] acs_bm_lookup_full_phase;
  logic              [           CW_RADIX-1:0][        CW_BM_WIDTH-1:0] bm_acs_branch;
  logic              [           CW_RADIX-1:0][  CW_PSP_STEP_WIDTH-1:0] bm_acs_step;
  logic                                                                 acs_bm_decision_valid;
  logic                                                                 acs_bm_decision_slot;
  logic              [     CW_STATE_WIDTH-1:0]                          acs_bm_decision_state;
  logic              [      CW_LANE_WIDTH-1:0]                          acs_bm_decision;
  logic              [CW_HYPOTHESIS_WIDTH-1:0]                          acs_bm_decision_hypothesis;
  logic              [     CW_PHASE_WIDTH-1:0]                          acs_bm_decision_phase;
  logic              [     CW_STATE_WIDTH-1:0]                          acs_bm_decision_predecessor;
  logic              [      CW_LANE_WIDTH-1:0]                          acs_bm_decision_previous;
  logic              [      CW_LOCK_WIDTH-1:0]                          acs_bm_decision_distance;
  logic              [  CW_PSP_STEP_WIDTH-1:0]                          acs_bm_decision_step;
  logic                                                                 acs_surv_start_valid;
  cw_symbol_tag_t                                                       acs_surv_start_tag;
  logic                                                                 surv_acs_start_ready;
  logic                                                                 acs_surv_decision_valid;
  logic              [     CW_STATE_WIDTH-1:0]                          acs_surv_decision_state;
  logic              [      CW_LANE_WIDTH-1:0]                          acs_surv_decision;
  logic              [    CW_MARGIN_WIDTH-1:0]                          acs_surv_margin;
  logic                                                                 acs_surv_best_valid;
  logic              [     CW_STATE_WIDTH-1:0]                          acs_surv_best_state;

  // Configuration and record
  always_comb begin
    ctrl_chan_pending_cfg                 = '0;
    ctrl_chan_pending_cfg.mode            = cw_mode_e'(cfg_mode);
    ctrl_chan_pending_cfg.traceback_depth = cfg_traceback_depth;
    ctrl_chan_pending_cfg.margin_shift    = cfg_margin_shift;
    ctrl_chan_pending_cfg.parity_offset   = cfg_parity_offset;
    ctrl_chan_pending_cfg.artm_acq_enable = cfg_artm_acq_enable;
  end

  assign mf_bm_record = '{
          tag: '{
              sample_index: mf_sample_index,
              count: mf_count,
              parity: mf_parity,
              epoch: mf_epoch,
              flush: mf_flush
          },
          y: '{
              '{q: mf_y2_q, i: mf_y2_i},
              '{q: mf_y1_q, i: mf_y1_i},
              '{q: mf_y0_q, i: mf_y0_i}
          },
          y_el: '{q: mf_el_q, i: mf_el_i}
      };

  assign loops_bm_theta = '{
          count: theta_count,
          value: theta_value,
          psp_on: theta_psp_on,
          psp_rate: theta_psp_rate
      };

  // Loop input
  assign loops_sample_index = bm_loops_input.tag.sample_index;
  assign loops_count = bm_loops_input.tag.count;
  assign loops_parity = bm_loops_input.tag.parity;
  assign loops_epoch = bm_loops_input.tag.epoch;
  assign loops_flush = bm_loops_input.tag.flush;
  assign loops_best_state = bm_loops_input.best_state;
  assign loops_decision = bm_loops_input.decision;
  assign loops_correlation_i = bm_loops_input.correlation.i;
  assign loops_correlation_q = bm_loops_input.correlation.q;
  assign loops_timing_error = bm_loops_input.timing_error;
  assign loops_best_distance = bm_loops_input.best_distance;
  assign loops_psp_step = bm_loops_input.psp_step;

  // Traced symbols
  assign bitout_count = surv_bitout_symbol.count;
  assign bitout_state = surv_bitout_symbol.state;
  assign bitout_decision = surv_bitout_symbol.decision;
  assign bitout_margin = surv_bitout_symbol.margin;
  assign bitout_locked = surv_bitout_symbol.locked;
  assign bitout_trellis_first = surv_bitout_symbol.trellis_first;
  assign bitout_mode = surv_bitout_symbol.mode;

  cw_branch_metric u_branch_metric (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .ctrl_chan_pending_cfg      (ctrl_chan_pending_cfg),
      .mf_bm_valid                (mf_valid),
      .mf_bm_ready                (mf_ready),
      .mf_bm_record               (mf_bm_record),
      .loops_bm_theta_valid       (theta_valid),
      .loops_bm_theta             (loops_bm_theta),
      .bm_acs_valid               (bm_acs_valid),
      .bm_acs_slot                (bm_acs_slot),
      .bm_acs_tag                 (bm_acs_tag),
      .acs_bm_start               (acs_bm_start),
      .acs_bm_lookup_valid        (acs_bm_lookup_valid),
      .acs_bm_lookup_slot         (acs_bm_lookup_slot),
      .acs_bm_lookup_hypothesis   (acs_bm_lookup_hypothesis),
      .acs_bm_lookup_phase        (acs_bm_lookup_phase),
      .acs_bm_lookup_fresh        (acs_bm_lookup_fresh),
      .acs_bm_lookup_previous     (acs_bm_lookup_previous),
      .acs_bm_lookup_full_phase   (acs_bm_lookup_full_phase),
      .bm_acs_branch              (bm_acs_branch),
      .bm_acs_step                (bm_acs_step),
      .acs_bm_decision_valid      (acs_bm_decision_valid),
      .acs_bm_decision_slot       (acs_bm_decision_slot),
      .acs_bm_decision_state      (acs_bm_decision_state),
      .acs_bm_decision            (acs_bm_decision),
      .acs_bm_decision_hypothesis (acs_bm_decision_hypothesis),
      .acs_bm_decision_phase      (acs_bm_decision_phase),
      .acs_bm_decision_predecessor(acs_bm_decision_predecessor),
      .acs_bm_decision_previous   (acs_bm_decision_previous),
      .acs_bm_decision_distance   (acs_bm_decision_distance),
      .acs_bm_decision_step       (acs_bm_decision_step),
      .bm_loops_valid             (loops_valid),
      .bm_loops_input             (bm_loops_input)
  );

  cw_acs u_acs (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .ctrl_chan_pending_cfg      (ctrl_chan_pending_cfg),
      .bm_acs_valid               (bm_acs_valid),
      .bm_acs_slot                (bm_acs_slot),
      .bm_acs_tag                 (bm_acs_tag),
      .acs_bm_start               (acs_bm_start),
      .acs_bm_lookup_valid        (acs_bm_lookup_valid),
      .acs_bm_lookup_slot         (acs_bm_lookup_slot),
      .acs_bm_lookup_hypothesis   (acs_bm_lookup_hypothesis),
      .acs_bm_lookup_phase        (acs_bm_lookup_phase),
      .acs_bm_lookup_fresh        (acs_bm_lookup_fresh),
      .acs_bm_lookup_previous     (acs_bm_lookup_previous),
      .acs_bm_lookup_full_phase   (acs_bm_lookup_full_phase),
      .bm_acs_branch              (bm_acs_branch),
      .bm_acs_step                (bm_acs_step),
      .acs_bm_decision_valid      (acs_bm_decision_valid),
      .acs_bm_decision_slot       (acs_bm_decision_slot),
      .acs_bm_decision_state      (acs_bm_decision_state),
      .acs_bm_decision            (acs_bm_decision),
      .acs_bm_decision_hypothesis (acs_bm_decision_hypothesis),
      .acs_bm_decision_phase      (acs_bm_decision_phase),
      .acs_bm_decision_predecessor(acs_bm_decision_predecessor),
      .acs_bm_decision_previous   (acs_bm_decision_previous),
      .acs_bm_decision_distance   (acs_bm_decision_distance),
      .acs_bm_decision_step       (acs_bm_decision_step),
      .acs_surv_start_valid       (acs_surv_start_valid),
      .acs_surv_start_tag         (acs_surv_start_tag),
      .surv_acs_start_ready       (surv_acs_start_ready),
      .acs_surv_decision_valid    (acs_surv_decision_valid),
      .acs_surv_decision_state    (acs_surv_decision_state),
      .acs_surv_decision          (acs_surv_decision),
      .acs_surv_margin            (acs_surv_margin),
      .acs_surv_best_valid        (acs_surv_best_valid),
      .acs_surv_best_state        (acs_surv_best_state)
  );

  cw_survivor u_survivor (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_chan_pending_cfg  (ctrl_chan_pending_cfg),
      .acs_surv_start_valid   (acs_surv_start_valid),
      .acs_surv_start_tag     (acs_surv_start_tag),
      .surv_acs_start_ready   (surv_acs_start_ready),
      .acs_surv_decision_valid(acs_surv_decision_valid),
      .acs_surv_decision_state(acs_surv_decision_state),
      .acs_surv_decision      (acs_surv_decision),
      .acs_surv_margin        (acs_surv_margin),
      .acs_surv_best_valid    (acs_surv_best_valid),
      .acs_surv_best_state    (acs_surv_best_state),
      .seq_surv_valid         (seq_valid),
      .seq_surv_locked        (seq_locked),
      .surv_bitout_valid      (bitout_valid),
      .surv_bitout_ready      (bitout_ready),
      .surv_bitout_symbol     (surv_bitout_symbol),
      .surv_bitout_block_last (bitout_block_last)
  );

endmodule
