// Checker for cw_bit_out
module cw_bit_out_checker
  import cw_pkg::*;
#(
    parameter int unsigned REVERSAL_DEPTH = 63,
    parameter int unsigned LEVEL_WIDTH = 6
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                surv_bitout_valid,
    input logic                                surv_bitout_ready,
    input cw_traced_symbol_t                   surv_bitout_symbol,
    input logic                                surv_bitout_block_last,
    input logic                                bitout_outbuf_valid,
    input cw_out_entry_t                       bitout_outbuf_entry,
    input logic              [LEVEL_WIDTH-1:0] level_q,
    input logic                                draining_q
);

  logic armed;
  logic checks_on;

  cw_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  assign checks_on = rst_n & armed;

  logic push;
  assign push = surv_bitout_valid & surv_bitout_ready;

  // Traced-symbol handshake
  NoReadyInReset :
  assert property (@(posedge clk) disable iff (!armed) !rst_n |-> !surv_bitout_ready);

  InputHeldUntilTaken :
  assert property (@(posedge clk) disable iff (!checks_on)
    surv_bitout_valid && !surv_bitout_ready |=>
      surv_bitout_valid && $stable(
      surv_bitout_symbol
  ) && $stable(
      surv_bitout_block_last
  ));

  InputKnown :
  assert property (@(posedge clk) disable iff (!checks_on) surv_bitout_valid |-> !$isunknown(
      {surv_bitout_symbol, surv_bitout_block_last}
  ));

  ModeLegal :
  assert property (@(posedge clk) disable iff (!checks_on)
    push |-> surv_bitout_symbol.mode inside
      {CW_MODE_SOQPSK_MIL, CW_MODE_SOQPSK_TG, CW_MODE_PCMFM, CW_MODE_ARTM});

  TwoCandidatesOutsideArtm :
  assert property (@(posedge clk) disable iff (!checks_on)
    push && surv_bitout_symbol.mode != CW_MODE_ARTM |-> !surv_bitout_symbol.decision[1]);

  // Reversal stack
  NoTakeWhileDraining :
  assert property (@(posedge clk) disable iff (!checks_on) draining_q |-> !surv_bitout_ready);

  BlockFitsStack :
  assert property (@(posedge clk) disable iff (!checks_on)
    push && level_q == LEVEL_WIDTH'(REVERSAL_DEPTH - 1) |-> surv_bitout_block_last);

  DrainingNotEmpty :
  assert property (@(posedge clk) disable iff (!checks_on) draining_q |-> level_q != '0);

  // FIFO writes
  WriteValidKnown :
  assert property (@(posedge clk) disable iff (!checks_on) !$isunknown(bitout_outbuf_valid));

  WriteKnown :
  assert property (@(posedge clk) disable iff (!checks_on) bitout_outbuf_valid |-> !$isunknown(
      bitout_outbuf_entry
  ));

endmodule

bind cw_bit_out cw_bit_out_checker #(
    .REVERSAL_DEPTH(REVERSAL_DEPTH),
    .LEVEL_WIDTH   (LEVEL_WIDTH)
) u_cw_bit_out_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .surv_bitout_valid     (surv_bitout_valid),
    .surv_bitout_ready     (surv_bitout_ready),
    .surv_bitout_symbol    (surv_bitout_symbol),
    .surv_bitout_block_last(surv_bitout_block_last),
    .bitout_outbuf_valid   (bitout_outbuf_valid),
    .bitout_outbuf_entry   (bitout_outbuf_entry),
    .level_q               (level_q),
    .draining_q            (draining_q)
);
