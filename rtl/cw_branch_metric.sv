// Branch metrics for the trellis. Each matched-filter record becomes a hypothesis table in one of two
// slots, so one symbol can be prepared while the ACS runs the pass of the previous one. A SOQPSK or ARTM
// record is first turned by the carrier phase from the loops, and PCM/FM keeps that phase for its lanes.
// The turn, the preparation of every mode and the loop inputs after a pass share four general
// multipliers, and the loop inputs take them first. During the pass four lanes rotate the looked-up
// hypotheses by the predecessor phases. The fine-phase gear from the loops rides with the carrier phase
// in its queue, so record n + 3 takes the gear sent with Theta(n) exactly as it takes Theta(n). The ARTM
// table and tail terms of a symbol are copied when its pass ends, because the phase errors of the next
// pass and its loop input read them after the slot may have been refilled.
module cw_branch_metric
  import cw_pkg::*;
  import cw_trellis_pkg::*;
  import cw_branch_metric_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Only the mode and the detector tables are taken from the shared record
    /* verilator lint_off UNUSEDSIGNAL */
    input cw_chan_cfg_t ctrl_chan_pending_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic          mf_bm_valid,
    output logic          mf_bm_ready,
    input  cw_mf_record_t mf_bm_record,

    input logic      loops_bm_theta_valid,
    // The count is for the checker, and the turn reads only R[31:16] and the gear
    /* verilator lint_off UNUSEDSIGNAL */
    input cw_theta_t loops_bm_theta,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic           bm_acs_valid,
    output logic           bm_acs_slot,
    output cw_symbol_tag_t bm_acs_tag,
    input  logic           acs_bm_start,

    input  logic                                         acs_bm_lookup_valid,
    input  logic                                         acs_bm_lookup_slot,
    input  logic [CW_RADIX-1:0][CW_HYPOTHESIS_WIDTH-1:0] acs_bm_lookup_hypothesis,
    input  logic [CW_RADIX-1:0][     CW_PHASE_WIDTH-1:0] acs_bm_lookup_phase,
    input  logic                                         acs_bm_lookup_fresh,
    input  logic [CW_RADIX-1:0][      CW_LANE_WIDTH-1:0] acs_bm_lookup_previous,
    input  logic [CW_RADIX-1:0][     CW_PHASE_WIDTH-1:0] acs_bm_lookup_full_phase,
    output logic [CW_RADIX-1:0][        CW_BM_WIDTH-1:0] bm_acs_branch,
    output logic [CW_RADIX-1:0][  CW_PSP_STEP_WIDTH-1:0] bm_acs_step,

    input logic                           acs_bm_decision_valid,
    input logic                           acs_bm_decision_slot,
    input logic [     CW_STATE_WIDTH-1:0] acs_bm_decision_state,
    input logic [      CW_LANE_WIDTH-1:0] acs_bm_decision,
    input logic [CW_HYPOTHESIS_WIDTH-1:0] acs_bm_decision_hypothesis,
    input logic [     CW_PHASE_WIDTH-1:0] acs_bm_decision_phase,
    input logic [     CW_STATE_WIDTH-1:0] acs_bm_decision_predecessor,
    input logic [      CW_LANE_WIDTH-1:0] acs_bm_decision_previous,
    input logic [      CW_LOCK_WIDTH-1:0] acs_bm_decision_distance,
    input logic [  CW_PSP_STEP_WIDTH-1:0] acs_bm_decision_step,

    output logic           bm_loops_valid,
    output cw_loop_input_t bm_loops_input
);

  localparam int unsigned BUFFER_DEPTH = 2;
  localparam int unsigned SLOTS = 2;
  localparam int unsigned ALPHAS = 3;
  localparam int unsigned HALF_SQRT2_SHIFT = 15;
  localparam logic signed [CW_BM_B_WIDTH-1:0] HALF_SQRT2 = 17'sd23170;
  localparam int unsigned THETA_DEPTH = 4;
  localparam int unsigned TURN_STEP_WIDTH = 2;
  localparam int unsigned THETA_INDEX_WIDTH = $clog2(THETA_DEPTH);
  localparam int unsigned STARTED_WIDTH = $clog2(CW_THETA_DELAY + 1);
  localparam logic [TURN_STEP_WIDTH-1:0] TURN_LAST_SOQPSK = TURN_STEP_WIDTH'(2);
  localparam logic [TURN_STEP_WIDTH-1:0] TURN_LAST_ARTM = TURN_STEP_WIDTH'(3);

  function automatic logic [CW_BM_ENTRY_WIDTH-1:0] alpha_index(logic [1:0] code);
    case (code)
      CW_ALPHA_MINUS: return CW_BM_ENTRY_WIDTH'(0);
      CW_ALPHA_PLUS:  return CW_BM_ENTRY_WIDTH'(2);
      default:        return CW_BM_ENTRY_WIDTH'(1);
    endcase
  endfunction

  // No mode reads the top bits of the hypothesis code
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [CW_BM_ENTRY_WIDTH-1:0] entry_index(
      cw_mode_e mode, logic [CW_HYPOTHESIS_WIDTH-1:0] code);
    case (mode)
      CW_MODE_PCMFM: return CW_BM_ENTRY_WIDTH'(code[2:0]);
      CW_MODE_ARTM:  return code[CW_BM_ENTRY_WIDTH-1:0];
      default:       return alpha_index(code[1:0]);
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic signed [CW_MF_WIDTH-1:0] saturate_turn(
      logic signed [CW_BM_SUM_WIDTH-1:0] sum);
    logic signed [CW_BM_SUM_WIDTH-1:0] value;
    logic signed [    CW_MF_WIDTH-1:0] result;
    value = sum >>> CW_BM_ROTATION_SHIFT;
    if (value > CW_BM_SUM_WIDTH'((1 << (CW_MF_WIDTH - 1)) - 1)) begin
      result = CW_MF_WIDTH'((1 << (CW_MF_WIDTH - 1)) - 1);
    end else if (value < -CW_BM_SUM_WIDTH'(1 << (CW_MF_WIDTH - 1))) begin
      result = CW_MF_WIDTH'(-(1 << (CW_MF_WIDTH - 1)));
    end else begin
      result = CW_MF_WIDTH'(value);
    end
    return result;
  endfunction

  // Input buffer
  logic                                       awake_q;
  cw_mf_record_t                              buffer_q           [BUFFER_DEPTH];
  logic                                       buffer_write_q;
  logic                                       buffer_read_q;
  logic               [                  1:0] buffer_count_q;
  logic                                       buffer_push;
  cw_mf_record_t                              head;

  // Configuration epoch
  logic                                       configured_q;
  logic                                       epoch_q;
  cw_mode_e                                   mode_q;
  logic                                       acq_enable_q;
  logic                                       adopt;
  cw_mode_e                                   take_mode;
  logic                                       take_acq_enable;

  // Preparation
  logic                                       prep_busy_q;
  logic                                       prep_take;
  logic                                       prep_done;
  cw_mf_record_t                              work_q;
  cw_mode_e                                   work_mode_q;
  logic                                       work_fine_q;
  logic                                       work_adopt_q;
  logic                                       turn_take;
  logic                                       artm_take;
  logic                                       pcmfm_take;
  logic                                       soqpsk_take;
  logic                                       soqpsk_issue_q;
  logic                                       soqpsk_done;
  logic                                       reserved_done_q;

  // Carrier-phase queue and turn
  logic               [   CW_PHASE_WIDTH-1:0] theta_q            [ THETA_DEPTH];
  cw_bm_gear_t                                gear_q             [ THETA_DEPTH];
  logic               [THETA_INDEX_WIDTH-1:0] theta_write_q;
  logic               [THETA_INDEX_WIDTH-1:0] theta_read_q;
  logic               [  THETA_INDEX_WIDTH:0] theta_count_q;
  logic               [    STARTED_WIDTH-1:0] started_q;
  logic                                       theta_pop;
  logic                                       turn_ready;
  logic               [   CW_PHASE_WIDTH-1:0] turn_phase_q;
  cw_bm_gear_t                                work_gear_q;
  logic                                       turn_issue_q;
  logic               [  TURN_STEP_WIDTH-1:0] turn_step_q;
  logic               [  TURN_STEP_WIDTH-1:0] turn_last_q;
  cw_cplx16_t                                 turn_operand;
  cw_bm_trig_t                                turn_trig;
  logic                                       turn_write;
  logic               [  TURN_STEP_WIDTH-1:0] turn_index;
  cw_cplx16_t                                 turn_value;
  logic                                       turn_done_q;
  logic signed        [     CW_HYP_WIDTH-1:0] half_i;
  logic signed        [     CW_HYP_WIDTH-1:0] half_q;
  cw_bm_entry_t       [           ALPHAS-1:0] hypotheses;
  cw_bm_table_write_t                         soqpsk_write;
  cw_bm_table_write_t                         artm_write;
  cw_bm_table_write_t                         pcmfm_write;
  cw_bm_table_write_t                         table_write;
  logic                                       artm_done;
  logic                                       pcmfm_done;
  logic               [ CW_BM_TILT_WIDTH-1:0] artm_tilt;
  cw_cplx16_t                                 pcmfm_early_late;
  logic               [   CW_PHASE_WIDTH-1:0] pcmfm_phase_step;

  // Multipliers
  cw_bm_job_t                                 turn_job;
  logic                                       artm_job_valid;
  cw_bm_job_t                                 artm_job;
  logic                                       pcmfm_job_valid;
  cw_bm_job_t                                 pcmfm_job;
  cw_bm_job_t                                 soqpsk_job;
  logic                                       decision_job_valid;
  cw_bm_job_t                                 decision_job;
  logic                                       prep_grant;
  logic                                       job_valid;
  cw_bm_job_t                                 job;
  logic                                       result_valid;
  cw_bm_result_t                              result;

  // Slots
  cw_bm_slot_t                                slot_q             [       SLOTS];
  logic               [            SLOTS-1:0] slot_full_q;
  logic               [            SLOTS-1:0] slot_busy_q;
  logic                                       fill_slot_q;
  logic                                       pass_slot_q;

  // Lookup
  cw_mode_e                                   lookup_mode;
  logic               [   CW_PHASE_WIDTH-1:0] lookup_turn;
  logic               [CW_BM_ENTRY_WIDTH-1:0] lookup_index       [    CW_RADIX];
  logic               [CW_BM_ENTRY_WIDTH-1:0] error_index        [    CW_RADIX];
  logic               [CW_BM_ENTRY_WIDTH-1:0] error_bias_index   [    CW_RADIX];

  // Record of the symbol before
  logic                                       previous_take;
  cw_bm_previous_t                            previous_q;
  cw_bm_previous_t                            previous_view;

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

  // Take the next record once its slot is free and its carrier phase is in, adopting a new epoch with it.
  // SOQPSK and ARTM start once the record is turned.
  assign prep_take = (buffer_count_q != '0) && !prep_busy_q && !slot_full_q[fill_slot_q] && turn_ready;
  assign adopt = !configured_q || (head.tag.epoch != epoch_q);
  assign take_mode = adopt ? ctrl_chan_pending_cfg.mode : mode_q;
  assign take_acq_enable = adopt ? ctrl_chan_pending_cfg.artm_acq_enable : acq_enable_q;
  assign turn_take = prep_take && ((take_mode == CW_MODE_ARTM) || is_soqpsk(take_mode));
  assign pcmfm_take = prep_take && (take_mode == CW_MODE_PCMFM);
  assign artm_take = turn_done_q && (work_mode_q == CW_MODE_ARTM);
  assign soqpsk_take = turn_done_q && is_soqpsk(work_mode_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      configured_q <= 1'b0;
      epoch_q      <= 1'b0;
      mode_q       <= CW_MODE_SOQPSK_MIL;
      acq_enable_q <= 1'b0;
    end else if (prep_take && adopt) begin
      configured_q <= 1'b1;
      epoch_q      <= head.tag.epoch;
      mode_q       <= ctrl_chan_pending_cfg.mode;
      acq_enable_q <= ctrl_chan_pending_cfg.artm_acq_enable;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_busy_q     <= 1'b0;
      soqpsk_issue_q  <= 1'b0;
      reserved_done_q <= 1'b0;
    end else begin
      if (prep_take) begin
        prep_busy_q <= 1'b1;
      end else if (prep_done) begin
        prep_busy_q <= 1'b0;
      end
      if (soqpsk_take) begin
        soqpsk_issue_q <= 1'b1;
      end else if (prep_grant) begin
        soqpsk_issue_q <= 1'b0;
      end
      reserved_done_q <= prep_take && !turn_take && !pcmfm_take;
    end
  end

  // The mode of the record in preparation selects the multiplier jobs, so it is control state and reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_mode_q  <= CW_MODE_SOQPSK_MIL;
      work_fine_q  <= 1'b0;
      work_adopt_q <= 1'b0;
    end else if (prep_take) begin
      work_mode_q  <= take_mode;
      work_fine_q  <= (take_mode == CW_MODE_ARTM) && take_acq_enable;
      work_adopt_q <= adopt;
    end
  end

  always_ff @(posedge clk) begin
    if (prep_take) begin
      work_q <= head;
    end
    if (turn_write && (turn_index == '0)) begin
      work_q.y_el <= turn_value;
    end
    for (int unsigned pulse = 0; pulse < CW_NUM_PULSES; pulse++) begin
      if (turn_write && (turn_index == TURN_STEP_WIDTH'(pulse + 1))) begin
        work_q.y[pulse] <= turn_value;
      end
    end
  end

  // Carrier-phase queue, one entry per symbol from the loops, of which the turn reads R[31:16] and the
  // lanes the gear
  assign theta_pop  = prep_take && (started_q == STARTED_WIDTH'(CW_THETA_DELAY));
  assign turn_ready = (started_q != STARTED_WIDTH'(CW_THETA_DELAY)) || (theta_count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      theta_write_q <= '0;
      theta_read_q  <= '0;
      theta_count_q <= '0;
      started_q     <= '0;
    end else begin
      if (loops_bm_theta_valid) begin
        theta_write_q <= theta_write_q + 1'b1;
      end
      if (theta_pop) begin
        theta_read_q <= theta_read_q + 1'b1;
      end
      theta_count_q <= theta_count_q + (THETA_INDEX_WIDTH + 1)'(loops_bm_theta_valid) -
          (THETA_INDEX_WIDTH + 1)'(theta_pop);
      if (prep_take && !theta_pop) begin
        started_q <= started_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (loops_bm_theta_valid) begin
      theta_q[theta_write_q] <= loops_bm_theta.value[CW_THETA_WIDTH-1-:CW_PHASE_WIDTH];
      gear_q[theta_write_q]  <= '{psp_on: loops_bm_theta.psp_on, psp_rate: loops_bm_theta.psp_rate};
    end
  end

  // R is 0 and the fine phase off for the first three records after reset. A record outside ARTM with
  // its acquisition on drops the gear, which the loops may have sent before they saw its epoch.
  always_ff @(posedge clk) begin
    if (prep_take) begin
      turn_phase_q <= theta_pop ? theta_q[theta_read_q] : '0;
      work_gear_q <= (theta_pop && (take_mode == CW_MODE_ARTM) && take_acq_enable) ?
          gear_q[theta_read_q] : '0;
      turn_last_q <= (take_mode == CW_MODE_ARTM) ? TURN_LAST_ARTM : TURN_LAST_SOQPSK;
    end
  end

  // Turn jobs, y_el first and then y[0], y[1] and in ARTM y[2]
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_issue_q <= 1'b0;
      turn_step_q  <= '0;
    end else if (prep_take) begin
      turn_issue_q <= turn_take;
      turn_step_q  <= '0;
    end else if (turn_issue_q && prep_grant) begin
      turn_issue_q <= turn_step_q != turn_last_q;
      turn_step_q  <= turn_step_q + 1'b1;
    end
  end

  assign turn_operand = (turn_step_q == '0) ? work_q.y_el : work_q.y[turn_step_q-1'b1];

  cw_branch_metric_sine u_turn_sine (
      .sine_phase(turn_phase_q),
      .sine_trig (turn_trig)
  );

  always_comb begin
    turn_job       = '0;
    turn_job.owner = CW_BM_OWNER_TURN;
    turn_job.step  = CW_BM_STEP_WIDTH'(turn_step_q);
    turn_job.shift = CW_BM_SHIFT_WIDTH'(CW_BM_ROTATION_SHIFT);
    turn_job.a[0]  = CW_BM_A_WIDTH'(turn_operand.i);
    turn_job.a[1]  = CW_BM_A_WIDTH'(turn_operand.q);
    turn_job.a[2]  = CW_BM_A_WIDTH'(turn_operand.q);
    turn_job.a[3]  = CW_BM_A_WIDTH'(turn_operand.i);
    turn_job.b[0]  = CW_BM_B_WIDTH'(turn_trig.cos);
    turn_job.b[1]  = CW_BM_B_WIDTH'(turn_trig.sin);
    turn_job.b[2]  = CW_BM_B_WIDTH'(turn_trig.cos);
    turn_job.b[3]  = CW_BM_B_WIDTH'(turn_trig.sin);
  end

  // Turned pulses go back into the record, and the mode starts after the last
  assign turn_write   = result_valid && (result.owner == CW_BM_OWNER_TURN);
  assign turn_index   = TURN_STEP_WIDTH'(result.step);
  assign turn_value.i = saturate_turn(result.total[0]);
  assign turn_value.q = saturate_turn(result.total[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_done_q <= 1'b0;
    end else begin
      turn_done_q <= turn_write && (turn_index == turn_last_q);
    end
  end

  assign prep_done = artm_done || pcmfm_done || soqpsk_done || reserved_done_q;

  // SOQPSK hypotheses, alpha -1, 0, +1, after one job for k = rsh(y1 * 23170, 15)
  always_comb begin
    soqpsk_job       = '0;
    soqpsk_job.owner = CW_BM_OWNER_SOQPSK;
    soqpsk_job.shift = CW_BM_SHIFT_WIDTH'(HALF_SQRT2_SHIFT);
    soqpsk_job.a[0]  = CW_BM_A_WIDTH'(work_q.y[1].i);
    soqpsk_job.a[2]  = CW_BM_A_WIDTH'(work_q.y[1].q);
    soqpsk_job.b[0]  = HALF_SQRT2;
    soqpsk_job.b[2]  = HALF_SQRT2;
  end

  assign soqpsk_done = result_valid && (result.owner == CW_BM_OWNER_SOQPSK);
  assign half_i = $signed(result.total[0][HALF_SQRT2_SHIFT+:CW_HYP_WIDTH]);
  assign half_q = $signed(result.total[3][HALF_SQRT2_SHIFT+:CW_HYP_WIDTH]);

  always_comb begin
    hypotheses[0].i = -CW_HYP_WIDTH'(work_q.y[0].q) + CW_HYP_WIDTH'(half_i) - CW_HYP_WIDTH'(half_q);
    hypotheses[0].q = CW_HYP_WIDTH'(work_q.y[0].i) + CW_HYP_WIDTH'(half_i) + CW_HYP_WIDTH'(half_q);
    hypotheses[1].i = CW_HYP_WIDTH'(work_q.y[0].i) + CW_HYP_WIDTH'(half_i);
    hypotheses[1].q = CW_HYP_WIDTH'(work_q.y[0].q) + CW_HYP_WIDTH'(half_q);
    hypotheses[2].i = CW_HYP_WIDTH'(work_q.y[0].q) + CW_HYP_WIDTH'(half_i) + CW_HYP_WIDTH'(half_q);
    hypotheses[2].q = -CW_HYP_WIDTH'(work_q.y[0].i) + CW_HYP_WIDTH'(half_q) - CW_HYP_WIDTH'(half_i);
  end

  always_comb begin
    soqpsk_write = '0;
    soqpsk_write.entry_write = soqpsk_done ? CW_BM_ENTRIES'({ALPHAS{1'b1}}) : '0;
    soqpsk_write.bias_write = soqpsk_done ? CW_BM_ENTRIES'({ALPHAS{1'b1}}) : '0;
    soqpsk_write.entry[ALPHAS-1:0] = hypotheses;
  end

  // ARTM and PCM/FM preparation
  cw_branch_metric_artm u_artm (
      .clk                  (clk),
      .rst_n                (rst_n),
      .prep_artm_take       (artm_take),
      .prep_artm_adopt      (work_adopt_q),
      .prep_artm_record     (work_q),
      .ctrl_artm_energy_gain(ctrl_chan_pending_cfg.artm_energy_gain),
      .artm_job_valid       (artm_job_valid),
      .artm_job             (artm_job),
      .job_artm_grant       (prep_grant),
      .multiply_result_valid(result_valid),
      .multiply_result      (result),
      .artm_table_write     (artm_write),
      .artm_prep_done       (artm_done),
      .artm_slot_tilt       (artm_tilt)
  );

  cw_branch_metric_pcmfm u_pcmfm (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .prep_pcmfm_take        (pcmfm_take),
      .prep_pcmfm_adopt       (adopt),
      .prep_pcmfm_record      (head),
      .ctrl_pcmfm_feed_forward(ctrl_chan_pending_cfg.pcmfm_feed_forward),
      .ctrl_pcmfm_expected    (ctrl_chan_pending_cfg.pcmfm_expected),
      .ctrl_pcmfm_energy      (ctrl_chan_pending_cfg.pcmfm_energy),
      .ctrl_pcmfm_phase_step  (ctrl_chan_pending_cfg.pcmfm_phase_step),
      .pcmfm_job_valid        (pcmfm_job_valid),
      .pcmfm_job              (pcmfm_job),
      .job_pcmfm_grant        (prep_grant),
      .multiply_result_valid  (result_valid),
      .multiply_result        (result),
      .pcmfm_table_write      (pcmfm_write),
      .pcmfm_prep_done        (pcmfm_done),
      .pcmfm_slot_early_late  (pcmfm_early_late),
      .pcmfm_slot_phase_step  (pcmfm_phase_step)
  );

  // Multipliers, the loop inputs first
  assign prep_grant = !decision_job_valid;

  always_comb begin
    job_valid = decision_job_valid;
    job       = decision_job;
    if (!decision_job_valid && turn_issue_q) begin
      job_valid = 1'b1;
      job       = turn_job;
    end else if (!decision_job_valid) begin
      case (work_mode_q)
        CW_MODE_ARTM: begin
          job_valid = artm_job_valid;
          job       = artm_job;
        end
        CW_MODE_PCMFM: begin
          job_valid = pcmfm_job_valid;
          job       = pcmfm_job;
        end
        default: begin
          job_valid = soqpsk_issue_q;
          job       = soqpsk_job;
        end
      endcase
    end
  end

  cw_branch_metric_multiply u_multiply (
      .clk                  (clk),
      .rst_n                (rst_n),
      .job_multiply_valid   (job_valid),
      .job_multiply_job     (job),
      .multiply_result_valid(result_valid),
      .multiply_result      (result)
  );

  // Slots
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
      if (prep_done) begin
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

  always_comb begin
    case (work_mode_q)
      CW_MODE_ARTM: table_write = artm_write;
      CW_MODE_PCMFM: table_write = pcmfm_write;
      CW_MODE_SOQPSK_MIL, CW_MODE_SOQPSK_TG: table_write = soqpsk_write;
      default: table_write = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (prep_done) begin
      slot_q[fill_slot_q].tag <= work_q.tag;
      slot_q[fill_slot_q].mode <= work_mode_q;
      slot_q[fill_slot_q].fine <= work_fine_q;
      slot_q[fill_slot_q].gear <= work_gear_q;
      slot_q[fill_slot_q].tilt <= artm_tilt;
      slot_q[fill_slot_q].phase_step <= pcmfm_phase_step;
      slot_q[fill_slot_q].turn <= (work_mode_q == CW_MODE_PCMFM) ? turn_phase_q : '0;
      slot_q[fill_slot_q].early_late <=
          (work_mode_q == CW_MODE_PCMFM) ? pcmfm_early_late : work_q.y_el;
    end
    for (int unsigned entry = 0; entry < CW_BM_ENTRIES; entry++) begin
      if (table_write.entry_write[entry]) begin
        slot_q[fill_slot_q].entry[entry] <= table_write.entry[entry];
      end
      if (table_write.bias_write[entry]) begin
        slot_q[fill_slot_q].bias[entry] <= table_write.bias[entry];
      end
      if (table_write.psp_bias_write[entry]) begin
        slot_q[fill_slot_q].psp_bias[entry] <= table_write.psp_bias[entry];
      end
    end
  end

  // Record of the symbol before. The first lookup of a pass that follows straight on comes in the cycle
  // in which the pass before ends, so it reads the ending slot past the copy.
  assign previous_take = acs_bm_decision_valid && (slot_q[acs_bm_decision_slot].mode == CW_MODE_ARTM);

  always_ff @(posedge clk) begin
    if (previous_take) begin
      previous_q <= '{
          entry: slot_q[acs_bm_decision_slot].entry,
          psp_bias: slot_q[acs_bm_decision_slot].psp_bias
      };
    end
  end

  assign previous_view = previous_take ? '{
      entry: slot_q[acs_bm_decision_slot].entry,
      psp_bias: slot_q[acs_bm_decision_slot].psp_bias
  } : previous_q;

  // Lanes. Every lookup of a pass comes after its start and before the next, so the turn is read from
  // the slot of the latest start, which keeps the late lookup slot out of the phase sum of the lanes.
  assign lookup_mode = slot_q[acs_bm_lookup_slot].mode;
  assign lookup_turn = slot_q[!pass_slot_q].turn;

  for (genvar lane = 0; lane < CW_RADIX; lane++) begin : g_lane
    assign lookup_index[lane] = entry_index(lookup_mode, acs_bm_lookup_hypothesis[lane]);
    assign error_index[lane] = {acs_bm_lookup_previous[lane], CW_LANE_WIDTH'(lane)};
    assign error_bias_index[lane] = {
      CW_LANE_WIDTH'(lane), acs_bm_lookup_hypothesis[lane][CW_LANE_WIDTH-1:0]
    };

    cw_branch_metric_lane u_lane (
        .clk                 (clk),
        .rst_n               (rst_n),
        .lookup_lane_valid   (acs_bm_lookup_valid),
        .lookup_lane_mode    (lookup_mode),
        .lookup_lane_fine    (slot_q[acs_bm_lookup_slot].fine),
        .lookup_lane_psp_on  (slot_q[acs_bm_lookup_slot].gear.psp_on),
        .lookup_lane_psp_rate(slot_q[acs_bm_lookup_slot].gear.psp_rate),
        .lookup_lane_entry   (slot_q[acs_bm_lookup_slot].entry[lookup_index[lane]]),
        .lookup_lane_bias    (slot_q[acs_bm_lookup_slot].bias[lookup_index[lane]]),
        .lookup_lane_phase   (acs_bm_lookup_phase[lane]),
        .lookup_lane_turn    (lookup_turn),
        .lookup_lane_fresh   (acs_bm_lookup_fresh),
        .lookup_lane_error_entry(previous_view.entry[error_index[lane]]),
        .lookup_lane_error_bias(previous_view.psp_bias[error_bias_index[lane]]),
        .lookup_lane_error_phase(acs_bm_lookup_full_phase[lane]),
        .lane_acs_branch     (bm_acs_branch[lane]),
        .lane_acs_step       (bm_acs_step[lane])
    );
  end

  // Loop inputs
  cw_branch_metric_decision u_decision (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .acs_bm_decision_valid      (acs_bm_decision_valid),
      .acs_bm_decision_state      (acs_bm_decision_state),
      .acs_bm_decision            (acs_bm_decision),
      .acs_bm_decision_hypothesis (acs_bm_decision_hypothesis),
      .acs_bm_decision_phase      (acs_bm_decision_phase),
      .acs_bm_decision_predecessor(acs_bm_decision_predecessor),
      .acs_bm_decision_previous   (acs_bm_decision_previous),
      .acs_bm_decision_distance   (acs_bm_decision_distance),
      .acs_bm_decision_step       (acs_bm_decision_step),
      .slot_decision_slot         (slot_q[acs_bm_decision_slot]),
      .previous_decision_entry    (previous_q.entry),
      .decision_job_valid         (decision_job_valid),
      .decision_job               (decision_job),
      .multiply_result_valid      (result_valid),
      .multiply_result            (result),
      .bm_loops_valid             (bm_loops_valid),
      .bm_loops_input             (bm_loops_input)
  );

endmodule
