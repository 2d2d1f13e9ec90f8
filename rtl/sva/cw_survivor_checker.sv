// Checker for cw_survivor
module cw_survivor_checker
  import cw_pkg::*;
#(
    parameter int unsigned PENDING_LIMIT = 64
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input cw_mode_e                                pending_mode,
    input logic              [                2:0] pending_depth,
    input logic                                    start,
    input logic              [CW_SYMBOL_WIDTH-1:0] start_count,
    input logic                                    start_parity,
    input logic                                    start_epoch,
    input logic                                    start_flush,
    input logic                                    open_q,
    input logic                                    base_parity_q,
    input logic                                    configured_q,
    input logic                                    epoch_q,
    input cw_mode_e                                mode_q,
    input logic              [                2:0] depth_q,
    input logic              [CW_SYMBOL_WIDTH-1:0] next_q,
    input logic              [CW_SYMBOL_WIDTH-1:0] done_q,
    input logic              [CW_SYMBOL_WIDTH-1:0] release_q,
    input logic                                    ram_read,
    input logic                                    write_pending_q,
    input logic              [                5:0] write_address_q,
    input logic                                    close,
    input logic                                    closing_q,
    input logic              [CW_SYMBOL_WIDTH-1:0] closed_done_q,
    input logic              [CW_SYMBOL_WIDTH-1:0] closed_release_q,
    input logic              [                2:0] closed_words_log2,
    input logic              [                5:0] closed_oldest_word,
    input logic                                    seq_surv_valid,
    input logic              [CW_SYMBOL_WIDTH-1:0] flag_count_q,
    input logic                                    surv_bitout_valid,
    input logic                                    surv_bitout_ready,
    input cw_traced_symbol_t                       surv_bitout_symbol,
    input logic                                    surv_bitout_block_last,
    input logic                                    decision_valid,
    input logic              [                4:0] decision_state,
    input logic              [                1:0] decision,
    input logic              [                3:0] margin,
    input logic                                    best_valid,
    input logic                                    seq_surv_locked
);

  logic armed;
  logic checks_on;

  cw_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  assign checks_on = rst_n & armed;

  logic                       granted_q;
  logic [CW_SYMBOL_WIDTH-1:0] granted_count_q;
  logic                       handed_q;
  logic                       in_block_q;
  logic [CW_SYMBOL_WIDTH-1:0] previous_count_q;
  logic [CW_SYMBOL_WIDTH-1:0] block_first_q;
  logic [CW_SYMBOL_WIDTH-1:0] block_first;
  logic [CW_SYMBOL_WIDTH-1:0] previous_first_q;
  logic                       transfer;
  logic [CW_SYMBOL_WIDTH-1:0] flag_lag;
  logic                       closed_q;
  logic                       open_write;
  logic [                5:0] closed_span;
  logic [                5:0] write_offset;

  assign transfer = surv_bitout_valid && surv_bitout_ready;
  assign block_first = in_block_q ? block_first_q : surv_bitout_symbol.count;
  assign flag_lag = granted_count_q - flag_count_q;
  assign open_write = write_pending_q && closing_q && !closed_q;
  assign closed_span = 6'(((closed_done_q - 1'b1) >> closed_words_log2)
      - (closed_release_q >> closed_words_log2));
  assign write_offset = write_address_q - closed_oldest_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q        <= 1'b0;
      granted_count_q  <= '0;
      handed_q         <= 1'b0;
      in_block_q       <= 1'b0;
      previous_count_q <= '0;
      block_first_q    <= '0;
      previous_first_q <= '0;
      closed_q         <= 1'b0;
    end else begin
      closed_q <= close;
      if (start) begin
        granted_q       <= 1'b1;
        granted_count_q <= start_count;
      end
      if (transfer) begin
        previous_count_q <= surv_bitout_symbol.count;
        in_block_q       <= !surv_bitout_block_last;
        block_first_q    <= block_first;
        if (surv_bitout_block_last) begin
          handed_q         <= 1'b1;
          previous_first_q <= block_first;
        end
      end
    end
  end

  // One symbol followed from its start to its hand-out. A free-running LFSR picks it where the proof
  // leaves the choice to the solver. Its decisions are recorded by state as they are written, and its
  // locked flag and trellis start as they arrive. After the hand-out the count is watched for a
  // repeat over the next 256 hand-outs.
  localparam int unsigned FIELD_WIDTH = 6;
  localparam int unsigned REPEAT_WINDOW = 256;

  logic     [               15:0] pick_lfsr_q;
  logic     [CW_SYMBOL_WIDTH-1:0] starts_q;
  logic     [CW_SYMBOL_WIDTH-1:0] bests_q;
  logic                           any_start_q;
  logic                           following_q;
  logic                           follow_decided_q;
  logic                           follow_handed_q;
  logic     [CW_SYMBOL_WIDTH-1:0] follow_index_q;
  logic     [CW_SYMBOL_WIDTH-1:0] follow_count_q;
  logic                           follow_first_q;
  logic                           follow_locked_q;
  logic                           follow_locked_seen_q;
  logic     [    FIELD_WIDTH-1:0] follow_field_q       [CW_MAX_STATES];
  logic     [                8:0] follow_watch_q;
  logic                           follow_transfer;
  logic                           follow_decision;
  logic     [    FIELD_WIDTH-1:0] handed_field;

  // Parity of recent symbols by count, for the path check in ARTM
  logic     [               63:0] parity_ring_q;
  logic     [                5:0] newer_slot_q;
  cw_mode_e                       newer_mode_q;
  logic     [                4:0] newer_state_q;
  logic     [                1:0] newer_decision_q;
  logic                           newer_parity;

  assign follow_transfer = transfer && following_q && surv_bitout_symbol.count == follow_count_q;
  assign follow_decision = decision_valid && following_q && !follow_decided_q
      && bests_q == follow_index_q;
  assign handed_field = follow_field_q[surv_bitout_symbol.state];
  assign newer_parity = parity_ring_q[newer_slot_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_lfsr_q          <= 16'hace1;
      starts_q             <= '0;
      bests_q              <= '0;
      any_start_q          <= 1'b0;
      following_q          <= 1'b0;
      follow_decided_q     <= 1'b0;
      follow_handed_q      <= 1'b0;
      follow_index_q       <= '0;
      follow_count_q       <= '0;
      follow_first_q       <= 1'b0;
      follow_locked_q      <= 1'b0;
      follow_locked_seen_q <= 1'b0;
      follow_watch_q       <= '0;
      newer_slot_q         <= '0;
      newer_mode_q         <= CW_MODE_SOQPSK_MIL;
      newer_state_q        <= '0;
      newer_decision_q     <= '0;
    end else begin
      pick_lfsr_q <= {
        pick_lfsr_q[14:0], pick_lfsr_q[15] ^ pick_lfsr_q[13] ^ pick_lfsr_q[12] ^ pick_lfsr_q[10]
      };
      if (start) begin
        starts_q    <= starts_q + 1'b1;
        any_start_q <= 1'b1;
      end
      if (best_valid) begin
        bests_q <= bests_q + 1'b1;
      end
      if (transfer) begin
        newer_slot_q     <= surv_bitout_symbol.count[5:0];
        newer_mode_q     <= surv_bitout_symbol.mode;
        newer_state_q    <= surv_bitout_symbol.state;
        newer_decision_q <= surv_bitout_symbol.decision;
      end

      // Follow one symbol
      if (!following_q) begin
        if (start && pick_lfsr_q[0]) begin
          following_q          <= 1'b1;
          follow_decided_q     <= 1'b0;
          follow_handed_q      <= 1'b0;
          follow_index_q       <= starts_q;
          follow_count_q       <= start_count;
          follow_first_q       <= start_flush || !any_start_q;
          follow_locked_seen_q <= 1'b0;
        end
      end else begin
        if (best_valid && bests_q == follow_index_q) begin
          follow_decided_q <= 1'b1;
        end
        if (seq_surv_valid && flag_count_q == follow_count_q && !follow_locked_seen_q) begin
          follow_locked_q      <= seq_surv_locked;
          follow_locked_seen_q <= 1'b1;
        end
        if (follow_transfer && !follow_handed_q) begin
          follow_handed_q <= 1'b1;
          follow_watch_q  <= 9'(REPEAT_WINDOW);
        end else if (follow_handed_q && transfer) begin
          follow_watch_q <= follow_watch_q - 1'b1;
          if (follow_watch_q == 9'd1) begin
            following_q <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (follow_decision) begin
      follow_field_q[decision_state] <= {margin, decision};
    end
    if (start) begin
      parity_ring_q[start_count[5:0]] <= start_parity;
    end
  end

  // The followed symbol is handed out once, with a field of its own, its own locked flag and its
  // trellis start
  HandedOnce :
  assert property (@(posedge clk) disable iff (!checks_on) follow_transfer |-> !follow_handed_q);

  HandedOwnField :
  assert property (@(posedge clk) disable iff (!checks_on)
    follow_transfer && !follow_handed_q |->
        {surv_bitout_symbol.margin, surv_bitout_symbol.decision} == handed_field);

  HandedLocked :
  assert property (@(posedge clk) disable iff (!checks_on)
    follow_transfer && !follow_handed_q && follow_locked_seen_q |->
        surv_bitout_symbol.locked == follow_locked_q);

  HandedTrellisFirst :
  assert property (@(posedge clk) disable iff (!checks_on)
    follow_transfer && !follow_handed_q |-> surv_bitout_symbol.trellis_first == follow_first_q);

  // Within a block each symbol is the predecessor of the newer one on the traced path, under the
  // parity of the newer one
  BlockFollowsPath :
  assert property (@(posedge clk) disable iff (!checks_on)
    transfer && in_block_q |-> surv_bitout_symbol.state == cw_trellis_pkg::predecessor(
      newer_mode_q, newer_parity, newer_state_q, newer_decision_q
  ));

  // Output handshake
  BitoutHeld :
  assert property (@(posedge clk) disable iff (!checks_on)
    surv_bitout_valid && !surv_bitout_ready
        |=> surv_bitout_valid && $stable(
      {surv_bitout_symbol, surv_bitout_block_last}
  ));

  // Nothing lost or repeated: newest first within a block, and each block ends one symbol after
  // the newest symbol of the block before it
  CountsDescendInBlock :
  assert property (@(posedge clk) disable iff (!checks_on)
    transfer && in_block_q |-> surv_bitout_symbol.count == previous_count_q - 1'b1);

  BlocksContiguous :
  assert property (@(posedge clk) disable iff (!checks_on)
    transfer && surv_bitout_block_last && handed_q && !surv_bitout_symbol.trellis_first
        |-> surv_bitout_symbol.count == previous_first_q + 1'b1);

  // A block ends exactly at the oldest symbol not yet handed out and starts at most 62 symbols above it
  BlockEndsAtOldest :
  assert property (@(posedge clk) disable iff (!checks_on)
    transfer && handed_q && surv_bitout_symbol.count == previous_first_q + 1'b1
        |-> surv_bitout_block_last);

  BlockStartsNearOldest :
  assert property (@(posedge clk) disable iff (!checks_on)
    transfer && !in_block_q && handed_q
        |-> (surv_bitout_symbol.count - previous_first_q - 1'b1) < CW_SYMBOL_WIDTH'(63));

  TrellisFirstEndsBlock :
  assert property (@(posedge clk) disable iff (!checks_on)
    surv_bitout_valid && surv_bitout_symbol.trellis_first |-> surv_bitout_block_last);

  // Ring and flag array never overrun
  PendingBound :
  assert property (@(posedge clk) disable iff (!checks_on)
    next_q - release_q <= CW_SYMBOL_WIDTH'(PENDING_LIMIT));

  DoneBehindNext :
  assert property (@(posedge clk) disable iff (!checks_on) done_q - release_q <= next_q - release_q);

  FlagsBehindGrants :
  assert property (@(posedge clk) disable iff (!checks_on)
    seq_surv_valid |-> granted_q && !flag_lag[CW_SYMBOL_WIDTH-1]);

  // Writes own the port
  WriteBeforeRead :
  assert property (@(posedge clk) disable iff (!checks_on) write_pending_q |-> !ram_read);

  // The open trellis never writes over a word the closed one still has to read. The write right
  // after the close is the last word of the closed trellis itself.
  ClosedWordsKept :
  assert property (@(posedge clk) disable iff (!checks_on) open_write |-> write_offset > closed_span);

  // The traceback takes one parity per trellis and steps it by the symbol offset. Every parity
  // change flushes, so the parity alternates inside a trellis.
  ParityAlternatesInTrellis :
  assert property (@(posedge clk) disable iff (!checks_on)
    start && open_q |-> start_parity == (base_parity_q ^ next_q[0]));

  // Mode and depth change only with a flush
  ShapeChangesOnFlush :
  assert property (@(posedge clk) disable iff (!checks_on)
    start && configured_q && (start_epoch != epoch_q) && !start_flush
        |-> pending_mode == mode_q && pending_depth == depth_q);

endmodule

bind cw_survivor cw_survivor_checker u_cw_survivor_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .pending_mode          (ctrl_chan_pending_cfg.mode),
    .pending_depth         (depth_eighths(ctrl_chan_pending_cfg.traceback_depth[5:3])),
    .start                 (start),
    .start_count           (acs_surv_start_tag.count),
    .start_parity          (acs_surv_start_tag.parity),
    .start_epoch           (acs_surv_start_tag.epoch),
    .start_flush           (acs_surv_start_tag.flush),
    .open_q                (open_q),
    .base_parity_q         (base_parity_q),
    .configured_q          (configured_q),
    .epoch_q               (epoch_q),
    .mode_q                (mode_q),
    .depth_q               (depth_q),
    .next_q                (next_q),
    .done_q                (done_q),
    .release_q             (release_q),
    .ram_read              (ram_read),
    .write_pending_q       (write_pending_q),
    .write_address_q       (write_address_q),
    .close                 (close),
    .closing_q             (closing_q),
    .closed_done_q         (closed_done_q),
    .closed_release_q      (closed_release_q),
    .closed_words_log2     (closed_words_log2),
    .closed_oldest_word    (closed_oldest_word[5:0]),
    .seq_surv_valid        (seq_surv_valid),
    .flag_count_q          (flag_count_q),
    .surv_bitout_valid     (surv_bitout_valid),
    .surv_bitout_ready     (surv_bitout_ready),
    .surv_bitout_symbol    (surv_bitout_symbol),
    .surv_bitout_block_last(surv_bitout_block_last),
    .decision_valid        (acs_surv_decision_valid),
    .decision_state        (acs_surv_decision_state),
    .decision              (acs_surv_decision),
    .margin                (acs_surv_margin),
    .best_valid            (acs_surv_best_valid),
    .seq_surv_locked       (seq_surv_locked)
);
