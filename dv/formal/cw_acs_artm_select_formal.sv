// Select lemma: predecessors that lie close enough give a survivor inside the range of z around them
module cw_acs_artm_select_formal
  import cw_pkg::*;
  import cw_trellis_pkg::*;
  import cw_acs_formal_pkg::*;
(
    input candidates_t                                 predecessor_metric,
    input logic        [CW_RADIX-1:0][CW_BM_WIDTH-1:0] branch
);

  // Widest reach between two predecessors of one state, in a bank that a pass of parity 1 wrote
  localparam int Reach = 4;

  candidates_t candidate;
  lane_t winner;

  always_comb begin
    for (int lane = 0; lane < CW_RADIX; lane++) begin
      assume (in_branch_range(branch[lane]));
      for (int other = 0; other < CW_RADIX; other++) begin
        assume (relative(
            predecessor_metric[lane], predecessor_metric[other]
        ) <= Reach * ARTM_RANGE);
        assume (relative(
            predecessor_metric[lane], predecessor_metric[other]
        ) >= -Reach * ARTM_RANGE);
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < CW_RADIX; lane++) begin
      candidate[lane] = add_branch(predecessor_metric[lane], branch[lane]);
    end
    winner = select_lane(candidate);
  end

  always_comb begin
    assert (survivor_kept(candidate[winner], predecessor_metric, winner));
  end

endmodule
