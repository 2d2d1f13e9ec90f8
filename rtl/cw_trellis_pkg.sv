// Trellis shapes shared by the ACS and the survivor traceback
// Each unit uses only part of the shared shapes, so unused members are not reported here. The
// formatter drops pragma arguments, so it is kept off these lines.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-package-subroutine"
`pragma diagnostic ignore="-Wunused-package-parameter"
// verilog_format: on

package cw_trellis_pkg;

  import cw_pkg::*;

  localparam int unsigned CW_LANE_WIDTH = $clog2(CW_RADIX);
  localparam int unsigned CW_HYPOTHESIS_WIDTH = CW_STATE_WIDTH + CW_LANE_WIDTH;
  localparam int unsigned CW_STATE_COUNT_LOG2_WIDTH = $clog2(CW_STATE_WIDTH + 1);

  // SOQPSK hypothesis codes, two's complement alpha in the low bits
  localparam logic [1:0] CW_ALPHA_MINUS = 2'b11;
  localparam logic [1:0] CW_ALPHA_ZERO = 2'b00;
  localparam logic [1:0] CW_ALPHA_PLUS = 2'b01;

  function automatic logic is_soqpsk(cw_mode_e mode);
    return (mode == CW_MODE_SOQPSK_MIL) || (mode == CW_MODE_SOQPSK_TG);
  endfunction

  // Reserved mode codes run the 2-state shape with zero branch metrics
  function automatic logic [CW_STATE_COUNT_LOG2_WIDTH-1:0] state_count_log2(cw_mode_e mode);
    logic [CW_STATE_COUNT_LOG2_WIDTH-1:0] count_log2;
    case (mode)
      CW_MODE_SOQPSK_MIL, CW_MODE_SOQPSK_TG, CW_MODE_PCMFM:
      count_log2 = CW_STATE_COUNT_LOG2_WIDTH'(2);
      CW_MODE_ARTM: count_log2 = CW_STATE_COUNT_LOG2_WIDTH'(CW_STATE_WIDTH);
      default: count_log2 = CW_STATE_COUNT_LOG2_WIDTH'(1);
    endcase
    return count_log2;
  endfunction

  function automatic logic [CW_STATE_WIDTH-1:0] last_state(cw_mode_e mode);
    return CW_STATE_WIDTH'((32'd1 << state_count_log2(mode)) - 32'd1);
  endfunction

  function automatic logic lane_valid(cw_mode_e mode, logic [CW_LANE_WIDTH-1:0] lane);
    return (mode == CW_MODE_ARTM) || (lane < CW_LANE_WIDTH'(2));
  endfunction

  // Cycles from a branch lookup to its branch metric, the same in every mode, and to the fine-phase
  // step of the candidate, which the ACS adds one stage after the branch metric
  localparam int unsigned CW_BRANCH_LATENCY = 4;
  localparam int unsigned CW_STEP_LATENCY = CW_BRANCH_LATENCY + 1;

  // An ARTM phase state is 2^12 units of the feedback phase (pi/8), so the top four bits count them
  localparam int unsigned CW_ARTM_PHASE_SHIFT = 12;
  localparam int unsigned CW_ARTM_FULL_WIDTH = CW_PHASE_WIDTH - CW_ARTM_PHASE_SHIFT;

  // ARTM index of the symbol before, k' = 5 - p in sixteenths
  function automatic logic [2:0] artm_previous_index(logic parity);
    return parity ? 3'd4 : 3'd5;
  endfunction

  // Rotation angle A_c = wrap_16(theta(S) + 2^12 (phi_S + k' c)) of an ARTM candidate, from its
  // predecessor's phase state and feedback phase and the candidate's step k' c
  function automatic logic [CW_PHASE_WIDTH-1:0] artm_angle(
      logic parity, logic [2:0] predecessor_phase, logic [CW_PHASE_WIDTH-1:0] feedback,
      logic [CW_LANE_WIDTH-1:0] lane);
    logic [CW_ARTM_FULL_WIDTH-1:0] step;
    step = CW_ARTM_FULL_WIDTH'(artm_previous_index(parity) * lane) +
        CW_ARTM_FULL_WIDTH'(predecessor_phase);
    return {
      feedback[CW_PHASE_WIDTH-1:CW_ARTM_PHASE_SHIFT] + step, feedback[CW_ARTM_PHASE_SHIFT-1:0]
    };
  endfunction

  // PCM/FM keeps the last two data bits (E = 2 a[n] + a[n-1]) and lane c is a[n-2]. ARTM keeps the
  // tilted phase in state bits 4:2 and the last symbol u in bits 1:0, and lane c is the symbol before.
  // SOQPSK keeps the path class k in bit 1 and the sign state s in bit 0, and both candidates come
  // from the ending state's own class. No rule reads every state bit, which is why the lint waivers
  // below are there.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [CW_STATE_WIDTH-1:0] predecessor(cw_mode_e mode, logic parity,
                                                            logic [CW_STATE_WIDTH-1:0] state,
                                                            logic [CW_LANE_WIDTH-1:0] lane);
    logic [2:0] phase;
    logic [CW_STATE_WIDTH-1:0] previous_state;
    phase = state[4:2] - 3'(artm_previous_index(parity) * lane);
    case (mode)
      CW_MODE_PCMFM: previous_state = {3'b000, state[0], lane[0]};
      CW_MODE_ARTM:  previous_state = {phase, lane};
      default:       previous_state = {3'b000, state[1], state[0] ^ lane[0]};
    endcase
    return previous_state;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A fresh SOQPSK trellis starts state 2k + s at (k + s) mod 2 quarter turns, so each class holds
  // both phase parities. Every other mode starts at phase 0.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [CW_PHASE_WIDTH-1:0] start_phase(cw_mode_e mode,
                                                            logic [CW_STATE_WIDTH-1:0] state);
    logic [CW_PHASE_WIDTH-1:0] phase;
    if (is_soqpsk(mode)) phase = {1'b0, state[1] ^ state[0], {(CW_PHASE_WIDTH - 2) {1'b0}}};
    else phase = '0;
    return phase;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Candidate 0 is data bit 1 (alpha +1 into state 0, -1 into state 1), candidate 1 is alpha 0
  function automatic logic [1:0] soqpsk_alpha(logic state_bit, logic [CW_LANE_WIDTH-1:0] lane);
    logic [1:0] alpha;
    if (lane != '0) alpha = CW_ALPHA_ZERO;
    else alpha = state_bit ? CW_ALPHA_MINUS : CW_ALPHA_PLUS;
    return alpha;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [CW_HYPOTHESIS_WIDTH-1:0] hypothesis(
      cw_mode_e mode, logic [CW_STATE_WIDTH-1:0] state, logic [CW_LANE_WIDTH-1:0] lane);
    logic [CW_HYPOTHESIS_WIDTH-1:0] code;
    case (mode)
      CW_MODE_PCMFM: code = CW_HYPOTHESIS_WIDTH'({state[1:0], lane[0]});
      CW_MODE_ARTM:  code = CW_HYPOTHESIS_WIDTH'({lane, state[1:0]});
      default:       code = CW_HYPOTHESIS_WIDTH'(soqpsk_alpha(state[0], lane));
    endcase
    return code;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Feedback phase step in 2^-16 turn for SOQPSK. PCM/FM steps by its configured phase step, and ARTM
  // takes its new phase from the rotation angle and the fine-phase step, so both are handled in the
  // ACS.
  function automatic logic [CW_PHASE_WIDTH-1:0] phase_step(cw_mode_e mode, logic state_bit,
                                                           logic [CW_LANE_WIDTH-1:0] lane);
    logic [CW_PHASE_WIDTH-1:0] step;
    if (is_soqpsk(mode)) begin
      step = {soqpsk_alpha(state_bit, lane), {(CW_PHASE_WIDTH - 2) {1'b0}}};
    end else begin
      step = '0;
    end
    return step;
  endfunction

endpackage

// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
