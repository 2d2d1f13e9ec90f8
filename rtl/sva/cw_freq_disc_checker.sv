// Checker for cw_freq_disc
module cw_freq_disc_checker
  import cw_pkg::*;
#(
    parameter  int unsigned SYMBOL_QUEUE_DEPTH  = 4,
    parameter  int unsigned STEP_TABLE_DEPTH    = 16,
    localparam int unsigned QUEUE_POINTER_WIDTH = $clog2(SYMBOL_QUEUE_DEPTH),
    localparam int unsigned TABLE_INDEX_WIDTH   = $clog2(STEP_TABLE_DEPTH)
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        interp_mf_valid,
    input logic        [                    1:0]       interp_mf_phase,
    input logic                                        run,
    input logic                                        take,
    input logic                                        symbol_start,
    input logic                                        symbol_clear,
    input logic                                        restart,
    input logic                                        fll_change,
    input logic        [                    1:0]       change_free,
    input cw_sample_t  [  CW_FREQ_DISC_TAPS-2:0]       history_q,
    input logic        [                    3:0][15:0] angle_history_q,
    input logic        [                    3:0][15:0] quality_q,
    input logic                                        clear_t2,
    input logic                                        valid_t2,
    input logic                                        filled,
    input logic signed [                   15:0]       chosen_c1,
    input logic        [   STEP_TABLE_DEPTH-1:0]       step_known_q,
    input logic                                        valid_p1,
    input logic                                        cordic_valid,
    input logic                                        cordic_clear,
    input logic        [                    1:0]       cordic_phase,
    input logic                                        symbol_done,
    input logic        [QUEUE_POINTER_WIDTH-1:0]       queue_write_q,
    input logic        [QUEUE_POINTER_WIDTH-1:0]       queue_read_q,
    input logic                                        step_write,
    input logic        [    CW_SYMBOL_WIDTH-1:0]       step_write_count,
    input logic                                        loops_disc_request,
    input logic        [    CW_SYMBOL_WIDTH-1:0]       loops_disc_count,
    input logic signed [       CW_NCO_WIDTH-1:0]       disc_loops_step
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

  assign queue_push = take & symbol_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_level_q <= '0;
    end else begin
      queue_level_q <= queue_level_q + LEVEL_WIDTH'(queue_push) - LEVEL_WIDTH'(symbol_done);
    end
  end

  SymbolQueueNoOverflow :
  assert property (@(posedge clk) queue_push |-> queue_level_q < LEVEL_WIDTH'(SYMBOL_QUEUE_DEPTH)
      || symbol_done);

  SymbolQueueNoUnderflow :
  assert property (@(posedge clk) symbol_done |-> queue_level_q != '0);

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
  assert property (@(posedge clk) symbol_clear |=> history_q[CW_FREQ_DISC_TAPS-2:1] == '0);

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

endmodule

bind cw_freq_disc cw_freq_disc_checker #(
    .SYMBOL_QUEUE_DEPTH(SYMBOL_QUEUE_DEPTH),
    .STEP_TABLE_DEPTH  (STEP_TABLE_DEPTH)
) u_cw_freq_disc_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .interp_mf_valid   (interp_mf_valid),
    .interp_mf_phase   (interp_mf_interpolant.phase),
    .run               (symbol_cfg.run),
    .take              (take),
    .symbol_start      (symbol_start),
    .symbol_clear      (symbol_clear),
    .restart           (restart),
    .fll_change        (fll_change),
    .change_free       (change_free),
    .history_q         (history_q),
    .angle_history_q   (angle_history_q),
    .quality_q         (quality_q),
    .clear_t2          (clear_t2),
    .valid_t2          (valid_t2),
    .filled            (filled),
    .chosen_c1         (chosen_c1),
    .step_known_q      (step_known_q),
    .valid_p1          (valid_p1),
    .cordic_valid      (cordic_valid),
    .cordic_clear      (cordic_clear),
    .cordic_phase      (cordic_phase),
    .symbol_done       (symbol_done),
    .queue_write_q     (queue_write_q),
    .queue_read_q      (queue_read_q),
    .step_write        (valid_g1),
    .step_write_count  (count_g1),
    .loops_disc_request(loops_disc_request),
    .loops_disc_count  (loops_disc_count),
    .disc_loops_step   (disc_loops_step)
);
