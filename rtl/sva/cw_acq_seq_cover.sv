// Cover properties of the cell outcomes of the ARTM acquisition in cw_acq_seq
module cw_acq_seq_cover
  import cw_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              decide,
    input logic                              psp,
    input cw_seq_state_e                     state_q,
    input cw_seq_state_e                     state_next,
    input logic          [CW_CELL_WIDTH-1:0] cell_q,
    input logic          [CW_CELL_WIDTH-1:0] cell_next,
    input logic                              cell_enter,
    input logic                              passed_q,
    input logic                              passed_set,
    input logic                              reacquire,
    input logic          [             15:0] dwell_q,
    input logic          [             15:0] cell_dwell
);

  logic armed;
  logic phase_acq;
  logic dwell_left;

  cw_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  default disable iff (!(rst_n & armed));

  assign phase_acq  = decide && psp && state_q == CW_SEQ_PHASE_ACQ;
  assign dwell_left = 17'(dwell_q) + 17'd1 < 17'(cell_dwell);

  // Judge
  CellZeroPasses :
  cover property (@(posedge clk) phase_acq && cell_q == 2'd0 && passed_set);

  CellPassesEarly :
  cover property (@(posedge clk) phase_acq && passed_set && dwell_left);

  CellPassesOnLastSymbol :
  cover property (@(posedge clk) phase_acq && passed_set && !dwell_left);

  LaterCellPasses :
  cover property (@(posedge clk) phase_acq && cell_q != 2'd0 && passed_set);

  CellEndsAtDwell :
  cover property (@(posedge clk) phase_acq && !passed_q && !dwell_left && (cell_enter || reacquire));

  CellOneEntered :
  cover property (@(posedge clk) phase_acq && cell_enter && cell_next == 2'd1);

  CellTwoEntered :
  cover property (@(posedge clk) phase_acq && cell_enter && cell_next == 2'd2);

  CellThreeEntered :
  cover property (@(posedge clk) phase_acq && cell_enter && cell_next == 2'd3);

  ReacquireAfterCellThree :
  cover property (@(posedge clk) phase_acq && !passed_q && cell_q == 2'd3 && reacquire);

  ReacquireAfterPass :
  cover property (@(posedge clk) phase_acq && passed_q && reacquire);

  // TRACK from each cell
  TrackFromCellZero :
  cover property (@(posedge clk) phase_acq && cell_q == 2'd0 && state_next == CW_SEQ_TRACK);

  TrackFromCellOne :
  cover property (@(posedge clk) phase_acq && cell_q == 2'd1 && state_next == CW_SEQ_TRACK);

  TrackFromCellTwo :
  cover property (@(posedge clk) phase_acq && cell_q == 2'd2 && state_next == CW_SEQ_TRACK);

  TrackFromCellThree :
  cover property (@(posedge clk) phase_acq && cell_q == 2'd3 && state_next == CW_SEQ_TRACK);

endmodule

bind cw_acq_seq cw_acq_seq_cover u_cw_acq_seq_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .decide    (decide),
    .psp       (config_psp),
    .state_q   (state_q),
    .state_next(state_next),
    .cell_q    (cell_q),
    .cell_next (cell_next),
    .cell_enter(cell_enter),
    .passed_q  (passed_q),
    .passed_set(passed_set),
    .reacquire (reacquire),
    .dwell_q   (dwell_q),
    .cell_dwell(config_q.cell_dwell)
);
