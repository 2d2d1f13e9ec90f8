// Formal harness for the path from the survivor memory to the output port
module cw_output_path_formal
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

    // Sequencer and output port
    input logic seq_valid,
    input logic m_axis_tready,

    // Symbol the checks follow, held for the whole run
    input logic [CW_SYMBOL_WIDTH-1:0] chosen
);

  localparam int unsigned CountWidth = CW_SYMBOL_WIDTH;
  localparam int unsigned StateCount = 4;
  localparam int unsigned FieldWidth = CW_LANE_WIDTH + CW_MARGIN_WIDTH;
  localparam logic [CW_DEPTH_WIDTH-1:0] TracebackDepth = CW_DEPTH_WIDTH'(CW_DEPTH_MIN);

  typedef logic [CountWidth-1:0] count_t;

  // Design under test
  cw_chan_cfg_t                               pending_cfg;
  cw_symbol_tag_t                             start_tag;
  logic                                       start_ready;
  logic                                       seq_locked;
  logic                                       surv_valid;
  logic                                       surv_ready;
  cw_traced_symbol_t                          surv_symbol;
  logic                                       surv_block_last;
  logic                                       write_valid;
  cw_out_entry_t                              write_entry;
  logic              [CW_COUNTER32_WIDTH-1:0] drop_count;
  logic                                       overflow;
  logic                                       m_axis_tvalid;
  logic              [                   7:0] m_axis_tdata;
  logic              [                   1:0] m_axis_tuser;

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

  cw_bit_out u_bit_out (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .surv_bitout_valid     (surv_valid),
      .surv_bitout_ready     (surv_ready),
      .surv_bitout_symbol    (surv_symbol),
      .surv_bitout_block_last(surv_block_last),
      .bitout_outbuf_valid   (write_valid),
      .bitout_outbuf_entry   (write_entry)
  );

  cw_out_buffer u_out_buffer (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .chan_reset            (1'b0),
      .bitout_outbuf_valid   (write_valid),
      .bitout_outbuf_entry   (write_entry),
      .ctrl_outbuf_drop_clear(1'b0),
      .outbuf_ctrl_drop_count(drop_count),
      .outbuf_ctrl_overflow  (overflow),
      .m_axis_tvalid         (m_axis_tvalid),
      .m_axis_tready         (m_axis_tready),
      .m_axis_tdata          (m_axis_tdata),
      .m_axis_tuser          (m_axis_tuser)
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

  // ACS model. Symbols are numbered from reset. Only the followed symbol must write the decisions of
  // all four states before its best state. Any other symbol may skip or repeat states, which leaves
  // old fields in the staging word. Those are free data like any decision, and skipping them lets a
  // block traceback start after about 30 cycles instead of 100.
  count_t         symbols_q;
  count_t         decided_q;
  count_t         flags_q;
  logic     [3:0] written_q;
  logic     [3:0] written;
  logic           start;
  logic           start_flush_prev_q;
  logic           start_waiting_q;
  cw_mode_e       mode_prev_q;
  count_t         chosen_prev_q;
  logic           chosen_decided_q;
  logic           chosen_stored_q;

  assign start = start_valid && start_ready;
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
      start_waiting_q    <= 1'b0;
      start_flush_prev_q <= 1'b0;
      chosen_decided_q   <= 1'b0;
      chosen_stored_q    <= 1'b0;
    end else begin
      if (start) begin
        symbols_q <= symbols_q + 1'b1;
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
      if (best_valid && decided_q == chosen) begin
        chosen_decided_q <= 1'b1;
      end
      if (chosen_decided_q && u_survivor.write_pending_q) begin
        chosen_stored_q <= 1'b1;
      end
      start_waiting_q    <= start_valid && !start_ready;
      start_flush_prev_q <= start_flush;
    end
  end

  always_ff @(posedge clk) begin
    mode_prev_q   <= mode;
    chosen_prev_q <= chosen;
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

  // The followed symbol: its decisions, and whether it opens a trellis
  logic [FieldWidth-1:0] chosen_field_q [StateCount];
  logic                  chosen_first_q;

  always_ff @(posedge clk) begin
    if (decision_valid && decided_q == chosen) begin
      chosen_field_q[decision_state[1:0]] <= {margin, decision};
    end
    if (start && symbols_q == chosen) begin
      chosen_first_q <= start_flush || symbols_q == '0;
    end
  end

  // Independent bit mapping of the 4-state modes
  function automatic cw_out_entry_t expected_entry(cw_traced_symbol_t symbol);
    cw_out_entry_t entry;
    entry.locked        = symbol.locked;
    entry.discontinuity = symbol.trellis_first;
    entry.reliability   = symbol.margin;
    entry.bit_value     = symbol.mode == CW_MODE_PCMFM ? symbol.state[1] : !symbol.decision[0];
    return entry;
  endfunction

  // Hand-outs of the survivor, newest first within a block
  logic                               transfer;
  logic                               transfer_chosen;
  logic                               in_block_q;
  cw_traced_symbol_t                  newer_q;
  logic                               handed_q;
  cw_out_entry_t                      handed_entry_q;
  logic              [FieldWidth-1:0] handed_field;

  assign transfer = surv_valid && surv_ready;
  assign transfer_chosen = transfer && surv_symbol.count == chosen;
  assign handed_field = chosen_field_q[surv_symbol.state[1:0]];

  // Bit stream positions, one bit per symbol in the 4-state modes
  count_t writes_q;
  count_t beats_q;
  logic   write_chosen;
  logic   beat;
  logic   beat_chosen;
  logic   stalled_q;
  logic   stall_seen_q;

  assign write_chosen = write_valid && writes_q == chosen;
  assign beat = m_axis_tvalid && m_axis_tready;
  assign beat_chosen = beat && beats_q == chosen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_block_q     <= 1'b0;
      newer_q        <= '0;
      handed_q       <= 1'b0;
      handed_entry_q <= '0;
      writes_q       <= '0;
      beats_q        <= '0;
      stalled_q      <= 1'b0;
      stall_seen_q   <= 1'b0;
    end else begin
      if (transfer) begin
        in_block_q <= !surv_block_last;
        newer_q    <= surv_symbol;
      end
      if (transfer_chosen) begin
        handed_q       <= 1'b1;
        handed_entry_q <= expected_entry(surv_symbol);
      end
      if (write_valid) begin
        writes_q <= writes_q + 1'b1;
      end
      if (beat) begin
        beats_q <= beats_q + 1'b1;
      end
      stalled_q <= m_axis_tvalid && !m_axis_tready;
      if (stalled_q && beats_q == chosen) begin
        stall_seen_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // The survivor hands out the followed symbol once, with a field of its own, its own locked flag
      // and its trellis start, and no other symbol carries its locked flag
      if (transfer_chosen) begin
        HandedOnce : assert (!handed_q);
        HandedOwnField : assert ({surv_symbol.margin, surv_symbol.decision} == handed_field);
        HandedLocked : assert (surv_symbol.locked);
        HandedTrellisFirst : assert (surv_symbol.trellis_first == chosen_first_q);
      end
      if (transfer && surv_symbol.count != chosen) begin
        OtherNotLocked : assert (!surv_symbol.locked);
      end

      // Within a block each symbol is the predecessor of the newer one on the traced path
      if (transfer && in_block_q) begin
        BlockCountsDescend : assert (surv_symbol.count == newer_q.count - 1'b1);
        BlockFollowsPath :
        assert (surv_symbol.state == predecessor(
            newer_q.mode, 1'b0, newer_q.state, newer_q.decision
        ));
      end

      // The bit in the followed symbol's place of the output FIFO is its own, and it is nowhere else
      if (write_chosen) begin
        WriteAfterHandOut : assert (handed_q);
        WriteInPlace : assert (write_entry == handed_entry_q);
      end
      if (write_valid && writes_q != chosen) begin
        WriteOtherNotLocked : assert (!write_entry.locked);
      end

      // The same at the output port, while nothing has been dropped
      if (drop_count == '0) begin
        if (beat_chosen) begin
          BeatInPlace :
          assert (m_axis_tdata == {handed_entry_q.reliability, 3'b000, handed_entry_q.bit_value}
          && m_axis_tuser == {handed_entry_q.locked, handed_entry_q.discontinuity});
        end
        if (beat && beats_q != chosen) begin
          BeatOtherNotLocked : assert (!m_axis_tuser[1]);
        end
      end

      // Reachability
      HandedByFinalTraceback : cover (transfer_chosen && u_survivor.tb_final_q);
      HandedInsideTrellis : cover (transfer_chosen && !chosen_first_q);
      HandedFirstOfSecondTrellis : cover (transfer_chosen && chosen_first_q && chosen != '0);
      WrittenToFifo : cover (write_chosen);
      DeliveredAtPort : cover (beat_chosen);
      HandedWhileOutputStalled :
      cover (transfer_chosen && u_out_buffer.m_axis_tvalid && !m_axis_tready);
    end
  end

endmodule
