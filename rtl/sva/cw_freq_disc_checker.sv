// Checker for cw_freq_disc
module cw_freq_disc_checker
  import cw_pkg::*;
#(
    parameter  int unsigned SYMBOL_QUEUE_DEPTH  = 4,
    parameter  int unsigned STEP_TABLE_DEPTH    = 16,
    localparam int unsigned QUEUE_POINTER_WIDTH = $clog2(SYMBOL_QUEUE_DEPTH),
    localparam int unsigned TABLE_INDEX_WIDTH   = $clog2(STEP_TABLE_DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input cw_mode_e pending_mode,
    input logic pending_artm_acq_enable,
    input logic epoch_switch,
    input logic symbol_estimate,
    input logic [TABLE_INDEX_WIDTH-1:0] start_index,
    input logic estimate_done,
    input logic cordic_estimate,
    input logic valid_e1,
    input logic valid_e2,
    input logic signed [15:0] angle_turn_e1,
    input logic signed [31:0] square_e2,
    input logic [2:0][CW_ARTM_EST_WIDTH-1:0] energies_q,
    input logic [CW_SYMBOL_WIDTH-1:0] count_e2,
    input logic estimate_write,
    input logic [TABLE_INDEX_WIDTH-1:0] estimate_index,
    input logic [CW_ARTM_EST_WIDTH-1:0] energy,
    input logic [STEP_TABLE_DEPTH-1:0] estimate_known_q,
    input cw_artm_est_steps_t disc_loops_est_steps,
    input logic interp_mf_valid,
    input logic [1:0] interp_mf_phase,
    input logic run,
    input logic take,
    input logic symbol_start,
    input logic symbol_clear,
    input logic boxcar_clear,
    input logic restart,
    input logic fll_change,
    input logic [1:0] change_free,
    input cw_sample_t [CW_FREQ_DISC_TAPS-2:0] history_q,
    input logic [3:0][15:0] angle_history_q,
    input logic [3:0][15:0] quality_q,
    input logic clear_t2,
    input logic valid_t2,
    input logic filled,
    input logic signed [15:0] chosen_c1,
    input logic [STEP_TABLE_DEPTH-1:0] step_known_q,
    input logic valid_p1,
    input logic cordic_valid,
    input logic cordic_clear,
    input logic [1:0] cordic_phase,
    input logic symbol_done,
    input logic [QUEUE_POINTER_WIDTH-1:0] queue_write_q,
    input logic [QUEUE_POINTER_WIDTH-1:0] queue_read_q,
    input logic step_write,
    input logic [CW_SYMBOL_WIDTH-1:0] step_write_count,
    input logic loops_disc_request,
    input logic [CW_SYMBOL_WIDTH-1:0] loops_disc_count,
    input logic signed [CW_NCO_WIDTH-1:0] disc_loops_step
);

  localparam int unsigned LEVEL_WIDTH = QUEUE_POINTER_WIDTH + 1;

  logic armed;
  logic checks_on;

  cw_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  assign checks_on = rst_n & armed;

  default disable iff (!checks_on);

  // Symbols in flight between the input and the gain
  logic [LEVEL_WIDTH-1:0] queue_level_q;
  logic queue_push;

  logic queue_pop;

  assign queue_push = take & symbol_start;
  assign queue_pop  = symbol_done | estimate_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_level_q <= '0;
    end else begin
      queue_level_q <= queue_level_q + LEVEL_WIDTH'(queue_push) - LEVEL_WIDTH'(queue_pop);
    end
  end

  SymbolQueueNoOverflow :
  assert property (@(posedge clk) queue_push |-> queue_level_q < LEVEL_WIDTH'(SYMBOL_QUEUE_DEPTH)
      || queue_pop);

  SymbolQueueNoUnderflow :
  assert property (@(posedge clk) queue_pop |-> queue_level_q != '0);

  PopsApart :
  assert property (@(posedge clk) !(symbol_done && estimate_done));

  SymbolQueuePointers :
  assert property (@(posedge clk) QUEUE_POINTER_WIDTH'(queue_write_q - queue_read_q) ==
      queue_level_q[QUEUE_POINTER_WIDTH-1:0]);

  // The four interpolants of a symbol reach the sum in phase order
  logic [1:0] expected_phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_phase_q <= '0;
    end else if (cordic_valid) begin
      expected_phase_q <= cordic_phase + 1'b1;
    end
  end

  PhaseOrder :
  assert property (@(posedge clk) cordic_valid |-> cordic_phase == expected_phase_q);

  // A symbol is taken whole or not at all
  logic symbol_taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbol_taken_q <= 1'b0;
    end else if (symbol_start) begin
      symbol_taken_q <= take;
    end
  end

  GateOnSymbols :
  assert property (@(posedge clk) interp_mf_valid && interp_mf_phase != 2'd0 |->
      take == symbol_taken_q);

  // Nothing loads outside an enabled SOQPSK epoch, or for a symbol that does not run the stage
  IdleWhenOff :
  assert property (@(posedge clk) interp_mf_valid && !run |=> !valid_p1);

  IdleWhenNotTaken :
  assert property (@(posedge clk) !take |=> !valid_p1 && $stable(history_q));

  AnglesHoldWhenIdle :
  assert property (@(posedge clk) !cordic_valid |=> $stable(angle_history_q));

  QualityHoldsWhenIdle :
  assert property (@(posedge clk) !valid_t2 |=> $stable(quality_q));

  // Clear at the start of the stage and at a restart
  logic previous_run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_run_q <= 1'b0;
    end else if (symbol_start) begin
      previous_run_q <= take;
    end
  end

  ClearAtStartOrRestart :
  assert property (@(posedge clk) symbol_clear == (symbol_start && take && (!previous_run_q || restart)));

  ClearEmptiesBoxcar :
  assert property (@(posedge clk) boxcar_clear |=> history_q[CW_FREQ_DISC_TAPS-2:1] == '0);

  ClearEmptiesAngles :
  assert property (@(posedge clk) cordic_valid && cordic_clear |->
      cordic_phase == 2'd0 ##1 angle_history_q[3:1] == '0);

  ClearEmptiesQuality :
  assert property (@(posedge clk) valid_t2 && clear_t2 |=> quality_q == '0);

  ZeroUntilFilled :
  assert property (@(posedge clk) valid_t2 && !filled |=> chosen_c1 == '0);

  // At most two flag changes wait for a basepoint past them
  FlagChangesTracked :
  assert property (@(posedge clk) fll_change |-> change_free != '0);

  // The loops only ask for a step that was written for their symbol and not yet replaced
  logic [STEP_TABLE_DEPTH-1:0][CW_SYMBOL_WIDTH-1:0] written_count_q;
  logic [STEP_TABLE_DEPTH-1:0] written_q;
  logic [TABLE_INDEX_WIDTH-1:0] read_index;

  assign read_index = loops_disc_count[TABLE_INDEX_WIDTH-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (step_write) begin
      written_q[step_write_count[TABLE_INDEX_WIDTH-1:0]] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (step_write) begin
      written_count_q[step_write_count[TABLE_INDEX_WIDTH-1:0]] <= step_write_count;
    end
  end

  StepOfOwnSymbol :
  assert property (@(posedge clk) loops_disc_request && step_known_q[read_index] |->
      written_q[read_index] && written_count_q[read_index] == loops_disc_count);

  ZeroStepWhenNotRun :
  assert property (@(posedge clk) loops_disc_request && !step_known_q[read_index] |=>
      disc_loops_step == '0);

  StepKnown :
  assert property (@(posedge clk) loops_disc_request |=> !$isunknown(disc_loops_step));

  // The estimate runs only in an ARTM epoch with the acquisition enabled, and its flops hold otherwise
  logic epoch_estimate_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_estimate_q <= 1'b0;
    end else if (epoch_switch) begin
      epoch_estimate_q <= (pending_mode == CW_MODE_ARTM) && pending_artm_acq_enable;
    end
  end

  EstimateOnlyInArtmAcq :
  assert property (@(posedge clk) take && symbol_start |->
      symbol_estimate == (epoch_switch ? (pending_mode == CW_MODE_ARTM) && pending_artm_acq_enable : epoch_estimate_q));

  EstimateOperandHolds :
  assert property (@(posedge clk) !(cordic_valid && cordic_estimate) |=> $stable(
      angle_turn_e1
  ) && !valid_e1);

  EstimateSquareHolds :
  assert property (@(posedge clk) !valid_e1 |=> $stable(square_e2) && !valid_e2);

  EstimateRecordHolds :
  assert property (@(posedge clk) !valid_e2 |=> $stable(energies_q));

  EstimateCountHolds :
  assert property (@(posedge clk) !estimate_done |=> $stable(count_e2));

  EstimateWriteOnFreeEntry :
  assert property (@(posedge clk) estimate_write |-> !step_known_q[estimate_index]);

  WritesApart :
  assert property (@(posedge clk) estimate_write && step_write |->
      estimate_index != step_write_count[TABLE_INDEX_WIDTH-1:0]);

  // Entries are followed from the first interpolant of their symbol to their write. The record of a
  // symbol counts as complete no earlier than the last interpolant its value needs, so the loops never ask
  // for an entry still on its way.
  logic [ STEP_TABLE_DEPTH-1:0] step_awaited_q;
  logic [ STEP_TABLE_DEPTH-1:0] estimate_awaited_q;
  logic [TABLE_INDEX_WIDTH-1:0] previous_index;

  assign previous_index = start_index - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_awaited_q <= '0;
      estimate_awaited_q <= '0;
    end else begin
      if (symbol_start && take && !symbol_estimate) begin
        step_awaited_q[start_index] <= 1'b1;
      end
      if (step_write) begin
        step_awaited_q[step_write_count[TABLE_INDEX_WIDTH-1:0]] <= 1'b0;
      end
      if (symbol_start && !(take && symbol_estimate && !symbol_clear)) begin
        estimate_awaited_q[previous_index] <= 1'b0;
      end
      if (symbol_start && take && symbol_estimate) begin
        estimate_awaited_q[start_index] <= 1'b1;
      end
      if (estimate_write) begin
        estimate_awaited_q[estimate_index] <= 1'b0;
      end
    end
  end

  StepReadyWhenAsked :
  assert property (@(posedge clk) loops_disc_request |-> !step_awaited_q[read_index]);

  EstimateReadyWhenAsked :
  assert property (@(posedge clk) loops_disc_request |-> !estimate_awaited_q[read_index]);

  // The counts have no reset, so each entry is qualified by a flag of the checker's own that the reset clears
  logic [STEP_TABLE_DEPTH-1:0][CW_SYMBOL_WIDTH-1:0] estimate_count_q;
  logic [STEP_TABLE_DEPTH-1:0] estimate_written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      estimate_written_q <= '0;
    end else if (estimate_write) begin
      estimate_written_q[estimate_index] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (estimate_write) begin
      estimate_count_q[estimate_index] <= count_e2;
    end
  end

  EstimateOfOwnSymbol :
  assert property (@(posedge clk) loops_disc_request && estimate_known_q[read_index] |->
      estimate_written_q[read_index] && estimate_count_q[read_index] == loops_disc_count);

  ZeroEstimateWhenUnknown :
  assert property (@(posedge clk) loops_disc_request && !estimate_known_q[read_index] |=>
      disc_loops_est_steps == '0);

  EstimateKnown :
  assert property (@(posedge clk) loops_disc_request |=> !$isunknown(disc_loops_est_steps));

  EnergySaturates :
  cover property (@(posedge clk) valid_e2 && energy == '1);

  EstimateAfterRestart :
  cover property (@(posedge clk) symbol_clear && restart && symbol_estimate);

endmodule

bind cw_freq_disc cw_freq_disc_checker #(
    .SYMBOL_QUEUE_DEPTH(SYMBOL_QUEUE_DEPTH),
    .STEP_TABLE_DEPTH  (STEP_TABLE_DEPTH)
) u_cw_freq_disc_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .pending_mode           (ctrl_chan_pending_cfg.mode),
    .pending_artm_acq_enable(ctrl_chan_pending_cfg.artm_acq_enable),
    .epoch_switch           (epoch_switch),
    .symbol_estimate        (symbol_estimate),
    .start_index            (start_index),
    .estimate_done          (estimate_done),
    .cordic_estimate        (cordic_estimate),
    .valid_e1               (valid_e1),
    .valid_e2               (valid_e2),
    .angle_turn_e1          (angle_turn_e1),
    .square_e2              (square_e2),
    .energies_q             (energies_q),
    .count_e2               (count_e2),
    .estimate_write         (estimate_write),
    .estimate_index         (estimate_index),
    .energy                 (energy),
    .estimate_known_q       (estimate_known_q),
    .disc_loops_est_steps   (disc_loops_est_steps),
    .interp_mf_valid        (interp_mf_valid),
    .interp_mf_phase        (interp_mf_interpolant.phase),
    .run                    (symbol_cfg.run),
    .take                   (take),
    .symbol_start           (symbol_start),
    .symbol_clear           (symbol_clear),
    .boxcar_clear           (boxcar_clear),
    .restart                (restart),
    .fll_change             (fll_change),
    .change_free            (change_free),
    .history_q              (history_q),
    .angle_history_q        (angle_history_q),
    .quality_q              (quality_q),
    .clear_t2               (clear_t2),
    .valid_t2               (valid_t2),
    .filled                 (filled),
    .chosen_c1              (chosen_c1),
    .step_known_q           (step_known_q),
    .valid_p1               (valid_p1),
    .cordic_valid           (cordic_valid),
    .cordic_clear           (cordic_clear),
    .cordic_phase           (cordic_phase),
    .symbol_done            (symbol_done),
    .queue_write_q          (queue_write_q),
    .queue_read_q           (queue_read_q),
    .step_write             (valid_g1),
    .step_write_count       (count_g1),
    .loops_disc_request     (loops_disc_request),
    .loops_disc_count       (loops_disc_count),
    .disc_loops_step        (disc_loops_step)
);
