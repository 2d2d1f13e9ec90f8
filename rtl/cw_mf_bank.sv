// Matched-filter bank. Interpolants go into a 40-entry ring, and each on-time interpolant queues its
// symbol tag until the ring holds that symbol's longest window. The symbol is then issued as beats of two
// taps of one pulse, where a cache word and two ring entries feed four multipliers whose products are
// summed, accumulated and rounded into an output entry reserved when the symbol started. The pulse cache is
// loaded from the coefficient RAM as the core leaves reset, and each new epoch's taps are read into a staging
// cache when the epoch starts and copied into the pulse cache once its first symbol reaches the queue head.
module cw_mf_bank
  import cw_pkg::*;
#(
    parameter int unsigned PENDING_WIDTH = 4
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    // Only the mode and the matched-filter fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cw_chan_cfg_t                             ctrl_chan_pending_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                     interp_mf_apply_take,
    input  logic                                     interp_mf_valid,
    input  cw_interpolant_t                          interp_mf_interpolant,
    input  logic            [     PENDING_WIDTH-1:0] interp_mf_pending,
    output logic                                     mf_ingress_room,
    output logic                                     mf_bm_valid,
    input  logic                                     mf_bm_ready,
    output cw_mf_record_t                            mf_bm_record,
    output logic                                     mf_coef_read_request,
    output logic            [CW_COEF_ADDR_WIDTH-1:0] mf_coef_read_address,
    input  logic                                     coef_mf_read_ready,
    input  logic                                     coef_mf_read_valid,
    input  logic            [CW_COEF_DATA_WIDTH-1:0] coef_mf_read_data,
    output logic                                     mf_ctrl_load_busy
);

  localparam int unsigned NUM_FILTERS = CW_NUM_PULSES + 1;
  localparam int unsigned FILTER_WIDTH = $clog2(NUM_FILTERS);
  localparam int unsigned SLOT_WIDTH = $clog2(CW_RING_DEPTH);
  // Interpolant count, modulo twice the ring depth so that a distance within the ring is unambiguous
  localparam int unsigned INDEX_WIDTH = $clog2(CW_RING_DEPTH) + 1;
  localparam int unsigned QUEUE_DEPTH = CW_RING_DEPTH / 4;
  localparam int unsigned QUEUE_POINTER_WIDTH = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_COUNT_WIDTH = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned CACHE_WORDS = CW_CACHE_TAPS / 2;
  localparam int unsigned CACHE_ADDR_WIDTH = $clog2(CACHE_WORDS);
  localparam int unsigned WORD_WIDTH = $clog2(CW_MAX_TAPS / 2);
  localparam int unsigned WORDS_WIDTH = WORD_WIDTH + 1;
  localparam int unsigned SLOT_ADDR_WIDTH = $clog2(CW_COEF_SLOTS);
  localparam int unsigned LOAD_COUNT_WIDTH = CACHE_ADDR_WIDTH + 1;
  localparam int unsigned ARTM_TAPS_MAX = CW_CACHE_TAPS / (2 * NUM_FILTERS);
  localparam int unsigned PRODUCT_WIDTH = CW_SAMPLE_WIDTH + CW_TAP_WIDTH;
  localparam int unsigned PAIR_WIDTH = PRODUCT_WIDTH + 1;
  localparam int unsigned ACCUMULATOR_WIDTH = PRODUCT_WIDTH + $clog2(CW_MAX_TAPS);
  localparam int unsigned SHIFT_WIDTH = 4;
  localparam int unsigned ROOM_WIDTH = SLOT_WIDTH + 2;
  localparam logic signed [ACCUMULATOR_WIDTH-1:0] MF_MAX = ACCUMULATOR_WIDTH'(2 ** (CW_MF_WIDTH - 1) - 1);
  localparam logic signed [ACCUMULATOR_WIDTH-1:0] MF_MIN = ~MF_MAX;
  localparam logic signed [ACCUMULATOR_WIDTH-1:0] ACCUMULATOR_ZERO = '0;
  localparam logic signed [PAIR_WIDTH-1:0] PAIR_ZERO = '0;
  // Samples already released but not taken by the interpolator can still add one basepoint that the
  // interpolator has not booked, two interpolants at most
  localparam int unsigned ROOM_MARGIN = 2 * (CW_INFLIGHT_MAX - 2);

  // Output entries, written and read in turn
  localparam int unsigned OUT_ENTRIES = 2;
  localparam int unsigned OUT_ENTRY_WIDTH = $clog2(OUT_ENTRIES);

  // Filters, and the coefficient slots of the modes with one set. ARTM takes slots 8 to 15.
  localparam logic [FILTER_WIDTH-1:0] FILTER_Y0 = 2'd0;
  localparam logic [FILTER_WIDTH-1:0] FILTER_Y1 = 2'd1;
  localparam logic [FILTER_WIDTH-1:0] FILTER_Y2 = 2'd2;
  localparam logic [FILTER_WIDTH-1:0] FILTER_EL = 2'd3;
  localparam logic [SLOT_ADDR_WIDTH-1:0] SLOT_MIL_Y0 = 4'd0;
  localparam logic [SLOT_ADDR_WIDTH-1:0] SLOT_MIL_EL = 4'd2;
  localparam logic [SLOT_ADDR_WIDTH-1:0] SLOT_TG_Y0 = 4'd3;
  localparam logic [SLOT_ADDR_WIDTH-1:0] SLOT_TG_EL = 4'd5;
  localparam logic [SLOT_ADDR_WIDTH-1:0] SLOT_PCMFM_Y0 = 4'd6;
  localparam logic [SLOT_ADDR_WIDTH-1:0] SLOT_PCMFM_EL = 4'd7;

  typedef struct packed {
    cw_symbol_tag_t         tag;
    logic [INDEX_WIDTH-1:0] index;
    logic [SLOT_WIDTH-1:0]  slot;
  } queue_entry_t;

  typedef struct packed {
    logic                    odd_set;
    logic [FILTER_WIDTH-1:0] filter;
    logic [WORD_WIDTH-1:0]   word;
  } load_position_t;

  typedef struct packed {
    logic                       first;
    logic                       last;
    logic [FILTER_WIDTH-1:0]    filter;
    logic [OUT_ENTRY_WIDTH-1:0] entry;
    logic                       commit;
    logic [SHIFT_WIDTH-1:0]     shift;
  } beat_t;

  typedef struct packed {
    logic [FILTER_WIDTH-1:0]    filter;
    logic [OUT_ENTRY_WIDTH-1:0] entry;
    logic                       commit;
  } result_t;

  typedef enum logic {
    ENGINE_IDLE,
    ENGINE_ISSUE
  } engine_state_e;

  typedef enum logic [1:0] {
    LOAD_IDLE,
    LOAD_ACTIVE,
    LOAD_STAGING
  } load_state_e;

  // Filters each mode uses, and their slots in the coefficient RAM
  function automatic logic filter_used(cw_mode_e mode, logic [FILTER_WIDTH-1:0] filter);
    logic used;
    case (mode)
      CW_MODE_SOQPSK_MIL, CW_MODE_SOQPSK_TG: used = filter != FILTER_Y2;
      CW_MODE_PCMFM: used = filter == FILTER_Y0 || filter == FILTER_EL;
      CW_MODE_ARTM: used = 1'b1;
      default: used = 1'b0;
    endcase
    return used;
  endfunction

  function automatic logic [SLOT_ADDR_WIDTH-1:0] filter_slot(
      cw_mode_e mode, logic [FILTER_WIDTH-1:0] filter, logic odd_set);
    logic [SLOT_ADDR_WIDTH-1:0] slot;
    case (mode)
      CW_MODE_SOQPSK_MIL:
      slot = filter == FILTER_EL ? SLOT_MIL_EL : SLOT_MIL_Y0 + SLOT_ADDR_WIDTH'(filter);
      CW_MODE_SOQPSK_TG:
      slot = filter == FILTER_EL ? SLOT_TG_EL : SLOT_TG_Y0 + SLOT_ADDR_WIDTH'(filter);
      CW_MODE_PCMFM: slot = filter == FILTER_EL ? SLOT_PCMFM_EL : SLOT_PCMFM_Y0;
      default: slot = {1'b1, odd_set, filter};
    endcase
    return slot;
  endfunction

  function automatic logic [SLOT_WIDTH-1:0] ring_add(logic [SLOT_WIDTH-1:0] slot,
                                                     logic [SLOT_WIDTH-1:0] offset);
    logic [SLOT_WIDTH:0] sum;
    sum = {1'b0, slot} + {1'b0, offset};
    return sum >= (SLOT_WIDTH + 1)'(CW_RING_DEPTH) ?
        SLOT_WIDTH'(sum - (SLOT_WIDTH + 1)'(CW_RING_DEPTH)) : SLOT_WIDTH'(sum);
  endfunction

  // Lowest filter in mask, 0 when there is none
  function automatic logic [FILTER_WIDTH-1:0] first_filter(logic [NUM_FILTERS-1:0] mask);
    logic [FILTER_WIDTH-1:0] found;
    found = '0;
    for (int candidate = NUM_FILTERS - 1; candidate >= 0; candidate--) begin
      if (mask[candidate]) begin
        found = FILTER_WIDTH'($unsigned(candidate));
      end
    end
    return found;
  endfunction

  // Lowest filter in mask above filter, flagged in the top bit when there is one
  function automatic logic [FILTER_WIDTH:0] next_filter(logic [NUM_FILTERS-1:0] mask,
                                                        logic [FILTER_WIDTH-1:0] filter);
    logic [FILTER_WIDTH:0] found;
    found = '0;
    for (int candidate = NUM_FILTERS - 1; candidate >= 0; candidate--) begin
      if (mask[candidate] && candidate > int'(filter)) begin
        found = {1'b1, FILTER_WIDTH'($unsigned(candidate))};
      end
    end
    return found;
  endfunction

  // Pending configuration, decoded for the cache and the issue engine
  cw_mode_e pending_mode;
  logic [NUM_FILTERS-1:0] pending_mask;
  logic [CW_TAP_COUNT_WIDTH-1:0] pending_taps[NUM_FILTERS];
  logic [WORDS_WIDTH-1:0] pending_words[NUM_FILTERS];
  logic [CW_TAP_COUNT_WIDTH:0] pending_need;
  logic [LOAD_COUNT_WIDTH-1:0] pending_total;
  logic pending_artm;

  // Active configuration
  logic active_artm_q;
  logic [NUM_FILTERS-1:0] active_mask_q;
  logic [CW_TAP_COUNT_WIDTH-1:0] active_taps_q[NUM_FILTERS];
  logic [WORDS_WIDTH-1:0] active_words_q[NUM_FILTERS];
  logic [CW_TAP_START_WIDTH-1:0] active_start_q[NUM_FILTERS];
  logic [CW_TAP_COUNT_WIDTH:0] active_need_q;
  logic [SHIFT_WIDTH-1:0] active_shift_q;
  logic active_epoch_q;
  logic cache_valid_q;

  // Ring and tag queue
  logic ring_clk;
  cw_sample_t ring_q[CW_RING_DEPTH];
  logic [SLOT_WIDTH-1:0] ring_write_slot_q;
  logic [INDEX_WIDTH-1:0] ring_count_q;
  queue_entry_t queue_q[QUEUE_DEPTH];
  logic [QUEUE_POINTER_WIDTH-1:0] queue_write_q;
  logic [QUEUE_POINTER_WIDTH-1:0] queue_read_q;
  logic [QUEUE_COUNT_WIDTH-1:0] queue_count_q;
  logic queue_push;
  logic queue_pop;
  logic queue_empty;
  queue_entry_t head;

  // Engine
  engine_state_e engine_state_q;
  logic head_new_epoch;
  logic [INDEX_WIDTH-1:0] head_received;
  logic head_due;
  logic record_allowed;
  logic cache_copy;
  logic record_start;
  logic [FILTER_WIDTH-1:0] record_first;
  logic [INDEX_WIDTH-1:0] oldest_index;
  logic [INDEX_WIDTH-1:0] ring_fill;

  // Cache loads
  logic cache_clk;
  logic [CW_COEF_DATA_WIDTH-1:0] cache_q[CACHE_WORDS];
  logic staging_clk;
  logic [CW_COEF_DATA_WIDTH-1:0] staging_q[CACHE_WORDS];
  logic staging_valid_q;
  logic stage_start_q;
  load_state_e load_state_q;
  cw_mode_e load_mode_q;
  logic [LOAD_COUNT_WIDTH-1:0] load_total_q;
  logic load_start_active;
  logic load_start;
  load_position_t load_issue_q;
  load_position_t load_receive_q;
  logic [LOAD_COUNT_WIDTH-1:0] load_issued_q;
  logic [LOAD_COUNT_WIDTH-1:0] load_received_q;
  logic load_read;
  logic load_capture;
  logic load_last_capture;
  logic active_capture;
  logic staging_capture;
  logic [CACHE_ADDR_WIDTH-1:0] load_cache_address;

  // Issue
  logic [INDEX_WIDTH-1:0] issue_index_q;
  logic [SLOT_WIDTH-1:0] issue_base_q;
  logic [SLOT_WIDTH-1:0] issue_slot_q;
  logic issue_odd_set_q;
  logic [FILTER_WIDTH-1:0] issue_filter_q;
  logic [WORD_WIDTH-1:0] issue_word_q;
  logic [OUT_ENTRY_WIDTH-1:0] issue_entry_q;
  logic beat_valid;
  logic beat_lane1;
  logic beat_last;
  logic [FILTER_WIDTH:0] beat_next_filter;
  logic beat_commit;
  logic [SLOT_WIDTH-1:0] beat_slot1;
  logic [CACHE_ADDR_WIDTH-1:0] beat_cache_address;

  // Multiply and accumulate
  logic valid_r_q;
  logic valid_m_q;
  logic valid_p_q;
  logic valid_a_q;
  logic valid_d_q;
  beat_t beat_r_q;
  beat_t beat_m_q;
  beat_t beat_p_q;
  logic lane1_r_q;
  logic lane1_m_q;
  result_t result_a_q;
  result_t result_d_q;
  logic last_a_q;
  logic [SHIFT_WIDTH-1:0] shift_a_q;
  logic [SHIFT_WIDTH-1:0] shift_d_q;
  cw_sample_t sample0_r_q;
  cw_sample_t sample1_r_q;
  logic signed [CW_TAP_WIDTH-1:0] coef0_r_q;
  logic signed [CW_TAP_WIDTH-1:0] coef1_r_q;
  logic signed [PRODUCT_WIDTH-1:0] product_i0_m_q;
  logic signed [PRODUCT_WIDTH-1:0] product_q0_m_q;
  logic signed [PRODUCT_WIDTH-1:0] product_i1_m_q;
  logic signed [PRODUCT_WIDTH-1:0] product_q1_m_q;
  logic signed [PAIR_WIDTH-1:0] pair_i_p_q;
  logic signed [PAIR_WIDTH-1:0] pair_q_p_q;
  logic signed [ACCUMULATOR_WIDTH-1:0] accumulator_i_a_q;
  logic signed [ACCUMULATOR_WIDTH-1:0] accumulator_q_a_q;
  logic signed [ACCUMULATOR_WIDTH-1:0] rounded_i_d_q;
  logic signed [ACCUMULATOR_WIDTH-1:0] rounded_q_d_q;
  logic signed [ACCUMULATOR_WIDTH-1:0] round_constant;
  cw_cplx16_t filter_output;

  // Output buffer
  cw_mf_record_t out_entry_q[OUT_ENTRIES];
  logic [OUT_ENTRIES-1:0] out_reserved_q;
  logic [OUT_ENTRIES-1:0] out_committed_q;
  logic [OUT_ENTRY_WIDTH-1:0] out_write_q;
  logic [OUT_ENTRY_WIDTH-1:0] out_read_q;
  logic out_pop;

  // Pending configuration decode
  // ARTM keeps both parity sets in the 64-word cache, so its pulses stop at 16 taps.

  assign pending_mode = ctrl_chan_pending_cfg.mode;
  assign pending_artm = pending_mode == CW_MODE_ARTM;

  always_comb begin
    logic [CW_TAP_COUNT_WIDTH-1:0] limit;
    logic [  CW_TAP_COUNT_WIDTH:0] window_end;
    logic [  LOAD_COUNT_WIDTH-1:0] words_sum;
    limit = pending_artm ? CW_TAP_COUNT_WIDTH'(ARTM_TAPS_MAX) : CW_TAP_COUNT_WIDTH'(CW_MAX_TAPS);
    pending_need = (CW_TAP_COUNT_WIDTH + 1)'(1);
    words_sum = '0;
    for (int filter = 0; filter < NUM_FILTERS; filter++) begin
      if (!filter_used(pending_mode, FILTER_WIDTH'($unsigned(filter)))) begin
        pending_taps[filter] = '0;
      end else if (ctrl_chan_pending_cfg.tap_count[filter] > limit) begin
        pending_taps[filter] = limit;
      end else begin
        pending_taps[filter] = ctrl_chan_pending_cfg.tap_count[filter];
      end
      pending_mask[filter] = pending_taps[filter] != '0;
      pending_words[filter] = WORDS_WIDTH'((pending_taps[filter] + 1'b1) >> 1);
      window_end = (CW_TAP_COUNT_WIDTH + 1)'(pending_taps[filter]) +
          (CW_TAP_COUNT_WIDTH + 1)'(ctrl_chan_pending_cfg.tap_start[filter]);
      if (pending_mask[filter] && window_end > pending_need) begin
        pending_need = window_end;
      end
      words_sum = words_sum + LOAD_COUNT_WIDTH'(pending_words[filter]);
    end
    pending_total = pending_artm ? words_sum << 1 : words_sum;
  end

  // Ring and tag queue

  cw_clock_gate u_ring_clock_gate (
      .clk_i        (clk),
      .enable_i     (interp_mf_valid),
      .test_enable_i(1'b0),
      .clk_o        (ring_clk)
  );

  always_ff @(posedge ring_clk) begin
    for (int slot = 0; slot < CW_RING_DEPTH; slot++) begin
      if (interp_mf_valid && ring_write_slot_q == SLOT_WIDTH'(slot)) begin
        ring_q[slot] <= interp_mf_interpolant.sample;
      end
    end
  end

  assign queue_push = interp_mf_valid & (interp_mf_interpolant.phase == 2'd0);
  assign queue_pop = record_start;
  assign queue_empty = queue_count_q == '0;
  assign head = queue_q[queue_read_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_write_slot_q <= '0;
      ring_count_q <= '0;
      queue_write_q <= '0;
      queue_read_q <= '0;
      queue_count_q <= '0;
    end else begin
      if (interp_mf_valid) begin
        ring_write_slot_q <= ring_add(ring_write_slot_q, SLOT_WIDTH'(1));
        ring_count_q <= ring_count_q + 1'b1;
      end
      if (queue_push) begin
        queue_write_q <= queue_write_q == QUEUE_POINTER_WIDTH'(QUEUE_DEPTH - 1) ?
            '0 : queue_write_q + 1'b1;
      end
      if (queue_pop) begin
        queue_read_q <= queue_read_q == QUEUE_POINTER_WIDTH'(QUEUE_DEPTH - 1) ?
            '0 : queue_read_q + 1'b1;
      end
      queue_count_q <= queue_count_q + QUEUE_COUNT_WIDTH'(queue_push) -
          QUEUE_COUNT_WIDTH'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue_q[queue_write_q] <= '{
          tag: interp_mf_interpolant.tag,
          index: ring_count_q,
          slot: ring_write_slot_q
      };
    end
  end

  // Credit towards the ingress meter
  // A symbol holds the ring from its on-time interpolant on. When the meter stops for room, at most three
  // interpolants stay booked in the interpolator, so the ring holds 36 past the on-time one, more than
  // the longest window that APPLY takes.

  assign oldest_index = engine_state_q == ENGINE_ISSUE ? issue_index_q :
      !queue_empty ? head.index : ring_count_q;
  assign ring_fill = ring_count_q - oldest_index;
  assign mf_ingress_room = ROOM_WIDTH'(ring_fill) + ROOM_WIDTH'(interp_mf_pending) +
      ROOM_WIDTH'(ROOM_MARGIN) <= ROOM_WIDTH'(CW_RING_DEPTH);

  // Engine control

  assign head_new_epoch = head.tag.epoch != active_epoch_q;
  assign head_received = ring_count_q - head.index;
  assign head_due = head_received >= active_need_q;
  assign record_allowed = !queue_empty && cache_valid_q && !head_new_epoch && head_due &&
      !out_reserved_q[out_write_q];
  assign cache_copy = engine_state_q == ENGINE_IDLE && !queue_empty && head_new_epoch &&
      staging_valid_q;
  assign record_start = record_allowed &&
      (engine_state_q == ENGINE_IDLE || (engine_state_q == ENGINE_ISSUE && beat_commit));
  assign record_first = first_filter(active_mask_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_state_q <= ENGINE_IDLE;
    end else begin
      case (engine_state_q)
        ENGINE_IDLE: begin
          if (record_start && active_mask_q != '0) begin
            engine_state_q <= ENGINE_ISSUE;
          end
        end
        ENGINE_ISSUE: begin
          if (beat_commit && !(record_start && active_mask_q != '0)) begin
            engine_state_q <= ENGINE_IDLE;
          end
        end
        default: engine_state_q <= ENGINE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_epoch_q <= 1'b0;
    end else if (cache_copy) begin
      active_epoch_q <= head.tag.epoch;
    end
  end

  // Active configuration
  // The copy and the load positions read the pending set directly. It holds the start set through the start
  // load, and the set of a new epoch from its staging load until every unit has switched.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_artm_q  <= 1'b0;
      active_mask_q  <= '0;
      active_need_q  <= '0;
      active_shift_q <= '0;
      for (int filter = 0; filter < NUM_FILTERS; filter++) begin
        active_taps_q[filter]  <= '0;
        active_words_q[filter] <= '0;
        active_start_q[filter] <= '0;
      end
    end else if (load_start_active || cache_copy) begin
      active_artm_q  <= pending_artm;
      active_mask_q  <= pending_mask;
      active_need_q  <= pending_need;
      active_shift_q <= ctrl_chan_pending_cfg.mf_shift;
      for (int filter = 0; filter < NUM_FILTERS; filter++) begin
        active_taps_q[filter]  <= pending_taps[filter];
        active_words_q[filter] <= pending_words[filter];
        active_start_q[filter] <= ctrl_chan_pending_cfg.tap_start[filter];
      end
    end
  end

  // Cache loads
  // The start load fills the pulse cache as soon as the core leaves reset, and a staging load starts the
  // cycle after the interpolator takes an APPLY, when the pending set has become the new one. The busy
  // flag covers the take and the start cycles as well, so HOLD never gates the core clock between the
  // take and the last read. It also reads 1 in reset, where the start load is due, so a core released
  // in HOLD gets its clock for that load.

  assign load_start_active = load_state_q == LOAD_IDLE && !cache_valid_q;
  assign load_start = load_start_active || stage_start_q;
  assign load_capture = load_state_q != LOAD_IDLE && coef_mf_read_valid;
  assign load_last_capture = load_capture && load_received_q == load_total_q - 1'b1;
  assign active_capture = load_capture && load_state_q == LOAD_ACTIVE;
  assign staging_capture = load_capture && load_state_q == LOAD_STAGING;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_start_q <= 1'b0;
    end else begin
      stage_start_q <= interp_mf_apply_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_state_q  <= LOAD_IDLE;
      cache_valid_q <= 1'b0;
    end else begin
      case (load_state_q)
        LOAD_IDLE: begin
          if (load_start_active) begin
            load_state_q  <= pending_total == '0 ? LOAD_IDLE : LOAD_ACTIVE;
            cache_valid_q <= pending_total == '0;
          end else if (stage_start_q && pending_total != '0) begin
            load_state_q <= LOAD_STAGING;
          end
        end
        LOAD_ACTIVE: begin
          if (load_last_capture) begin
            load_state_q  <= LOAD_IDLE;
            cache_valid_q <= 1'b1;
          end
        end
        LOAD_STAGING: begin
          if (load_last_capture) begin
            load_state_q <= LOAD_IDLE;
          end
        end
        default: load_state_q <= LOAD_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staging_valid_q <= 1'b0;
    end else if (cache_copy) begin
      staging_valid_q <= 1'b0;
    end else if ((stage_start_q && pending_total == '0) || (staging_capture && load_last_capture)) begin
      staging_valid_q <= 1'b1;
    end
  end

  assign mf_ctrl_load_busy = interp_mf_apply_take || load_start || load_state_q != LOAD_IDLE;
  assign mf_coef_read_request = load_state_q != LOAD_IDLE && load_issued_q != load_total_q;
  assign load_read = mf_coef_read_request & coef_mf_read_ready;
  assign mf_coef_read_address = {
    filter_slot(load_mode_q, load_issue_q.filter, load_issue_q.odd_set), load_issue_q.word
  };
  assign load_cache_address = load_mode_q == CW_MODE_ARTM ?
      {load_receive_q.odd_set, load_receive_q.filter, load_receive_q.word[WORD_WIDTH-2:0]} :
      {load_receive_q.filter, load_receive_q.word};

  function automatic load_position_t next_load_position(load_position_t position,
                                                        logic [NUM_FILTERS-1:0] mask,
                                                        logic [WORDS_WIDTH-1:0] words, logic artm);
    load_position_t next;
    logic [FILTER_WIDTH:0] filter;
    next   = position;
    filter = next_filter(mask, position.filter);
    if (WORDS_WIDTH'(position.word) + 1'b1 != words) begin
      next.word = position.word + 1'b1;
    end else if (filter[FILTER_WIDTH]) begin
      next.filter = filter[FILTER_WIDTH-1:0];
      next.word   = '0;
    end else if (artm && !position.odd_set) begin
      next.odd_set = 1'b1;
      next.filter = first_filter(mask);
      next.word = '0;
    end
    return next;
  endfunction

  // The read request and address leave from flops, never straight from the pending set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_mode_q  <= CW_MODE_SOQPSK_MIL;
      load_total_q <= '0;
    end else if (load_start) begin
      load_mode_q  <= pending_mode;
      load_total_q <= pending_total;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_issued_q   <= '0;
      load_received_q <= '0;
    end else if (load_start) begin
      load_issued_q   <= '0;
      load_received_q <= '0;
    end else begin
      if (load_read) begin
        load_issued_q <= load_issued_q + 1'b1;
      end
      if (load_capture) begin
        load_received_q <= load_received_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_issue_q   <= '0;
      load_receive_q <= '0;
    end else if (load_start) begin
      load_issue_q   <= '{odd_set: 1'b0, filter: first_filter(pending_mask), word: '0};
      load_receive_q <= '{odd_set: 1'b0, filter: first_filter(pending_mask), word: '0};
    end else begin
      if (load_read) begin
        load_issue_q <= next_load_position(load_issue_q, pending_mask,
                                           pending_words[load_issue_q.filter], pending_artm);
      end
      if (load_capture) begin
        load_receive_q <= next_load_position(load_receive_q, pending_mask,
                                             pending_words[load_receive_q.filter], pending_artm);
      end
    end
  end

  cw_clock_gate u_cache_clock_gate (
      .clk_i        (clk),
      .enable_i     (active_capture | cache_copy),
      .test_enable_i(1'b0),
      .clk_o        (cache_clk)
  );

  always_ff @(posedge cache_clk) begin
    for (int word = 0; word < CACHE_WORDS; word++) begin
      if (cache_copy) begin
        cache_q[word] <= staging_q[word];
      end else if (active_capture && load_cache_address == CACHE_ADDR_WIDTH'(word)) begin
        cache_q[word] <= coef_mf_read_data;
      end
    end
  end

  cw_clock_gate u_staging_clock_gate (
      .clk_i        (clk),
      .enable_i     (staging_capture),
      .test_enable_i(1'b0),
      .clk_o        (staging_clk)
  );

  always_ff @(posedge staging_clk) begin
    for (int word = 0; word < CACHE_WORDS; word++) begin
      if (staging_capture && load_cache_address == CACHE_ADDR_WIDTH'(word)) begin
        staging_q[word] <= coef_mf_read_data;
      end
    end
  end

  // Issue

  assign beat_valid = engine_state_q == ENGINE_ISSUE;
  assign beat_lane1 = {1'b0, issue_word_q, 1'b1} < active_taps_q[issue_filter_q];
  assign beat_last = WORDS_WIDTH'(issue_word_q) + 1'b1 == active_words_q[issue_filter_q];
  assign beat_next_filter = next_filter(active_mask_q, issue_filter_q);
  assign beat_commit = beat_valid && beat_last && !beat_next_filter[FILTER_WIDTH];
  assign beat_slot1 = ring_add(issue_slot_q, SLOT_WIDTH'(1));
  assign beat_cache_address = active_artm_q ?
      {issue_odd_set_q, issue_filter_q, issue_word_q[WORD_WIDTH-2:0]} :
      {issue_filter_q, issue_word_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_index_q   <= '0;
      issue_base_q    <= '0;
      issue_slot_q    <= '0;
      issue_odd_set_q <= 1'b0;
      issue_filter_q  <= '0;
      issue_word_q    <= '0;
      issue_entry_q   <= '0;
    end else if (record_start) begin
      issue_index_q <= head.index;
      issue_base_q <= head.slot;
      issue_slot_q <= ring_add(head.slot, SLOT_WIDTH'(active_start_q[record_first]));
      issue_odd_set_q <= active_artm_q & head.tag.parity;
      issue_filter_q <= record_first;
      issue_word_q <= '0;
      issue_entry_q <= out_write_q;
    end else if (beat_valid) begin
      if (!beat_last) begin
        issue_slot_q <= ring_add(issue_slot_q, SLOT_WIDTH'(2));
        issue_word_q <= issue_word_q + 1'b1;
      end else if (beat_next_filter[FILTER_WIDTH]) begin
        issue_slot_q <= ring_add(
            issue_base_q, SLOT_WIDTH'(active_start_q[beat_next_filter[FILTER_WIDTH-1:0]])
        );
        issue_filter_q <= beat_next_filter[FILTER_WIDTH-1:0];
        issue_word_q <= '0;
      end
    end
  end

  // Multiply and accumulate

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r_q <= 1'b0;
      valid_m_q <= 1'b0;
      valid_p_q <= 1'b0;
      valid_a_q <= 1'b0;
      valid_d_q <= 1'b0;
    end else begin
      valid_r_q <= beat_valid;
      valid_m_q <= valid_r_q;
      valid_p_q <= valid_m_q;
      valid_a_q <= valid_p_q;
      valid_d_q <= valid_a_q && last_a_q;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      lane1_r_q <= beat_lane1;
      beat_r_q <= '{
          first: issue_word_q == '0,
          last: beat_last,
          filter: issue_filter_q,
          entry: issue_entry_q,
          commit: beat_commit,
          shift: active_shift_q
      };
      sample0_r_q <= ring_q[issue_slot_q];
      coef0_r_q <= $signed(cache_q[beat_cache_address][CW_TAP_WIDTH-1:0]);
    end
    if (beat_valid && beat_lane1) begin
      sample1_r_q <= ring_q[beat_slot1];
      coef1_r_q   <= $signed(cache_q[beat_cache_address][2*CW_TAP_WIDTH-1:CW_TAP_WIDTH]);
    end

    if (valid_r_q) begin
      beat_m_q <= beat_r_q;
      lane1_m_q <= lane1_r_q;
      product_i0_m_q <= sample0_r_q.i * coef0_r_q;
      product_q0_m_q <= sample0_r_q.q * coef0_r_q;
    end
    if (valid_r_q && lane1_r_q) begin
      product_i1_m_q <= sample1_r_q.i * coef1_r_q;
      product_q1_m_q <= sample1_r_q.q * coef1_r_q;
    end

    if (valid_m_q) begin
      beat_p_q <= beat_m_q;
      pair_i_p_q <= PAIR_WIDTH'(product_i0_m_q) + (lane1_m_q ? PAIR_WIDTH'(product_i1_m_q) : PAIR_ZERO);
      pair_q_p_q <= PAIR_WIDTH'(product_q0_m_q) + (lane1_m_q ? PAIR_WIDTH'(product_q1_m_q) : PAIR_ZERO);
    end

    if (valid_p_q) begin
      result_a_q <= '{filter: beat_p_q.filter, entry: beat_p_q.entry, commit: beat_p_q.commit};
      last_a_q <= beat_p_q.last;
      shift_a_q <= beat_p_q.shift;
      accumulator_i_a_q <= (beat_p_q.first ? ACCUMULATOR_ZERO : accumulator_i_a_q) +
          ACCUMULATOR_WIDTH'(pair_i_p_q);
      accumulator_q_a_q <= (beat_p_q.first ? ACCUMULATOR_ZERO : accumulator_q_a_q) +
          ACCUMULATOR_WIDTH'(pair_q_p_q);
    end

    if (valid_a_q && last_a_q) begin
      result_d_q <= result_a_q;
      shift_d_q <= shift_a_q;
      rounded_i_d_q <= accumulator_i_a_q + round_constant;
      rounded_q_d_q <= accumulator_q_a_q + round_constant;
    end
  end

  assign round_constant = shift_a_q == '0 ? ACCUMULATOR_ZERO : $signed(
      ACCUMULATOR_WIDTH'(1) << (shift_a_q - 1'b1)
  );

  function automatic logic signed [CW_MF_WIDTH-1:0] shift_saturate(
      logic signed [ACCUMULATOR_WIDTH-1:0] value, logic [SHIFT_WIDTH-1:0] shift);
    logic signed [ACCUMULATOR_WIDTH-1:0] shifted;
    logic signed [CW_MF_WIDTH-1:0] result;
    shifted = value >>> shift;
    if (shifted > MF_MAX) begin
      result = CW_MF_WIDTH'(MF_MAX);
    end else if (shifted < MF_MIN) begin
      result = CW_MF_WIDTH'(MF_MIN);
    end else begin
      result = CW_MF_WIDTH'(shifted);
    end
    return result;
  endfunction

  assign filter_output = '{
          q: shift_saturate(rounded_q_d_q, shift_d_q),
          i: shift_saturate(rounded_i_d_q, shift_d_q)
      };

  // Output buffer
  // An entry is reserved with the tag and zero outputs when its symbol starts, so filters that the mode
  // does not use read as 0, and it becomes visible once the last filter is written.

  assign mf_bm_valid = out_committed_q[out_read_q];
  assign mf_bm_record = out_entry_q[out_read_q];
  assign out_pop = mf_bm_valid & mf_bm_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_reserved_q <= '0;
      out_committed_q <= '0;
      out_write_q <= '0;
      out_read_q <= '0;
    end else begin
      if (record_start) begin
        out_write_q <= out_write_q + 1'b1;
      end
      if (out_pop) begin
        out_read_q <= out_read_q + 1'b1;
      end
      for (int entry = 0; entry < OUT_ENTRIES; entry++) begin
        if (out_pop && out_read_q == OUT_ENTRY_WIDTH'(entry)) begin
          out_reserved_q[entry]  <= 1'b0;
          out_committed_q[entry] <= 1'b0;
        end else if (record_start && out_write_q == OUT_ENTRY_WIDTH'(entry)) begin
          out_reserved_q[entry]  <= 1'b1;
          out_committed_q[entry] <= active_mask_q == '0;
        end else if (valid_d_q && result_d_q.commit && result_d_q.entry == OUT_ENTRY_WIDTH'(entry)) begin
          out_committed_q[entry] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < OUT_ENTRIES; entry++) begin
      if (record_start && out_write_q == OUT_ENTRY_WIDTH'(entry)) begin
        out_entry_q[entry] <= '{tag: head.tag, y: '0, y_el: '0};
      end else if (valid_d_q && result_d_q.entry == OUT_ENTRY_WIDTH'(entry)) begin
        case (result_d_q.filter)
          FILTER_Y0: out_entry_q[entry].y[FILTER_Y0] <= filter_output;
          FILTER_Y1: out_entry_q[entry].y[FILTER_Y1] <= filter_output;
          FILTER_Y2: out_entry_q[entry].y[FILTER_Y2] <= filter_output;
          default:   out_entry_q[entry].y_el <= filter_output;
        endcase
      end
    end
  end

endmodule
