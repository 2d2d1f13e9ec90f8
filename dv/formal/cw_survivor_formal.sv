// Formal harness for the hand-out of cw_survivor
module cw_survivor_formal
  import cw_pkg::*;
  import cw_trellis_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Channel set-up, held for the whole run
    input cw_mode_e mode,

    // ACS side
    input logic                       start_valid,
    input logic                       start_flush,
    input logic                       decision_valid,
    input logic [ CW_STATE_WIDTH-1:0] decision_state,
    input logic [  CW_LANE_WIDTH-1:0] decision,
    input logic [CW_MARGIN_WIDTH-1:0] margin,
    input logic                       best_valid,
    input logic [ CW_STATE_WIDTH-1:0] best_state,

    // Sequencer and bit output
    input logic seq_valid,
    input logic surv_ready,

    // Symbol the checks follow, held for the whole run
    input logic [CW_SYMBOL_WIDTH-1:0] chosen
);

  localparam int unsigned StateCount = 4;
  localparam int unsigned FieldWidth = CW_LANE_WIDTH + CW_MARGIN_WIDTH;
  localparam int unsigned BestBase = 32 * FieldWidth;
  localparam int unsigned FlagDepth = 64;
  localparam int unsigned Depth = CW_DEPTH_MIN;
  localparam int unsigned BlockSteps = Depth + CW_BLOCK_LENGTH;
  localparam logic [CW_DEPTH_WIDTH-1:0] TracebackDepth = CW_DEPTH_WIDTH'(Depth);

  typedef logic [CW_SYMBOL_WIDTH-1:0] count_t;
  typedef logic [6:0] word_t;
  typedef logic [CW_SYMBOL_WIDTH-4:0] word_count_t;
  typedef logic [CW_SURV_WIDTH-1:0] surv_word_t;

  // Hand-out order as the bit output sees it: blocks newest first, each block ending at the oldest
  // symbol not yet handed out
  typedef struct packed {
    count_t            base;
    logic              in_block;
    count_t            top;
    cw_traced_symbol_t newer;
  } order_t;

  // Design under test
  cw_chan_cfg_t      pending_cfg;
  cw_symbol_tag_t    start_tag;
  logic              start_ready;
  logic              seq_locked;
  logic              surv_valid;
  cw_traced_symbol_t surv_symbol;
  logic              surv_block_last;

  always_comb begin
    pending_cfg                 = '0;
    pending_cfg.mode            = mode;
    pending_cfg.traceback_depth = TracebackDepth;
  end

  cw_survivor u_survivor (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_chan_pending_cfg  (pending_cfg),
      .acs_surv_start_valid   (start_valid),
      .acs_surv_start_tag     (start_tag),
      .surv_acs_start_ready   (start_ready),
      .acs_surv_decision_valid(decision_valid),
      .acs_surv_decision_state(decision_state),
      .acs_surv_decision      (decision),
      .acs_surv_margin        (margin),
      .acs_surv_best_valid    (best_valid),
      .acs_surv_best_state    (best_state),
      .seq_surv_valid         (seq_valid),
      .seq_surv_locked        (seq_locked),
      .surv_bitout_valid      (surv_valid),
      .surv_bitout_ready      (surv_ready),
      .surv_bitout_symbol     (surv_symbol),
      .surv_bitout_block_last (surv_block_last)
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

  // ACS and sequencer model. Symbols are numbered from reset and a trellis starts with the first
  // symbol and at every flush. Only the followed symbol must write the decisions of all four states
  // before its best state, and any other symbol may skip or repeat states.
  count_t         symbols_q;
  count_t         decided_q;
  count_t         flags_q;
  logic     [3:0] written_q;
  logic     [3:0] written;
  logic           start;
  logic           trellis_start;
  logic           any_start_q;
  count_t         trellis_base_q;
  logic           trellis_parity_q;
  logic           start_flush_prev_q;
  logic           start_waiting_q;
  cw_mode_e       mode_prev_q;
  count_t         chosen_prev_q;

  assign start = start_valid && start_ready;
  assign trellis_start = start_flush || !any_start_q;
  assign seq_locked = flags_q == chosen;
  assign written = written_q | (decision_valid ? 4'(1 << decision_state[1:0]) : 4'b0000);

  always_comb begin
    start_tag       = '0;
    start_tag.count = symbols_q;
    start_tag.flush = start_flush;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbols_q          <= '0;
      decided_q          <= '0;
      flags_q            <= '0;
      written_q          <= '0;
      any_start_q        <= 1'b0;
      trellis_base_q     <= '0;
      trellis_parity_q   <= 1'b0;
      start_waiting_q    <= 1'b0;
      start_flush_prev_q <= 1'b0;
    end else begin
      if (start) begin
        symbols_q   <= symbols_q + 1'b1;
        any_start_q <= 1'b1;
        if (trellis_start) begin
          trellis_base_q   <= symbols_q;
          trellis_parity_q <= !trellis_parity_q;
        end
      end
      if (best_valid) begin
        decided_q <= decided_q + 1'b1;
        written_q <= '0;
      end else begin
        written_q <= written;
      end
      if (seq_valid) begin
        flags_q <= flags_q + 1'b1;
      end
      start_waiting_q    <= start_valid && !start_ready;
      start_flush_prev_q <= start_flush;
    end
  end

  always_ff @(posedge clk) begin
    mode_prev_q   <= mode;
    chosen_prev_q <= chosen;
  end

  // The followed symbol is the first one numbered chosen, until the count comes round to chosen
  // again 65,536 symbols later
  logic                               chosen_started_q;
  logic                               chosen_retired_q;
  logic                               chosen_decided_q;
  logic                               chosen_stored_q;
  logic                               chosen_pushed_q;
  logic                               chosen_handed_q;
  logic                               chosen_first_q;
  count_t                             chosen_base_q;
  logic                               chosen_parity_q;
  logic   [           FieldWidth-1:0] chosen_field_q   [StateCount];
  logic   [StateCount*FieldWidth-1:0] chosen_fields;
  logic                               following;

  assign following = chosen_started_q && !chosen_retired_q;
  assign chosen_fields = {
    chosen_field_q[3], chosen_field_q[2], chosen_field_q[1], chosen_field_q[0]
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chosen_started_q <= 1'b0;
      chosen_retired_q <= 1'b0;
      chosen_decided_q <= 1'b0;
      chosen_stored_q  <= 1'b0;
      chosen_pushed_q  <= 1'b0;
      chosen_handed_q  <= 1'b0;
      chosen_first_q   <= 1'b0;
      chosen_base_q    <= '0;
      chosen_parity_q  <= 1'b0;
    end else begin
      if (start && symbols_q == chosen) begin
        if (chosen_started_q) begin
          chosen_retired_q <= 1'b1;
        end else begin
          chosen_started_q <= 1'b1;
          chosen_first_q   <= trellis_start;
          chosen_base_q    <= trellis_start ? symbols_q : trellis_base_q;
          chosen_parity_q  <= trellis_parity_q ^ trellis_start;
        end
      end
      if (following && best_valid && decided_q == chosen) begin
        chosen_decided_q <= 1'b1;
      end
      if (chosen_decided_q && u_survivor.write_pending_q) begin
        chosen_stored_q <= 1'b1;
      end
      if (following && u_survivor.fifo_push && u_survivor.tb_count_q == chosen) begin
        chosen_pushed_q <= 1'b1;
      end
      if (following && surv_valid && surv_ready && surv_symbol.count == chosen) begin
        chosen_handed_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (following && !chosen_decided_q && decision_valid && decided_q == chosen) begin
      chosen_field_q[decision_state[1:0]] <= {margin, decision};
    end
  end

  always_comb begin
    if (started) begin
      assume (mode == mode_prev_q);
      assume (chosen == chosen_prev_q);
    end
    assume (mode inside {CW_MODE_SOQPSK_MIL, CW_MODE_SOQPSK_TG, CW_MODE_PCMFM});
    if (start_waiting_q) begin
      assume (start_valid && start_flush == start_flush_prev_q);
    end
    if (decision_valid || best_valid) begin
      assume (decided_q != symbols_q);
    end
    if (decision_valid) begin
      assume (decision_state < CW_STATE_WIDTH'(StateCount));
      assume (!decision[1]);
    end
    if (best_valid && decided_q == chosen) begin
      assume (written == 4'b1111);
    end
    assume (best_state < CW_STATE_WIDTH'(StateCount));
    if (seq_valid) begin
      assume (flags_q != symbols_q);
    end

    // The one stored RAM word is the one that holds the followed symbol
    if (chosen_decided_q && !chosen_stored_q && u_survivor.write_pending_q) begin
      assume (u_survivor.u_ram.tracked_address_q == u_survivor.write_address_q);
    end
  end

  // Hand-out order
  function automatic logic order_fits(order_t order, cw_traced_symbol_t symbol, logic last,
                                      count_t decided);
    logic fits;
    if (order.in_block) begin
      fits = (symbol.count == order.newer.count - 1'b1) &&
          (symbol.state ==
           predecessor(order.newer.mode, 1'b0, order.newer.state, order.newer.decision));
    end else begin
      fits = ((symbol.count - order.base) < (decided - order.base))
          && ((symbol.count - order.base) < count_t'(63));
    end
    return fits && (last == (symbol.count == order.base));
  endfunction

  function automatic order_t order_after(order_t order, cw_traced_symbol_t symbol, logic last);
    order_t after;
    after          = order;
    after.newer    = symbol;
    after.in_block = !last;
    if (!order.in_block) begin
      after.top = symbol.count;
    end
    if (last) begin
      after.base = after.top + 1'b1;
    end
    return after;
  endfunction

  order_t order_q;
  logic   transfer;
  logic   stalled_q;

  assign transfer = surv_valid && surv_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q   <= '0;
      stalled_q <= 1'b0;
    end else begin
      if (transfer) begin
        order_q <= order_after(order_q, surv_symbol, surv_block_last);
      end
      stalled_q <= surv_valid && !surv_ready;
    end
  end

  always_comb begin
    if (started && rst_n) begin
      // Blocks come newest first, each ends at the oldest symbol not yet handed out and starts at
      // most 62 symbols above it
      if (transfer) begin
        if (order_q.in_block) begin
          CountsDescendInBlock : assert (surv_symbol.count == order_q.newer.count - 1'b1);
          BlockFollowsPath :
          assert (surv_symbol.state == predecessor(
              order_q.newer.mode, 1'b0, order_q.newer.state, order_q.newer.decision
          ));
        end else begin
          BlockStartsNearOldest : assert ((surv_symbol.count - order_q.base) < count_t'(63));
        end
        BlockEndsAtOldest : assert (surv_block_last == (surv_symbol.count == order_q.base));
        HandedMode : assert (surv_symbol.mode == mode);
      end

      // The followed symbol is handed out once, with a field of its own, its own locked flag and
      // its trellis start, and no other symbol carries its locked flag
      if (transfer && following && surv_symbol.count == chosen) begin
        HandedOnce : assert (!chosen_handed_q);
        HandedOwnField :
        assert (surv_symbol.state < CW_STATE_WIDTH'(StateCount)
        && {surv_symbol.margin, surv_symbol.decision} == chosen_field_q[surv_symbol.state[1:0]]);
        HandedLocked : assert (surv_symbol.locked);
        HandedTrellisFirst : assert (surv_symbol.trellis_first == chosen_first_q);
      end
      if (transfer && surv_symbol.count != chosen) begin
        OtherNotLocked : assert (!surv_symbol.locked);
      end

      // Reachability
      HandedByFinalTraceback :
      cover (transfer && following && surv_symbol.count == chosen && u_survivor.tb_final_q);
      HandedWhileStalled :
      cover (transfer && following && surv_symbol.count == chosen && stalled_q);
    end
  end

  // Invariants that make the induction close. The trellis the traceback works on is the closed one
  // while there is one. oldest is the oldest symbol not yet released, and the window from oldest
  // to the newest started symbol holds at most 64 symbols.
  logic         open;
  logic         closing;
  count_t       next;
  count_t       done;
  count_t       release_count;
  count_t       base_count;
  word_t        base_word;
  count_t       closed_done;
  count_t       closed_release;
  count_t       closed_base_count;
  word_t        closed_base_word;
  count_t       trace_base;
  count_t       trace_release;
  count_t       trace_done;
  count_t       oldest;
  count_t       flag_count;
  logic         tb_active;
  logic         tb_final;
  logic         tb_block;
  count_t       tb_symbol;
  count_t       tb_count;
  logic   [5:0] tb_steps;
  logic         handing;
  count_t       block_top;
  word_t        closed_words;

  assign open = u_survivor.open_q;
  assign closing = u_survivor.closing_q;
  assign next = u_survivor.next_q;
  assign done = u_survivor.done_q;
  assign release_count = u_survivor.release_q;
  assign base_count = u_survivor.base_count_q;
  assign base_word = u_survivor.base_word_q;
  assign closed_done = u_survivor.closed_done_q;
  assign closed_release = u_survivor.closed_release_q;
  assign closed_base_count = u_survivor.closed_base_count_q;
  assign closed_base_word = u_survivor.closed_base_word_q;
  assign trace_base = closing ? closed_base_count : base_count;
  assign trace_release = closing ? closed_release : release_count;
  assign trace_done = closing ? closed_done : done;
  assign oldest = (closing || open) ? trace_base + trace_release : symbols_q;
  assign flag_count = u_survivor.flag_count_q;
  assign tb_active = u_survivor.tb_active_q;
  assign tb_final = u_survivor.tb_final_q;
  assign tb_block = tb_active && !tb_final;
  assign tb_symbol = u_survivor.tb_symbol_q;
  assign tb_count = u_survivor.tb_count_q;
  assign tb_steps = u_survivor.tb_steps_q;
  assign block_top = tb_final ? closed_base_count + closed_done - 1'b1
      : trace_base + trace_release + count_t'(CW_BLOCK_LENGTH - 1);
  assign closed_words = word_t'(closed_done >> 3) + word_t'(closed_done[2:0] != 3'd0);

  // The traceback has handed out part of its block
  assign handing = tb_active && (tb_final ? (tb_symbol != closed_done - 1'b1)
      : (tb_steps < 6'(CW_BLOCK_LENGTH)));

  // Output queue in hand-out order
  logic              [1:0] fifo_count;
  cw_traced_symbol_t       entry_symbol [2];
  logic                    entry_last   [2];
  order_t                  order_entry  [3];
  order_t                  order_queued;

  assign fifo_count = u_survivor.fifo_count_q;

  always_comb begin
    entry_symbol[0] = u_survivor.fifo_q[u_survivor.fifo_read_q].symbol;
    entry_last[0]   = u_survivor.fifo_q[u_survivor.fifo_read_q].block_last;
    entry_symbol[1] = u_survivor.fifo_q[!u_survivor.fifo_read_q].symbol;
    entry_last[1]   = u_survivor.fifo_q[!u_survivor.fifo_read_q].block_last;
    order_entry[0]  = order_q;
    order_entry[1]  = order_after(order_entry[0], entry_symbol[0], entry_last[0]);
    order_entry[2]  = order_after(order_entry[1], entry_symbol[1], entry_last[1]);
    case (fifo_count)
      2'd0: order_queued = order_entry[0];
      2'd1: order_queued = order_entry[1];
      default: order_queued = order_entry[2];
    endcase
  end

  // The followed symbol in its trellis and word
  logic              chosen_closed;
  logic              chosen_traced;
  count_t            chosen_offset;
  word_count_t       chosen_word;
  logic        [2:0] chosen_slot;
  word_t             chosen_base_word;
  logic              chosen_waiting;
  logic              chosen_ahead;
  logic              chosen_visited;

  assign chosen_closed = closing && (!open || (chosen_parity_q != trellis_parity_q));
  assign chosen_traced = chosen_closed == closing;
  assign chosen_offset = chosen - chosen_base_q;
  assign chosen_word = chosen_offset[CW_SYMBOL_WIDTH-1:3];
  assign chosen_slot = chosen_offset[2:0];
  assign chosen_base_word = chosen_closed ? closed_base_word : base_word;

  // Still to be pushed: in the window and not among the pushed newer part of the block
  assign chosen_waiting = ((chosen - oldest) < (symbols_q - oldest))
      && !(handing && ((chosen - tb_count - 1'b1) < (block_top - tb_count)));

  // Still to be stepped by the running traceback
  assign chosen_ahead = tb_active && chosen_traced
      && ((chosen_offset - trace_release) <= (tb_symbol - trace_release));
  assign chosen_visited = chosen_ahead && chosen_offset == tb_symbol;

  function automatic logic [FieldWidth-1:0] field_of(surv_word_t word, logic [2:0] slot,
                                                     logic [1:0] state);
    return word[{slot, state}*FieldWidth+:FieldWidth];
  endfunction

  function automatic logic holds_chosen(surv_word_t word, logic [2:0] slot,
                                        logic [StateCount*FieldWidth-1:0] fields);
    logic holds;
    holds = word[BestBase+slot*4+2+:2] == 2'b00;
    for (int state = 0; state < StateCount; state++) begin
      holds = holds && (field_of(word, slot, 2'(state)) == fields[state*FieldWidth+:FieldWidth]);
    end
    return holds;
  endfunction

  always_comb begin
    if (started && rst_n) begin
      // Model and set-up
      ModelFlags : assert (flag_count == flags_q);
      ModelConfigured : assert (u_survivor.configured_q == any_start_q && !u_survivor.epoch_q);
      ModelMode : assert (u_survivor.mode_q == (any_start_q ? mode : CW_MODE_SOQPSK_MIL));
      ModelDepth : assert (u_survivor.depth_q == 3'd2);
      ModelBase : assert (trellis_base_q == base_count);
      if (decided_q == symbols_q) begin
        ModelWritten : assert (written_q == '0);
      end

      // Open trellis
      if (open) begin
        OpenCounts :
        assert (next != release_count && (next - release_count) <= count_t'(FlagDepth)
        && (done - release_count) <= (next - release_count) && release_count[2:0] == 3'd0);
        OpenModel :
        assert (any_start_q && symbols_q == base_count + next && decided_q == base_count + done);
        if (u_survivor.origin_q) begin
          OpenOrigin : assert (release_count == '0);
        end else begin
          OpenReleased : assert ((done - release_count) >= count_t'(Depth));
        end
      end else begin
        OpenIdle :
        assert (next == '0 && done == '0 && release_count == '0 && !u_survivor.origin_q
        && decided_q == symbols_q);
        if (any_start_q) begin
          FlushWaits : assert (start_waiting_q && start_flush_prev_q);
        end
      end

      // Closed trellis
      if (closing) begin
        ClosedCounts :
        assert (closed_done != closed_release && (closed_done - closed_release) <= count_t'(FlagDepth)
        && closed_release[2:0] == 3'd0 && u_survivor.closed_depth_q == 3'd2
        && u_survivor.closed_mode_q == mode && any_start_q);
        ClosedNext :
        assert (base_count == closed_base_count + (open ? closed_done : count_t'(0))
        && base_word == closed_base_word + closed_words
        && symbols_q == closed_base_count + closed_done + next && release_count == '0
        && u_survivor.origin_q == open);
        if (u_survivor.closed_origin_q) begin
          ClosedOrigin : assert (closed_release == '0);
        end else begin
          ClosedReleased : assert ((closed_done - closed_release) >= count_t'(Depth));
        end
      end

      // Window, flags and decisions
      Window :
      assert ((symbols_q - oldest) <= count_t'(FlagDepth)
      && (decided_q - oldest) <= (symbols_q - oldest)
      && (flag_count - oldest) <= (symbols_q - oldest));

      OrderBehind :
      assert ((oldest - order_q.base) <= (symbols_q - order_q.base)
      && (symbols_q - order_q.base) <= count_t'(128));

      // Traceback
      if (tb_block) begin
        BlockPosition :
        assert (tb_steps != '0 && tb_steps <= 6'(BlockSteps)
        && tb_symbol == trace_release + count_t'(tb_steps) - 1'b1
        && tb_count == trace_base + tb_symbol && (trace_done - trace_release) >= count_t'(BlockSteps)
        && (closing || open));
        if (u_survivor.tb_first_q) begin
          BlockFirst : assert (tb_steps == 6'(BlockSteps));
        end
      end
      if (tb_active && tb_final) begin
        FinalPosition :
        assert (closing && tb_steps != '0
        && (closed_done - closed_release) < count_t'(BlockSteps)
        && count_t'(tb_steps) <= closed_done - closed_release
        && tb_symbol == closed_release + count_t'(tb_steps) - 1'b1
        && tb_count == closed_base_count + tb_symbol);
        if (u_survivor.tb_first_q) begin
          FinalFirst : assert (tb_symbol == closed_done - 1'b1);
        end
      end
      if (!tb_active) begin
        IdleNoRead : assert (!u_survivor.tb_read_pending_q);
      end else begin
        if (u_survivor.tb_read_pending_q) begin
          ReadNumber :
          assert (word_count_t'(u_survivor.tb_read_number_q) == word_count_t'(u_survivor.step_word)
          && !(u_survivor.tb_word_valid_q && u_survivor.tb_word_number_q == u_survivor.step_word));
        end
        if (u_survivor.tb_word_valid_q) begin
          WordNumber :
          assert (word_count_t'(u_survivor.tb_word_number_q) == word_count_t'(u_survivor.step_word)
          || word_count_t'(u_survivor.tb_word_number_q) == word_count_t'(u_survivor.step_word) + 1'b1);
        end
      end
      StateShape : assert (u_survivor.tb_state_q < CW_STATE_WIDTH'(StateCount));
      if (handing) begin
        HandingFlags : assert ((flag_count - oldest) > (block_top - oldest));
      end

      // Word writes
      if (u_survivor.write_pending_q) begin
        WriteWord :
        assert ((open && done[2:0] == 3'd0 && (done - release_count) >= count_t'(CW_BLOCK_LENGTH)
        && u_survivor.write_address_q == 6'(base_word + word_t'(done >> 3) - 1'b1))
        || (!open && closing && closed_done[2:0] != 3'd0
        && u_survivor.write_address_q == 6'(closed_base_word + word_t'(closed_done >> 3))));
      end

      // Output queue
      QueueCount :
      assert (fifo_count <= 2'd2
      && u_survivor.fifo_write_q == (u_survivor.fifo_read_q ^ (fifo_count == 2'd1)));
      QueueNext : assert (order_queued.base == oldest && order_queued.in_block == handing);
      if (handing) begin
        QueueNewer :
        assert (order_queued.newer.count == tb_count + 1'b1 && order_queued.top == block_top
        && order_queued.newer.mode == mode && !u_survivor.tb_first_q
        && u_survivor.tb_state_q == predecessor(
            mode, 1'b0, order_queued.newer.state, order_queued.newer.decision
        ));
      end
      if (order_q.in_block) begin
        OrderBlock :
        assert (order_q.newer.mode == mode && (order_q.top - order_q.base) < count_t'(63)
        && (order_q.newer.count - order_q.base - 1'b1) < (order_q.top - order_q.base));
      end
      // The followed symbol
      if (!chosen_started_q) begin
        ChosenAhead :
        assert (!chosen_retired_q && !chosen_decided_q && !chosen_stored_q && !chosen_pushed_q
        && !chosen_handed_q
        && symbols_q <= chosen && (!any_start_q || trellis_base_q < symbols_q)
        && (chosen - oldest) >= (symbols_q - oldest)
        && (chosen - order_q.base) >= (symbols_q - order_q.base));
      end
      if (following) begin
        if (chosen_handed_q) begin
          ChosenHandedPushed : assert (chosen_pushed_q);
        end
        if (chosen_pushed_q) begin
          ChosenPushedOnce : assert (!chosen_waiting && chosen_stored_q);
        end else begin
          ChosenWaiting : assert (chosen_waiting && (chosen_closed || open));
          ChosenTrellis :
          assert (chosen_base_q == (chosen_closed ? closed_base_count : base_count)
          && chosen_first_q == (chosen_offset == '0));
          ChosenDecided : assert (chosen_decided_q == ((chosen - oldest) < (decided_q - oldest)));
          if (chosen_closed) begin
            ChosenInClosed :
            assert ((chosen_offset - closed_release) < (closed_done - closed_release)
            && chosen_parity_q == (trellis_parity_q ^ open));
            if (chosen_first_q) begin
              ChosenClosedOrigin : assert (u_survivor.closed_origin_q);
            end
          end else begin
            ChosenInOpen :
            assert ((chosen_offset - release_count) < (next - release_count)
            && chosen_parity_q == trellis_parity_q);
            if (chosen_first_q) begin
              ChosenOpenOrigin : assert (u_survivor.origin_q);
            end
          end

          // Decisions in the staging word, then the one RAM word
          if (chosen_decided_q && !chosen_stored_q) begin
            ChosenStaged : assert (holds_chosen(u_survivor.staging_q, chosen_slot, chosen_fields));
            if (chosen_closed) begin
              ChosenClosedWrite :
              assert (u_survivor.write_pending_q && !open
              && closed_done[CW_SYMBOL_WIDTH-1:3] == chosen_word);
            end else begin
              ChosenOpenWrite :
              assert (done[CW_SYMBOL_WIDTH-1:3] == chosen_word
              || (u_survivor.write_pending_q && done[2:0] == 3'd0
              && done[CW_SYMBOL_WIDTH-1:3] == chosen_word + 1'b1));
            end
          end
          if (chosen_stored_q) begin
            ChosenStored :
            assert (chosen_decided_q
            && u_survivor.u_ram.tracked_address_q == 6'(chosen_base_word + word_t'(chosen_word)));
            ChosenStoredWord :
            assert (holds_chosen(u_survivor.u_ram.tracked_word_q, chosen_slot, chosen_fields));
            if (chosen_closed) begin
              if (closed_done[CW_SYMBOL_WIDTH-1:3] == chosen_word) begin
                ChosenClosedWritten : assert (!(u_survivor.write_pending_q && !open));
              end
            end else begin
              ChosenOpenWritten :
              assert (done[CW_SYMBOL_WIDTH-1:3] != chosen_word
              && !(u_survivor.write_pending_q
              && done[CW_SYMBOL_WIDTH-1:3] == chosen_word + 1'b1));
            end
          end

          // The copies the traceback reads
          if (chosen_ahead) begin
            if (u_survivor.tb_read_pending_q && word_count_t'(u_survivor.tb_read_number_q) == chosen_word) begin
              ChosenRead : assert (chosen_stored_q);
              ChosenReadWord :
              assert (holds_chosen(u_survivor.u_ram.read_data, chosen_slot, chosen_fields));
            end
            if (u_survivor.tb_word_valid_q && word_count_t'(u_survivor.tb_word_number_q) == chosen_word) begin
              ChosenFetched :
              assert (holds_chosen(u_survivor.tb_word_q, chosen_slot, chosen_fields));
            end
          end
        end
      end
    end
  end

  // Entries of the output queue
  for (genvar index = 0; index < 2; index++) begin : g_queue
    always_comb begin
      if (started && rst_n && 2'(index) < fifo_count) begin
        QueueOrder :
        assert (order_fits(order_entry[index], entry_symbol[index], entry_last[index], decided_q));
        QueueMode : assert (entry_symbol[index].mode == mode);
        QueueLocked : assert (entry_symbol[index].locked == (entry_symbol[index].count == chosen));
        if (following && entry_symbol[index].count == chosen) begin
          QueueChosen :
          assert (chosen_pushed_q && !chosen_handed_q
          && entry_symbol[index].trellis_first == chosen_first_q);
          QueueChosenWord :
          assert (entry_symbol[index].state < CW_STATE_WIDTH'(StateCount)
          && {entry_symbol[index].margin, entry_symbol[index].decision}
              == chosen_field_q[entry_symbol[index].state[1:0]]);
        end
      end
    end
  end

  // Decisions of the followed symbol so far
  for (genvar state = 0; state < StateCount; state++) begin : g_deciding
    always_comb begin
      if (started && rst_n && following && !chosen_pushed_q && !chosen_decided_q
          && decided_q == chosen && written_q[state]) begin
        ChosenDeciding :
        assert (field_of(u_survivor.staging_q, chosen_slot, 2'(state)) == chosen_field_q[state]);
      end
    end
  end

  // Locked flags by count. The slot of a flag holds the last count written there, and every count
  // from oldest up is still held.
  for (genvar slot = 0; slot < FlagDepth; slot++) begin : g_flag
    logic   [5:0] age;
    count_t       held;

    assign age  = 6'(flag_count - 1'b1 - count_t'(slot));
    assign held = flag_count - 1'b1 - count_t'(age);

    always_comb begin
      if (started && rst_n && count_t'(age) < (flag_count - oldest)) begin
        FlagHeld : assert (u_survivor.flag_q[slot] == (held == chosen));
      end
    end
  end

endmodule
