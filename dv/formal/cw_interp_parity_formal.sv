// Formal harness for the ARTM index parity in the tags of cw_interp
module cw_interp_parity_formal
  import cw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              freq_interp_valid,
    input cw_sample_record_t record,
    input logic              apply_pending,
    input logic              apply_flushing,
    input logic              parity_offset
);

  localparam int unsigned HistoryDepth = 8;
  localparam int unsigned HistoryIndexWidth = $clog2(HistoryDepth);

  cw_chan_cfg_t            pending_cfg;
  cw_sample_record_t       interp_record;
  logic                    apply_take;
  logic                    ingress_taken;
  logic                    symbol_valid;
  cw_symbol_report_t       symbol_report;
  logic                    mf_valid;
  cw_interpolant_t         interpolant;
  logic              [3:0] mf_pending;

  always_comb begin
    pending_cfg               = '0;
    pending_cfg.parity_offset = parity_offset;
  end

  cw_interp u_interp (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .ctrl_chan_pending_cfg      (pending_cfg),
      .ctrl_chan_apply_pending    (apply_pending),
      .ctrl_chan_apply_flushing   (apply_flushing),
      .interp_ctrl_apply_take     (apply_take),
      .freq_interp_valid          (freq_interp_valid),
      .freq_interp_record         (interp_record),
      .interp_ingress_taken       (ingress_taken),
      .interp_ingress_symbol_valid(symbol_valid),
      .interp_ingress_symbol      (symbol_report),
      .interp_mf_valid            (mf_valid),
      .interp_mf_interpolant      (interpolant),
      .interp_mf_pending          (mf_pending)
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

  // Samples in index order, at least CW_SAMPLE_SPACING cycles apart. Gaps are cut at MaxGap cycles,
  // by which time the interpolator has gone idle, so a longer gap changes nothing but the wait
  // (IdleAfterGap below). That keeps the induction short.
  localparam int unsigned MaxGap = 16;

  logic [CW_INDEX_WIDTH-1:0] samples_q;
  logic [               4:0] gap_q;

  always_comb begin
    interp_record       = record;
    interp_record.index = samples_q;
  end

  // Control unit: the pending set changes only in the cycle after a take, and no new set is applied
  // before the first tag of the last epoch has left. The real control unit waits much longer, until
  // the survivor memory hands that symbol out.
  logic                                   apply_take_prev_q;
  logic                                   apply_pending_prev_q;
  logic                                   parity_offset_prev_q;
  logic                                   epoch_open_q;

  // Model of the active offset: the flip bit after each of the last eight samples, and the offset of
  // the current and the previous epoch
  logic                                   epoch_model_q;
  logic           [                  1:0] offset_model_q;
  logic                                   flip_model_q;
  logic                                   flip_event;
  logic                                   flip_next;
  logic           [     HistoryDepth-1:0] flip_history_q;
  logic                                   tag_out;
  cw_symbol_tag_t                         tag;
  logic                                   tag_flip;
  logic           [                  3:0] tags_q;
  logic                                   last_flip_q;
  logic                                   tagged_q;
  logic           [                  3:0] tag_age;
  logic                                   arrived_q;
  logic           [                  1:0] arrivals_q;
  logic                                   strobe_flip_q;
  logic           [HistoryIndexWidth-1:0] newest;

  assign flip_event = freq_interp_valid && record.feedback.correction_valid
      && record.feedback.correction.parity_flip;
  assign flip_next = flip_model_q ^ flip_event;
  assign tag_out = mf_valid && interpolant.phase == 2'd0;
  assign tag = interpolant.tag;
  assign tag_flip = flip_history_q[tag.sample_index[HistoryIndexWidth-1:0]];
  assign tag_age = samples_q[3:0] - tag.sample_index[3:0];
  assign newest = HistoryIndexWidth'(samples_q - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      samples_q            <= '0;
      gap_q                <= 5'(CW_SAMPLE_SPACING);
      apply_take_prev_q    <= 1'b0;
      apply_pending_prev_q <= 1'b0;
      epoch_open_q         <= 1'b0;
      epoch_model_q        <= 1'b0;
      flip_model_q         <= 1'b0;
      flip_history_q       <= '0;
      tags_q               <= '0;
      tagged_q             <= 1'b0;
      last_flip_q          <= 1'b0;
    end else begin
      if (freq_interp_valid) begin
        samples_q                                        <= samples_q + 1'b1;
        gap_q                                            <= 5'd1;
        flip_model_q                                     <= flip_next;
        flip_history_q[samples_q[HistoryIndexWidth-1:0]] <= flip_next;
      end else if (gap_q != 5'(MaxGap)) begin
        gap_q <= gap_q + 1'b1;
      end
      apply_take_prev_q    <= apply_take;
      apply_pending_prev_q <= apply_pending;
      if (apply_take) begin
        epoch_model_q <= !epoch_model_q;
        epoch_open_q  <= 1'b1;
      end else if (tag_out && tag.epoch == epoch_model_q) begin
        epoch_open_q <= 1'b0;
      end
      if (tag_out) begin
        tags_q      <= tags_q + 1'b1;
        tagged_q    <= 1'b1;
        last_flip_q <= tag_flip;
      end
    end
  end

  always_ff @(posedge clk) begin
    parity_offset_prev_q <= parity_offset;
  end

  // Second beats of on-time interpolants in the Farrow datapath or being issued, one per tag waiting
  logic [3:0] on_time_beats;

  always_comb begin
    on_time_beats = 4'(u_interp.beat_valid && u_interp.beat_component && u_interp.phase_q == 2'd1);
    for (int stage = 0; stage < 8; stage++) begin
      on_time_beats += 4'(u_interp.farrow_valid_q[stage] && u_interp.farrow_beat_q[stage].component
          && u_interp.farrow_beat_q[stage].phase == 2'd0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_model_q <= '0;
      arrived_q      <= 1'b0;
      arrivals_q     <= '0;
      strobe_flip_q  <= 1'b0;
    end else begin
      offset_model_q[epoch_model_q] <= parity_offset;
      if (freq_interp_valid) begin
        arrived_q <= 1'b1;
        if (arrivals_q != 2'd3) begin
          arrivals_q <= arrivals_q + 1'b1;
        end
      end
      if (symbol_valid) begin
        strobe_flip_q <= flip_history_q[symbol_report.basepoint[HistoryIndexWidth-1:0]];
      end
    end
  end

  always_comb begin
    if (started) begin
      if (gap_q < 5'(CW_SAMPLE_SPACING)) begin
        assume (!freq_interp_valid);
      end
      if (gap_q == 5'(MaxGap)) begin
        assume (freq_interp_valid);
      end
      if (record.feedback.correction_valid && record.feedback.correction.parity_flip) begin
        assume (record.feedback.correction.flush);
      end
      if (!apply_take_prev_q) begin
        assume (parity_offset == parity_offset_prev_q);
      end
      if (apply_pending_prev_q && !apply_take_prev_q) begin
        assume (apply_pending);
      end
      if (apply_take_prev_q) begin
        assume (!apply_pending);
      end
      if (!apply_pending_prev_q && epoch_open_q) begin
        assume (!apply_pending);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      if (tag_out) begin
        // The flip history reaches back far enough. Only the low bits of the indexes and counts are
        // compared, because they are all the parity needs and they keep the proof small.
        TagBasepointRecent : assert (tag_age != '0 && tag_age <= 4'(HistoryDepth));

        // Symbols counted from the start
        TagCountInOrder : assert (tag.count[3:0] == tags_q);

        // Parity is the count, the offset of the tag's epoch and the flip bit at its basepoint
        TagParity : assert (tag.parity == (tag.count[0] ^ offset_model_q[tag.epoch] ^ tag_flip));

        // The first symbol under a new flip bit opens a trellis
        if (tagged_q && tag_flip != last_flip_q) begin
          FlipOpensTrellis : assert (tag.flush);
        end
      end

      // Invariants at each arrival, where the pipeline has settled: the flip bit of the design lags the
      // model by the two basepoints not yet issued, and counts, epoch and offsets agree
      if (freq_interp_valid && arrivals_q != '0) begin
        HistoryNewest : assert (flip_history_q[newest] == flip_model_q);
        FlipsFlush :
        assert ((!u_interp.newer_q.parity_flip || u_interp.newer_q.flush)
        && (!u_interp.flip_request_q || u_interp.flush_request_q));
      end
      if (freq_interp_valid && arrivals_q == 2'd1) begin
        FirstBasepoint : assert (flip_model_q == u_interp.newer_q.parity_flip);
      end
      if (freq_interp_valid && u_interp.older_valid_q) begin
        OlderFlipFlushes : assert (!u_interp.older_q.parity_flip || u_interp.older_q.flush);
        FlipLagsModel :
        assert (flip_model_q == (u_interp.flip_q ^ u_interp.older_q.parity_flip
        ^ u_interp.newer_q.parity_flip));
        HistoryNewer :
        assert (flip_history_q[newest-1'b1] == (u_interp.flip_q ^ u_interp.older_q.parity_flip));
        if (arrivals_q == 2'd3) begin
          HistoryIssued : assert (flip_history_q[newest-2'd2] == u_interp.flip_q);
        end
        BasepointLags : assert (u_interp.basepoint_q[3:0] + 4'd2 == samples_q[3:0]);
        if (u_interp.flip_q != strobe_flip_q) begin
          FlushAfterFlip : assert (u_interp.flush_pending_q);
        end
      end
      if (freq_interp_valid) begin
        BasepointsAfterTwo :
        assert (u_interp.older_valid_q == (arrivals_q >= 2'd2)
        && u_interp.newer_valid_q == (arrivals_q != 2'd0));
        EpochMatches : assert (u_interp.epoch_q == epoch_model_q);
        if (arrived_q) begin
          OffsetsMatch : assert (u_interp.epoch_parity_q == offset_model_q);
        end
      end
      if (arrivals_q != 2'd3) begin
        NothingIssued :
        assert (u_interp.beat_q == '0 && u_interp.farrow_valid_q == '0 && u_interp.tag_count_q == '0
        && !u_interp.flip_q && u_interp.basepoint_q == '0 && u_interp.symbol_count_q == '0
        && tags_q == '0 && !tagged_q && !mf_valid && !symbol_valid && !apply_take && !epoch_model_q
        && !u_interp.epoch_q && !epoch_open_q && !strobe_flip_q && !last_flip_q
        && u_interp.flush_pending_q && u_interp.phase_q == '0 && flip_history_q[7:3] == '0);
      end
      ArrivedMatches : assert (arrived_q == u_interp.started_q && arrived_q == (arrivals_q != '0));
      if (arrivals_q != 2'd3) begin
        ArrivalsCounted : assert (samples_q == CW_INDEX_WIDTH'(arrivals_q));
      end
      if (!arrived_q) begin
        NothingBeforeFirstSample :
        assert (u_interp.epoch_parity_q == '0 && !offset_model_q[1] && !epoch_model_q
        && !u_interp.epoch_q && !flip_model_q && flip_history_q == '0);
      end
      if (u_interp.tag_count_q == '0 && !tag_out) begin
        LastTagIsLastStrobe : assert (last_flip_q == strobe_flip_q);
      end
      TagPerOnTimeBeat :
      assert (2'(on_time_beats) == u_interp.tag_count_q && on_time_beats <= 4'd2);
      TagFifoPointers :
      assert (u_interp.tag_count_q <= 2'd2
      && u_interp.tag_write_q == (u_interp.tag_read_q ^ u_interp.tag_count_q[0]));
      SymbolsCounted :
      assert (u_interp.symbol_count_q[3:0] == tags_q + 4'(u_interp.tag_count_q) + 4'(tag_out));

      // Nothing is left in flight once a gap reaches its cut
      if (gap_q == 5'(MaxGap)) begin
        IdleAfterGap :
        assert (u_interp.stage_q == '0 && u_interp.beat_q == '0 && u_interp.farrow_valid_q == '0
        && u_interp.tag_count_q == '0 && !mf_valid && !symbol_valid && !apply_take);
      end

      // Reachability
      FlipReached : cover (tag_out && tagged_q && tag_flip != last_flip_q);
      OffsetChangeReached :
      cover (tag_out && epoch_open_q && tag.epoch == epoch_model_q
      && offset_model_q[0] != offset_model_q[1]);
      FlipUnderOffset :
      cover (tag_out && tagged_q && tag_flip != last_flip_q && offset_model_q[tag.epoch]);
    end
  end

endmodule
