// Shape lemma for any pair of ARTM states: survivors of predecessors that keep the shape of the pass
// before keep the shape of the pass that writes them
module cw_acs_artm_pair_formal
  import cw_pkg::*;
  import cw_trellis_pkg::*;
  import cw_acs_formal_pkg::*;
(
    input logic        parity,
    input state_t      from_state,
    input state_t      to_state,
    input candidates_t from_predecessor_metric,
    input candidates_t other_predecessor_metric,
    input metric_t     from_metric,
    input metric_t     to_metric,
    input lane_t       from_winner,
    input lane_t       to_winner
);

  // States of one phase share their predecessors, and states of two phases share none
  logic shared;
  candidates_t to_predecessor_metric;
  state_t [CW_RADIX-1:0] from_predecessor;
  state_t [CW_RADIX-1:0] to_predecessor;

  always_comb begin
    shared = from_state[CW_STATE_WIDTH-1:2] == to_state[CW_STATE_WIDTH-1:2];
    to_predecessor_metric = shared ? from_predecessor_metric : other_predecessor_metric;
    for (int lane = 0; lane < CW_RADIX; lane++) begin
      from_predecessor[lane] = predecessor(CW_MODE_ARTM, parity, from_state, lane_t'(lane));
      to_predecessor[lane]   = predecessor(CW_MODE_ARTM, parity, to_state, lane_t'(lane));
    end
  end

  // The predecessors keep the shape of the pass before, which had the other parity
  always_comb begin
    assume (from_state != to_state);
    for (int lane = 0; lane < CW_RADIX; lane++) begin
      for (int other = 0; other < CW_RADIX; other++) begin
        if (lane < other) begin
          assume (artm_pair_shaped(
              !parity,
              from_predecessor_metric[lane],
              from_predecessor_metric[other],
              int'(from_predecessor[lane]),
              int'(from_predecessor[other])
          ));
          assume (artm_pair_shaped(
              !parity,
              to_predecessor_metric[lane],
              to_predecessor_metric[other],
              int'(to_predecessor[lane]),
              int'(to_predecessor[other])
          ));
        end
        if (!shared) begin
          assume (artm_pair_shaped(
              !parity,
              from_predecessor_metric[lane],
              to_predecessor_metric[other],
              int'(from_predecessor[lane]),
              int'(to_predecessor[other])
          ));
        end
      end
    end
    assume (survivor_kept(from_metric, from_predecessor_metric, from_winner));
    assume (survivor_kept(to_metric, to_predecessor_metric, to_winner));
  end

  always_comb begin
    assert (artm_pair_shaped(parity, from_metric, to_metric, int'(from_state), int'(to_state)));
  end

endmodule
