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
    input logic                                    surv_bitout_block_last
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
    .surv_bitout_block_last(surv_bitout_block_last)
);
