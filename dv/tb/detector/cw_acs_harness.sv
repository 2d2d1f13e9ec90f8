// ACS, survivor memory, bit output and output FIFO with flat ports, so the testbench can play the
// branch-metric unit in every mode
module cw_acs_harness
  import cw_pkg::*;
  import cw_trellis_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [ CW_MODE_WIDTH-1:0] cfg_mode,
    input logic [CW_DEPTH_WIDTH-1:0] cfg_traceback_depth,
    input logic [               3:0] cfg_margin_shift,
    input logic [CW_PHASE_WIDTH-1:0] cfg_pcmfm_phase_step,

    input  logic                       bm_valid,
    input  logic                       bm_slot,
    input  logic [ CW_INDEX_WIDTH-1:0] bm_sample_index,
    input  logic [CW_SYMBOL_WIDTH-1:0] bm_count,
    input  logic                       bm_parity,
    input  logic                       bm_epoch,
    input  logic                       bm_flush,
    output logic                       bm_start,

    output logic                                    lookup_valid,
    output logic                                    lookup_slot,
    output logic [CW_RADIX*CW_HYPOTHESIS_WIDTH-1:0] lookup_hypothesis,
    output logic [     CW_RADIX*CW_PHASE_WIDTH-1:0] lookup_phase,
    output logic                                    lookup_fresh,
    output logic [      CW_RADIX*CW_LANE_WIDTH-1:0] lookup_previous,
    output logic [     CW_RADIX*CW_PHASE_WIDTH-1:0] lookup_full_phase,
    input  logic [        CW_RADIX*CW_BM_WIDTH-1:0] branch,
    input  logic [  CW_RADIX*CW_PSP_STEP_WIDTH-1:0] step,

    output logic                           decision_valid,
    output logic                           decision_slot,
    output logic [     CW_STATE_WIDTH-1:0] decision_state,
    output logic [      CW_LANE_WIDTH-1:0] decision,
    output logic [CW_HYPOTHESIS_WIDTH-1:0] decision_hypothesis,
    output logic [     CW_PHASE_WIDTH-1:0] decision_phase,
    output logic [     CW_STATE_WIDTH-1:0] decision_predecessor,
    output logic [      CW_LANE_WIDTH-1:0] decision_previous,
    output logic [      CW_LOCK_WIDTH-1:0] decision_distance,
    output logic [  CW_PSP_STEP_WIDTH-1:0] decision_step,

    output logic                       state_valid,
    output logic [ CW_STATE_WIDTH-1:0] state_index,
    output logic [  CW_LANE_WIDTH-1:0] state_decision,
    output logic [CW_MARGIN_WIDTH-1:0] state_margin,
    output logic                       best_valid,
    output logic [ CW_STATE_WIDTH-1:0] best_state,

    input logic seq_valid,
    input logic seq_locked,

    output logic                       traced_valid,
    output logic [CW_SYMBOL_WIDTH-1:0] traced_count,
    output logic [ CW_STATE_WIDTH-1:0] traced_state,
    output logic [                1:0] traced_decision,
    output logic [CW_MARGIN_WIDTH-1:0] traced_margin,
    output logic                       traced_locked,
    output logic                       traced_trellis_first,
    output logic                       traced_block_last,

    output logic                          m_axis_tvalid,
    input  logic                          m_axis_tready,
    output logic [                   7:0] m_axis_tdata,
    output logic [                   1:0] m_axis_tuser,
    output logic [CW_COUNTER32_WIDTH-1:0] drop_count,
    output logic                          overflow
);

  cw_chan_cfg_t                                              ctrl_chan_pending_cfg;
  cw_symbol_tag_t                                            bm_acs_tag;
  logic              [CW_RADIX-1:0][CW_HYPOTHESIS_WIDTH-1:0] acs_bm_lookup_hypothesis;
  logic              [CW_RADIX-1:0][     CW_PHASE_WIDTH-1:0] acs_bm_lookup_phase;
  logic              [CW_RADIX-1:0][        CW_BM_WIDTH-1:0] bm_acs_branch;
  logic              [CW_RADIX-1:0][  CW_PSP_STEP_WIDTH-1:0] bm_acs_step;
  logic                                                      acs_surv_start_valid;
  cw_symbol_tag_t                                            acs_surv_start_tag;
  logic                                                      surv_acs_start_ready;
  logic                                                      surv_bitout_valid;
  logic                                                      surv_bitout_ready;
  cw_traced_symbol_t                                         surv_bitout_symbol;
  logic                                                      surv_bitout_block_last;
  logic                                                      bitout_outbuf_valid;
  cw_out_entry_t                                             bitout_outbuf_entry;

  // Configuration and tag
  always_comb begin
    ctrl_chan_pending_cfg                  = '0;
    ctrl_chan_pending_cfg.mode             = cw_mode_e'(cfg_mode);
    ctrl_chan_pending_cfg.traceback_depth  = cfg_traceback_depth;
    ctrl_chan_pending_cfg.margin_shift     = cfg_margin_shift;
    ctrl_chan_pending_cfg.pcmfm_phase_step = cfg_pcmfm_phase_step;
  end

  assign bm_acs_tag = '{
          sample_index: bm_sample_index,
          count: bm_count,
          parity: bm_parity,
          epoch: bm_epoch,
          flush: bm_flush
      };

  // Flat lanes
  assign lookup_hypothesis = acs_bm_lookup_hypothesis;
  assign lookup_phase = acs_bm_lookup_phase;
  assign bm_acs_branch = branch;
  assign bm_acs_step = step;

  // Traced symbols
  assign traced_valid = surv_bitout_valid && surv_bitout_ready;
  assign traced_count = surv_bitout_symbol.count;
  assign traced_state = surv_bitout_symbol.state;
  assign traced_decision = surv_bitout_symbol.decision;
  assign traced_margin = surv_bitout_symbol.margin;
  assign traced_locked = surv_bitout_symbol.locked;
  assign traced_trellis_first = surv_bitout_symbol.trellis_first;
  assign traced_block_last = surv_bitout_block_last;

  cw_acs u_acs (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .ctrl_chan_pending_cfg      (ctrl_chan_pending_cfg),
      .bm_acs_valid               (bm_valid),
      .bm_acs_slot                (bm_slot),
      .bm_acs_tag                 (bm_acs_tag),
      .acs_bm_start               (bm_start),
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
      .acs_surv_start_valid       (acs_surv_start_valid),
      .acs_surv_start_tag         (acs_surv_start_tag),
      .surv_acs_start_ready       (surv_acs_start_ready),
      .acs_surv_decision_valid    (state_valid),
      .acs_surv_decision_state    (state_index),
      .acs_surv_decision          (state_decision),
      .acs_surv_margin            (state_margin),
      .acs_surv_best_valid        (best_valid),
      .acs_surv_best_state        (best_state)
  );

  cw_survivor u_survivor (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_chan_pending_cfg  (ctrl_chan_pending_cfg),
      .acs_surv_start_valid   (acs_surv_start_valid),
      .acs_surv_start_tag     (acs_surv_start_tag),
      .surv_acs_start_ready   (surv_acs_start_ready),
      .acs_surv_decision_valid(state_valid),
      .acs_surv_decision_state(state_index),
      .acs_surv_decision      (state_decision),
      .acs_surv_margin        (state_margin),
      .acs_surv_best_valid    (best_valid),
      .acs_surv_best_state    (best_state),
      .seq_surv_valid         (seq_valid),
      .seq_surv_locked        (seq_locked),
      .surv_bitout_valid      (surv_bitout_valid),
      .surv_bitout_ready      (surv_bitout_ready),
      .surv_bitout_symbol     (surv_bitout_symbol),
      .surv_bitout_block_last (surv_bitout_block_last)
  );

  cw_bit_out u_bit_out (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .surv_bitout_valid     (surv_bitout_valid),
      .surv_bitout_ready     (surv_bitout_ready),
      .surv_bitout_symbol    (surv_bitout_symbol),
      .surv_bitout_block_last(surv_bitout_block_last),
      .bitout_outbuf_valid   (bitout_outbuf_valid),
      .bitout_outbuf_entry   (bitout_outbuf_entry)
  );

  cw_out_buffer u_out_buffer (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .chan_reset            (1'b0),
      .bitout_outbuf_valid   (bitout_outbuf_valid),
      .bitout_outbuf_entry   (bitout_outbuf_entry),
      .ctrl_outbuf_drop_clear(1'b0),
      .outbuf_ctrl_drop_count(drop_count),
      .outbuf_ctrl_overflow  (overflow),
      .m_axis_tvalid         (m_axis_tvalid),
      .m_axis_tready         (m_axis_tready),
      .m_axis_tdata          (m_axis_tdata),
      .m_axis_tuser          (m_axis_tuser)
  );

endmodule
