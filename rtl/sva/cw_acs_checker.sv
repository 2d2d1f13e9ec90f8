// Checker for cw_acs
module cw_acs_checker
  import cw_pkg::*;
  import cw_trellis_pkg::*;
#(
    parameter int unsigned PASS_LIMIT = 40,
    parameter int unsigned LATENCY_LIMIT = 42,
    parameter int unsigned GAP_WIDTH = 6
) (
    input logic                                                    clk,
    input logic                                                    rst_n,
    input logic                                                    parity_offset,
    input logic                                                    acs_surv_start_valid,
    input logic                                                    surv_acs_start_ready,
    input cw_symbol_tag_t                                          acs_surv_start_tag,
    input logic                                                    pass_start,
    input logic           [     GAP_WIDTH-1:0]                     gap_q,
    input logic                                                    valid_s1,
    input cw_mode_e                                                mode_s1,
    input logic           [      CW_RADIX-1:0]                     lane_valid_s1,
    // The sign state bit is not compared
    /* verilator lint_off UNUSEDSIGNAL */
    input logic           [CW_STATE_WIDTH-1:0]                     state_s1,
    input logic           [      CW_RADIX-1:0][CW_STATE_WIDTH-1:0] predecessor_s1,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                    valid_s6,
    input cw_mode_e                                                mode_s6,
    input logic                                                    fresh_s6,
    input logic           [      CW_RADIX-1:0]                     lane_valid_s6,
    input logic           [      CW_RADIX-1:0][   CW_PM_WIDTH-1:0] metric_s6,
    input logic           [   CW_PM_WIDTH-1:0]                     floor_q,
    input cw_mode_e                                                mode_s9,
    input logic                                                    valid_s9,
    input logic                                                    last_s9,
    input logic           [CW_STATE_WIDTH-1:0]                     state_s9,
    input logic           [   CW_PM_WIDTH-1:0]                     metric_s9,
    input logic                                                    acs_surv_best_valid,
    input logic                                                    acs_bm_decision_valid,
    input logic                                                    idle,
    input cw_mode_e                                                mode_q,
    input logic           [               3:0][   CW_PM_WIDTH-1:0] held_metric,
    input logic           [   CW_PM_WIDTH-1:0]                     best_metric_q,
    input cw_mode_e                                                start_mode,
    input logic                                                    parity_s9,
    input logic           [ CW_MAX_STATES-1:0][   CW_PM_WIDTH-1:0] written_metric,
    input logic                                                    fresh_s9,
    input logic                                                    valid_s7,
    input logic                                                    valid_s8,
    input logic           [      CW_RADIX-1:0][   CW_BM_WIDTH-1:0] bm_acs_branch,
    input logic                                                    valid_s2,
    input cw_mode_e                                                mode_s2,
    input logic                                                    fresh_s2,
    input logic                                                    parity_s2,
    input logic           [      CW_RADIX-1:0][CW_STATE_WIDTH-1:0] predecessor_s2,
    input logic           [      CW_RADIX-1:0][CW_PHASE_WIDTH-1:0] acs_bm_lookup_phase,
    input logic           [CW_PHASE_WIDTH-1:0]                     acs_bm_decision_phase,
    input logic           [CW_PSP_STEP_WIDTH-1:0]                  acs_bm_decision_step,
    input logic                                                    acs_bm_lookup_fresh,
    input logic           [      CW_RADIX-1:0][CW_PHASE_WIDTH-1:0] acs_bm_lookup_full_phase,
    input logic           [ CW_MAX_STATES-1:0][   CW_PM_WIDTH-1:0] read_metric
);

  logic armed;
  logic checks_on;

  cw_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  assign checks_on = rst_n & armed;

  localparam int unsigned SPREAD_LIMIT = 1 << 21;
  localparam int unsigned SOQPSK_SPREAD_LIMIT = CW_CLASS_FLOOR + (1 << 18);
  localparam int unsigned TIME_WIDTH = 16;

  // Range of the PCM/FM branch metric z, from -250887 to 185352
  localparam int unsigned PCMFM_BRANCH_RANGE = 436239;
  localparam int unsigned PCMFM_SPREAD_LIMIT = 2 * PCMFM_BRANCH_RANGE;

  // Parity offset of the epoch, and the ARTM flip bit, which can change only on a symbol with the flush
  // flag and is learnt there
  logic                          offset_seen_q;
  logic                          offset_epoch_q;
  logic                          offset_q;
  logic                          offset;
  logic                          flip_q;
  logic                          flip;

  // Metric spread within a pass, relative to state 0
  logic        [CW_PM_WIDTH-1:0] first_metric_q;
  logic        [CW_PM_WIDTH-1:0] metric_offset;
  logic signed [CW_PM_WIDTH-1:0] relative;
  logic signed [  CW_PM_WIDTH:0] spread;
  logic signed [CW_PM_WIDTH-1:0] low_q;
  logic signed [CW_PM_WIDTH-1:0] high_q;
  logic signed [CW_PM_WIDTH-1:0] low;
  logic signed [CW_PM_WIDTH-1:0] high;

  // Metrics of the first four states of a pass, and the spread of the bank the next pass reads
  logic        [CW_PM_WIDTH-1:0] pass_metric_q       [4];
  logic                          pcmfm_pairs_near;
  logic signed [CW_PM_WIDTH-1:0] held_relative       [4];
  logic signed [CW_PM_WIDTH-1:0] held_low;
  logic signed [CW_PM_WIDTH-1:0] held_high;
  logic signed [  CW_PM_WIDTH:0] held_spread;
  logic                          pcmfm_held_near;
  logic                          soqpsk_best_highest;

  // ARTM parity of the pass before, and the shape of the bank a pass has written
  localparam int unsigned ARTM_BRANCH_RANGE = 391398;
  localparam int ARTM_BRANCH_LOW = -206038;
  localparam int ARTM_BRANCH_HIGH = 185360;

  logic                                    previous_artm_q;
  logic                                    previous_parity_q;
  logic                                    artm_shaped;

  // ARTM branch metrics of the states in stages 7 to 9, and the survivor the numerics select in stage 9
  logic [   CW_RADIX-1:0][CW_BM_WIDTH-1:0] branch_s7;
  logic [   CW_RADIX-1:0][CW_BM_WIDTH-1:0] branch_s8;
  logic [   CW_RADIX-1:0][CW_BM_WIDTH-1:0] branch_s9;
  logic [CW_PM_WIDTH-1:0]                  artm_selected;
  logic                                    artm_survivor_near;

  // Largest spread seen since reset, for the tests to report
  logic [  CW_PM_WIDTH:0]                  spread_max_q;

  // Rotation angles of a fresh ARTM trellis, every feedback phase 0
  logic                                    artm_fresh_angles;

  always_comb begin
    artm_fresh_angles = 1'b1;
    for (int unsigned lane = 0; lane < CW_RADIX; lane++) begin
      artm_fresh_angles &= acs_bm_lookup_phase[lane] == {
        CW_ARTM_FULL_WIDTH'(predecessor_s2[lane][CW_STATE_WIDTH-1-:3]) +
            CW_ARTM_FULL_WIDTH'(artm_previous_index(parity_s2) * lane), CW_ARTM_PHASE_SHIFT'(0)};
    end
  end

  // Each ARTM angle is the predecessor's full phase turned by the candidate's step
  logic artm_full_phases;

  always_comb begin
    artm_full_phases = 1'b1;
    for (int unsigned lane = 0; lane < CW_RADIX; lane++) begin
      artm_full_phases &= acs_bm_lookup_phase[lane] == acs_bm_lookup_full_phase[lane] + {
        CW_ARTM_FULL_WIDTH'(artm_previous_index(parity_s2) * lane), CW_ARTM_PHASE_SHIFT'(0)};
    end
  end

  // SOQPSK class and floor
  logic                   class_kept;
  logic                   floor_held;
  logic [CW_PM_WIDTH-1:0] floor_difference;

  // Start to best-state time of the two passes that can be in flight, and the pass length
  logic [  GAP_WIDTH-1:0] busy_q;
  logic [ TIME_WIDTH-1:0] now_q;
  logic [ TIME_WIDTH-1:0] start_time_q     [2];
  logic                   start_write_q;
  logic                   start_read_q;

  assign offset = (!offset_seen_q || (acs_surv_start_tag.epoch != offset_epoch_q))
      ? parity_offset : offset_q;
  assign flip = acs_surv_start_tag.flush ?
      acs_surv_start_tag.parity ^ acs_surv_start_tag.count[0] ^ offset : flip_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_seen_q  <= 1'b0;
      offset_epoch_q <= 1'b0;
      offset_q       <= 1'b0;
      flip_q         <= 1'b0;
    end else if (pass_start) begin
      offset_seen_q  <= 1'b1;
      offset_epoch_q <= acs_surv_start_tag.epoch;
      offset_q       <= offset;
      flip_q         <= flip;
    end
  end

  assign metric_offset = metric_s9 - first_metric_q;
  assign relative = $signed((state_s9 == '0) ? '0 : metric_offset);
  assign low = (state_s9 == '0 || relative < low_q) ? relative : low_q;
  assign high = (state_s9 == '0 || relative > high_q) ? relative : high_q;
  assign spread = (CW_PM_WIDTH + 1)'(high) - (CW_PM_WIDTH + 1)'(low);

  always_ff @(posedge clk) begin
    if (valid_s9) begin
      if (state_s9 == '0) begin
        first_metric_q <= metric_s9;
      end
      low_q  <= low;
      high_q <= high;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s9 && (state_s9 < CW_STATE_WIDTH'(4))) begin
      pass_metric_q[state_s9[1:0]] <= metric_s9;
    end
  end

  function automatic logic metrics_near(logic [CW_PM_WIDTH-1:0] a, logic [CW_PM_WIDTH-1:0] b);
    logic signed [CW_PM_WIDTH-1:0] difference;
    difference = $signed(a - b);
    return (difference <= $signed(
        CW_PM_WIDTH'(PCMFM_BRANCH_RANGE)
    )) && (difference >= -$signed(
        CW_PM_WIDTH'(PCMFM_BRANCH_RANGE)
    ));
  endfunction

  // PCM/FM states 0 and 2, and 1 and 3, have the same predecessors
  assign pcmfm_pairs_near = metrics_near(
      pass_metric_q[0], pass_metric_q[2]
  ) && metrics_near(
      pass_metric_q[1], metric_s9
  );

  always_comb begin
    held_low = '0;
    held_high = '0;
    soqpsk_best_highest = 1'b1;
    for (int unsigned state = 0; state < 4; state++) begin
      held_relative[state] = $signed(held_metric[state] - held_metric[0]);
      if (held_relative[state] < held_low) held_low = held_relative[state];
      if (held_relative[state] > held_high) held_high = held_relative[state];
      soqpsk_best_highest &= ($signed(
          held_metric[state] - best_metric_q
      ) <= 0) && ($signed(
          held_metric[state] - best_metric_q
      ) > -$signed(
          CW_PM_WIDTH'(SOQPSK_SPREAD_LIMIT)
      ));
    end
    held_spread = (CW_PM_WIDTH + 1)'(held_high) - (CW_PM_WIDTH + 1)'(held_low);
  end

  assign pcmfm_held_near = metrics_near(
      held_metric[0], held_metric[2]
  ) && metrics_near(
      held_metric[1], held_metric[3]
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spread_max_q <= '0;
    end else if (valid_s9 && last_s9 && (spread > $signed(spread_max_q))) begin
      spread_max_q <= spread;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_artm_q   <= 1'b0;
      previous_parity_q <= 1'b0;
    end else if (pass_start) begin
      previous_artm_q   <= start_mode == CW_MODE_ARTM;
      previous_parity_q <= acs_surv_start_tag.parity;
    end
  end

  // A state may lie above another of its phase by one range of z, above the opposite phase after
  // parity 1 by two, and above any other phase by three after parity 0 and four after parity 1
  function automatic int unsigned artm_reach(logic parity, int unsigned from, int unsigned to);
    logic [2:0] turn;
    int unsigned reach;
    turn = 3'(to / 4) - 3'(from / 4);
    if (turn == 3'd0) begin
      reach = 1;
    end else if (parity && (turn == 3'd4)) begin
      reach = 2;
    end else begin
      reach = parity ? 4 : 3;
    end
    return reach;
  endfunction

  // The pair loop runs only where the assertion samples it, because a loop over every pair at every change
  // of the bank slows each simulation of a channel to about half its speed
  always_comb begin
    artm_shaped = 1'b1;
    if (valid_s9 && last_s9 && (mode_s9 == CW_MODE_ARTM)) begin
      for (int unsigned from = 0; from < CW_MAX_STATES; from ++) begin
        for (int unsigned to = 0; to < CW_MAX_STATES; to++) begin
          // Two metrics half the range apart would pass a one-sided compare both ways
          if (from != to) begin
            artm_shaped &= ($signed(written_metric[from] - written_metric[to]) <= $signed(
                            CW_PM_WIDTH'(artm_reach(parity_s9, from, to) * ARTM_BRANCH_RANGE))) &&
                ($signed(written_metric[from] - written_metric[to]) >=
                 -$signed(CW_PM_WIDTH'(artm_reach(parity_s9, from, to) * ARTM_BRANCH_RANGE)));
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s6) branch_s7 <= bm_acs_branch;
    if (valid_s7) branch_s8 <= branch_s7;
    if (valid_s8) branch_s9 <= branch_s8;
  end

  function automatic logic metric_beats(logic [CW_PM_WIDTH-1:0] a, logic [CW_PM_WIDTH-1:0] b);
    logic [CW_PM_WIDTH-1:0] difference;
    difference = a - b;
    return !difference[CW_PM_WIDTH-1] && (difference != '0);
  endfunction

  // Select of the numerics from the bank read, ties to the lower lane and lane 0 when none wins. It
  // runs only in the cycle it is sampled, as the pair loop does.
  always_comb begin
    logic [CW_RADIX-1:0][CW_PM_WIDTH-1:0] candidate;
    logic [CW_RADIX-1:0] winner_onehot;
    logic [CW_LANE_WIDTH-1:0] winner;
    logic [CW_PM_WIDTH-1:0] difference;
    candidate = '0;
    difference = '0;
    winner_onehot = '0;
    winner = '0;
    if (valid_s9 && (mode_s9 == CW_MODE_ARTM)) begin
      for (int unsigned lane = 0; lane < CW_RADIX; lane++) begin
        candidate[lane] = (fresh_s9 ? '0 : read_metric[
                           predecessor(CW_MODE_ARTM, parity_s9, state_s9, CW_LANE_WIDTH'(lane))]) +
            $unsigned(CW_PM_WIDTH'($signed(branch_s9[lane])));
      end
      for (int unsigned lane = 0; lane < CW_RADIX; lane++) begin
        winner_onehot[lane] = 1'b1;
        for (int unsigned other = 0; other < CW_RADIX; other++) begin
          if (other < lane) winner_onehot[lane] &= metric_beats(candidate[lane], candidate[other]);
          if (other > lane) winner_onehot[lane] &= !metric_beats(candidate[other], candidate[lane]);
        end
      end
      for (int lane = CW_RADIX - 1; lane >= 0; lane--) begin
        if (winner_onehot[lane]) winner = CW_LANE_WIDTH'(unsigned'(lane));
      end
    end
    artm_selected = candidate[winner];

    // Survivor against the predecessors, which a fresh trellis reads as 0
    artm_survivor_near = 1'b1;
    if (valid_s9 && (mode_s9 == CW_MODE_ARTM)) begin
      for (int unsigned lane = 0; lane < CW_RADIX; lane++) begin
        difference = metric_s9 -
            (fresh_s9 ? '0 :
             read_metric[predecessor(CW_MODE_ARTM, parity_s9, state_s9, CW_LANE_WIDTH'(lane))]);
        artm_survivor_near &= $signed(difference) >= $signed(CW_PM_WIDTH'(ARTM_BRANCH_LOW));
        if (CW_LANE_WIDTH'(lane) == winner) begin
          artm_survivor_near &= $signed(difference) <= $signed(CW_PM_WIDTH'(ARTM_BRANCH_HIGH));
        end
      end
    end
  end

  // Cycles from a pass start until the next start may be taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else if (pass_start) begin
      busy_q <= GAP_WIDTH'(1);
    end else if ((busy_q != '0) && (gap_q != '0)) begin
      busy_q <= busy_q + 1'b1;
    end else begin
      busy_q <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q         <= '0;
      start_write_q <= 1'b0;
      start_read_q  <= 1'b0;
    end else begin
      now_q <= now_q + 1'b1;
      if (pass_start) begin
        start_time_q[start_write_q] <= now_q;
        start_write_q               <= !start_write_q;
      end
      if (acs_surv_best_valid) begin
        start_read_q <= !start_read_q;
      end
    end
  end

  // SOQPSK candidates of an ending state come from its own class
  always_comb begin
    class_kept = 1'b1;
    for (int unsigned lane = 0; lane < CW_RADIX; lane++) begin
      if (lane_valid_s1[lane]) begin
        class_kept &= predecessor_s1[lane][CW_STATE_WIDTH-1:1] == state_s1[CW_STATE_WIDTH-1:1];
      end
    end
  end

  // No predecessor metric enters the add below the class floor
  always_comb begin
    floor_held = 1'b1;
    floor_difference = '0;
    for (int unsigned lane = 0; lane < CW_RADIX; lane++) begin
      if (lane_valid_s6[lane]) begin
        floor_difference = metric_s6[lane] - floor_q;
        floor_held &= !floor_difference[CW_PM_WIDTH-1];
      end
    end
  end

  // Handshake
  StartHeld :
  assert property (@(posedge clk) disable iff (!checks_on)
    acs_surv_start_valid && !surv_acs_start_ready
        |=> acs_surv_start_valid && $stable(
      acs_surv_start_tag
  ));

  // Index parity follows the symbol count within a trellis. A parity flip always flushes.
  ParityMatchesCount :
  assert property (@(posedge clk) disable iff (!checks_on)
    pass_start |-> acs_surv_start_tag.parity == (acs_surv_start_tag.count[0] ^ offset ^ flip));

  // Path metrics stay inside the normalization window
  MetricSpread :
  assert property (@(posedge clk) disable iff (!checks_on)
    valid_s9 && last_s9 |-> spread < (CW_PM_WIDTH + 1)'(SPREAD_LIMIT));

  SoqpskClassKept :
  assert property (@(posedge clk) disable iff (!checks_on) valid_s1 && is_soqpsk(
      mode_s1
  ) |-> class_kept);

  SoqpskFloorHeld :
  assert property (@(posedge clk) disable iff (!checks_on) valid_s6 && is_soqpsk(
      mode_s6
  ) && !fresh_s6 |-> floor_held);

  // Both classes stay within the floor plus two branch metrics of the best path
  SoqpskMetricSpread :
  assert property (@(posedge clk) disable iff (!checks_on) valid_s9 && last_s9 && is_soqpsk(
      mode_s9
  ) |-> spread < (CW_PM_WIDTH + 1)'(SOQPSK_SPREAD_LIMIT));

  // PCM/FM reaches every state from every other in two symbols
  PcmfmMetricSpread :
  assert property (@(posedge clk) disable iff (!checks_on)
    valid_s9 && last_s9 && (mode_s9 == CW_MODE_PCMFM)
        |-> spread <= (CW_PM_WIDTH + 1)'(PCMFM_SPREAD_LIMIT));

  PcmfmPairsNear :
  assert property (@(posedge clk) disable iff (!checks_on)
    valid_s9 && last_s9 && (mode_s9 == CW_MODE_PCMFM) |-> pcmfm_pairs_near);

  // The ARTM index alternates inside a trellis, so with the reach of two successive indexes the
  // bank a pass writes keeps the shape of its parity
  ArtmParityAlternates :
  assert property (@(posedge clk) disable iff (!checks_on)
    pass_start && !acs_surv_start_tag.flush && (start_mode == CW_MODE_ARTM)
        && previous_artm_q |-> acs_surv_start_tag.parity != previous_parity_q);

  ArtmMetricShape :
  assert property (@(posedge clk) disable iff (!checks_on)
    valid_s9 && last_s9 && (mode_s9 == CW_MODE_ARTM) |-> artm_shaped);

  // Every ARTM survivor is the candidate that the select of the numerics takes from the bank read
  ArtmSurvivorSelected :
  assert property (@(posedge clk) disable iff (!checks_on)
    valid_s9 && (mode_s9 == CW_MODE_ARTM) |-> metric_s9 == artm_selected);

  // and lies no lower than any predecessor plus the lowest z, and no higher than its own plus the highest
  ArtmSurvivorNear :
  assert property (@(posedge clk) disable iff (!checks_on)
    valid_s9 && (mode_s9 == CW_MODE_ARTM) |-> artm_survivor_near);

  // Every feedback phase of a fresh ARTM trellis is 0, so each angle is the predecessor's phase state and
  // the candidate's step, and the best state's predecessor hands on phase 0
  ArtmFreshPhaseZero :
  assert property (@(posedge clk) disable iff (!checks_on)
    valid_s2 && (mode_s2 == CW_MODE_ARTM) && fresh_s2 |-> artm_fresh_angles);

  ArtmFreshBestPhaseZero :
  assert property (@(posedge clk) disable iff (!checks_on)
    acs_bm_decision_valid && (mode_s9 == CW_MODE_ARTM) && fresh_s9 |-> acs_bm_decision_phase == '0);

  ArtmFullPhase :
  assert property (@(posedge clk) disable iff (!checks_on)
    valid_s2 && (mode_s2 == CW_MODE_ARTM) |-> artm_full_phases && (acs_bm_lookup_fresh == fresh_s2));

  // The loop input's fine-phase change is 0 outside ARTM and on the first pass of a trellis
  StepZeroOutsideArtm :
  assert property (@(posedge clk) disable iff (!checks_on)
    acs_bm_decision_valid && (mode_s9 != CW_MODE_ARTM) |-> acs_bm_decision_step == '0);

  ArtmFreshStepZero :
  assert property (@(posedge clk) disable iff (!checks_on)
    acs_bm_decision_valid && fresh_s9 |-> acs_bm_decision_step == '0);

  ArtmBestPhaseMoved :
  cover property (@(posedge clk) disable iff (!checks_on)
    acs_bm_decision_valid && (mode_s9 == CW_MODE_ARTM) && (acs_bm_decision_step != '0));

  // Between passes, the bank the next pass reads keeps the bound of its mode, and the SOQPSK floor
  // sits CW_CLASS_FLOOR below the best of its metrics
  SoqpskIdleSpread :
  assert property (@(posedge clk) disable iff (!checks_on) idle && is_soqpsk(
      mode_q
  ) |-> held_spread < (CW_PM_WIDTH + 1)'(SOQPSK_SPREAD_LIMIT));

  SoqpskIdleBest :
  assert property (@(posedge clk) disable iff (!checks_on) idle && is_soqpsk(
      mode_q
  ) |-> soqpsk_best_highest);

  SoqpskIdleFloor :
  assert property (@(posedge clk) disable iff (!checks_on) idle && is_soqpsk(
      mode_q
  ) |-> floor_q == best_metric_q - CW_PM_WIDTH'(CW_CLASS_FLOOR));

  PcmfmIdleSpread :
  assert property (@(posedge clk) disable iff (!checks_on)
    idle && (mode_q == CW_MODE_PCMFM) |-> held_spread <= (CW_PM_WIDTH + 1)'(PCMFM_SPREAD_LIMIT));

  PcmfmIdlePairsNear :
  assert property (@(posedge clk) disable iff (!checks_on)
    idle && (mode_q == CW_MODE_PCMFM) |-> pcmfm_held_near);

  // Pass length and latency
  PassWithinLimit :
  assert property (@(posedge clk) disable iff (!checks_on) busy_q <= GAP_WIDTH'(PASS_LIMIT));

  LatencyWithinLimit :
  assert property (@(posedge clk) disable iff (!checks_on)
    acs_surv_best_valid |-> now_q - start_time_q[start_read_q] <= TIME_WIDTH'(LATENCY_LIMIT));

  BestWithDecision :
  assert property (@(posedge clk) disable iff (!checks_on)
    acs_surv_best_valid == acs_bm_decision_valid);

endmodule

bind cw_acs cw_acs_checker #(
    .GAP_WIDTH(GAP_WIDTH)
) u_cw_acs_checker (
    .clk(clk),
    .rst_n(rst_n),
    .parity_offset(ctrl_chan_pending_cfg.parity_offset),
    .acs_surv_start_valid(acs_surv_start_valid),
    .surv_acs_start_ready(surv_acs_start_ready),
    .acs_surv_start_tag(acs_surv_start_tag),
    .pass_start(pass_start),
    .gap_q(gap_q),
    .valid_s1(valid_s1),
    .mode_s1(context_q[pass_s1].mode),
    .lane_valid_s1(lane_valid_s1),
    .state_s1(state_s1),
    .predecessor_s1(predecessor_s1),
    .valid_s6(valid_s6),
    .mode_s6(context_q[pass_s6].mode),
    .fresh_s6(context_q[pass_s6].fresh),
    .lane_valid_s6(lane_valid_s6),
    .metric_s6(metric_s6),
    .floor_q(floor_q),
    .mode_s9(context_q[pass_s9].mode),
    .valid_s9(valid_s9),
    .last_s9(last_s9),
    .state_s9(state_s9),
    .metric_s9(metric_s9),
    .acs_surv_best_valid(acs_surv_best_valid),
    .acs_bm_decision_valid(acs_bm_decision_valid),
    .idle                 (started_q && !index_valid_q && !valid_s1 && !valid_s2 && !valid_s3
        && !valid_s4 && !valid_s5 && !valid_s6 && !valid_s7 && !valid_s8 && !valid_s9
        && !acs_bm_decision_valid),
    .mode_q(mode_q),
    .held_metric({
      metric_bank_q[pass_q][3],
      metric_bank_q[pass_q][2],
      metric_bank_q[pass_q][1],
      metric_bank_q[pass_q][0]
    }),
    .best_metric_q(best_metric_q),
    .start_mode(start_mode),
    .parity_s9(context_q[pass_s9].parity),
    .written_metric({
      metric_bank_q[!pass_s9][31],
      metric_bank_q[!pass_s9][30],
      metric_bank_q[!pass_s9][29],
      metric_bank_q[!pass_s9][28],
      metric_bank_q[!pass_s9][27],
      metric_bank_q[!pass_s9][26],
      metric_bank_q[!pass_s9][25],
      metric_bank_q[!pass_s9][24],
      metric_bank_q[!pass_s9][23],
      metric_bank_q[!pass_s9][22],
      metric_bank_q[!pass_s9][21],
      metric_bank_q[!pass_s9][20],
      metric_bank_q[!pass_s9][19],
      metric_bank_q[!pass_s9][18],
      metric_bank_q[!pass_s9][17],
      metric_bank_q[!pass_s9][16],
      metric_bank_q[!pass_s9][15],
      metric_bank_q[!pass_s9][14],
      metric_bank_q[!pass_s9][13],
      metric_bank_q[!pass_s9][12],
      metric_bank_q[!pass_s9][11],
      metric_bank_q[!pass_s9][10],
      metric_bank_q[!pass_s9][9],
      metric_bank_q[!pass_s9][8],
      metric_bank_q[!pass_s9][7],
      metric_bank_q[!pass_s9][6],
      metric_bank_q[!pass_s9][5],
      metric_bank_q[!pass_s9][4],
      metric_bank_q[!pass_s9][3],
      metric_bank_q[!pass_s9][2],
      metric_bank_q[!pass_s9][1],
      metric_bank_q[!pass_s9][0]
    }),
    .fresh_s9(context_q[pass_s9].fresh),
    .valid_s7(valid_s7),
    .valid_s8(valid_s8),
    .bm_acs_branch(bm_acs_branch),
    .valid_s2(valid_s2),
    .mode_s2(context_q[pass_s2].mode),
    .fresh_s2(context_q[pass_s2].fresh),
    .parity_s2(context_q[pass_s2].parity),
    .predecessor_s2(predecessor_s2),
    .acs_bm_lookup_phase(acs_bm_lookup_phase),
    .acs_bm_decision_phase(acs_bm_decision_phase),
    .acs_bm_decision_step(acs_bm_decision_step),
    .acs_bm_lookup_fresh(acs_bm_lookup_fresh),
    .acs_bm_lookup_full_phase(acs_bm_lookup_full_phase),
    .read_metric({
      metric_bank_q[pass_s9][31],
      metric_bank_q[pass_s9][30],
      metric_bank_q[pass_s9][29],
      metric_bank_q[pass_s9][28],
      metric_bank_q[pass_s9][27],
      metric_bank_q[pass_s9][26],
      metric_bank_q[pass_s9][25],
      metric_bank_q[pass_s9][24],
      metric_bank_q[pass_s9][23],
      metric_bank_q[pass_s9][22],
      metric_bank_q[pass_s9][21],
      metric_bank_q[pass_s9][20],
      metric_bank_q[pass_s9][19],
      metric_bank_q[pass_s9][18],
      metric_bank_q[pass_s9][17],
      metric_bank_q[pass_s9][16],
      metric_bank_q[pass_s9][15],
      metric_bank_q[pass_s9][14],
      metric_bank_q[pass_s9][13],
      metric_bank_q[pass_s9][12],
      metric_bank_q[pass_s9][11],
      metric_bank_q[pass_s9][10],
      metric_bank_q[pass_s9][9],
      metric_bank_q[pass_s9][8],
      metric_bank_q[pass_s9][7],
      metric_bank_q[pass_s9][6],
      metric_bank_q[pass_s9][5],
      metric_bank_q[pass_s9][4],
      metric_bank_q[pass_s9][3],
      metric_bank_q[pass_s9][2],
      metric_bank_q[pass_s9][1],
      metric_bank_q[pass_s9][0]
    })
);
