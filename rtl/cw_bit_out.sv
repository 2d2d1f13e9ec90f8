// Bit output of one channel. Traced symbols arrive newest first, so each block is pushed onto a
// stack that holds a whole final traceback and popped oldest first once its last symbol is in.
// Each popped symbol becomes one bit (two for ARTM) with its margin, locked flag and the trellis
// discontinuity, written into the output FIFO, which never refuses.
module cw_bit_out
  import cw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic              surv_bitout_valid,
    output logic              surv_bitout_ready,
    input  cw_traced_symbol_t surv_bitout_symbol,
    input  logic              surv_bitout_block_last,

    output logic          bitout_outbuf_valid,
    output cw_out_entry_t bitout_outbuf_entry
);

  localparam int unsigned REVERSAL_DEPTH = CW_DEPTH_MAX + 2 * CW_BLOCK_LENGTH - 1;
  localparam int unsigned LEVEL_WIDTH = $clog2(REVERSAL_DEPTH + 1);

  typedef struct packed {
    logic                       pair;
    logic [1:0]                 bits;
    logic [CW_MARGIN_WIDTH-1:0] margin;
    logic                       locked;
    logic                       trellis_first;
  } reversal_entry_t;

  reversal_entry_t reversal_q[REVERSAL_DEPTH];
  reversal_entry_t push_entry;
  reversal_entry_t top_entry;
  logic [LEVEL_WIDTH-1:0] level_q;
  logic [LEVEL_WIDTH-1:0] level_next;
  logic draining_q;
  logic draining_next;
  logic second_q;
  logic ready_q;
  logic push;
  logic pop;
  logic reversal_clk;

  // Symbol to bits. ARTM sends u = E mod 4 Gray mapped as u[1] and then u[1] xor u[0], PCM/FM sends
  // a[n-2] = E >> 1, and SOQPSK candidate 0 carries data bit 1.
  always_comb begin
    push_entry.pair          = surv_bitout_symbol.mode == CW_MODE_ARTM;
    push_entry.margin        = surv_bitout_symbol.margin;
    push_entry.locked        = surv_bitout_symbol.locked;
    push_entry.trellis_first = surv_bitout_symbol.trellis_first;
    case (surv_bitout_symbol.mode)
      CW_MODE_ARTM: begin
        push_entry.bits = {
          surv_bitout_symbol.state[1], surv_bitout_symbol.state[1] ^ surv_bitout_symbol.state[0]
        };
      end
      CW_MODE_PCMFM: push_entry.bits = {surv_bitout_symbol.state[1], 1'b0};
      default: push_entry.bits = {~surv_bitout_symbol.decision[0], 1'b0};
    endcase
  end

  // Reversal stack
  assign push = surv_bitout_valid & ready_q;

  cw_clock_gate u_reversal_gate (
      .clk_i        (clk),
      .enable_i     (push),
      .test_enable_i(1'b0),
      .clk_o        (reversal_clk)
  );

  always_ff @(posedge reversal_clk) begin
    if (push) begin
      reversal_q[level_q] <= push_entry;
    end
  end

  assign top_entry = reversal_q[level_q-1'b1];
  assign pop = draining_q & (!top_entry.pair | second_q);

  always_comb begin
    level_next    = level_q;
    draining_next = draining_q;
    if (push) begin
      level_next    = level_q + 1'b1;
      draining_next = surv_bitout_block_last;
    end else if (pop) begin
      level_next    = level_q - 1'b1;
      draining_next = level_q != LEVEL_WIDTH'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q    <= '0;
      draining_q <= 1'b0;
      second_q   <= 1'b0;
      ready_q    <= 1'b0;
    end else begin
      level_q    <= level_next;
      draining_q <= draining_next;
      second_q   <= draining_q & top_entry.pair & !second_q;
      ready_q    <= !draining_next & (level_next != LEVEL_WIDTH'(REVERSAL_DEPTH));
    end
  end

  // FIFO write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bitout_outbuf_valid <= 1'b0;
    end else begin
      bitout_outbuf_valid <= draining_q;
    end
  end

  always_ff @(posedge clk) begin
    if (draining_q) begin
      bitout_outbuf_entry <= '{
          locked: top_entry.locked,
          discontinuity: top_entry.trellis_first & !second_q,
          reliability: top_entry.margin,
          bit_value: second_q ? top_entry.bits[0] : top_entry.bits[1]
      };
    end
  end

  assign surv_bitout_ready = ready_q;

  // Only part of the symbol is needed to map it
  logic unused_symbol;
  assign unused_symbol = ^{
    surv_bitout_symbol.count,
    surv_bitout_symbol.state[CW_STATE_WIDTH-1:2],
    surv_bitout_symbol.decision[1]
  };

endmodule
