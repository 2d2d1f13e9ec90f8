// Survivor memory with block and final traceback. Every word of the one-port RAM holds 32 fields of
// decision and margin plus the best state of each symbol in it, which is 8 symbols for 4 states and
// one for 32. A word is written when its last symbol is complete, and the traceback reads
// the partly filled newest word from the staging register instead. Every 8 symbols we trace D + 8
// steps back from the stored best state and hand out the oldest 8. At a flush the old trellis is
// closed and traced out from its own copy of the bookkeeping, while the new trellis already fills
// the words behind it, so the ACS does not wait for the final traceback.
module cw_survivor
  import cw_pkg::*;
  import cw_trellis_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Only mode and traceback_depth are taken from the shared record
    /* verilator lint_off UNUSEDSIGNAL */
    input cw_chan_cfg_t ctrl_chan_pending_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic acs_surv_start_valid,
    // The sample index of the tag is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input cw_symbol_tag_t acs_surv_start_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic surv_acs_start_ready,

    input logic                       acs_surv_decision_valid,
    input logic [ CW_STATE_WIDTH-1:0] acs_surv_decision_state,
    input logic [  CW_LANE_WIDTH-1:0] acs_surv_decision,
    input logic [CW_MARGIN_WIDTH-1:0] acs_surv_margin,
    input logic                       acs_surv_best_valid,
    input logic [ CW_STATE_WIDTH-1:0] acs_surv_best_state,

    input logic seq_surv_valid,
    input logic seq_surv_locked,

    output logic              surv_bitout_valid,
    input  logic              surv_bitout_ready,
    output cw_traced_symbol_t surv_bitout_symbol,
    output logic              surv_bitout_block_last
);

  localparam int unsigned FIELD_WIDTH = CW_LANE_WIDTH + CW_MARGIN_WIDTH;
  localparam int unsigned FIELDS = 32;
  localparam int unsigned FIELD_INDEX_WIDTH = $clog2(FIELDS);
  localparam int unsigned BEST_BASE = FIELDS * FIELD_WIDTH;
  localparam int unsigned BEST_NIBBLE = 4;
  localparam int unsigned SLOT_WIDTH = 4;
  localparam int unsigned ADDRESS_WIDTH = $clog2(CW_SURV_DEPTH);
  localparam int unsigned WORD_WIDTH = ADDRESS_WIDTH + 1;
  localparam int unsigned FLAG_DEPTH = 64;
  localparam int unsigned FLAG_INDEX_WIDTH = $clog2(FLAG_DEPTH);
  localparam int unsigned PENDING_LIMIT = CW_SURV_DEPTH;
  localparam int unsigned DEPTH_EIGHTHS_WIDTH = 3;
  localparam int unsigned STEP_WIDTH = CW_DEPTH_WIDTH;
  localparam int unsigned FIFO_DEPTH = 2;

  typedef logic [CW_SYMBOL_WIDTH-1:0] symbol_t;
  typedef logic [WORD_WIDTH-1:0] word_t;

  typedef struct packed {
    cw_traced_symbol_t symbol;
    logic              block_last;
  } fifo_entry_t;

  // Traceback depths other than 16 to 48 in steps of 8 would overrun the ring, so they are clamped
  function automatic logic [DEPTH_EIGHTHS_WIDTH-1:0] depth_eighths(
      logic [DEPTH_EIGHTHS_WIDTH-1:0] eighths);
    logic [DEPTH_EIGHTHS_WIDTH-1:0] clamped;
    if (eighths < 3'd2) clamped = 3'd2;
    else if (eighths > 3'd6) clamped = 3'd6;
    else clamped = eighths;
    return clamped;
  endfunction

  // Active configuration
  logic                                        configured_q;
  logic                                        epoch_q;
  cw_mode_e                                    mode_q;
  logic        [      DEPTH_EIGHTHS_WIDTH-1:0] depth_q;
  logic        [CW_STATE_COUNT_LOG2_WIDTH-1:0] states_log2;
  logic        [CW_STATE_COUNT_LOG2_WIDTH-1:0] words_log2;
  logic        [               SLOT_WIDTH-1:0] slot_mask;
  symbol_t                                     depth;

  // Trellis bookkeeping, all counts relative to the symbol with the flush flag. The counts wrap in
  // long trellises, so whether a trellis is open and whether its first symbol is still to come are
  // kept in flags of their own. The first word of a trellis sits at base_word_q in the ring.
  logic                                        start;
  logic                                        close;
  logic                                        room;
  logic                                        open_q;
  logic                                        origin_q;
  symbol_t                                     next_q;
  symbol_t                                     done_q;
  symbol_t                                     release_q;
  symbol_t                                     base_count_q;
  logic                                        base_parity_q;
  word_t                                       base_word_q;
  symbol_t                                     done_word;
  logic                                        done_partial;

  // Closed trellis still to be traced out
  logic                                        closing_q;
  logic                                        closed_origin_q;
  symbol_t                                     closed_done_q;
  symbol_t                                     closed_release_q;
  symbol_t                                     closed_base_count_q;
  logic                                        closed_base_parity_q;
  word_t                                       closed_base_word_q;
  cw_mode_e                                    closed_mode_q;
  logic        [      DEPTH_EIGHTHS_WIDTH-1:0] closed_depth_q;
  logic        [CW_STATE_COUNT_LOG2_WIDTH-1:0] closed_words_log2;
  word_t                                       closed_oldest_word;
  symbol_t                                     closed_oldest_count;

  // Trellis seen by the traceback, the closed one while there is one
  cw_mode_e                                    trace_mode;
  logic        [CW_STATE_COUNT_LOG2_WIDTH-1:0] trace_states_log2;
  logic        [CW_STATE_COUNT_LOG2_WIDTH-1:0] trace_words_log2;
  logic        [               SLOT_WIDTH-1:0] trace_slot_mask;
  symbol_t                                     trace_depth;
  symbol_t                                     trace_release;
  symbol_t                                     trace_base_count;
  logic                                        trace_base_parity;
  logic                                        trace_origin;
  word_t                                       trace_base_word;

  // Writes
  logic        [            CW_SURV_WIDTH-1:0] staging_q;
  logic        [               SLOT_WIDTH-1:0] write_slot;
  logic        [        FIELD_INDEX_WIDTH-1:0] write_field;
  logic                                        write_pending_q;
  logic        [            ADDRESS_WIDTH-1:0] write_address_q;

  // Locked flags by symbol count
  logic        [               FLAG_DEPTH-1:0] flag_q;
  symbol_t                                     flag_count_q;
  symbol_t                                     flag_lead;
  logic                                        flag_ready;

  // Traceback
  logic                                        block_due;
  logic                                        closed_block_due;
  logic                                        final_due;
  logic                                        start_block;
  logic                                        start_final;
  logic                                        tb_active_q;
  logic                                        tb_final_q;
  logic                                        tb_first_q;
  symbol_t                                     tb_symbol_q;
  symbol_t                                     tb_count_q;
  logic        [           CW_STATE_WIDTH-1:0] tb_state_q;
  logic        [               STEP_WIDTH-1:0] tb_steps_q;
  logic        [            CW_SURV_WIDTH-1:0] tb_word_q;
  logic                                        tb_word_valid_q;
  symbol_t                                     tb_word_number_q;
  logic                                        tb_read_pending_q;
  symbol_t                                     tb_read_number_q;
  symbol_t                                     step_word;
  logic                                        word_ready;
  logic        [               SLOT_WIDTH-1:0] step_slot;
  logic        [           CW_STATE_WIDTH-1:0] stored_best;
  logic        [           CW_STATE_WIDTH-1:0] step_state;
  logic        [        FIELD_INDEX_WIDTH-1:0] step_field_index;
  logic        [              FIELD_WIDTH-1:0] step_field;
  logic        [            CW_LANE_WIDTH-1:0] step_decision;
  logic        [          CW_MARGIN_WIDTH-1:0] step_margin;
  logic                                        handout;
  logic                                        last_step;
  logic                                        step_fire;
  logic                                        fetch_needed;
  logic                                        fetch_from_staging;
  logic                                        prefetch;
  logic                                        ram_read;
  symbol_t                                     ram_read_number;

  // RAM port
  logic                                        ram_select;
  logic        [            ADDRESS_WIDTH-1:0] ram_address;
  logic        [            CW_SURV_WIDTH-1:0] ram_read_data;

  // Output queue
  fifo_entry_t                                 fifo_q               [FIFO_DEPTH];
  logic                                        fifo_write_q;
  logic                                        fifo_read_q;
  logic        [                          1:0] fifo_count_q;
  logic                                        fifo_push;
  logic                                        fifo_pop;
  fifo_entry_t                                 fifo_entry;

  // Mode shape
  assign states_log2 = state_count_log2(mode_q);
  assign words_log2 = CW_STATE_COUNT_LOG2_WIDTH'(FIELD_INDEX_WIDTH) - states_log2;
  assign slot_mask = SLOT_WIDTH'((32'd1 << words_log2) - 32'd1);
  assign depth = symbol_t'({depth_q, 3'b000});

  assign trace_mode = closing_q ? closed_mode_q : mode_q;
  assign trace_states_log2 = state_count_log2(trace_mode);
  assign trace_words_log2 = CW_STATE_COUNT_LOG2_WIDTH'(FIELD_INDEX_WIDTH) - trace_states_log2;
  assign trace_slot_mask = SLOT_WIDTH'((32'd1 << trace_words_log2) - 32'd1);
  assign trace_depth = closing_q ? symbol_t'({closed_depth_q, 3'b000}) : depth;
  assign trace_release = closing_q ? closed_release_q : release_q;
  assign trace_base_count = closing_q ? closed_base_count_q : base_count_q;
  assign trace_base_parity = closing_q ? closed_base_parity_q : base_parity_q;
  assign trace_origin = closing_q ? closed_origin_q : origin_q;
  assign trace_base_word = closing_q ? closed_base_word_q : base_word_q;

  // Start of a symbol. A flush first closes the old trellis once its last pass is done, and only a
  // second flush waits for a final traceback. While the closed trellis is traced out, the new one
  // must not write over its oldest word, nor over the locked flag of its oldest symbol.
  assign closed_words_log2 = CW_STATE_COUNT_LOG2_WIDTH'(FIELD_INDEX_WIDTH) - state_count_log2(
      closed_mode_q
  );
  assign closed_oldest_word = closed_base_word_q + word_t'(closed_release_q >> closed_words_log2);
  assign closed_oldest_count = closed_base_count_q + closed_release_q;
  assign room = !closing_q
      || (((base_word_q + word_t'(next_q >> words_log2) - closed_oldest_word) < word_t'(CW_SURV_DEPTH))
      && ((acs_surv_start_tag.count - closed_oldest_count) < symbol_t'(FLAG_DEPTH)));
  assign surv_acs_start_ready = room && (acs_surv_start_tag.flush ? !open_q
      : ((next_q - release_q) < symbol_t'(PENDING_LIMIT)));
  assign start = acs_surv_start_valid && surv_acs_start_ready;
  assign close = acs_surv_start_valid && acs_surv_start_tag.flush && open_q && !closing_q
      && (done_q == next_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      configured_q <= 1'b0;
      epoch_q      <= 1'b0;
      mode_q       <= CW_MODE_SOQPSK_MIL;
      depth_q      <= 3'd2;
    end else if (start && (!configured_q || (acs_surv_start_tag.epoch != epoch_q))) begin
      configured_q <= 1'b1;
      epoch_q <= acs_surv_start_tag.epoch;
      mode_q <= ctrl_chan_pending_cfg.mode;
      depth_q <= depth_eighths(
          ctrl_chan_pending_cfg.traceback_depth[CW_DEPTH_WIDTH-1-:DEPTH_EIGHTHS_WIDTH]
      );
    end
  end

  // Open trellis
  assign done_partial = (done_q[SLOT_WIDTH-1:0] & slot_mask) != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q        <= 1'b0;
      origin_q      <= 1'b0;
      next_q        <= '0;
      done_q        <= '0;
      release_q     <= '0;
      base_count_q  <= '0;
      base_parity_q <= 1'b0;
      base_word_q   <= '0;
    end else if (close) begin
      open_q      <= 1'b0;
      origin_q    <= 1'b0;
      next_q      <= '0;
      done_q      <= '0;
      release_q   <= '0;
      base_word_q <= base_word_q + word_t'(done_word) + word_t'(done_partial);
    end else begin
      if (start) begin
        next_q <= next_q + 1'b1;
        if (!open_q) begin
          open_q        <= 1'b1;
          origin_q      <= 1'b1;
          base_count_q  <= acs_surv_start_tag.count;
          base_parity_q <= acs_surv_start_tag.parity;
        end
      end
      if (acs_surv_best_valid) begin
        done_q <= done_q + 1'b1;
      end
      if (step_fire && last_step && !closing_q) begin
        origin_q  <= 1'b0;
        release_q <= release_q + symbol_t'(CW_BLOCK_LENGTH);
      end
    end
  end

  // Closed trellis. A block of the open trellis may end in the cycle it closes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closing_q <= 1'b0;
    end else if (close) begin
      closing_q <= 1'b1;
    end else if (step_fire && last_step && tb_final_q) begin
      closing_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_done_q        <= '0;
      closed_base_count_q  <= '0;
      closed_base_parity_q <= 1'b0;
      closed_base_word_q   <= '0;
      closed_mode_q        <= CW_MODE_SOQPSK_MIL;
      closed_depth_q       <= '0;
      closed_origin_q      <= 1'b0;
      closed_release_q     <= '0;
    end else if (close) begin
      closed_done_q        <= done_q;
      closed_base_count_q  <= base_count_q;
      closed_base_parity_q <= base_parity_q;
      closed_base_word_q   <= base_word_q;
      closed_mode_q        <= mode_q;
      closed_depth_q       <= depth_q;
      if (step_fire && last_step) begin
        closed_origin_q  <= 1'b0;
        closed_release_q <= release_q + symbol_t'(CW_BLOCK_LENGTH);
      end else begin
        closed_origin_q  <= origin_q;
        closed_release_q <= release_q;
      end
    end else if (step_fire && last_step && closing_q && !tb_final_q) begin
      closed_origin_q  <= 1'b0;
      closed_release_q <= closed_release_q + symbol_t'(CW_BLOCK_LENGTH);
    end
  end

  // Decisions into the staging word
  assign done_word = done_q >> words_log2;
  assign write_slot = done_q[SLOT_WIDTH-1:0] & slot_mask;
  assign write_field = FIELD_INDEX_WIDTH'(
      (32'(write_slot) << states_log2) | 32'(acs_surv_decision_state)
  );

  always_ff @(posedge clk) begin
    for (int unsigned field = 0; field < FIELDS; field++) begin
      if (acs_surv_decision_valid && (write_field == FIELD_INDEX_WIDTH'(field))) begin
        staging_q[field*FIELD_WIDTH+:FIELD_WIDTH] <= {acs_surv_margin, acs_surv_decision};
      end
    end
    if (acs_surv_best_valid) begin
      if (mode_q == CW_MODE_ARTM) begin
        staging_q[BEST_BASE+:CW_STATE_WIDTH] <= acs_surv_best_state;
      end else begin
        for (int unsigned slot = 0; slot < (1 << SLOT_WIDTH); slot++) begin
          if (write_slot == SLOT_WIDTH'(slot)) begin
            staging_q[BEST_BASE+slot*BEST_NIBBLE+:BEST_NIBBLE] <=
                acs_surv_best_state[BEST_NIBBLE-1:0];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pending_q <= 1'b0;
    end else begin
      write_pending_q <= (acs_surv_best_valid && (write_slot == slot_mask))
          || (close && done_partial);
    end
  end

  // A partly filled last word is written at the close, because the new trellis soon overwrites the
  // staging register while the closed one may still need that word.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_address_q <= '0;
    end else if (acs_surv_best_valid || close) begin
      write_address_q <= ADDRESS_WIDTH'(base_word_q + word_t'(done_word));
    end
  end

  // Locked flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_count_q <= '0;
    end else if (seq_surv_valid) begin
      flag_count_q <= flag_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_surv_valid) begin
      flag_q[flag_count_q[FLAG_INDEX_WIDTH-1:0]] <= seq_surv_locked;
    end
  end

  assign flag_lead = flag_count_q - tb_count_q;
  assign flag_ready = (flag_lead != '0) && !flag_lead[CW_SYMBOL_WIDTH-1];

  // Job selection, the closed trellis first and there a due block before the final traceback
  assign closed_block_due = (closed_done_q - closed_release_q)
      >= (symbol_t'({closed_depth_q, 3'b000}) + symbol_t'(CW_BLOCK_LENGTH));
  assign block_due = closing_q ? closed_block_due
      : ((done_q - release_q) >= (depth + symbol_t'(CW_BLOCK_LENGTH)));
  assign final_due = closing_q && !closed_block_due;
  assign start_block = !tb_active_q && block_due;
  assign start_final = !tb_active_q && final_due;

  // Traceback step
  assign step_word = tb_symbol_q >> trace_words_log2;
  assign word_ready = tb_word_valid_q && (tb_word_number_q == step_word);
  assign step_slot = tb_symbol_q[SLOT_WIDTH-1:0] & trace_slot_mask;

  always_comb begin
    if (trace_mode == CW_MODE_ARTM) begin
      stored_best = tb_word_q[BEST_BASE+:CW_STATE_WIDTH];
    end else begin
      stored_best = CW_STATE_WIDTH'(tb_word_q[BEST_BASE+step_slot*BEST_NIBBLE+:BEST_NIBBLE]);
    end
  end

  assign step_state = tb_first_q ? stored_best : tb_state_q;
  assign step_field_index = FIELD_INDEX_WIDTH'((32'(step_slot) << trace_states_log2) | 32'(step_state));
  assign step_field = tb_word_q[step_field_index*FIELD_WIDTH+:FIELD_WIDTH];
  assign step_decision = step_field[CW_LANE_WIDTH-1:0];
  assign step_margin = step_field[FIELD_WIDTH-1-:CW_MARGIN_WIDTH];
  assign handout = tb_final_q || (tb_steps_q <= STEP_WIDTH'(CW_BLOCK_LENGTH));
  assign last_step = tb_steps_q == STEP_WIDTH'(1);
  assign step_fire = tb_active_q && word_ready
      && (!handout || ((fifo_count_q != 2'(FIFO_DEPTH)) && flag_ready));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_active_q <= 1'b0;
      tb_final_q  <= 1'b0;
      tb_first_q  <= 1'b0;
    end else if (start_block || start_final) begin
      tb_active_q <= 1'b1;
      tb_final_q  <= start_final;
      tb_first_q  <= 1'b1;
    end else if (step_fire) begin
      tb_active_q <= !last_step;
      tb_first_q  <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_symbol_q <= '0;
      tb_count_q  <= '0;
      tb_steps_q  <= '0;
      tb_state_q  <= '0;
    end else if (start_block) begin
      tb_symbol_q <= trace_release + trace_depth + symbol_t'(CW_BLOCK_LENGTH - 1);
      tb_count_q <= trace_base_count + trace_release + trace_depth + symbol_t'(CW_BLOCK_LENGTH - 1);
      tb_steps_q <= STEP_WIDTH'(trace_depth + symbol_t'(CW_BLOCK_LENGTH));
    end else if (start_final) begin
      tb_symbol_q <= closed_done_q - 1'b1;
      tb_count_q  <= closed_base_count_q + closed_done_q - 1'b1;
      tb_steps_q  <= STEP_WIDTH'(closed_done_q - closed_release_q);
    end else if (step_fire) begin
      tb_symbol_q <= tb_symbol_q - 1'b1;
      tb_count_q <= tb_count_q - 1'b1;
      tb_steps_q <= tb_steps_q - 1'b1;
      tb_state_q <= predecessor(
          trace_mode, trace_base_parity ^ tb_symbol_q[0], step_state, step_decision
      );
    end
  end

  // Word fetch. The newest word may still sit in the staging register, and the next older word is
  // read while the last symbol of the current one steps. A block of D + 8 steps then takes 64
  // cycles with 4 states and 113 with 32 at D = 48, against 144 and 336 for 8 short symbols.
  assign fetch_needed = tb_active_q && !word_ready && !tb_read_pending_q;
  assign fetch_from_staging = !closing_q && (step_word == done_word);
  assign prefetch = step_fire && !last_step && (step_slot == '0);
  assign ram_read = !write_pending_q && ((fetch_needed && !fetch_from_staging) || prefetch);
  assign ram_read_number = prefetch ? step_word - 1'b1 : step_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_word_valid_q   <= 1'b0;
      tb_read_pending_q <= 1'b0;
    end else begin
      tb_read_pending_q <= ram_read;
      if (start_block || start_final) begin
        tb_word_valid_q <= 1'b0;
      end else if (tb_read_pending_q || (fetch_needed && fetch_from_staging)) begin
        tb_word_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ram_read) begin
      tb_read_number_q <= ram_read_number;
    end
    if (tb_read_pending_q) begin
      tb_word_q        <= ram_read_data;
      tb_word_number_q <= tb_read_number_q;
    end else if (fetch_needed && fetch_from_staging) begin
      tb_word_q        <= staging_q;
      tb_word_number_q <= step_word;
    end
  end

  // RAM, a write always wins the port
  assign ram_select = write_pending_q || ram_read;
  assign ram_address = write_pending_q ? write_address_q
      : ADDRESS_WIDTH'(trace_base_word + word_t'(ram_read_number));

  cw_sram_1p #(
      .DEPTH(CW_SURV_DEPTH),
      .WIDTH(CW_SURV_WIDTH)
  ) u_ram (
      .clk         (clk),
      .rst_n       (rst_n),
      .chip_select (ram_select),
      .write_enable(write_pending_q),
      .address     (ram_address),
      .write_data  (staging_q),
      .read_data   (ram_read_data)
  );

  // Output queue
  assign fifo_push = step_fire && handout;
  assign fifo_pop = surv_bitout_valid && surv_bitout_ready;
  assign fifo_entry = '{
          symbol: '{
              count: tb_count_q,
              state: step_state,
              decision: step_decision,
              margin: step_margin,
              locked: flag_q[tb_count_q[FLAG_INDEX_WIDTH-1:0]],
              trellis_first: trace_origin && (tb_symbol_q == '0),
              mode: trace_mode
          },
          block_last: last_step
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_write_q <= 1'b0;
      fifo_read_q  <= 1'b0;
      fifo_count_q <= '0;
    end else begin
      if (fifo_push) begin
        fifo_write_q <= !fifo_write_q;
      end
      if (fifo_pop) begin
        fifo_read_q <= !fifo_read_q;
      end
      fifo_count_q <= fifo_count_q + 2'(fifo_push) - 2'(fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_push) begin
      fifo_q[fifo_write_q] <= fifo_entry;
    end
  end

  assign surv_bitout_valid = fifo_count_q != '0;
  assign surv_bitout_symbol = fifo_q[fifo_read_q].symbol;
  assign surv_bitout_block_last = fifo_q[fifo_read_q].block_last;

endmodule
