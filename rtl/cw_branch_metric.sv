// Branch metrics for the trellis. Each matched-filter record becomes a hypothesis table in one of two
// slots, so one symbol can be prepared while the ACS runs the pass of the previous one. During the
// pass we rotate the hypothesis of every lane by its predecessor phase, and after the pass the winning
// candidate of the best state gives the decided correlation and timing error for the loops. ARTM
// records are first rotated by the common tilt on the four shared multipliers.
module cw_branch_metric
  import cw_pkg::*;
  import cw_trellis_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Only the mode is taken from the shared record
    /* verilator lint_off UNUSEDSIGNAL */
    input cw_chan_cfg_t ctrl_chan_pending_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic          mf_bm_valid,
    output logic          mf_bm_ready,
    input  cw_mf_record_t mf_bm_record,

    output logic           bm_acs_valid,
    output logic           bm_acs_slot,
    output cw_symbol_tag_t bm_acs_tag,
    input  logic           acs_bm_start,

    input  logic                                         acs_bm_lookup_valid,
    input  logic                                         acs_bm_lookup_slot,
    input  logic [CW_RADIX-1:0][CW_HYPOTHESIS_WIDTH-1:0] acs_bm_lookup_hypothesis,
    input  logic [CW_RADIX-1:0][     CW_PHASE_WIDTH-1:0] acs_bm_lookup_phase,
    output logic [CW_RADIX-1:0][        CW_BM_WIDTH-1:0] bm_acs_branch,

    input logic                           acs_bm_decision_valid,
    input logic                           acs_bm_decision_slot,
    input logic [     CW_STATE_WIDTH-1:0] acs_bm_decision_state,
    input logic [      CW_LANE_WIDTH-1:0] acs_bm_decision,
    // SOQPSK reads only alpha and the quarter turn of these, and the other modes will need the rest
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [CW_HYPOTHESIS_WIDTH-1:0] acs_bm_decision_hypothesis,
    input logic [     CW_PHASE_WIDTH-1:0] acs_bm_decision_phase,
    input logic [     CW_STATE_WIDTH-1:0] acs_bm_decision_predecessor,
    input logic [      CW_LANE_WIDTH-1:0] acs_bm_decision_previous,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic           bm_loops_valid,
    output cw_loop_input_t bm_loops_input
);

  localparam int unsigned BUFFER_DEPTH = 2;
  localparam int unsigned SLOTS = 2;
  localparam int unsigned ALPHAS = 3;
  localparam int unsigned TILT_WIDTH = 5;
  localparam int unsigned OPERAND_WIDTH = CW_MF_WIDTH + 1;
  localparam int unsigned CONSTANT_WIDTH = 16;
  localparam int unsigned PRODUCT_WIDTH = OPERAND_WIDTH + CONSTANT_WIDTH;
  localparam int unsigned ROTATE_SHIFT = 14;
  localparam int unsigned HALF_SQRT2_SHIFT = 15;
  localparam logic [CONSTANT_WIDTH-1:0] HALF_SQRT2 = 16'd23170;
  localparam logic [TILT_WIDTH-1:0] TILT_STEP_EVEN = 5'd12;
  localparam logic [TILT_WIDTH-1:0] TILT_STEP_ODD = 5'd15;
  localparam int unsigned ITEMS = CW_NUM_PULSES + 1;
  localparam int unsigned ITEM_WIDTH = $clog2(ITEMS);

  typedef struct packed {
    logic signed [CW_HYP_WIDTH-1:0] q;
    logic signed [CW_HYP_WIDTH-1:0] i;
  } hypothesis_t;

  typedef struct packed {
    cw_symbol_tag_t           tag;
    cw_mode_e                 mode;
    hypothesis_t [ALPHAS-1:0] hypotheses;
    cw_cplx16_t               early_late;
  } slot_t;

  typedef enum logic [1:0] {
    PREP_IDLE,
    PREP_MULTIPLY,
    PREP_TABLE
  } prep_state_e;

  // cos and sin of k * pi / 16 in Q1.14
  localparam logic [7:0][CONSTANT_WIDTH-1:0] ROTATE_COS = {
    16'd3196, 16'd6270, 16'd9102, 16'd11585, 16'd13623, 16'd15137, 16'd16069, 16'd16384
  };
  localparam logic [7:0][CONSTANT_WIDTH-1:0] ROTATE_SIN = {
    16'd16069, 16'd15137, 16'd13623, 16'd11585, 16'd9102, 16'd6270, 16'd3196, 16'd0
  };

  function automatic logic [1:0] alpha_index(logic [1:0] code);
    case (code)
      CW_ALPHA_MINUS: return 2'd0;
      CW_ALPHA_PLUS:  return 2'd2;
      default:        return 2'd1;
    endcase
  endfunction

  // Real part of exp(-j * quarter * pi / 2) * value
  function automatic logic signed [CW_CORR_WIDTH-1:0] rotate_real(
      logic signed [CW_CORR_WIDTH-1:0] value_i, logic signed [CW_CORR_WIDTH-1:0] value_q,
      logic [1:0] quarter);
    case (quarter)
      2'd0: return value_i;
      2'd1: return value_q;
      2'd2: return -value_i;
      default: return -value_q;
    endcase
  endfunction

  function automatic logic signed [CW_MF_WIDTH-1:0] round_saturate(
      logic signed [PRODUCT_WIDTH:0] value);
    logic signed [PRODUCT_WIDTH:0] rounded;
    rounded = (value + (PRODUCT_WIDTH + 1)'(1 << (ROTATE_SHIFT - 1))) >>> ROTATE_SHIFT;
    if (rounded > (PRODUCT_WIDTH + 1)'(32767)) return 16'sd32767;
    if (rounded < -(PRODUCT_WIDTH + 1)'(32768)) return -16'sd32768;
    return $signed(rounded[CW_MF_WIDTH-1:0]);
  endfunction

  // Input buffer
  logic                               awake_q;
  cw_mf_record_t                      buffer_q           [BUFFER_DEPTH];
  logic                               buffer_write_q;
  logic                               buffer_read_q;
  logic          [               1:0] buffer_count_q;
  logic                               buffer_push;
  cw_mf_record_t                      head;

  // Configuration and tilt
  logic                               configured_q;
  logic                               epoch_q;
  cw_mode_e                           mode_q;
  logic                               adopt;
  cw_mode_e                           take_mode;
  logic          [    TILT_WIDTH-1:0] tilt_q;
  logic          [    TILT_WIDTH-1:0] take_tilt;

  // Preparation
  prep_state_e                        prep_state_q;
  prep_state_e                        take_state;
  logic                               prep_take;
  cw_mf_record_t                      work_q;
  cw_mode_e                           work_mode_q;
  logic          [    TILT_WIDTH-1:0] work_tilt_q;
  logic          [      ITEM_WIDTH:0] issue_q;
  logic          [      ITEM_WIDTH:0] items;
  cw_cplx16_t                         issue_value;

  // Multipliers
  logic                               operand_valid_q;
  logic          [    ITEM_WIDTH-1:0] operand_item_q;
  logic signed   [ OPERAND_WIDTH-1:0] operand_a_q;
  logic signed   [ OPERAND_WIDTH-1:0] operand_b_q;
  logic signed   [CONSTANT_WIDTH-1:0] operand_cos_q;
  logic signed   [CONSTANT_WIDTH-1:0] operand_sin_q;
  logic                               product_valid_q;
  logic          [    ITEM_WIDTH-1:0] product_item_q;
  logic signed   [ PRODUCT_WIDTH-1:0] product_ac_q;
  logic signed   [ PRODUCT_WIDTH-1:0] product_bs_q;
  logic signed   [ PRODUCT_WIDTH-1:0] product_as_q;
  logic signed   [ PRODUCT_WIDTH-1:0] product_bc_q;
  logic                               multiply_done;
  cw_cplx16_t                         rotated;

  // Hypothesis table
  logic signed   [     CW_MF_WIDTH:0] half_i;
  logic signed   [     CW_MF_WIDTH:0] half_q;
  hypothesis_t   [        ALPHAS-1:0] hypotheses;

  // Slots
  slot_t                              slot_q             [       SLOTS];
  logic          [         SLOTS-1:0] slot_full_q;
  logic          [         SLOTS-1:0] slot_busy_q;
  logic                               fill_slot_q;
  logic                               pass_slot_q;
  logic                               slot_write;

  // Lookup
  cw_mode_e                           lookup_mode;
  hypothesis_t   [      CW_RADIX-1:0] lookup_hypothesis;

  // Decided correlation
  slot_t                              decided_slot;
  hypothesis_t                        decided_hypothesis;
  logic          [               1:0] decided_quarter;
  logic          [               1:0] early_late_quarter;
  logic signed   [ CW_CORR_WIDTH-1:0] decided_i;
  logic signed   [ CW_CORR_WIDTH-1:0] decided_q;

  // Input buffer, closed until the first cycle after reset
  assign mf_bm_ready = awake_q && (buffer_count_q != 2'(BUFFER_DEPTH));
  assign buffer_push = mf_bm_valid && mf_bm_ready;
  assign head = buffer_q[buffer_read_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awake_q        <= 1'b0;
      buffer_write_q <= 1'b0;
      buffer_read_q  <= 1'b0;
      buffer_count_q <= '0;
    end else begin
      awake_q <= 1'b1;
      if (buffer_push) begin
        buffer_write_q <= !buffer_write_q;
      end
      if (prep_take) begin
        buffer_read_q <= !buffer_read_q;
      end
      buffer_count_q <= buffer_count_q + 2'(buffer_push) - 2'(prep_take);
    end
  end

  always_ff @(posedge clk) begin
    if (buffer_push) begin
      buffer_q[buffer_write_q] <= mf_bm_record;
    end
  end

  // Take the next record
  assign prep_take = (buffer_count_q != '0) && ((prep_state_q == PREP_IDLE) || slot_write);
  assign adopt = !configured_q || (head.tag.epoch != epoch_q);
  assign take_mode = adopt ? ctrl_chan_pending_cfg.mode : mode_q;
  assign take_tilt = head.tag.flush ? '0 : tilt_q;

  always_comb begin
    if (is_soqpsk(take_mode) || (take_mode == CW_MODE_ARTM)) begin
      take_state = PREP_MULTIPLY;
    end else begin
      take_state = PREP_TABLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      configured_q <= 1'b0;
      epoch_q      <= 1'b0;
      mode_q       <= CW_MODE_SOQPSK_MIL;
    end else if (prep_take && adopt) begin
      configured_q <= 1'b1;
      epoch_q      <= head.tag.epoch;
      mode_q       <= ctrl_chan_pending_cfg.mode;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tilt_q <= '0;
    end else if (prep_take && (take_mode == CW_MODE_ARTM)) begin
      tilt_q <= take_tilt - (head.tag.parity ? TILT_STEP_ODD : TILT_STEP_EVEN);
    end
  end

  // Preparation sequence
  assign items = (work_mode_q == CW_MODE_ARTM) ? (ITEM_WIDTH + 1)'(ITEMS) : (ITEM_WIDTH + 1)'(1);
  assign multiply_done = product_valid_q &&
      ((work_mode_q != CW_MODE_ARTM) || (product_item_q == ITEM_WIDTH'(ITEMS - 1)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_state_q <= PREP_IDLE;
      issue_q      <= '0;
    end else begin
      case (prep_state_q)
        PREP_IDLE: begin
          if (prep_take) begin
            prep_state_q <= take_state;
            issue_q      <= '0;
          end
        end
        PREP_MULTIPLY: begin
          if (issue_q != items) begin
            issue_q <= issue_q + 1'b1;
          end
          if (multiply_done) begin
            prep_state_q <= PREP_TABLE;
          end
        end
        default: begin
          if (prep_take) begin
            prep_state_q <= take_state;
            issue_q      <= '0;
          end else if (slot_write) begin
            prep_state_q <= PREP_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (prep_take) begin
      work_mode_q <= take_mode;
      work_tilt_q <= take_tilt;
    end
  end

  // ARTM rotation writes each item back in place two cycles after it was read
  always_ff @(posedge clk) begin
    if (prep_take) begin
      work_q <= head;
    end else if (product_valid_q && (work_mode_q == CW_MODE_ARTM)) begin
      if (product_item_q == ITEM_WIDTH'(ITEMS - 1)) begin
        work_q.y_el <= rotated;
      end else begin
        work_q.y[product_item_q] <= rotated;
      end
    end
  end

  // Operands, quarter turns folded in
  always_comb begin
    if (work_mode_q != CW_MODE_ARTM) begin
      issue_value = work_q.y[1];
    end else if (issue_q[ITEM_WIDTH-1:0] == ITEM_WIDTH'(ITEMS - 1)) begin
      issue_value = work_q.y_el;
    end else begin
      issue_value = work_q.y[issue_q[ITEM_WIDTH-1:0]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operand_valid_q <= 1'b0;
      product_valid_q <= 1'b0;
    end else begin
      operand_valid_q <= (prep_state_q == PREP_MULTIPLY) && (issue_q != items);
      product_valid_q <= operand_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if ((prep_state_q == PREP_MULTIPLY) && (issue_q != items)) begin
      operand_item_q <= issue_q[ITEM_WIDTH-1:0];
      if (work_mode_q == CW_MODE_ARTM) begin
        operand_cos_q <= $signed(ROTATE_COS[work_tilt_q[2:0]]);
        operand_sin_q <= $signed(ROTATE_SIN[work_tilt_q[2:0]]);
        case (work_tilt_q[4:3])
          2'd0: begin
            operand_a_q <= OPERAND_WIDTH'(issue_value.i);
            operand_b_q <= OPERAND_WIDTH'(issue_value.q);
          end
          2'd1: begin
            operand_a_q <= -OPERAND_WIDTH'(issue_value.q);
            operand_b_q <= OPERAND_WIDTH'(issue_value.i);
          end
          2'd2: begin
            operand_a_q <= -OPERAND_WIDTH'(issue_value.i);
            operand_b_q <= -OPERAND_WIDTH'(issue_value.q);
          end
          default: begin
            operand_a_q <= OPERAND_WIDTH'(issue_value.q);
            operand_b_q <= -OPERAND_WIDTH'(issue_value.i);
          end
        endcase
      end else begin
        operand_cos_q <= $signed(HALF_SQRT2);
        operand_sin_q <= '0;
        operand_a_q   <= OPERAND_WIDTH'(issue_value.i);
        operand_b_q   <= OPERAND_WIDTH'(issue_value.q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (operand_valid_q) begin
      product_item_q <= operand_item_q;
      product_ac_q   <= operand_a_q * operand_cos_q;
      product_bs_q   <= operand_b_q * operand_sin_q;
      product_as_q   <= operand_a_q * operand_sin_q;
      product_bc_q   <= operand_b_q * operand_cos_q;
    end
  end

  assign rotated.i = round_saturate(
      (PRODUCT_WIDTH + 1)'(product_ac_q) - (PRODUCT_WIDTH + 1)'(product_bs_q)
  );
  assign rotated.q = round_saturate(
      (PRODUCT_WIDTH + 1)'(product_as_q) + (PRODUCT_WIDTH + 1)'(product_bc_q)
  );

  // SOQPSK hypotheses, alpha -1, 0, +1
  assign half_i = (CW_MF_WIDTH + 1)'(
      (product_ac_q + PRODUCT_WIDTH'(1 << (HALF_SQRT2_SHIFT - 1))) >>> HALF_SQRT2_SHIFT
  );
  assign half_q = (CW_MF_WIDTH + 1)'(
      (product_bc_q + PRODUCT_WIDTH'(1 << (HALF_SQRT2_SHIFT - 1))) >>> HALF_SQRT2_SHIFT
  );

  always_comb begin
    hypotheses[0].i = -CW_HYP_WIDTH'(work_q.y[0].q) + CW_HYP_WIDTH'(half_i) - CW_HYP_WIDTH'(half_q);
    hypotheses[0].q = CW_HYP_WIDTH'(work_q.y[0].i) + CW_HYP_WIDTH'(half_i) + CW_HYP_WIDTH'(half_q);
    hypotheses[1].i = CW_HYP_WIDTH'(work_q.y[0].i) + CW_HYP_WIDTH'(half_i);
    hypotheses[1].q = CW_HYP_WIDTH'(work_q.y[0].q) + CW_HYP_WIDTH'(half_q);
    hypotheses[2].i = CW_HYP_WIDTH'(work_q.y[0].q) + CW_HYP_WIDTH'(half_i) + CW_HYP_WIDTH'(half_q);
    hypotheses[2].q = -CW_HYP_WIDTH'(work_q.y[0].i) + CW_HYP_WIDTH'(half_q) - CW_HYP_WIDTH'(half_i);
  end

  // Slots
  assign slot_write   = (prep_state_q == PREP_TABLE) && !slot_full_q[fill_slot_q];
  assign bm_acs_valid = slot_full_q[pass_slot_q] && !slot_busy_q[pass_slot_q];
  assign bm_acs_slot  = pass_slot_q;
  assign bm_acs_tag   = slot_q[pass_slot_q].tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_full_q <= '0;
      slot_busy_q <= '0;
      fill_slot_q <= 1'b0;
      pass_slot_q <= 1'b0;
    end else begin
      if (slot_write) begin
        slot_full_q[fill_slot_q] <= 1'b1;
        fill_slot_q              <= !fill_slot_q;
      end
      if (acs_bm_start) begin
        slot_busy_q[pass_slot_q] <= 1'b1;
        pass_slot_q              <= !pass_slot_q;
      end
      if (acs_bm_decision_valid) begin
        slot_full_q[acs_bm_decision_slot] <= 1'b0;
        slot_busy_q[acs_bm_decision_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (slot_write) begin
      slot_q[fill_slot_q].tag        <= work_q.tag;
      slot_q[fill_slot_q].mode       <= work_mode_q;
      slot_q[fill_slot_q].early_late <= work_q.y_el;
      if (is_soqpsk(work_mode_q)) begin
        slot_q[fill_slot_q].hypotheses <= hypotheses;
      end
    end
  end

  // Lane branch metrics, zero outside SOQPSK until those tables are specified
  assign lookup_mode = slot_q[acs_bm_lookup_slot].mode;

  always_comb begin
    for (int unsigned lane = 0; lane < CW_RADIX; lane++) begin
      lookup_hypothesis[lane] =
          slot_q[acs_bm_lookup_slot].hypotheses[alpha_index(acs_bm_lookup_hypothesis[lane][1:0])];
    end
  end

  always_ff @(posedge clk) begin
    if (acs_bm_lookup_valid) begin
      for (int unsigned lane = 0; lane < CW_RADIX; lane++) begin
        if (is_soqpsk(lookup_mode)) begin
          bm_acs_branch[lane] <= $unsigned(
              rotate_real(
                  CW_CORR_WIDTH'(lookup_hypothesis[lane].i),
                  CW_CORR_WIDTH'(lookup_hypothesis[lane].q),
                  acs_bm_lookup_phase[lane][CW_PHASE_WIDTH-1-:2]
              )
          );
        end else begin
          bm_acs_branch[lane] <= '0;
        end
      end
    end
  end

  // Decided correlation and timing error of the best state
  assign decided_slot = slot_q[acs_bm_decision_slot];
  assign decided_hypothesis = decided_slot.hypotheses[alpha_index(acs_bm_decision_hypothesis[1:0])];
  assign decided_quarter = acs_bm_decision_phase[CW_PHASE_WIDTH-1-:2];
  assign early_late_quarter = decided_quarter + acs_bm_decision_hypothesis[1:0];
  assign decided_i = rotate_real(
      CW_CORR_WIDTH'(decided_hypothesis.i), CW_CORR_WIDTH'(decided_hypothesis.q), decided_quarter
  );
  assign decided_q = rotate_real(
      CW_CORR_WIDTH'(decided_hypothesis.q), -CW_CORR_WIDTH'(decided_hypothesis.i), decided_quarter
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bm_loops_valid <= 1'b0;
    end else begin
      bm_loops_valid <= acs_bm_decision_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (acs_bm_decision_valid) begin
      bm_loops_input.tag        <= decided_slot.tag;
      bm_loops_input.best_state <= acs_bm_decision_state;
      bm_loops_input.decision   <= acs_bm_decision;
      if (is_soqpsk(decided_slot.mode)) begin
        bm_loops_input.correlation.i <= decided_i;
        bm_loops_input.correlation.q <= decided_q;
        bm_loops_input.timing_error <= rotate_real(
            CW_CORR_WIDTH'(decided_slot.early_late.i),
            CW_CORR_WIDTH'(decided_slot.early_late.q),
            early_late_quarter
        );
      end else begin
        bm_loops_input.correlation  <= '0;
        bm_loops_input.timing_error <= '0;
      end
    end
  end

endmodule
