// Formal harness for the path-metric spread of cw_acs in one mode family
module cw_acs_spread_formal
  import cw_pkg::*;
  import cw_trellis_pkg::*;
#(
    // 0 SOQPSK (MIL and TG), 1 PCM/FM, 2 ARTM
    parameter int unsigned FAMILY = 0
) (
    input logic clk,
    input logic rst_n,

    input logic                                                 mode_select,
    input logic           [               3:0]                  margin_shift,
    input logic           [CW_PHASE_WIDTH-1:0]                  phase_step,
    input logic                                                 bm_acs_valid,
    input logic                                                 bm_acs_slot,
    input cw_symbol_tag_t                                       bm_acs_tag,
    input logic           [      CW_RADIX-1:0][CW_BM_WIDTH-1:0] bm_acs_branch,
    // The fine-phase steps move no metric, so they are left free
    input logic           [      CW_RADIX-1:0][CW_PSP_STEP_WIDTH-1:0] bm_acs_step,
    input logic                                                 surv_acs_start_ready
);

  typedef logic [CW_PM_WIDTH-1:0] metric_t;
  typedef logic signed [CW_PM_WIDTH-1:0] difference_t;
  typedef logic [CW_STATE_WIDTH-1:0] state_t;

  localparam int unsigned SoqpskFamily = 0;
  localparam int unsigned PcmfmFamily = 1;
  localparam int unsigned ArtmFamily = 2;

  // Branch metric ranges of the numerics (z), cut to the port when the package is narrowed, and the
  // spread bound each family must keep
  localparam int PortLow = -(1 << (CW_BM_WIDTH - 1));
  localparam int PortHigh = (1 << (CW_BM_WIDTH - 1)) - 1;
  localparam int SoqpskBranchLow = -(1 << 17);
  localparam int SoqpskBranchHigh = (1 << 17) - 1;
  localparam int PcmfmBranchLow = (PortLow > -250887) ? PortLow : -250887;
  localparam int PcmfmBranchHigh = (PortHigh < 185352) ? PortHigh : 185352;
  localparam int PcmfmRange = PcmfmBranchHigh - PcmfmBranchLow;
  localparam int ArtmBranchLow = cw_acs_formal_pkg::ARTM_BRANCH_LOW;
  localparam int ArtmBranchHigh = cw_acs_formal_pkg::ARTM_BRANCH_HIGH;
  localparam int ArtmRange = cw_acs_formal_pkg::ARTM_RANGE;

  localparam int BranchLow = (FAMILY == SoqpskFamily) ? SoqpskBranchLow
      : (FAMILY == PcmfmFamily) ? PcmfmBranchLow : ArtmBranchLow;
  localparam int BranchHigh = (FAMILY == SoqpskFamily) ? SoqpskBranchHigh
      : (FAMILY == PcmfmFamily) ? PcmfmBranchHigh : ArtmBranchHigh;
  localparam int SpreadLimit = (FAMILY == SoqpskFamily) ? (CW_CLASS_FLOOR + (1 << 18)) - 1
      : (FAMILY == PcmfmFamily) ? 2 * PcmfmRange : 4 * ArtmRange;

  // Trellis shape of the family
  localparam int unsigned LastState = (FAMILY == ArtmFamily) ? CW_MAX_STATES - 1 : 3;
  localparam int unsigned Lanes = (FAMILY == ArtmFamily) ? CW_RADIX : 2;
  localparam logic [CW_RADIX-1:0] LaneMask = (FAMILY == ArtmFamily) ? '1 : CW_RADIX'(2'b11);
  localparam int unsigned PassCycles = LastState + 8;

  // The SOQPSK proof closes with the bookkeeping it was written with, the others also time every pass
  localparam logic Timed = FAMILY != SoqpskFamily;

  cw_chan_cfg_t                                                      pending_cfg;
  cw_mode_e                                                          mode;

  logic                                                              acs_bm_start;
  logic                                                              acs_bm_lookup_valid;
  logic                                                              acs_bm_lookup_slot;
  logic           [           CW_RADIX-1:0][CW_HYPOTHESIS_WIDTH-1:0] acs_bm_lookup_hypothesis;
  logic           [           CW_RADIX-1:0][     CW_PHASE_WIDTH-1:0] acs_bm_lookup_phase;
  logic acs_bm_lookup_fresh;
  logic [CW_RADIX-1:0][CW_LANE_WIDTH-1:0] acs_bm_lookup_previous;
  logic [CW_RADIX-1:0][CW_PHASE_WIDTH-1:0] acs_bm_lookup_full_phase;
  logic                                                              acs_bm_decision_valid;
  logic                                                              acs_bm_decision_slot;
  logic           [     CW_STATE_WIDTH-1:0]                          acs_bm_decision_state;
  logic           [      CW_LANE_WIDTH-1:0]                          acs_bm_decision;
  logic           [CW_HYPOTHESIS_WIDTH-1:0]                          acs_bm_decision_hypothesis;
  logic           [     CW_PHASE_WIDTH-1:0]                          acs_bm_decision_phase;
  logic           [     CW_STATE_WIDTH-1:0]                          acs_bm_decision_predecessor;
  logic           [      CW_LANE_WIDTH-1:0]                          acs_bm_decision_previous;
  logic           [      CW_LOCK_WIDTH-1:0]                          acs_bm_decision_distance;
  logic           [  CW_PSP_STEP_WIDTH-1:0]                          acs_bm_decision_step;
  logic                                                              acs_surv_start_valid;
  cw_symbol_tag_t                                                    acs_surv_start_tag;
  logic                                                              acs_surv_decision_valid;
  logic           [     CW_STATE_WIDTH-1:0]                          acs_surv_decision_state;
  logic           [      CW_LANE_WIDTH-1:0]                          acs_surv_decision;
  logic           [    CW_MARGIN_WIDTH-1:0]                          acs_surv_margin;
  logic                                                              acs_surv_best_valid;
  logic           [     CW_STATE_WIDTH-1:0]                          acs_surv_best_state;

  always_comb begin
    if (FAMILY == SoqpskFamily) begin
      mode = mode_select ? CW_MODE_SOQPSK_TG : CW_MODE_SOQPSK_MIL;
    end else if (FAMILY == PcmfmFamily) begin
      mode = CW_MODE_PCMFM;
    end else begin
      mode = CW_MODE_ARTM;
    end
    pending_cfg                  = '0;
    pending_cfg.mode             = mode;
    pending_cfg.margin_shift     = margin_shift;
    pending_cfg.pcmfm_phase_step = phase_step;
  end

  cw_acs u_acs (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .ctrl_chan_pending_cfg      (pending_cfg),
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

  // Reset in the first cycle, then run
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // Every branch metric lies in the range of z of its family
  always_comb begin
    for (int lane = 0; lane < CW_RADIX; lane++) begin
      assume ($signed(bm_acs_branch[lane]) >= BranchLow);
      assume ($signed(bm_acs_branch[lane]) <= BranchHigh);
    end
  end

  // Inside an ARTM trellis the parity alternates from symbol to symbol, because every change of the
  // parity offset or of the flip bit flushes (ParityMatchesCount in the checker)
  always_comb begin
    if ((FAMILY == ArtmFamily) && u_acs.pass_start && u_acs.started_q && !bm_acs_tag.flush) begin
      assume (bm_acs_tag.parity != u_acs.context_q[!u_acs.pass_q].parity);
    end
  end

  // Metrics of a bank, relative to state 0
  function automatic difference_t relative(metric_t metric, metric_t base);
    return difference_t'(metric - base);
  endfunction

  function automatic logic [CW_PM_WIDTH:0] bank_spread(metric_t m0, metric_t m1, metric_t m2,
                                                       metric_t m3);
    difference_t d1, d2, d3, low, high;
    d1   = relative(m1, m0);
    d2   = relative(m2, m0);
    d3   = relative(m3, m0);
    low  = '0;
    high = '0;
    if (d1 < low) low = d1;
    if (d2 < low) low = d2;
    if (d3 < low) low = d3;
    if (d1 > high) high = d1;
    if (d2 > high) high = d2;
    if (d3 > high) high = d3;
    return (CW_PM_WIDTH + 1)'(high) - (CW_PM_WIDTH + 1)'(low);
  endfunction

  function automatic logic near(metric_t a, metric_t b, int limit);
    difference_t d;
    d = relative(a, b);
    return (d <= limit) && (d >= -limit);
  endfunction

  function automatic logic below_best(metric_t metric);
    difference_t d;
    d = relative(metric, u_acs.best_metric_q);
    return (d <= 0) && (d >= -SpreadLimit);
  endfunction

  // The bank a pass has just finished, and the bank the next pass reads while the ACS is idle
  metric_t written0, written1, written2, written3;
  metric_t held0, held1, held2, held3;
  metric_t read0, read1, read2, read3;
  logic [CW_PM_WIDTH:0] written_spread;
  logic [CW_PM_WIDTH:0] held_spread;
  logic [CW_PM_WIDTH:0] read_spread;
  logic reading;
  logic pass_end;
  logic finished_q;
  logic idle;
  logic context_in_family;

  assign written0 = u_acs.metric_bank_q[!u_acs.pass_s9][0];
  assign written1 = u_acs.metric_bank_q[!u_acs.pass_s9][1];
  assign written2 = u_acs.metric_bank_q[!u_acs.pass_s9][2];
  assign written3 = u_acs.metric_bank_q[!u_acs.pass_s9][3];
  assign held0 = u_acs.metric_bank_q[u_acs.pass_q][0];
  assign held1 = u_acs.metric_bank_q[u_acs.pass_q][1];
  assign held2 = u_acs.metric_bank_q[u_acs.pass_q][2];
  assign held3 = u_acs.metric_bank_q[u_acs.pass_q][3];
  assign read0 = u_acs.metric_bank_q[u_acs.pass_s4][0];
  assign read1 = u_acs.metric_bank_q[u_acs.pass_s4][1];
  assign read2 = u_acs.metric_bank_q[u_acs.pass_s4][2];
  assign read3 = u_acs.metric_bank_q[u_acs.pass_s4][3];
  assign read_spread = bank_spread(read0, read1, read2, read3);
  assign reading = u_acs.valid_s4 && !u_acs.context_q[u_acs.pass_s4].fresh;
  assign written_spread = bank_spread(written0, written1, written2, written3);
  assign held_spread = bank_spread(held0, held1, held2, held3);

  assign pass_end = u_acs.valid_s9 && u_acs.last_s9;
  assign idle = u_acs.started_q && !u_acs.index_valid_q && !u_acs.valid_s1 && !u_acs.valid_s2
      && !u_acs.valid_s3 && !u_acs.valid_s4 && !u_acs.valid_s5 && !u_acs.valid_s6
      && !u_acs.valid_s7 && !u_acs.valid_s8 && !u_acs.valid_s9 && !acs_bm_decision_valid;

  function automatic logic in_family(cw_mode_e mode);
    if (FAMILY == SoqpskFamily) return is_soqpsk(mode);
    if (FAMILY == PcmfmFamily) return mode == CW_MODE_PCMFM;
    return mode == CW_MODE_ARTM;
  endfunction

  assign context_in_family = in_family(u_acs.mode_q);

  // Pipeline of the index stage (0) and stages 1 to 9, as the harness sees it
  localparam int unsigned Stages = 10;

  logic [Stages-1:0] stage_valid;
  logic [Stages-1:0] stage_pass;
  logic [Stages-1:0] stage_last;
  logic [Stages-1:0][CW_STATE_WIDTH-1:0] stage_state;
  logic [8:0][CW_RADIX-1:0] stage_lane_valid;
  logic [4:0][CW_RADIX-1:0][CW_STATE_WIDTH-1:0] stage_predecessor;
  logic [Stages-1:0] stage_consistent;
  logic [Stages-1:0] older_stage;

  assign stage_valid = {
    u_acs.valid_s9,
    u_acs.valid_s8,
    u_acs.valid_s7,
    u_acs.valid_s6,
    u_acs.valid_s5,
    u_acs.valid_s4,
    u_acs.valid_s3,
    u_acs.valid_s2,
    u_acs.valid_s1,
    u_acs.index_valid_q
  };
  assign stage_pass = {
    u_acs.pass_s9,
    u_acs.pass_s8,
    u_acs.pass_s7,
    u_acs.pass_s6,
    u_acs.pass_s5,
    u_acs.pass_s4,
    u_acs.pass_s3,
    u_acs.pass_s2,
    u_acs.pass_s1,
    u_acs.index_pass_q
  };
  assign stage_last = {
    u_acs.last_s9,
    u_acs.last_s8,
    u_acs.last_s7,
    u_acs.last_s6,
    u_acs.last_s5,
    u_acs.last_s4,
    u_acs.last_s3,
    u_acs.last_s2,
    u_acs.last_s1,
    u_acs.index_last
  };
  assign stage_state = {
    u_acs.state_s9,
    u_acs.state_s8,
    u_acs.state_s7,
    u_acs.state_s6,
    u_acs.state_s5,
    u_acs.state_s4,
    u_acs.state_s3,
    u_acs.state_s2,
    u_acs.state_s1,
    u_acs.index_state_q
  };
  assign stage_lane_valid = {
    u_acs.lane_valid_s8,
    u_acs.lane_valid_s7,
    u_acs.lane_valid_s6,
    u_acs.lane_valid_s5,
    u_acs.lane_valid_s4,
    u_acs.lane_valid_s3,
    u_acs.lane_valid_s2,
    u_acs.lane_valid_s1,
    LaneMask
  };
  assign stage_predecessor = {
    u_acs.predecessor_s4,
    u_acs.predecessor_s3,
    u_acs.predecessor_s2,
    u_acs.predecessor_s1,
    u_acs.predecessor_s1
  };

  always_comb begin
    for (int stage = 0; stage < Stages; stage++) begin
      older_stage[stage] = stage_pass[stage] == u_acs.pass_q;
    end
  end

  // Cycles since the last pass start and between the last two starts, both saturating. A state of a
  // pass sits in the stage that its position (state + stage + 1) gives, counted from its pass start.
  localparam int unsigned AgeWidth = 8;
  localparam int unsigned AgeLimit = (1 << AgeWidth) - 1;

  logic [AgeWidth-1:0] age_q;
  logic [AgeWidth-1:0] interval_q;
  logic two_starts_q;
  int unsigned older_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q      <= AgeWidth'(AgeLimit);
      interval_q <= AgeWidth'(AgeLimit);
    end else if (u_acs.pass_start) begin
      age_q      <= AgeWidth'(1);
      interval_q <= age_q;
    end else if (age_q != AgeWidth'(AgeLimit)) begin
      age_q <= age_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      two_starts_q <= 1'b0;
    end else if (u_acs.pass_start && u_acs.started_q) begin
      two_starts_q <= 1'b1;
    end
  end

  assign older_age = int'(age_q) + int'(interval_q);

  // Every state in flight belongs to a pass of the family, and the states of a pass follow each
  // other from state 0 to the last with their own predecessors. The gap count follows the pass last started, and the
  // pass before it is only in the last stages.
  always_comb begin
    for (int stage = 0; stage < Stages; stage++) begin
      stage_consistent[stage] = in_family(u_acs.context_q[stage_pass[stage]].mode) &&
          (stage_state[stage] <= CW_STATE_WIDTH'(LastState)) &&
          (stage_last[stage] == (stage_state[stage] == CW_STATE_WIDTH'(LastState)));
      if (stage_pass[stage] != u_acs.pass_q) begin
        stage_consistent[stage] &= int'(u_acs.gap_q) ==
            ((int'(stage_state[stage]) + stage < PassCycles - 1) ?
            PassCycles - 1 - int'(stage_state[stage]) - stage : 0);
        stage_consistent[stage] &= Timed ? int'(stage_state[stage]) + stage + 1 == int'(age_q) : 1'b1;
      end else begin
        stage_consistent[stage] &= int'(stage_state[stage]) + stage >= PassCycles;
        stage_consistent[stage] &= Timed ? int'(stage_state[stage]) + stage + 1 == older_age : 1'b1;
      end
      if ((stage < Stages - 1) && (stage_state[stage] != '0)) begin
        stage_consistent[stage] &= stage_valid[stage+1]
            && (stage_pass[stage+1] == stage_pass[stage])
            && (stage_state[stage+1] == stage_state[stage] - 1'b1);
      end
      if ((stage >= 1) && !stage_last[stage]) begin
        stage_consistent[stage] &= stage_valid[stage-1]
            && (stage_pass[stage-1] == stage_pass[stage])
            && (stage_state[stage-1] == stage_state[stage] + 1'b1);
      end
      if ((stage >= 1) && (stage <= 8)) begin
        stage_consistent[stage] &= stage_lane_valid[stage] == LaneMask;
      end
      if ((stage >= 1) && (stage <= 4)) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          stage_consistent[stage] &= stage_predecessor[stage][lane] == predecessor(
              u_acs.context_q[stage_pass[stage]].mode,
              u_acs.context_q[stage_pass[stage]].parity,
              stage_state[stage],
              CW_LANE_WIDTH'(lane)
          );
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      for (int stage = 0; stage < Stages; stage++) begin
        if (stage_valid[stage]) begin
          assert (stage_consistent[stage]);
        end
      end
      if ((stage_valid & older_stage) != '0
          || (acs_bm_decision_valid && (u_acs.pass_s9 == u_acs.pass_q))) begin
        OlderBeforeLast : assert ((stage_valid & ~older_stage) != '0);
      end
      if (finished_q && (stage_valid & ~older_stage) == '0) begin
        LastPassDone : assert (u_acs.pass_s9 != u_acs.pass_q);
      end
      ModeInFamily : assert (!u_acs.configured_q || context_in_family);

      // Every pass ends with its metrics inside the bound, and PCM/FM with each pair of states that
      // share their predecessors within one range of z
      if (pass_end && (FAMILY != ArtmFamily)) begin
        if (FAMILY == SoqpskFamily) begin
          SpreadAtPassEnd : assert (written_spread <= (CW_PM_WIDTH + 1)'(SpreadLimit));
        end else begin
          PairsAtPassEnd :
          assert (near(written0, written2, PcmfmRange) && near(written1, written3, PcmfmRange));
        end
      end

      // While a pass reads its predecessors the same holds for the bank it reads
      if (reading && (FAMILY != ArtmFamily)) begin
        if (FAMILY == SoqpskFamily) begin
          SpreadWhileRead : assert (read_spread <= (CW_PM_WIDTH + 1)'(SpreadLimit));
          FloorBelowBestWhileRead :
          assert (u_acs.floor_q == u_acs.best_metric_q - CW_PM_WIDTH'(CW_CLASS_FLOOR));
          BestHighestWhileRead :
          assert (below_best(read0) && below_best(read1) && below_best(read2) && below_best(read3));
        end else begin
          PairsWhileRead :
          assert (near(read0, read2, PcmfmRange) && near(read1, read3, PcmfmRange));
        end
      end

      // Between passes the bank to be read keeps the same bounds, and in SOQPSK the floor sits
      // CW_CLASS_FLOOR below the best of its metrics
      if (idle && (FAMILY != ArtmFamily)) begin
        if (FAMILY == SoqpskFamily) begin
          SpreadWhileIdle : assert (held_spread <= (CW_PM_WIDTH + 1)'(SpreadLimit));
          FloorBelowBest :
          assert (u_acs.floor_q == u_acs.best_metric_q - CW_PM_WIDTH'(CW_CLASS_FLOOR));
          BestHighest :
          assert (below_best(held0) && below_best(held1) && below_best(held2) && below_best(held3));
        end else begin
          PairsWhileIdle :
          assert (near(held0, held2, PcmfmRange) && near(held1, held3, PcmfmRange));
        end
      end
    end
  end

  // SOQPSK through the pipeline. Between passes the bank last written lies within 2^19 below the best
  // metric, and the floor sits CW_CLASS_FLOOR below it. A pass then holds every value within fixed
  // bounds of that floor, or of 0 in a fresh trellis, until its own best metric is known.
  localparam int Floor = CW_CLASS_FLOOR;
  localparam int Branch = 1 << 17;

  logic settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finished_q <= 1'b0;
    end else if (acs_bm_decision_valid) begin
      finished_q <= 1'b1;
    end
  end

  assign settled = finished_q && !u_acs.valid_s9 && !acs_bm_decision_valid;

  function automatic logic around(metric_t metric, logic fresh, int low, int high);
    difference_t d;
    d = fresh ? difference_t'(metric) : relative(metric, u_acs.floor_q);
    return (d >= low) && (d <= high);
  endfunction

  function automatic logic added(metric_t metric, logic fresh);
    return fresh ? around(metric, 1'b1, -Branch, Branch - 1) :
        around(metric, 1'b0, -Branch, Floor + Branch - 1);
  endfunction

  function automatic logic not_above(metric_t a, metric_t b);
    return relative(a, b) <= 0;
  endfunction

  function automatic logic not_far_below(metric_t metric);
    return relative(metric, u_acs.best_metric_q) >= -SpreadLimit;
  endfunction

  logic fresh5, fresh6, fresh7, fresh8, fresh9;
  assign fresh5 = u_acs.context_q[u_acs.pass_s5].fresh;
  assign fresh6 = u_acs.context_q[u_acs.pass_s6].fresh;
  assign fresh7 = u_acs.context_q[u_acs.pass_s7].fresh;
  assign fresh8 = u_acs.context_q[u_acs.pass_s8].fresh;
  assign fresh9 = u_acs.context_q[u_acs.pass_s9].fresh;

  metric_t new_metric[4];
  assign new_metric[0] = written0;
  assign new_metric[1] = written1;
  assign new_metric[2] = written2;
  assign new_metric[3] = written3;

  // Pass order in every family: a pass starts its reads only after the pass that wrote its bank has
  // made its decision, and no pass writes a bank while a later pass still reads it
  logic [Stages-1:0] reading_stage;

  always_comb begin
    for (int stage = 0; stage < Stages; stage++) begin
      reading_stage[stage] = (stage >= 4) && stage_valid[stage]
          && !u_acs.context_q[stage_pass[stage]].fresh;
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      if (u_acs.started_q && stage_valid == '0 && !acs_bm_decision_valid) begin
        FinishedWhenIdle : assert (finished_q);
      end
      if (!finished_q && (stage_valid & ~older_stage) != '0
          && !u_acs.context_q[!u_acs.pass_q].fresh) begin
        OlderPassInFlight : assert ((stage_valid & older_stage) != '0 || acs_bm_decision_valid);
      end
      if (!Timed && u_acs.valid_s4 && !u_acs.context_q[u_acs.pass_s4].fresh) begin
        ReadsSettledBank : assert (settled && (u_acs.pass_s4 != u_acs.pass_s9));
      end
      if (acs_bm_decision_valid) begin
        DecisionAfterPass :
        assert (!u_acs.valid_s4 && !u_acs.valid_s5 && !u_acs.valid_s6 && !u_acs.valid_s7
            && !u_acs.valid_s8 && !u_acs.valid_s9);
      end
    end
  end

  // Pass timing: the gap follows the last start, starts lie at least one pass apart, every state of the
  // last two passes sits where its position puts it, and the decision comes one cycle after the last
  // state
  function automatic logic pass_in_place(logic pass, int unsigned age);
    logic in_place;
    int   position;
    in_place = 1'b1;
    for (int stage = 0; stage < Stages; stage++) begin
      position = int'(age) - 1 - stage;
      if ((position >= 0) && (position <= LastState)) begin
        in_place &= stage_valid[stage] && (stage_pass[stage] == pass)
            && (int'(stage_state[stage]) == position);
      end
    end
    if (age == PassCycles + 3) begin
      in_place &= acs_bm_decision_valid && (u_acs.pass_s9 == pass);
    end
    return in_place;
  endfunction

  if (Timed) begin : gen_timed
    always_ff @(posedge clk) begin
      if (started && rst_n) begin
        AgeCounted : assert (age_q != '0);
        if (u_acs.started_q) begin
          GapFollowsAge :
          assert (int'(u_acs.gap_q) == ((int'(age_q) < PassCycles) ? PassCycles - int'(age_q) : 0));
          StartsApart : assert (int'(interval_q) >= PassCycles);
        end else begin
          NoneStarted : assert (age_q == AgeWidth'(AgeLimit) && stage_valid == '0);
        end
        if ((u_acs.started_q && (int'(age_q) >= PassCycles + 4))
            || (two_starts_q && (older_age >= PassCycles + 4))) begin
          FinishedAfterDecision : assert (finished_q);
        end
        if (u_acs.started_q && !u_acs.context_q[!u_acs.pass_q].fresh) begin
          FreshFirst : assert (two_starts_q);
        end
        if (acs_bm_decision_valid) begin
          DecisionAtPassEnd :
          assert (((u_acs.pass_s9 != u_acs.pass_q) ? int'(age_q) : older_age) == PassCycles + 3);
        end
        if (u_acs.started_q) begin
          YoungInPlace : assert (pass_in_place(!u_acs.pass_q, int'(age_q)));
        end
        if (two_starts_q) begin
          OlderInPlace : assert (pass_in_place(u_acs.pass_q, older_age));
        end
        if (u_acs.started_q && (int'(age_q) >= 10)) begin
          YoungLastAtS9 : assert (u_acs.pass_s9 != u_acs.pass_q);
        end else if (two_starts_q && (older_age >= 10)) begin
          OlderLastAtS9 : assert (u_acs.pass_s9 == u_acs.pass_q);
        end
        for (int stage = 4; stage < Stages; stage++) begin
          if (reading_stage[stage]) begin
            assert (finished_q && !acs_bm_decision_valid
                && !(u_acs.valid_s8 && (u_acs.pass_s8 != stage_pass[stage])));
          end
        end
      end
    end
  end

  if (FAMILY == SoqpskFamily) begin : gen_soqpsk
    always_ff @(posedge clk) begin
      if (started && rst_n) begin
        if (settled) begin
          SettledFloor : assert (u_acs.floor_q == u_acs.best_metric_q - CW_PM_WIDTH'(Floor));
          SettledBest :
          assert (not_above(
              written0, u_acs.best_metric_q
          ) && not_far_below(
              written0
          ) && not_above(
              written1, u_acs.best_metric_q
          ) && not_far_below(
              written1
          ) && not_above(
              written2, u_acs.best_metric_q
          ) && not_far_below(
              written2
          ) && not_above(
              written3, u_acs.best_metric_q
          ) && not_far_below(
              written3
          ));
        end
        if (acs_bm_decision_valid) begin
          DecisionBest :
          assert (added(
              u_acs.best_metric_q, fresh9
          ) && not_above(
              written0, u_acs.best_metric_q
          ) && added(
              written0, fresh9
          ) && not_above(
              written1, u_acs.best_metric_q
          ) && added(
              written1, fresh9
          ) && not_above(
              written2, u_acs.best_metric_q
          ) && added(
              written2, fresh9
          ) && not_above(
              written3, u_acs.best_metric_q
          ) && added(
              written3, fresh9
          ));
        end
        for (int lane = 0; lane < 2; lane++) begin
          if (u_acs.valid_s5) begin
            assert (
                around(u_acs.metric_s5[lane], fresh5, fresh5 ? 0 : 1 - Floor, fresh5 ? 0 : Floor));
          end
          if (u_acs.valid_s6) begin
            assert (around(u_acs.metric_s6[lane], fresh6, 0, fresh6 ? 0 : Floor));
          end
          if (u_acs.valid_s7) begin
            assert (added(u_acs.candidate_s7[lane], fresh7));
          end
          if (u_acs.valid_s8) begin
            assert (added(u_acs.candidate_s8[lane], fresh8));
          end
        end
        if (u_acs.valid_s9) begin
          assert (added(u_acs.metric_s9, fresh9));
          for (int state = 0; state < 4; state++) begin
            if (CW_STATE_WIDTH'(state) <= u_acs.state_s9) begin
              assert (added(new_metric[state], fresh9));
            end
            if (CW_STATE_WIDTH'(state) < u_acs.state_s9) begin
              assert (added(u_acs.best_metric_q, fresh9) &&
                      not_above(new_metric[state], u_acs.best_metric_q));
            end
          end
        end
      end
    end
  end

  // PCM/FM and ARTM through the pipeline. Every value in flight is tied to the bank its pass reads, or
  // to 0 in a fresh trellis: a predecessor metric equals its bank word and a candidate lies one branch
  // metric above its predecessor. In PCM/FM every survivor written so far lies one branch metric above
  // the largest metric of its predecessors, and in ARTM each survivor is the select of its candidates.
  // No pass writes that bank before the reading pass has ended.
  metric_t bank[2][CW_MAX_STATES];

  for (genvar b = 0; b < 2; b++) begin : gen_bank
    for (genvar state = 0; state < CW_MAX_STATES; state++) begin : gen_state
      assign bank[b][state] = u_acs.metric_bank_q[b][state];
    end
  end

  // Every pass is of the harness mode (ModeInFamily and the stage checks)
  function automatic metric_t source(logic pass, state_t state, int lane);
    if (u_acs.context_q[pass].fresh) return '0;
    return bank[pass][predecessor(mode, u_acs.context_q[pass].parity, state, CW_LANE_WIDTH'(lane))];
  endfunction

  function automatic logic one_branch(metric_t metric, metric_t base);
    difference_t d;
    d = relative(metric, base);
    return (d >= BranchLow) && (d <= BranchHigh);
  endfunction

  // Not below any predecessor by more than the lowest branch metric, and not above the best of them by
  // more than the highest
  function automatic logic survivor_kept(logic pass, metric_t metric, state_t state);
    logic low_kept, high_kept;
    difference_t d;
    low_kept  = 1'b1;
    high_kept = 1'b0;
    for (int lane = 0; lane < Lanes; lane++) begin
      d = relative(metric, source(pass, state, lane));
      low_kept &= d >= BranchLow;
      high_kept |= d <= BranchHigh;
    end
    return low_kept && high_kept;
  endfunction

  // The compare results of stage 8 belong to its candidates
  function automatic logic beats(metric_t a, metric_t b);
    return (relative(a, b) > 0);
  endfunction

  logic compared;

  always_comb begin
    int unsigned pair;
    compared = 1'b1;
    for (int low = 0; low < Lanes; low++) begin
      for (int high = low + 1; high < Lanes; high++) begin
        pair = low * (2 * CW_RADIX - low - 1) / 2 + high - low - 1;
        compared &= (u_acs.above_s8[pair] == beats(
            u_acs.candidate_s8[low], u_acs.candidate_s8[high]
        )) && (u_acs.below_s8[pair] == beats(
            u_acs.candidate_s8[high], u_acs.candidate_s8[low]
        ));
      end
    end
  end

  // ARTM keeps the branch metrics of each state in flight, so every candidate and survivor is given
  // exactly, from the bank its pass reads
  logic [CW_RADIX-1:0][CW_BM_WIDTH-1:0] branch_s7, branch_s8, branch_s9;

  always_ff @(posedge clk) begin
    if (u_acs.valid_s6) branch_s7 <= bm_acs_branch;
    if (u_acs.valid_s7) branch_s8 <= branch_s7;
    if (u_acs.valid_s8) branch_s9 <= branch_s8;
  end

  function automatic metric_t candidate(logic pass, state_t state, int lane,
                                        logic [CW_RADIX-1:0][CW_BM_WIDTH-1:0] branch);
    return cw_acs_formal_pkg::add_branch(source(pass, state, lane), branch[lane]);
  endfunction

  function automatic logic tied(metric_t metric, logic pass, state_t state, int lane,
                                logic [CW_RADIX-1:0][CW_BM_WIDTH-1:0] branch);
    if (FAMILY == ArtmFamily) return metric == candidate(pass, state, lane, branch);
    return one_branch(metric, source(pass, state, lane));
  endfunction

  // The survivor that the select of cw_acs_formal_pkg takes from the four candidates
  function automatic metric_t selected(logic pass, state_t state,
                                       logic [CW_RADIX-1:0][CW_BM_WIDTH-1:0] branch);
    logic [CW_RADIX-1:0][CW_PM_WIDTH-1:0] candidates;
    for (int lane = 0; lane < CW_RADIX; lane++) begin
      candidates[lane] = candidate(pass, state, lane, branch);
    end
    return candidates[cw_acs_formal_pkg::select_lane(candidates)];
  endfunction

  if (FAMILY != SoqpskFamily) begin : gen_tied
    always_ff @(posedge clk) begin
      if (started && rst_n) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          if (u_acs.valid_s5) begin
            assert (u_acs.metric_s5[lane] == source(u_acs.pass_s5, u_acs.state_s5, lane));
          end
          if (u_acs.valid_s6) begin
            assert (u_acs.metric_s6[lane] == source(u_acs.pass_s6, u_acs.state_s6, lane));
          end
          if (u_acs.valid_s7) begin
            assert (tied(u_acs.candidate_s7[lane], u_acs.pass_s7, u_acs.state_s7, lane, branch_s7));
          end
          if (u_acs.valid_s8) begin
            assert (tied(u_acs.candidate_s8[lane], u_acs.pass_s8, u_acs.state_s8, lane, branch_s8));
          end
        end
        if (u_acs.valid_s8) begin
          CompareS8 : assert (compared);
        end
        if (u_acs.valid_s9) begin
          WrittenS9 :
          assert ((bank[!u_acs.pass_s9][u_acs.state_s9] == u_acs.metric_s9) && ((FAMILY != ArtmFamily)
              || (u_acs.decision_bank_q[!u_acs.pass_s9][u_acs.state_s9] == u_acs.decision_s9)));
        end
        if (u_acs.valid_s9 && (FAMILY == ArtmFamily)) begin
          SelectedS9 :
          assert (u_acs.metric_s9 == selected(u_acs.pass_s9, u_acs.state_s9, branch_s9));
        end
        if (FAMILY == PcmfmFamily) begin
          if (u_acs.valid_s9) begin
            SurvivorS9 : assert (survivor_kept(u_acs.pass_s9, u_acs.metric_s9, u_acs.state_s9));
            for (int state = 0; state <= LastState; state++) begin
              if (state_t'(state) <= u_acs.state_s9) begin
                assert (survivor_kept(u_acs.pass_s9, bank[!u_acs.pass_s9][state], state_t'(state)));
              end
            end
          end
          if (acs_bm_decision_valid) begin
            for (int state = 0; state <= LastState; state++) begin
              assert (survivor_kept(u_acs.pass_s9, bank[!u_acs.pass_s9][state], state_t'(state)));
            end
          end
        end
      end
    end
  end

  // PCM/FM states 0 and 2, and 1 and 3, share their predecessors, so a bank that a pass has written
  // keeps each pair within one range of z, and with that every state within two
  if (FAMILY == PcmfmFamily) begin : gen_pcmfm
    function automatic logic pairs_near(logic b);
      return near(bank[b][0], bank[b][2], PcmfmRange) && near(bank[b][1], bank[b][3], PcmfmRange) &&
          near(bank[b][0], bank[b][1], SpreadLimit) && near(bank[b][0], bank[b][3], SpreadLimit) &&
          near(bank[b][2], bank[b][1], SpreadLimit) && near(bank[b][2], bank[b][3], SpreadLimit);
    endfunction

    always_ff @(posedge clk) begin
      if (started && rst_n) begin
        if (acs_bm_decision_valid) begin
          PairsAtDecision : assert (pairs_near(!u_acs.pass_s9));
        end
        if (settled) begin
          SettledPairs : assert (pairs_near(!u_acs.pass_s9));
        end
        for (int stage = 4; stage < Stages; stage++) begin
          if (reading_stage[stage]) begin
            assert (pairs_near(stage_pass[stage]));
          end
        end
      end
    end
  end

endmodule
