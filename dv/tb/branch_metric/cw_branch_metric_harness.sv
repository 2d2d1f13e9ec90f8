// Branch-metric unit alone with flat ports, the testbench playing the ACS
module cw_branch_metric_harness
  import cw_pkg::*;
  import cw_trellis_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [                    CW_MODE_WIDTH-1:0] cfg_mode,
    input logic [               CW_ARTM_GAIN_WIDTH-1:0] cfg_artm_energy_gain,
    input logic                                         cfg_artm_acq_enable,
    input logic [       CW_PCMFM_TAPS*CW_TAP_WIDTH-1:0] cfg_pcmfm_feed_forward,
    input logic [CW_PCMFM_HYPOTHESES*2*CW_MF_WIDTH-1:0] cfg_pcmfm_expected,
    input logic [  CW_PCMFM_HYPOTHESES*CW_MF_WIDTH-1:0] cfg_pcmfm_energy,
    input logic [                   CW_PHASE_WIDTH-1:0] cfg_pcmfm_phase_step,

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

    input logic                         theta_valid,
    input logic [  CW_SYMBOL_WIDTH-1:0] theta_count,
    input logic [   CW_THETA_WIDTH-1:0] theta_value,
    input logic                         theta_psp_on,
    input logic [CW_PSP_RATE_WIDTH-1:0] theta_psp_rate,

    output logic                       acs_valid,
    output logic                       acs_slot,
    output logic [CW_SYMBOL_WIDTH-1:0] acs_count,
    input  logic                       acs_start,

    input  logic                                    lookup_valid,
    input  logic                                    lookup_slot,
    input  logic [CW_RADIX*CW_HYPOTHESIS_WIDTH-1:0] lookup_hypothesis,
    input  logic [     CW_RADIX*CW_PHASE_WIDTH-1:0] lookup_phase,
    input  logic                                    lookup_fresh,
    input  logic [      CW_RADIX*CW_LANE_WIDTH-1:0] lookup_previous,
    input  logic [     CW_RADIX*CW_PHASE_WIDTH-1:0] lookup_full_phase,
    output logic [        CW_RADIX*CW_BM_WIDTH-1:0] branch,
    output logic [  CW_RADIX*CW_PSP_STEP_WIDTH-1:0] step,

    input logic                           decision_valid,
    input logic                           decision_slot,
    input logic [     CW_STATE_WIDTH-1:0] decision_state,
    input logic [      CW_LANE_WIDTH-1:0] decision,
    input logic [CW_HYPOTHESIS_WIDTH-1:0] decision_hypothesis,
    input logic [     CW_PHASE_WIDTH-1:0] decision_phase,
    input logic [     CW_STATE_WIDTH-1:0] decision_predecessor,
    input logic [      CW_LANE_WIDTH-1:0] decision_previous,
    input logic [      CW_LOCK_WIDTH-1:0] decision_distance,
    input logic [  CW_PSP_STEP_WIDTH-1:0] decision_step,

    output logic                         loops_valid,
    output logic [  CW_SYMBOL_WIDTH-1:0] loops_count,
    output logic [   CW_STATE_WIDTH-1:0] loops_best_state,
    output logic [                  1:0] loops_decision,
    output logic [    CW_CORR_WIDTH-1:0] loops_correlation_i,
    output logic [    CW_CORR_WIDTH-1:0] loops_correlation_q,
    output logic [    CW_CORR_WIDTH-1:0] loops_timing_error,
    output logic [    CW_LOCK_WIDTH-1:0] loops_best_distance,
    output logic [CW_PSP_STEP_WIDTH-1:0] loops_psp_step
);

  cw_chan_cfg_t                                           ctrl_chan_pending_cfg;
  cw_mf_record_t                                          mf_bm_record;
  cw_symbol_tag_t                                         bm_acs_tag;
  cw_loop_input_t                                         bm_loops_input;
  logic           [CW_RADIX-1:0][CW_HYPOTHESIS_WIDTH-1:0] acs_bm_lookup_hypothesis;
  logic           [CW_RADIX-1:0][     CW_PHASE_WIDTH-1:0] acs_bm_lookup_phase;
  logic           [CW_RADIX-1:0][        CW_BM_WIDTH-1:0] bm_acs_branch;
  logic           [CW_RADIX-1:0][  CW_PSP_STEP_WIDTH-1:0] bm_acs_step;
  cw_theta_t                                              loops_bm_theta;

  always_comb begin
    ctrl_chan_pending_cfg                    = '0;
    ctrl_chan_pending_cfg.mode               = cw_mode_e'(cfg_mode);
    ctrl_chan_pending_cfg.artm_energy_gain   = cfg_artm_energy_gain;
    ctrl_chan_pending_cfg.artm_acq_enable    = cfg_artm_acq_enable;
    ctrl_chan_pending_cfg.pcmfm_feed_forward = cfg_pcmfm_feed_forward;
    ctrl_chan_pending_cfg.pcmfm_expected     = cfg_pcmfm_expected;
    ctrl_chan_pending_cfg.pcmfm_energy       = cfg_pcmfm_energy;
    ctrl_chan_pending_cfg.pcmfm_phase_step   = cfg_pcmfm_phase_step;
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

  assign acs_count = bm_acs_tag.count;
  assign acs_bm_lookup_hypothesis = lookup_hypothesis;
  assign acs_bm_lookup_phase = lookup_phase;
  assign branch = bm_acs_branch;
  assign step = bm_acs_step;

  assign loops_count = bm_loops_input.tag.count;
  assign loops_best_state = bm_loops_input.best_state;
  assign loops_decision = bm_loops_input.decision;
  assign loops_correlation_i = bm_loops_input.correlation.i;
  assign loops_correlation_q = bm_loops_input.correlation.q;
  assign loops_timing_error = bm_loops_input.timing_error;
  assign loops_best_distance = bm_loops_input.best_distance;
  assign loops_psp_step = bm_loops_input.psp_step;

  cw_branch_metric u_branch_metric (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .ctrl_chan_pending_cfg      (ctrl_chan_pending_cfg),
      .mf_bm_valid                (mf_valid),
      .mf_bm_ready                (mf_ready),
      .mf_bm_record               (mf_bm_record),
      .loops_bm_theta_valid       (theta_valid),
      .loops_bm_theta             (loops_bm_theta),
      .bm_acs_valid               (acs_valid),
      .bm_acs_slot                (acs_slot),
      .bm_acs_tag                 (bm_acs_tag),
      .acs_bm_start               (acs_start),
      .acs_bm_lookup_valid        (lookup_valid),
      .acs_bm_lookup_slot         (lookup_slot),
      .acs_bm_lookup_hypothesis   (acs_bm_lookup_hypothesis),
      .acs_bm_lookup_phase        (acs_bm_lookup_phase),
      .acs_bm_lookup_fresh        (lookup_fresh),
      .acs_bm_lookup_previous     (lookup_previous),
      .acs_bm_lookup_full_phase   (lookup_full_phase),
      .bm_acs_branch              (bm_acs_branch),
      .bm_acs_step                (bm_acs_step),
      .acs_bm_decision_valid      (decision_valid),
      .acs_bm_decision_slot       (decision_slot),
      .acs_bm_decision_state      (decision_state),
      .acs_bm_decision            (decision),
      .acs_bm_decision_hypothesis (decision_hypothesis),
      .acs_bm_decision_phase      (decision_phase),
      .acs_bm_decision_predecessor(decision_predecessor),
      .acs_bm_decision_previous   (decision_previous),
      .acs_bm_decision_distance   (decision_distance),
      .acs_bm_decision_step       (decision_step),
      .bm_loops_valid             (loops_valid),
      .bm_loops_input             (bm_loops_input)
  );

endmodule
