// Formal harness for the block reversal of cw_bit_out
module cw_bit_out_order_formal
  import cw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Mode of the run, held
    input cw_mode_e mode,

    // Survivor side. A block of length n hands out symbols n - 1 down to 0 of the block.
    input logic                    source_valid,
    input logic              [5:0] source_length,
    input cw_traced_symbol_t       source_symbol,

    // Symbol number the checks follow, held
    input logic [7:0] chosen
);

  localparam int unsigned ReversalDepth = CW_DEPTH_MAX + 2 * CW_BLOCK_LENGTH - 1;
  localparam int unsigned SequenceWidth = 8;

  typedef logic [SequenceWidth-1:0] sequence_t;

  logic              surv_valid;
  logic              surv_ready;
  cw_traced_symbol_t surv_symbol;
  logic              surv_block_last;
  logic              write_valid;
  cw_out_entry_t     write_entry;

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

  // Survivor model: symbols numbered in time order, each block handed newest first
  sequence_t               base_q;
  logic              [5:0] length_q;
  logic              [5:0] pushed_q;
  logic                    in_block_q;
  logic              [5:0] length;
  sequence_t               offered;
  logic                    push;
  logic                    pair;
  logic                    waiting_q;
  cw_traced_symbol_t       symbol_prev_q;
  logic              [5:0] length_prev_q;
  cw_mode_e                mode_prev_q;
  sequence_t               chosen_prev_q;

  assign length = in_block_q ? length_q : source_length;
  assign offered = base_q + sequence_t'(length) - 1'b1 - sequence_t'(pushed_q);
  assign pair = mode == CW_MODE_ARTM;
  assign surv_valid = source_valid;
  assign surv_block_last = pushed_q == length - 1'b1;
  assign push = surv_valid && surv_ready;

  always_comb begin
    surv_symbol        = source_symbol;
    surv_symbol.mode   = mode;
    surv_symbol.locked = offered == chosen;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q     <= '0;
      length_q   <= '0;
      pushed_q   <= '0;
      in_block_q <= 1'b0;
      waiting_q  <= 1'b0;
    end else begin
      if (push) begin
        if (surv_block_last) begin
          base_q     <= base_q + sequence_t'(length);
          pushed_q   <= '0;
          in_block_q <= 1'b0;
        end else begin
          length_q   <= length;
          pushed_q   <= pushed_q + 1'b1;
          in_block_q <= 1'b1;
        end
      end
      waiting_q <= surv_valid && !surv_ready;
    end
  end

  always_ff @(posedge clk) begin
    symbol_prev_q <= source_symbol;
    length_prev_q <= source_length;
    mode_prev_q   <= mode;
    chosen_prev_q <= chosen;
  end

  always_comb begin
    if (started) begin
      assume (mode == mode_prev_q);
      assume (chosen == chosen_prev_q);
    end
    assume (mode inside {CW_MODE_SOQPSK_MIL, CW_MODE_SOQPSK_TG, CW_MODE_PCMFM, CW_MODE_ARTM});
    if (!pair) begin
      assume (!source_symbol.decision[1]);
    end
    if (!in_block_q) begin
      assume (source_length != '0 && source_length <= 6'(ReversalDepth));
    end
    if (waiting_q) begin
      assume (source_valid && source_symbol == symbol_prev_q);
      if (!in_block_q) begin
        assume (source_length == length_prev_q);
      end
    end
  end

  // Bits expected in time order
  cw_traced_symbol_t       chosen_symbol_q;
  sequence_t               expected_q;
  logic                    expected_half_q;
  sequence_t               expected_after;
  logic                    expected_half_after;
  logic              [1:0] chosen_bits;
  cw_out_entry_t           chosen_entry;

  // Bits of a symbol in sending order
  always_comb begin
    case (mode)
      CW_MODE_ARTM:
      chosen_bits = {chosen_symbol_q.state[1], chosen_symbol_q.state[1] ^ chosen_symbol_q.state[0]};
      CW_MODE_PCMFM: chosen_bits = {chosen_symbol_q.state[1], 1'b0};
      default: chosen_bits = {!chosen_symbol_q.decision[0], 1'b0};
    endcase
    chosen_entry.locked        = 1'b1;
    chosen_entry.discontinuity = chosen_symbol_q.trellis_first && !expected_half_q;
    chosen_entry.reliability   = chosen_symbol_q.margin;
    chosen_entry.bit_value     = expected_half_q ? chosen_bits[0] : chosen_bits[1];
  end

  always_comb begin
    expected_after      = expected_q;
    expected_half_after = expected_half_q;
    if (write_valid) begin
      if (pair && !expected_half_q) begin
        expected_half_after = 1'b1;
      end else begin
        expected_after      = expected_q + 1'b1;
        expected_half_after = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q      <= '0;
      expected_half_q <= 1'b0;
    end else begin
      expected_q      <= expected_after;
      expected_half_q <= expected_half_after;
    end
  end

  always_ff @(posedge clk) begin
    if (push && surv_symbol.locked) begin
      chosen_symbol_q <= surv_symbol;
    end
  end

  // Source kept waiting while the followed symbol is on its way
  logic stalled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled_q <= 1'b0;
    end else if (surv_valid && !surv_ready && expected_q == chosen) begin
      stalled_q <= 1'b1;
    end
  end

  // Stack seen by the invariants
  logic      [5:0] level;
  logic            draining;
  logic            second;
  sequence_t       top_sequence;

  assign level = u_bit_out.level_q;
  assign draining = u_bit_out.draining_q;
  assign second = u_bit_out.second_q;
  assign top_sequence = draining ? base_q - 1'b1 : base_q + sequence_t'(length_q) - 1'b1;

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // Every bit written is the next one in time order, the followed symbol's bits are its own, and
      // no other bit carries its locked flag
      if (write_valid) begin
        WriteLockedInPlace : assert (write_entry.locked == (expected_q == chosen));
        if (expected_q == chosen) begin
          WriteOwnBit : assert (write_entry == chosen_entry);
        end
      end

      // Reachability
      SecondBitOfPair : cover (write_valid && expected_q == chosen && expected_half_q);
      InsideLongBlock :
      cover (write_valid && expected_q == chosen && chosen != '0 && base_q > chosen + 8'd2);
      AfterStall : cover (write_valid && expected_q == chosen && stalled_q);

      // Invariants that make the proof inductive
      LevelInRange : assert (level <= 6'(ReversalDepth));
      if (in_block_q) begin
        BlockInRange :
        assert (length_q != '0 && length_q <= 6'(ReversalDepth) && pushed_q < length_q);
      end else begin
        BetweenBlocks : assert (pushed_q == '0);
      end
      if (surv_ready) begin
        ReadyOnlyFilling : assert (!draining && level != 6'(ReversalDepth));
      end
      if (draining) begin
        DrainingHoldsBits : assert (level != '0 && !in_block_q);
        DrainOrder : assert (expected_after == base_q - sequence_t'(level));
        DrainHalf : assert (expected_half_after == second);
      end else begin
        FillLevel : assert (level == (in_block_q ? pushed_q : 6'd0));
        FillOrder : assert (expected_after == base_q && !expected_half_after && !second);
      end
    end
  end

  for (genvar index = 0; index < ReversalDepth; index++) begin : g_stack
    sequence_t held;
    assign held = top_sequence - sequence_t'(index);

    always_ff @(posedge clk) begin
      if (started && rst_n && index < level) begin
        StackPair : assert (u_bit_out.reversal_q[index].pair == pair);
        StackLocked : assert (u_bit_out.reversal_q[index].locked == (held == chosen));
        if (held == chosen) begin
          StackChosen :
          assert (u_bit_out.reversal_q[index].margin == chosen_symbol_q.margin
          && u_bit_out.reversal_q[index].trellis_first == chosen_symbol_q.trellis_first
          && u_bit_out.reversal_q[index].bits == chosen_bits);
        end
      end
    end
  end

endmodule
