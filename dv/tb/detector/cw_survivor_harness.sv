// Survivor memory alone with flat ports, so the testbench can play the ACS with any decisions
module cw_survivor_harness
  import cw_pkg::*;
  import cw_trellis_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [ CW_MODE_WIDTH-1:0] cfg_mode,
    input logic [CW_DEPTH_WIDTH-1:0] cfg_traceback_depth,

    input  logic                       start_valid,
    output logic                       start_ready,
    input  logic [CW_SYMBOL_WIDTH-1:0] start_count,
    input  logic                       start_parity,
    input  logic                       start_epoch,
    input  logic                       start_flush,

    input logic                       decision_valid,
    input logic [ CW_STATE_WIDTH-1:0] decision_state,
    input logic [  CW_LANE_WIDTH-1:0] decision,
    input logic [CW_MARGIN_WIDTH-1:0] margin,
    input logic                       best_valid,
    input logic [ CW_STATE_WIDTH-1:0] best_state,

    input logic seq_valid,
    input logic seq_locked,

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

  cw_chan_cfg_t      ctrl_chan_pending_cfg;
  cw_symbol_tag_t    start_tag;
  cw_traced_symbol_t surv_bitout_symbol;

  always_comb begin
    ctrl_chan_pending_cfg                 = '0;
    ctrl_chan_pending_cfg.mode            = cw_mode_e'(cfg_mode);
    ctrl_chan_pending_cfg.traceback_depth = cfg_traceback_depth;
  end

  assign start_tag = '{
          sample_index: '0,
          count: start_count,
          parity: start_parity,
          epoch: start_epoch,
          flush: start_flush
      };

  assign bitout_count = surv_bitout_symbol.count;
  assign bitout_state = surv_bitout_symbol.state;
  assign bitout_decision = surv_bitout_symbol.decision;
  assign bitout_margin = surv_bitout_symbol.margin;
  assign bitout_locked = surv_bitout_symbol.locked;
  assign bitout_trellis_first = surv_bitout_symbol.trellis_first;
  assign bitout_mode = surv_bitout_symbol.mode;

  cw_survivor u_survivor (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_chan_pending_cfg  (ctrl_chan_pending_cfg),
      .acs_surv_start_valid   (start_valid),
      .acs_surv_start_tag     (start_tag),
      .surv_acs_start_ready   (start_ready),
      .acs_surv_decision_valid(decision_valid),
      .acs_surv_decision_state(decision_state),
      .acs_surv_decision      (decision),
      .acs_surv_margin        (margin),
      .acs_surv_best_valid    (best_valid),
      .acs_surv_best_state    (best_state),
      .seq_surv_valid         (seq_valid),
      .seq_surv_locked        (seq_locked),
      .surv_bitout_valid      (bitout_valid),
      .surv_bitout_ready      (bitout_ready),
      .surv_bitout_symbol     (surv_bitout_symbol),
      .surv_bitout_block_last (bitout_block_last)
  );

endmodule
