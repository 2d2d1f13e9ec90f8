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
  logic armed_in_reset;
  logic checks_on;

  cw_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  cw_checker_arm #(
      .CLEAR_BY_RESET(1'b0)
  ) u_arm_in_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed_in_reset)
  );

  assign checks_on = rst_n & armed;

  logic push;
  assign push = surv_bitout_valid & surv_bitout_ready;

  // Bit positions in time order. Blocks arrive newest first and are drained whole before the next
  // one is taken, so a symbol pushed as the i-th of a block of n starts at the block's first bit
  // plus n - 1 - i symbols. One pushed symbol at a time, picked by a free-running LFSR, is followed
  // to its bits.
  localparam int unsigned COUNT_WIDTH = 32;

  logic          [           15:0] pick_lfsr_q;
  logic          [COUNT_WIDTH-1:0] writes_q;
  logic          [COUNT_WIDTH-1:0] pushed_bits_q;
  logic          [COUNT_WIDTH-1:0] block_start_q;
  logic          [COUNT_WIDTH-1:0] writes_now;
  logic                            pair;
  logic                            following_q;
  logic                            follow_placed_q;
  logic          [LEVEL_WIDTH-1:0] follow_index_q;
  logic          [COUNT_WIDTH-1:0] follow_position_q;
  logic                            follow_pair_q;
  logic          [            1:0] follow_bits_q;
  logic                            follow_locked_q;
  logic                            follow_first_q;
  logic          [            3:0] follow_margin_q;
  logic                            follow_second_q;
  logic          [            1:0] symbol_bits;
  logic                            follow_write;
  cw_out_entry_t                   follow_entry;

  assign writes_now = writes_q + COUNT_WIDTH'(bitout_outbuf_valid);
  assign pair = surv_bitout_symbol.mode == CW_MODE_ARTM;
  assign follow_write = following_q && follow_placed_q && bitout_outbuf_valid
      && writes_q == follow_position_q + COUNT_WIDTH'(follow_second_q);

  always_comb begin
    case (surv_bitout_symbol.mode)
      CW_MODE_ARTM:
      symbol_bits = {
        surv_bitout_symbol.state[1], surv_bitout_symbol.state[1] ^ surv_bitout_symbol.state[0]
      };
      CW_MODE_PCMFM: symbol_bits = {surv_bitout_symbol.state[1], 1'b0};
      default: symbol_bits = {!surv_bitout_symbol.decision[0], 1'b0};
    endcase
    follow_entry.locked        = follow_locked_q;
    follow_entry.discontinuity = follow_first_q && !follow_second_q;
    follow_entry.reliability   = follow_margin_q;
    follow_entry.bit_value     = follow_second_q ? follow_bits_q[0] : follow_bits_q[1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_lfsr_q       <= 16'h5a3c;
      writes_q          <= '0;
      pushed_bits_q     <= '0;
      block_start_q     <= '0;
      following_q       <= 1'b0;
      follow_placed_q   <= 1'b0;
      follow_index_q    <= '0;
      follow_position_q <= '0;
      follow_pair_q     <= 1'b0;
      follow_bits_q     <= '0;
      follow_locked_q   <= 1'b0;
      follow_first_q    <= 1'b0;
      follow_margin_q   <= '0;
      follow_second_q   <= 1'b0;
    end else begin
      pick_lfsr_q <= {
        pick_lfsr_q[14:0], pick_lfsr_q[15] ^ pick_lfsr_q[13] ^ pick_lfsr_q[12] ^ pick_lfsr_q[10]
      };
      writes_q <= writes_now;
      if (push) begin
        pushed_bits_q <= pushed_bits_q + (pair ? 32'd2 : 32'd1);
        if (level_q == '0) begin
          block_start_q <= writes_now;
        end
      end

      // Follow one symbol to its bits
      if (!following_q) begin
        if (push && pick_lfsr_q[0]) begin
          following_q       <= 1'b1;
          follow_placed_q   <= surv_bitout_block_last;
          follow_position_q <= level_q == '0 ? writes_now : block_start_q;
          follow_index_q    <= level_q;
          follow_pair_q     <= pair;
          follow_bits_q     <= symbol_bits;
          follow_locked_q   <= surv_bitout_symbol.locked;
          follow_first_q    <= surv_bitout_symbol.trellis_first;
          follow_margin_q   <= surv_bitout_symbol.margin;
          follow_second_q   <= 1'b0;
        end
      end else begin
        if (push && surv_bitout_block_last && !follow_placed_q) begin
          follow_placed_q <= 1'b1;
          follow_position_q <= (level_q == '0 ? writes_now : block_start_q)
              + COUNT_WIDTH'(level_q - follow_index_q) * (follow_pair_q ? 32'd2 : 32'd1);
        end
        if (follow_write) begin
          if (follow_pair_q && !follow_second_q) begin
            follow_second_q <= 1'b1;
          end else begin
            following_q <= 1'b0;
          end
        end
      end
    end
  end

  // The followed symbol's bits are written in its place in time order
  FollowedBitInPlace :
  assert property (@(posedge clk) disable iff (!checks_on)
    follow_write |-> bitout_outbuf_entry == follow_entry);

  // Once drained, every bit pushed has been written exactly once
  WritesMatchPushes :
  assert property (@(posedge clk) disable iff (!checks_on)
    !draining_q && level_q == '0 && !bitout_outbuf_valid |-> writes_q == pushed_bits_q);

  // Traced-symbol handshake
  NoReadyInReset :
  assert property (@(posedge clk) disable iff (!armed_in_reset) !rst_n |-> !surv_bitout_ready);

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
