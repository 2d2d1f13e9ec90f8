// Checker for cw_interp
module cw_interp_checker
  import cw_pkg::*;
#(
    parameter int unsigned PENDING_WIDTH = 4
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   freq_interp_valid,
    input logic            [  CW_INDEX_WIDTH-1:0] freq_interp_index,
    input logic                                   freq_interp_correction_valid,
    input logic                                   freq_interp_flip,
    input logic                                   freq_interp_flush,
    input logic            [   CW_SLIP_WIDTH-1:0] freq_interp_slip,
    input logic                                   parity_offset,
    input logic                                   ctrl_chan_apply_pending,
    input logic                                   interp_ingress_taken,
    input logic                                   interp_ingress_symbol_valid,
    input logic            [ CW_SYMBOL_WIDTH-1:0] interp_ingress_symbol_count,
    input logic                                   interp_ingress_symbol_epoch_start,
    input logic                                   interp_ctrl_apply_take,
    input logic                                   interp_mf_valid,
    input cw_interpolant_t                        interp_mf_interpolant,
    input logic            [   PENDING_WIDTH-1:0] interp_mf_pending,
    input logic                                   older_valid_q,
    input logic                                   counter_update,
    input logic            [CW_COUNTER_WIDTH-1:0] step_q,
    input logic            [                 1:0] interpolant_count,
    input logic                                   issue_first,
    input logic                                   issue_last,
    input logic            [                 3:0] issue_beat,
    input logic                                   beat_valid,
    input logic                                   interpolant_strobe,
    input logic            [                 1:0] tag_count_q,
    input logic                                   tag_push,
    input logic                                   tag_pop,
    input logic                                   busy
);

  logic armed;
  logic checks_on;

  cw_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  assign checks_on = rst_n & armed;

  localparam logic [CW_COUNTER_WIDTH-1:0] STEP_MIN = 32'h2C00_0000;
  localparam logic [CW_COUNTER_WIDTH-1:0] STEP_MAX = 32'hC000_0000;
  // Two arrivals booked, two basepoints decided and two interpolants in the Farrow datapath
  localparam int unsigned PENDING_MAX = 8;

  logic [CW_INDEX_WIDTH-1:0] sample_index_q;
  logic [CW_SYMBOL_WIDTH-1:0] report_count_q;
  logic [CW_SYMBOL_WIDTH-1:0] tag_count_expected_q;
  logic [1:0] phase_q;

  // Active parity offset. The flip bit is kept per sample index for the last eight basepoints, and
  // the epoch's offset is read from the pending set at the first tag of the epoch.
  localparam int unsigned FLIP_HISTORY = 8;
  localparam int unsigned FLIP_INDEX_WIDTH = $clog2(FLIP_HISTORY);
  logic flip_q;
  logic flip_event;
  logic flip_next;
  logic [FLIP_HISTORY-1:0] flip_history_q;
  logic offset_seen_q;
  logic offset_epoch_q;
  logic epoch_offset_q;
  logic epoch_offset;
  logic tag_out;

  assign flip_event = freq_interp_valid & freq_interp_correction_valid & freq_interp_flip;
  assign flip_next = flip_q ^ flip_event;
  assign tag_out = interp_mf_valid && interp_mf_interpolant.phase == 2'd0;
  assign epoch_offset = (!offset_seen_q || interp_mf_interpolant.tag.epoch != offset_epoch_q) ?
      parity_offset : epoch_offset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flip_q <= 1'b0;
      flip_history_q <= '0;
      offset_seen_q <= 1'b0;
      offset_epoch_q <= 1'b0;
      epoch_offset_q <= 1'b0;
    end else begin
      if (freq_interp_valid) begin
        flip_q <= flip_next;
        flip_history_q[freq_interp_index[FLIP_INDEX_WIDTH-1:0]] <= flip_next;
      end
      if (tag_out) begin
        offset_seen_q  <= 1'b1;
        offset_epoch_q <= interp_mf_interpolant.tag.epoch;
        epoch_offset_q <= epoch_offset;
      end
    end
  end

  // Flip bit of the last tag out, and cycles since the last sample
  localparam int unsigned IDLE_GAP = 16;
  logic       tag_seen_q;
  logic       tag_flip_q;
  logic [4:0] gap_q;
  logic       tag_flip;
  logic [3:0] tag_age;

  assign tag_flip = flip_history_q[interp_mf_interpolant.tag.sample_index[FLIP_INDEX_WIDTH-1:0]];
  assign tag_age  = sample_index_q[3:0] - interp_mf_interpolant.tag.sample_index[3:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_seen_q <= 1'b0;
      tag_flip_q <= 1'b0;
      gap_q      <= '0;
    end else begin
      if (tag_out) begin
        tag_seen_q <= 1'b1;
        tag_flip_q <= tag_flip;
      end
      if (freq_interp_valid) begin
        gap_q <= 5'd1;
      end else if (gap_q != 5'(IDLE_GAP)) begin
        gap_q <= gap_q + 1'b1;
      end
    end
  end

  // Expected sequences
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_index_q <= '0;
      report_count_q <= '0;
      tag_count_expected_q <= '0;
      phase_q <= '0;
    end else begin
      if (freq_interp_valid) begin
        sample_index_q <= sample_index_q + 1'b1;
      end
      if (interp_ingress_symbol_valid) begin
        report_count_q <= report_count_q + 1'b1;
      end
      if (interp_mf_valid) begin
        phase_q <= phase_q + 1'b1;
        if (interp_mf_interpolant.phase == 2'd0) begin
          tag_count_expected_q <= tag_count_expected_q + 1'b1;
        end
      end
    end
  end

  // Input rules
  InputSpacing :
  assert property (@(posedge clk) disable iff (!checks_on)
    freq_interp_valid |=> !freq_interp_valid [* (CW_SAMPLE_SPACING - 1)]);

  InputIndexInOrder :
  assert property (@(posedge clk) disable iff (!checks_on)
    freq_interp_valid |-> freq_interp_index == sample_index_q);

  // Take and symbol reports
  TakenFollowsInput :
  assert property (@(posedge clk) disable iff (!checks_on) interp_ingress_taken == $past(
      freq_interp_valid
  ));

  ReportSoonAfterTake :
  assert property (@(posedge clk) disable iff (!checks_on) interp_ingress_symbol_valid |-> $past(
      interp_ingress_taken, 1
  ) || $past(
      interp_ingress_taken, 3
  ));

  ReportCountInOrder :
  assert property (@(posedge clk) disable iff (!checks_on)
    interp_ingress_symbol_valid |-> interp_ingress_symbol_count == report_count_q);

  ApplyTakeOnReport :
  assert property (@(posedge clk) disable iff (!checks_on)
    interp_ctrl_apply_take |-> interp_ingress_symbol_valid && interp_ingress_symbol_epoch_start &&
        $past(
      ctrl_chan_apply_pending
  ));

  EpochStartOnlyWithTake :
  assert property (@(posedge clk) disable iff (!checks_on)
    interp_ingress_symbol_valid && interp_ingress_symbol_epoch_start |-> interp_ctrl_apply_take);

  // Counter and issue
  BasepointDecidedInTime :
  assert property (@(posedge clk) disable iff (!checks_on)
    freq_interp_valid && sample_index_q >= CW_INDEX_WIDTH'(2) |-> older_valid_q);

  StepInRange :
  assert property (@(posedge clk) disable iff (!checks_on)
    counter_update |-> step_q >= STEP_MIN && step_q <= STEP_MAX);

  TagFifoNoOverflow :
  assert property (@(posedge clk) disable iff (!checks_on) tag_push && !tag_pop |-> tag_count_q < 2'd2);

  TagFifoNoUnderflow :
  assert property (@(posedge clk) disable iff (!checks_on) tag_pop |-> tag_count_q != '0);

  PendingInRange :
  assert property (@(posedge clk) disable iff (!checks_on) interp_mf_pending <= PENDING_WIDTH'(PENDING_MAX));

  PendingCoversOutput :
  assert property (@(posedge clk) disable iff (!checks_on) interp_mf_valid |-> interp_mf_pending != '0);

  // Interpolant stream
  PhaseInOrder :
  assert property (@(posedge clk) disable iff (!checks_on)
    interp_mf_valid |-> interp_mf_interpolant.phase == phase_q);

  ParityMatchesCount :
  assert property (@(posedge clk) disable iff (!checks_on)
    tag_out |-> interp_mf_interpolant.tag.parity == (interp_mf_interpolant.tag.count[0] ^ epoch_offset ^
        flip_history_q[interp_mf_interpolant.tag.sample_index[FLIP_INDEX_WIDTH-1:0]]));

  // The flip history reaches the basepoint of every tag
  TagBasepointRecent :
  assert property (@(posedge clk) disable iff (!checks_on)
    tag_out |-> tag_age != '0 && tag_age <= 4'(FLIP_HISTORY));

  // The first symbol under a new flip bit opens a trellis
  FlipOpensTrellis :
  assert property (@(posedge clk) disable iff (!checks_on)
    tag_out && tag_seen_q && tag_flip != tag_flip_q |-> interp_mf_interpolant.tag.flush);

  // Nothing is in flight 16 cycles after the last sample, which the proof relies on
  IdleAfterGap :
  assert property (@(posedge clk) disable iff (!checks_on)
    gap_q == 5'(IDLE_GAP) |-> !busy && !interp_mf_valid && !interp_ingress_symbol_valid
        && !interp_ctrl_apply_take && tag_count_q == '0);

  FlipComesWithFlush :
  assert property (@(posedge clk) disable iff (!checks_on) flip_event |-> freq_interp_flush);

  // Slips. A reference of the drops is kept per basepoint from the events and the decided counts, and
  // every basepoint must issue exactly the interpolants it keeps.
  logic slip_event;
  logic [CW_SLIP_WIDTH-1:0] arrival_slip_q;
  logic [CW_SLIP_WIDTH-1:0] drops_left_q;
  logic [CW_SLIP_WIDTH-1:0] drops_wanted;
  logic [1:0] drops;
  logic [1:0] kept_newer_q;
  logic [1:0] kept_older_q;
  logic [1:0] count_newer_q;
  logic [1:0] count_older_q;
  logic first_kept;
  logic second_kept;
  logic [1:0] issued_q;
  logic [1:0] issued;
  logic [CW_INDEX_WIDTH-1:0] slip_index_q;
  logic slip_open_q;
  logic slip_tag;
  logic [15:0] issued_total_q;
  logic [15:0] delivered_total_q;

  assign slip_event = freq_interp_valid && freq_interp_correction_valid && (freq_interp_slip != '0);
  assign drops_wanted = (arrival_slip_q > drops_left_q) ? arrival_slip_q : drops_left_q;
  assign drops = (CW_SLIP_WIDTH'(interpolant_count) < drops_wanted) ? interpolant_count : 2'(drops_wanted);
  assign issued = issued_q + 2'(interpolant_strobe);
  assign slip_tag = tag_out && slip_open_q && $signed(
      CW_INDEX_WIDTH'(interp_mf_interpolant.tag.sample_index - slip_index_q)
  ) >= 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_slip_q <= '0;
      drops_left_q <= '0;
      kept_newer_q <= '0;
      kept_older_q <= '0;
      count_newer_q <= '0;
      count_older_q <= '0;
      issued_q <= '0;
      slip_index_q <= '0;
      slip_open_q <= 1'b0;
      issued_total_q <= '0;
      delivered_total_q <= '0;
    end else begin
      if (freq_interp_valid) begin
        arrival_slip_q <= freq_interp_correction_valid ? freq_interp_slip : '0;
      end
      if (counter_update) begin
        drops_left_q  <= drops_wanted - CW_SLIP_WIDTH'(drops);
        kept_newer_q  <= interpolant_count - drops;
        kept_older_q  <= kept_newer_q;
        count_newer_q <= interpolant_count;
        count_older_q <= count_newer_q;
      end
      if (issue_first) begin
        issued_q <= 2'(interpolant_strobe);
      end else if (interpolant_strobe) begin
        issued_q <= issued;
      end
      if (slip_event) begin
        slip_open_q  <= 1'b1;
        slip_index_q <= freq_interp_index;
      end else if (slip_tag) begin
        slip_open_q <= 1'b0;
      end
      issued_total_q <= issued_total_q + 16'(interpolant_strobe);
      delivered_total_q <= delivered_total_q + 16'(interp_mf_valid);
    end
  end

  SlipComesWithFlush :
  assert property (@(posedge clk) disable iff (!checks_on) slip_event |-> freq_interp_flush);

  // In the channel a slip never lands on drops still left from the one before. The unit bench drives such
  // overlaps on purpose to check that the larger count is kept, and turns this check off with
  // +cw_slip_overlap.
  logic slip_overlap_allowed;

  initial slip_overlap_allowed = $test$plusargs("cw_slip_overlap");

  SlipNeverOverlaps :
  assert property (@(posedge clk) disable iff (!checks_on || slip_overlap_allowed)
    counter_update && arrival_slip_q != '0 |-> drops_left_q == '0);

  // The older basepoint is the one issued, and the counter replaces it in the last beat
  IssuedMatchesKept :
  assert property (@(posedge clk) disable iff (!checks_on)
    issue_last |-> (issue_first ? 2'(interpolant_strobe) : issued) == kept_older_q);

  // The drops are the first interpolants of a basepoint, so only the last ones kept enter the Farrow
  // datapath, each as an I beat and a Q beat
  assign first_kept  = (count_older_q != 2'd0) && (kept_older_q == count_older_q);
  assign second_kept = (count_older_q == 2'd2) && (kept_older_q != 2'd0);

  DropsNeverReachBank :
  assert property (@(posedge clk) disable iff (!checks_on)
    issue_beat != '0 |-> beat_valid == ((issue_beat[0] || issue_beat[1]) ? first_kept : second_kept));

  NoBeatOutsideIssue :
  assert property (@(posedge clk) disable iff (!checks_on) beat_valid |-> issue_beat != '0);

  FarrowDeliversIssued :
  assert property (@(posedge clk) disable iff (!checks_on)
    gap_q == 5'(IDLE_GAP) |-> delivered_total_q == issued_total_q);

  // The first symbol at or after a slip's index opens a trellis, with the parity of its count
  SlipTagFlushed :
  assert property (@(posedge clk) disable iff (!checks_on) slip_tag |-> interp_mf_interpolant.tag.flush);

  SlipKeepsParity :
  assert property (@(posedge clk) disable iff (!checks_on)
    slip_tag |-> interp_mf_interpolant.tag.parity == (interp_mf_interpolant.tag.count[0] ^ epoch_offset ^ tag_flip));

  SlipKeepsCount :
  assert property (@(posedge clk) disable iff (!checks_on)
    slip_tag |-> interp_mf_interpolant.tag.count == tag_count_expected_q);

  SlipOne :
  cover property (@(posedge clk) disable iff (!checks_on) slip_event && freq_interp_slip == 2'd1);

  SlipTwo :
  cover property (@(posedge clk) disable iff (!checks_on) slip_event && freq_interp_slip == 2'd2);

  SlipThree :
  cover property (@(posedge clk) disable iff (!checks_on) slip_event && freq_interp_slip == 2'd3);

  SlipWithFlip :
  cover property (@(posedge clk) disable iff (!checks_on) slip_event && freq_interp_flip);

  SlipOverSlip :
  cover property (@(posedge clk) disable iff (!checks_on)
    counter_update && arrival_slip_q != '0 && drops_left_q != '0);

  SlipAcrossBasepoints :
  cover property (@(posedge clk) disable iff (!checks_on)
    counter_update && drops_left_q != '0 && drops != '0);

  // Drops of a basepoint that decides two interpolants
  SlipDropsBothOfPair :
  cover property (@(posedge clk) disable iff (!checks_on)
    counter_update && interpolant_count == 2'd2 && drops == 2'd2);

  SlipDropsFirstOfPair :
  cover property (@(posedge clk) disable iff (!checks_on)
    counter_update && interpolant_count == 2'd2 && drops == 2'd1);

  TagCountInOrder :
  assert property (@(posedge clk) disable iff (!checks_on)
    interp_mf_valid && interp_mf_interpolant.phase == 2'd0 |->
        interp_mf_interpolant.tag.count == tag_count_expected_q);

  StrobesKnown :
  assert property (@(posedge clk) disable iff (!checks_on) !$isunknown(
      {
        interp_mf_valid,
        interp_ingress_taken,
        interp_ingress_symbol_valid,
        interp_ctrl_apply_take,
        interp_mf_pending
      }
  ));

  InterpolantKnown :
  assert property (@(posedge clk) disable iff (!checks_on) interp_mf_valid |-> !$isunknown(
      {interp_mf_interpolant.sample, interp_mf_interpolant.phase}
  ));

endmodule

bind cw_interp cw_interp_checker #(
    .PENDING_WIDTH(PENDING_WIDTH)
) u_cw_interp_checker (
    .clk                              (clk),
    .rst_n                            (rst_n),
    .freq_interp_valid                (freq_interp_valid),
    .freq_interp_index                (freq_interp_record.index),
    .freq_interp_correction_valid     (freq_interp_record.feedback.correction_valid),
    .freq_interp_flip                 (freq_interp_record.feedback.correction.parity_flip),
    .freq_interp_flush                (freq_interp_record.feedback.correction.flush),
    .freq_interp_slip                 (freq_interp_record.feedback.correction.slip),
    .parity_offset                    (ctrl_chan_pending_cfg.parity_offset),
    .ctrl_chan_apply_pending          (ctrl_chan_apply_pending),
    .interp_ingress_taken             (interp_ingress_taken),
    .interp_ingress_symbol_valid      (interp_ingress_symbol_valid),
    .interp_ingress_symbol_count      (interp_ingress_symbol.count),
    .interp_ingress_symbol_epoch_start(interp_ingress_symbol.epoch_start),
    .interp_ctrl_apply_take           (interp_ctrl_apply_take),
    .interp_mf_valid                  (interp_mf_valid),
    .interp_mf_interpolant            (interp_mf_interpolant),
    .interp_mf_pending                (interp_mf_pending),
    .older_valid_q                    (older_valid_q),
    .counter_update                   (stage_q[3]),
    .step_q                           (step_q),
    .interpolant_count                (interpolant_count),
    .issue_first                      (beat_q[0]),
    .issue_last                       (beat_q[3]),
    .issue_beat                       (beat_q),
    .beat_valid                       (beat_valid),
    .interpolant_strobe               (interpolant_strobe),
    .tag_count_q                      (tag_count_q),
    .tag_push                         (tag_push),
    .tag_pop                          (tag_pop),
    .busy                             ((stage_q != '0) || (beat_q != '0) || (farrow_valid_q != '0))
);
