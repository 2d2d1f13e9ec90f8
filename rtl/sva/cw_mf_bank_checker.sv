// Checker for cw_mf_bank
module cw_mf_bank_checker
  import cw_pkg::*;
  import cw_checker_pkg::*;
#(
    parameter int unsigned INDEX_WIDTH = 7,
    parameter int unsigned QUEUE_DEPTH = 10,
    parameter int unsigned QUEUE_COUNT_WIDTH = 4,
    parameter int unsigned LOAD_COUNT_WIDTH = 7
) (
    input logic                                                             clk,
    input logic                                                             rst_n,
    input logic                                                             interp_mf_valid,
    input cw_interpolant_t                                                  interp_mf_interpolant,
    input logic                                                             mf_bm_valid,
    input logic                                                             mf_bm_ready,
    input cw_mf_record_t                                                    mf_bm_record,
    input logic                                                             interp_mf_apply_take,
    input logic                                                             mf_coef_read_request,
    input logic            [CW_COEF_ADDR_WIDTH-1:0]                         mf_coef_read_address,
    input logic                                                             coef_mf_read_ready,
    input logic                                                             coef_mf_read_valid,
    input logic            [CW_COEF_DATA_WIDTH-1:0]                         coef_mf_read_data,
    input logic                                                             mf_ctrl_load_busy,
    input logic            [       INDEX_WIDTH-1:0]                         ring_fill,
    input logic            [ QUEUE_COUNT_WIDTH-1:0]                         queue_count_q,
    input logic                                                             queue_push,
    input logic                                                             queue_pop,
    input logic                                                             loading,
    input logic                                                             loading_active,
    input logic                                                             loading_staging,
    input logic                                                             issuing,
    input logic                                                             cache_valid_q,
    input logic                                                             staging_valid_q,
    input logic                                                             stage_start_q,
    input logic            [  LOAD_COUNT_WIDTH-1:0]                         load_issued_q,
    input logic            [  LOAD_COUNT_WIDTH-1:0]                         load_received_q,
    input logic            [  LOAD_COUNT_WIDTH-1:0]                         load_total_q,
    input cw_mode_e                                                         pending_mode,
    input logic            [       CW_NUM_PULSES:0][CW_TAP_COUNT_WIDTH-1:0] pending_tap_count,
    input logic            [       CW_NUM_PULSES:0][CW_TAP_START_WIDTH-1:0] pending_tap_start,
    input logic            [                   3:0]                         pending_mf_shift,
    input logic                                                             record_start,
    input logic                                                             reserve_free,
    input logic                                                             result_commit,
    input logic                                                             commit_reserved
);

  logic armed;
  logic checks_on;

  cw_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  assign checks_on = rst_n & armed;

  logic [1:0] phase_q;
  logic [CW_SYMBOL_WIDTH-1:0] record_count_q;

  // Expected sequences
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
      record_count_q <= '0;
    end else begin
      if (interp_mf_valid) begin
        phase_q <= phase_q + 1'b1;
      end
      if (mf_bm_valid && mf_bm_ready) begin
        record_count_q <= record_count_q + 1'b1;
      end
    end
  end

  // Interpolant ring and tag queue
  PhaseInOrder :
  assert property (@(posedge clk) disable iff (!checks_on)
    interp_mf_valid |-> interp_mf_interpolant.phase == phase_q);

  RingNeverOverwritesNeeded :
  assert property (@(posedge clk) disable iff (!checks_on)
    interp_mf_valid |-> ring_fill < INDEX_WIDTH'(CW_RING_DEPTH));

  QueueNoOverflow :
  assert property (@(posedge clk) disable iff (!checks_on)
    queue_push && !queue_pop |-> queue_count_q < QUEUE_COUNT_WIDTH'(QUEUE_DEPTH));

  QueueNoUnderflow :
  assert property (@(posedge clk) disable iff (!checks_on) queue_pop |-> queue_count_q != '0);

  // Cache load
  ReadOnlyWhileLoading :
  assert property (@(posedge clk) disable iff (!checks_on)
    mf_coef_read_request |-> loading && mf_ctrl_load_busy);

  ReadIssuedWithinLoad :
  assert property (@(posedge clk) disable iff (!checks_on)
    mf_coef_read_request && coef_mf_read_ready |-> load_issued_q < load_total_q);

  ReturnExpected :
  assert property (@(posedge clk) disable iff (!checks_on)
    coef_mf_read_valid |-> loading && load_received_q < load_issued_q);

  IssueOnlyFromCache :
  assert property (@(posedge clk) disable iff (!checks_on)
    issuing |-> cache_valid_q && !loading_active);

  // Staging handshake. An epoch starts only after the start load, and only once the staging cache of the
  // epoch before has been copied, so a single load engine serves both.
  TakeAfterStartLoad :
  assert property (@(posedge clk) disable iff (!checks_on)
    interp_mf_apply_take |-> cache_valid_q && !loading);

  StagingStartsIdle :
  assert property (@(posedge clk) disable iff (!checks_on)
    stage_start_q |-> cache_valid_q && !loading && !staging_valid_q);

  StagingNotReloaded :
  assert property (@(posedge clk) disable iff (!checks_on) loading_staging |-> !staging_valid_q);

  // Configuration epochs at the bank. A set is read from the pending set at the first edge out of reset and
  // at the edge after each take, when the control unit has copied the new set, and the bank reads it until
  // the epoch's first record has left. Records leave in order, and an epoch starts only once the record of
  // the one before has left, so each record's set is told by the epoch bits at the output.
  typedef struct packed {
    cw_mode_e                                       mode;
    logic [CW_NUM_PULSES:0][CW_TAP_COUNT_WIDTH-1:0] tap_count;
    logic [CW_NUM_PULSES:0][CW_TAP_START_WIDTH-1:0] tap_start;
    logic [3:0]                                     mf_shift;
  } filter_set_t;

  localparam int unsigned EPOCH_COUNT_WIDTH = 3;

  filter_set_t                         pending_set;
  filter_set_t                         set_q          [2];
  logic                                started_q;
  logic                                take_q;
  logic                                set_open_q;
  logic        [EPOCH_COUNT_WIDTH-1:0] takes_q;
  logic        [EPOCH_COUNT_WIDTH-1:0] sets_out_q;
  logic                                out_seen_q;
  logic                                out_epoch_q;
  logic                                out_slot_q;
  logic                                load_slot;
  logic                                record_out;
  logic                                record_new_set;
  logic                                record_slot;

  assign pending_set = '{
          mode: pending_mode,
          tap_count: pending_tap_count,
          tap_start: pending_tap_start,
          mf_shift: pending_mf_shift
      };
  assign load_slot = takes_q[0];
  assign record_out = mf_bm_valid && mf_bm_ready;
  assign record_new_set = record_out && (!out_seen_q || mf_bm_record.tag.epoch != out_epoch_q);
  assign record_slot = record_new_set ? !out_slot_q : out_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q   <= 1'b0;
      take_q      <= 1'b0;
      set_open_q  <= 1'b0;
      takes_q     <= '0;
      sets_out_q  <= '0;
      out_seen_q  <= 1'b0;
      out_epoch_q <= 1'b0;
      out_slot_q  <= 1'b1;
    end else begin
      started_q <= 1'b1;
      take_q    <= interp_mf_apply_take;
      if (interp_mf_apply_take) begin
        takes_q <= takes_q + 1'b1;
      end
      if (!started_q || take_q) begin
        set_open_q <= 1'b1;
      end else if (record_new_set) begin
        set_open_q <= 1'b0;
      end
      if (record_out) begin
        out_seen_q  <= 1'b1;
        out_epoch_q <= mf_bm_record.tag.epoch;
        out_slot_q  <= record_slot;
      end
      if (record_new_set) begin
        sets_out_q <= sets_out_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!started_q || take_q) begin
      set_q[load_slot] <= pending_set;
    end
  end

  // Every field that the load and the epoch switch read, from the start of the load until the epoch's first
  // record has left the bank
  LoadSetStable :
  assert property (@(posedge clk) disable iff (!checks_on) set_open_q |-> pending_set == set_q[load_slot]);

  TakeAfterEpochOut :
  assert property (@(posedge clk) disable iff (!checks_on)
    interp_mf_apply_take |-> sets_out_q == takes_q + 1'b1);

  EpochOutAfterTake :
  assert property (@(posedge clk) disable iff (!checks_on)
    record_new_set |-> sets_out_q != takes_q + 1'b1);

  // Slots and words of a set (numerics, "Matched-filter bank")
  function automatic int unsigned pulse_slot(cw_mode_e mode, int unsigned pulse, logic parity);
    int unsigned slot;
    case (mode)
      CW_MODE_SOQPSK_MIL: slot = pulse == CW_NUM_PULSES ? 2 : pulse;
      CW_MODE_SOQPSK_TG: slot = pulse == CW_NUM_PULSES ? 5 : 3 + pulse;
      CW_MODE_PCMFM: slot = pulse == CW_NUM_PULSES ? 7 : 6;
      default: slot = 8 + 4 * 32'(parity) + pulse;
    endcase
    return slot;
  endfunction

  function automatic logic word_in_set(cw_mode_e mode,
                                       logic [CW_NUM_PULSES:0][CW_TAP_COUNT_WIDTH-1:0] tap_count,
                                       logic [CW_COEF_ADDR_WIDTH-1:0] address);
    logic found;
    found = 1'b0;
    for (int unsigned pulse = 0; pulse <= CW_NUM_PULSES; pulse++) begin
      for (int unsigned parity = 0; parity < 2; parity++) begin
        if ((parity == 0 || mode == CW_MODE_ARTM) && 32'(address[7:4]) == pulse_slot(
                mode, pulse, parity[0]
            ) && 32'(address[3:0]) < (pulse_taps(
                mode, tap_count[pulse], pulse
            ) + 1) / 2) begin
          found = 1'b1;
        end
      end
    end
    return found;
  endfunction

  // Words as the loads read them, by RAM address, one image for each of the two sets that can be in use
  localparam int unsigned RETURNS_DEPTH = 4;
  localparam int unsigned RETURNS_WIDTH = $clog2(RETURNS_DEPTH);

  logic [CW_COEF_DATA_WIDTH-1:0]                    image_q         [            2] [CW_COEF_DEPTH];
  logic [                   1:0][CW_COEF_DEPTH-1:0] image_loaded_q;
  logic [CW_COEF_ADDR_WIDTH-1:0]                    return_address_q[RETURNS_DEPTH];
  logic [     RETURNS_WIDTH-1:0]                    return_write_q;
  logic [     RETURNS_WIDTH-1:0]                    return_read_q;
  logic [       RETURNS_WIDTH:0]                    return_level_q;
  logic                                             read_accepted;

  assign read_accepted = mf_coef_read_request && coef_mf_read_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      image_loaded_q <= '0;
      return_write_q <= '0;
      return_read_q  <= '0;
      return_level_q <= '0;
    end else begin
      if (interp_mf_apply_take) begin
        image_loaded_q[!load_slot] <= '0;
      end
      if (coef_mf_read_valid) begin
        image_loaded_q[load_slot][return_address_q[return_read_q]] <= 1'b1;
      end
      if (read_accepted) begin
        return_write_q <= return_write_q + 1'b1;
      end
      if (coef_mf_read_valid) begin
        return_read_q <= return_read_q + 1'b1;
      end
      return_level_q <= return_level_q + (RETURNS_WIDTH + 1)'(read_accepted)
          - (RETURNS_WIDTH + 1)'(coef_mf_read_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (read_accepted) begin
      return_address_q[return_write_q] <= mf_coef_read_address;
    end
    if (coef_mf_read_valid) begin
      image_q[load_slot][return_address_q[return_read_q]] <= coef_mf_read_data;
    end
  end

  ReadInSet :
  assert property (@(posedge clk) disable iff (!checks_on)
    read_accepted |-> started_q && !take_q && word_in_set(
      set_q[load_slot].mode, set_q[load_slot].tap_count, mf_coef_read_address
  ));

  ReturnOfRead :
  assert property (@(posedge clk) disable iff (!checks_on) coef_mf_read_valid |-> return_level_q != '0);

  // Interpolants since reset, and the on-time one of each symbol still to leave as a record
  localparam int unsigned HISTORY_DEPTH = 256;
  localparam int unsigned HISTORY_WIDTH = $clog2(HISTORY_DEPTH);
  localparam int unsigned SYMBOLS_DEPTH = 32;
  localparam int unsigned SYMBOLS_WIDTH = $clog2(SYMBOLS_DEPTH);
  localparam int unsigned COUNT_WIDTH = 32;

  cw_sample_t                         history_q      [HISTORY_DEPTH];
  logic           [  COUNT_WIDTH-1:0] interpolants_q;
  logic           [  COUNT_WIDTH-1:0] symbol_index_q [SYMBOLS_DEPTH];
  cw_symbol_tag_t                     symbol_tag_q   [SYMBOLS_DEPTH];
  logic           [SYMBOLS_WIDTH-1:0] symbol_write_q;
  logic           [SYMBOLS_WIDTH-1:0] symbol_read_q;
  logic           [  SYMBOLS_WIDTH:0] symbol_level_q;
  logic                               symbol_push;

  assign symbol_push = interp_mf_valid && interp_mf_interpolant.phase == 2'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interpolants_q <= '0;
      symbol_write_q <= '0;
      symbol_read_q  <= '0;
      symbol_level_q <= '0;
    end else begin
      if (interp_mf_valid) begin
        interpolants_q <= interpolants_q + 1'b1;
      end
      if (symbol_push) begin
        symbol_write_q <= symbol_write_q + 1'b1;
      end
      if (record_out) begin
        symbol_read_q <= symbol_read_q + 1'b1;
      end
      symbol_level_q <= symbol_level_q + (SYMBOLS_WIDTH + 1)'(symbol_push)
          - (SYMBOLS_WIDTH + 1)'(record_out);
    end
  end

  always_ff @(posedge clk) begin
    if (interp_mf_valid) begin
      history_q[interpolants_q[HISTORY_WIDTH-1:0]] <= interp_mf_interpolant.sample;
    end
    if (symbol_push) begin
      symbol_index_q[symbol_write_q] <= interpolants_q;
      symbol_tag_q[symbol_write_q]   <= interp_mf_interpolant.tag;
    end
  end

  SymbolsFit :
  assert property (@(posedge clk) disable iff (!checks_on)
    symbol_push |-> symbol_level_q < (SYMBOLS_WIDTH + 1)'(SYMBOLS_DEPTH));

  // Each record from the numerics, y = sat_16(rsh(sum x(4m + start + i) * c[i], mf_shift)), over the
  // interpolants from the on-time one of its symbol and the words its epoch's load read. The loop runs only in
  // the cycle a record leaves, because it would otherwise run at every interpolant.
  cw_cplx16_t [CW_NUM_PULSES:0] expected_y;
  logic                         record_has_symbol;
  logic                         record_window_in;
  logic                         record_taps_loaded;

  function automatic logic signed [CW_MF_WIDTH-1:0] round_saturate(longint sum, logic [3:0] shift);
    longint value;
    value = shift == '0 ? sum : (sum + (64'sd1 <<< (shift - 1'b1))) >>> shift;
    if (value > 64'sd32767) value = 64'sd32767;
    if (value < -64'sd32768) value = -64'sd32768;
    return CW_MF_WIDTH'(value);
  endfunction

  always_comb begin
    filter_set_t set;
    logic [COUNT_WIDTH-1:0] on_time;
    logic [COUNT_WIDTH-1:0] received;
    logic [COUNT_WIDTH-1:0] position;
    logic [CW_COEF_ADDR_WIDTH-1:0] address;
    logic signed [CW_TAP_WIDTH-1:0] tap;
    longint sum_i;
    longint sum_q;
    int unsigned taps;
    int unsigned slot;
    set = '0;
    on_time = '0;
    received = '0;
    position = '0;
    address = '0;
    tap = '0;
    taps = 0;
    slot = 0;
    sum_i = 0;
    sum_q = 0;
    expected_y = '0;
    record_has_symbol = symbol_level_q != '0;
    record_window_in = 1'b1;
    record_taps_loaded = 1'b1;
    if (record_out) begin
      set = set_q[record_slot];
      on_time = symbol_index_q[symbol_read_q];
      for (int unsigned pulse = 0; pulse <= CW_NUM_PULSES; pulse++) begin
        taps  = pulse_taps(set.mode, set.tap_count[pulse], pulse);
        slot  = pulse_slot(set.mode, pulse, mf_bm_record.tag.parity);
        sum_i = 0;
        sum_q = 0;
        if (taps != 0) begin
          position = on_time + COUNT_WIDTH'(set.tap_start[pulse]);
          received = interpolants_q - on_time;
          record_window_in &= received >= COUNT_WIDTH'(set.tap_start[pulse]) + COUNT_WIDTH'(taps)
              && received <= COUNT_WIDTH'(HISTORY_DEPTH);
          for (int unsigned index = 0; index < taps; index++) begin
            address = CW_COEF_ADDR_WIDTH'(16 * slot + index / 2);
            record_taps_loaded &= image_loaded_q[record_slot][address];
            tap = index[0] ? image_q[record_slot][address][2*CW_TAP_WIDTH-1:CW_TAP_WIDTH] :
                image_q[record_slot][address][CW_TAP_WIDTH-1:0];
            sum_i += longint'(history_q[position[HISTORY_WIDTH-1:0]].i) * longint'(tap);
            sum_q += longint'(history_q[position[HISTORY_WIDTH-1:0]].q) * longint'(tap);
            position = position + 1'b1;
          end
          expected_y[pulse] = '{
              q: round_saturate(sum_q, set.mf_shift),
              i: round_saturate(sum_i, set.mf_shift)
          };
        end
      end
    end
  end

  RecordTagKept :
  assert property (@(posedge clk) disable iff (!checks_on)
    record_out |-> record_has_symbol && mf_bm_record.tag == symbol_tag_q[symbol_read_q]);

  RecordWindowReceived :
  assert property (@(posedge clk) disable iff (!checks_on) record_out |-> record_window_in);

  RecordTapsLoaded :
  assert property (@(posedge clk) disable iff (!checks_on) record_out |-> record_taps_loaded);

  RecordFromEpochTaps :
  assert property (@(posedge clk) disable iff (!checks_on)
    record_out |-> mf_bm_record.y == expected_y[CW_NUM_PULSES-1:0]
        && mf_bm_record.y_el == expected_y[CW_NUM_PULSES]);

  // Output buffer
  ReserveFreeEntry :
  assert property (@(posedge clk) disable iff (!checks_on) record_start |-> reserve_free);

  CommitReservedEntry :
  assert property (@(posedge clk) disable iff (!checks_on) result_commit |-> commit_reserved);

  RecordHeld :
  assert property (@(posedge clk) disable iff (!checks_on)
    mf_bm_valid && !mf_bm_ready |=> mf_bm_valid && $stable(
      mf_bm_record
  ));

  RecordInOrder :
  assert property (@(posedge clk) disable iff (!checks_on)
    mf_bm_valid |-> mf_bm_record.tag.count == record_count_q);

  StrobesKnown :
  assert property (@(posedge clk) disable iff (!checks_on) !$isunknown(
      {mf_bm_valid, mf_coef_read_request, mf_ctrl_load_busy}
  ));

  RecordKnown :
  assert property (@(posedge clk) disable iff (!checks_on) mf_bm_valid |-> !$isunknown(
      mf_bm_record
  ));

endmodule

bind cw_mf_bank cw_mf_bank_checker #(
    .INDEX_WIDTH      (INDEX_WIDTH),
    .QUEUE_DEPTH      (QUEUE_DEPTH),
    .QUEUE_COUNT_WIDTH(QUEUE_COUNT_WIDTH),
    .LOAD_COUNT_WIDTH (LOAD_COUNT_WIDTH)
) u_cw_mf_bank_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .interp_mf_valid      (interp_mf_valid),
    .interp_mf_interpolant(interp_mf_interpolant),
    .mf_bm_valid          (mf_bm_valid),
    .mf_bm_ready          (mf_bm_ready),
    .mf_bm_record         (mf_bm_record),
    .interp_mf_apply_take (interp_mf_apply_take),
    .mf_coef_read_request (mf_coef_read_request),
    .mf_coef_read_address (mf_coef_read_address),
    .coef_mf_read_ready   (coef_mf_read_ready),
    .coef_mf_read_valid   (coef_mf_read_valid),
    .coef_mf_read_data    (coef_mf_read_data),
    .mf_ctrl_load_busy    (mf_ctrl_load_busy),
    .ring_fill            (ring_fill),
    .queue_count_q        (queue_count_q),
    .queue_push           (queue_push),
    .queue_pop            (queue_pop),
    .loading              (load_state_q != LOAD_IDLE),
    .loading_active       (load_state_q == LOAD_ACTIVE),
    .loading_staging      (load_state_q == LOAD_STAGING),
    .issuing              (beat_valid),
    .cache_valid_q        (cache_valid_q),
    .staging_valid_q      (staging_valid_q),
    .stage_start_q        (stage_start_q),
    .load_issued_q        (load_issued_q),
    .load_received_q      (load_received_q),
    .load_total_q         (load_total_q),
    .pending_mode         (ctrl_chan_pending_cfg.mode),
    .pending_tap_count    (ctrl_chan_pending_cfg.tap_count),
    .pending_tap_start    (ctrl_chan_pending_cfg.tap_start),
    .pending_mf_shift     (ctrl_chan_pending_cfg.mf_shift),
    .record_start         (record_start),
    .reserve_free         (!out_reserved_q[out_write_q]),
    .result_commit        (valid_d_q && result_d_q.commit),
    .commit_reserved      (out_reserved_q[result_d_q.entry] && !out_committed_q[result_d_q.entry])
);
