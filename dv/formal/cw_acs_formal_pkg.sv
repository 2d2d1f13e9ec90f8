// ARTM select and bank shape shared by the ACS proofs
package cw_acs_formal_pkg;

  import cw_pkg::*;
  import cw_trellis_pkg::*;

  typedef logic [CW_PM_WIDTH-1:0] metric_t;
  typedef logic signed [CW_PM_WIDTH-1:0] difference_t;
  typedef logic [CW_STATE_WIDTH-1:0] state_t;
  typedef logic [CW_LANE_WIDTH-1:0] lane_t;
  typedef logic [CW_RADIX-1:0][CW_PM_WIDTH-1:0] candidates_t;

  // Range of the ARTM z, cut to the port when the package is narrowed
  localparam int ARTM_PORT_LOW = -(1 << (CW_BM_WIDTH - 1));
  localparam int ARTM_PORT_HIGH = (1 << (CW_BM_WIDTH - 1)) - 1;
  localparam int ARTM_BRANCH_LOW = (ARTM_PORT_LOW > -206038) ? ARTM_PORT_LOW : -206038;
  localparam int ARTM_BRANCH_HIGH = (ARTM_PORT_HIGH < 185360) ? ARTM_PORT_HIGH : 185360;
  localparam int ARTM_RANGE = ARTM_BRANCH_HIGH - ARTM_BRANCH_LOW;

  function automatic difference_t relative(metric_t metric, metric_t base);
    return difference_t'(metric - base);
  endfunction

  function automatic logic beats(metric_t a, metric_t b);
    metric_t difference;
    difference = a - b;
    return !difference[CW_PM_WIDTH-1] && (difference != '0);
  endfunction

  function automatic metric_t add_branch(metric_t metric, logic [CW_BM_WIDTH-1:0] branch);
    return metric + $unsigned(CW_PM_WIDTH'($signed(branch)));
  endfunction

  // Select of cw_acs over four candidates, ties to the lower lane and lane 0 when none wins
  function automatic lane_t select_lane(candidates_t candidate);
    logic [CW_RADIX-1:0] winner_onehot;
    lane_t winner;
    for (int lane = 0; lane < CW_RADIX; lane++) begin
      winner_onehot[lane] = 1'b1;
      for (int other = 0; other < CW_RADIX; other++) begin
        if (other < lane) winner_onehot[lane] &= beats(candidate[lane], candidate[other]);
        if (other > lane) winner_onehot[lane] &= !beats(candidate[other], candidate[lane]);
      end
    end
    winner = '0;
    for (int lane = CW_RADIX - 1; lane >= 0; lane--) begin
      if (winner_onehot[lane]) winner = lane_t'(unsigned'(lane));
    end
    return winner;
  endfunction

  // How many ranges of z a state may lie from another after a pass of the given parity
  function automatic int artm_reach(logic parity, int from, int to);
    logic [2:0] turn;
    turn = 3'(to / 4) - 3'(from / 4);
    if (turn == 3'd0) return 1;
    if (parity && (turn == 3'd4)) return 2;
    return parity ? 4 : 3;
  endfunction

  // Both directions are compared, because two metrics half the range apart pass either one alone
  function automatic logic artm_pair_shaped(logic parity, metric_t a, metric_t b, int from, int to);
    difference_t d;
    d = relative(a, b);
    return (d <= artm_reach(
        parity, from, to
    ) * ARTM_RANGE) && (d >= -artm_reach(
        parity, from, to
    ) * ARTM_RANGE);
  endfunction

  function automatic logic in_branch_range(logic [CW_BM_WIDTH-1:0] branch);
    return ($signed(branch) >= ARTM_BRANCH_LOW) && ($signed(branch) <= ARTM_BRANCH_HIGH);
  endfunction

  // Not below any predecessor by more than the lowest z, and above the winner's by at most the highest
  function automatic logic survivor_kept(metric_t survivor, candidates_t predecessor_metric,
                                         lane_t winner);
    logic kept;
    difference_t d;
    kept = 1'b1;
    for (int lane = 0; lane < CW_RADIX; lane++) begin
      d = relative(survivor, predecessor_metric[lane]);
      kept &= d >= ARTM_BRANCH_LOW;
      if (winner == lane_t'(lane)) kept &= d <= ARTM_BRANCH_HIGH;
    end
    return kept;
  endfunction

endpackage
