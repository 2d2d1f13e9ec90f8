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

  // Flops start random in simulation, and a reset synchronizer that powers up low holds its output low
  // for up to two edges without resetting gated flops. So the checks arm only on a reset that reaches
  // every flop: rst_n seen high and then low, or low at three edges in a row. The flags rely on their
  // declared start values and have no reset of their own.
  logic checks_on;
  /* verilator lint_off PROCASSINIT */
  logic reset_was_high = 1'b0;
  logic [1:0] reset_low_edges = 2'd0;
  logic armed = 1'b0;

  always @(posedge clk) begin
    reset_was_high <= rst_n;
    if (rst_n) begin
      reset_low_edges <= 2'd0;
    end else if (reset_low_edges != 2'd3) begin
      reset_low_edges <= reset_low_edges + 2'd1;
    end
    if (!rst_n && (reset_was_high || reset_low_edges == 2'd2)) begin
      armed <= 1'b1;
    end
  end
  /* verilator lint_on PROCASSINIT */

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
