// Channel ingress: input buffering, feedback meter and DC remover
//
// Samples enter through a skid buffer into a small flop FIFO. The meter releases the FIFO head as sample j
// only when the release spacing, the in-flight bound, the room of the symbol stages and the loop event due at
// j all allow it, and attaches that event (and the epoch switch of its symbol) to the record. The event due at
// A(m) is the one computed from symbol m - L, with L the loop delay of the mode of the epoch of m, so where L
// grows a few symbols carry none and where it shrinks the meter drops the events it passed over. The released
// sample then passes the DC remover on its way to the AGC.
module cw_ingress
  import cw_pkg::*;
#(
    parameter  int unsigned INPUT_FIFO_DEPTH   = 8,
    parameter  int unsigned REPORT_QUEUE_DEPTH = 4,
    parameter  int unsigned EVENT_QUEUE_DEPTH  = CW_LOOP_DELAY_MAX + 4,
    localparam int unsigned AXIS_DATA_WIDTH    = 32
) (
    input logic clk,
    input logic rst_n,

    input logic         ctrl_ingress_enable,
    // Only dc_shift and mode are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cw_chan_cfg_t ctrl_chan_pending_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                       s_axis_tvalid,
    // Bits 31:28 and 15:12 carry no sample bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AXIS_DATA_WIDTH-1:0] s_axis_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       s_axis_tready,

    input logic                interp_ingress_taken,
    input logic                interp_ingress_symbol_valid,
    input cw_symbol_report_t   interp_ingress_symbol,
    input logic                loops_ingress_valid,
    input cw_loop_correction_t loops_ingress_event,
    input logic                mf_ingress_room,

    output logic              ingress_agc_valid,
    output cw_sample_record_t ingress_agc_record,
    output logic              ingress_ctrl_input_saturation,
    output logic              ingress_ctrl_input_stall
);

  localparam int unsigned AXIS_Q_OFFSET = 16;
  localparam int unsigned COMPONENTS = 2;
  localparam int unsigned DC_ACCUMULATOR_WIDTH = 29;
  localparam int unsigned DC_FRACTION = 16;
  localparam int unsigned DC_ERROR_WIDTH = DC_ACCUMULATOR_WIDTH + 1;
  localparam int unsigned DC_OFFSET_WIDTH = DC_ACCUMULATOR_WIDTH - DC_FRACTION;
  localparam int unsigned DC_CORRECTED_WIDTH = CW_SAMPLE_WIDTH + 2;
  localparam int unsigned DC_SHIFT_WIDTH = 4;

  localparam int unsigned FIFO_POINTER_WIDTH = $clog2(INPUT_FIFO_DEPTH);
  localparam int unsigned FIFO_COUNT_WIDTH = $clog2(INPUT_FIFO_DEPTH + 1);
  localparam int unsigned REPORT_POINTER_WIDTH = $clog2(REPORT_QUEUE_DEPTH);
  localparam int unsigned REPORT_COUNT_WIDTH = $clog2(REPORT_QUEUE_DEPTH + 1);
  localparam int unsigned EVENT_POINTER_WIDTH = $clog2(EVENT_QUEUE_DEPTH);
  localparam int unsigned EVENT_COUNT_WIDTH = $clog2(EVENT_QUEUE_DEPTH + 1);
  localparam int unsigned HOLDOFF_WIDTH = $clog2(CW_SAMPLE_SPACING);
  localparam int unsigned INFLIGHT_WIDTH = $clog2(CW_INFLIGHT_MAX + 1);
  localparam int unsigned ARTM_RUN_FULL = CW_LOOP_DELAY_ARTM - 1;
  localparam int unsigned ARTM_RUN_WIDTH = $clog2(ARTM_RUN_FULL + 1);

  localparam logic signed [CW_SAMPLE_WIDTH-1:0] SAMPLE_MAX = {1'b0, {(CW_SAMPLE_WIDTH - 1) {1'b1}}};
  localparam logic signed [CW_SAMPLE_WIDTH-1:0] SAMPLE_MIN = {1'b1, {(CW_SAMPLE_WIDTH - 1) {1'b0}}};

  typedef struct packed {
    logic [CW_INDEX_WIDTH-1:0]  application;
    logic [CW_SYMBOL_WIDTH-1:0] count;
    logic                       epoch_start;
  } report_entry_t;

  typedef struct packed {
    logic [CW_INDEX_WIDTH-1:0] index;
    cw_sample_event_t          feedback;
  } sample_meta_t;

  function automatic logic [FIFO_POINTER_WIDTH-1:0] next_fifo_pointer(
      logic [FIFO_POINTER_WIDTH-1:0] pointer);
    return (pointer == FIFO_POINTER_WIDTH'(INPUT_FIFO_DEPTH - 1)) ? '0 : pointer + 1'b1;
  endfunction

  function automatic logic [REPORT_POINTER_WIDTH-1:0] next_report_pointer(
      logic [REPORT_POINTER_WIDTH-1:0] pointer);
    return (pointer == REPORT_POINTER_WIDTH'(REPORT_QUEUE_DEPTH - 1)) ? '0 : pointer + 1'b1;
  endfunction

  function automatic logic [EVENT_POINTER_WIDTH-1:0] next_event_pointer(
      logic [EVENT_POINTER_WIDTH-1:0] pointer);
    return (pointer == EVENT_POINTER_WIDTH'(EVENT_QUEUE_DEPTH - 1)) ? '0 : pointer + 1'b1;
  endfunction

  function automatic logic is_full_scale(logic signed [CW_SAMPLE_WIDTH-1:0] value);
    return (value == SAMPLE_MAX) || (value == SAMPLE_MIN);
  endfunction

  // Skid buffer
  cw_sample_t                                     axis_sample;
  logic                                           ingress_running_q;
  logic                                           skid_main_valid_q;
  logic                                           skid_spare_valid_q;
  cw_sample_t                                     skid_main_q;
  cw_sample_t                                     skid_spare_q;
  logic                                           axis_accept;
  logic                                           skid_drain;
  logic                                           skid_main_load;
  logic                                           skid_spare_load;

  // Input FIFO
  cw_sample_t                                     fifo_entry_q           [  INPUT_FIFO_DEPTH];
  logic                [  FIFO_POINTER_WIDTH-1:0] fifo_write_pointer_q;
  logic                [  FIFO_POINTER_WIDTH-1:0] fifo_read_pointer_q;
  logic                [    FIFO_COUNT_WIDTH-1:0] fifo_count_q;
  logic                                           fifo_full;
  logic                                           fifo_empty;
  logic                                           fifo_push;
  logic                                           fifo_pop;

  // Symbol reports and loop events
  report_entry_t                                  report_entry_q         [REPORT_QUEUE_DEPTH];
  logic                [REPORT_POINTER_WIDTH-1:0] report_write_pointer_q;
  logic                [REPORT_POINTER_WIDTH-1:0] report_read_pointer_q;
  logic                [  REPORT_COUNT_WIDTH-1:0] report_count_q;
  report_entry_t                                  report_push_entry;
  // The symbol count of the head is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  report_entry_t                                  report_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                           report_empty;
  logic                                           report_push;
  logic                                           report_pop;

  cw_loop_correction_t                            event_entry_q          [ EVENT_QUEUE_DEPTH];
  logic                [ EVENT_POINTER_WIDTH-1:0] event_write_pointer_q;
  logic                [ EVENT_POINTER_WIDTH-1:0] event_read_pointer_q;
  logic                [   EVENT_COUNT_WIDTH-1:0] event_count_q;
  cw_loop_correction_t                            event_head;
  logic                                           event_empty;
  logic                                           event_pop;

  // Meter
  logic                [       HOLDOFF_WIDTH-1:0] meter_holdoff_q;
  logic                [      INFLIGHT_WIDTH-1:0] meter_inflight_q;
  logic                [      CW_INDEX_WIDTH-1:0] meter_index_q;
  logic                                           meter_delay_seen_q;
  logic                [ CW_LOOP_DELAY_WIDTH-1:0] meter_delay_q;
  logic                [ CW_LOOP_DELAY_WIDTH-1:0] meter_delay;
  logic                [      ARTM_RUN_WIDTH-1:0] meter_artm_run_q;
  logic                                           meter_artm;
  logic                                           meter_slip_kept;
  cw_loop_correction_t                            meter_event;
  logic                [     CW_SYMBOL_WIDTH-1:0] meter_next_source_q;
  logic signed         [     CW_SYMBOL_WIDTH-1:0] meter_source_lead;
  logic                                           meter_report_due;
  logic                                           meter_skip;
  logic                                           meter_drop;
  logic                                           meter_event_missing;
  logic                                           meter_credit;
  logic                                           meter_hold;
  logic                                           meter_release;
  logic                                           meter_attach;
  sample_meta_t                                   meter_meta;

  // DC remover
  logic                                           release_valid_s1;
  cw_sample_t                                     release_sample_s1;
  sample_meta_t                                   release_meta_s1;
  logic                                           dc_seen_q;
  logic                [      DC_SHIFT_WIDTH-1:0] dc_shift_active_q;
  logic                [      DC_SHIFT_WIDTH-1:0] dc_shift;
  logic                                           dc_valid_s2;
  logic                [      DC_SHIFT_WIDTH-1:0] dc_shift_s2;
  logic signed         [     CW_SAMPLE_WIDTH-1:0] dc_input_s2            [        COMPONENTS];
  logic signed         [  DC_CORRECTED_WIDTH-1:0] dc_corrected_s2        [        COMPONENTS];
  logic signed         [      DC_ERROR_WIDTH-1:0] dc_error_s2            [        COMPONENTS];
  logic signed         [DC_ACCUMULATOR_WIDTH-1:0] dc_accumulator_q       [        COMPONENTS];
  logic                                           dc_valid_s3;
  logic signed         [     CW_SAMPLE_WIDTH-1:0] dc_output_s3           [        COMPONENTS];
  logic                                           dc_saturated_s3;
  logic                                           stall_q;

  // Skid buffer
  assign axis_sample.i = s_axis_tdata[CW_SAMPLE_WIDTH-1:0];
  assign axis_sample.q = s_axis_tdata[AXIS_Q_OFFSET+:CW_SAMPLE_WIDTH];

  // Ready is registered apart from the enable, which must drop it at once because HOLD stops the clock
  assign s_axis_tready = ctrl_ingress_enable & ingress_running_q & ~skid_spare_valid_q;
  assign axis_accept = s_axis_tvalid & s_axis_tready;
  assign skid_drain = skid_main_valid_q & ~fifo_full;
  assign skid_main_load = skid_spare_valid_q ? skid_drain : axis_accept & (~skid_main_valid_q | skid_drain);
  assign skid_spare_load = ~skid_spare_valid_q & axis_accept & skid_main_valid_q & ~skid_drain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_running_q  <= 1'b0;
      skid_main_valid_q  <= 1'b0;
      skid_spare_valid_q <= 1'b0;
    end else begin
      ingress_running_q <= 1'b1;
      if (skid_main_load) begin
        skid_main_valid_q <= 1'b1;
      end else if (skid_drain) begin
        skid_main_valid_q <= 1'b0;
      end
      if (skid_spare_load) begin
        skid_spare_valid_q <= 1'b1;
      end else if (skid_drain) begin
        skid_spare_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (skid_main_load) begin
      skid_main_q <= skid_spare_valid_q ? skid_spare_q : axis_sample;
    end
    if (skid_spare_load) begin
      skid_spare_q <= axis_sample;
    end
  end

  // Input FIFO
  assign fifo_full  = fifo_count_q == FIFO_COUNT_WIDTH'(INPUT_FIFO_DEPTH);
  assign fifo_empty = fifo_count_q == '0;
  assign fifo_push  = skid_drain;
  assign fifo_pop   = meter_release;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_write_pointer_q <= '0;
      fifo_read_pointer_q  <= '0;
      fifo_count_q         <= '0;
    end else begin
      if (fifo_push) begin
        fifo_write_pointer_q <= next_fifo_pointer(fifo_write_pointer_q);
      end
      if (fifo_pop) begin
        fifo_read_pointer_q <= next_fifo_pointer(fifo_read_pointer_q);
      end
      if (fifo_push && !fifo_pop) begin
        fifo_count_q <= fifo_count_q + 1'b1;
      end else if (fifo_pop && !fifo_push) begin
        fifo_count_q <= fifo_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_push) begin
      fifo_entry_q[fifo_write_pointer_q] <= skid_main_q;
    end
  end

  // Symbol report queue
  assign report_push = interp_ingress_symbol_valid;
  assign report_pop = meter_release & meter_report_due;
  assign report_empty = report_count_q == '0;
  assign report_head = report_entry_q[report_read_pointer_q];
  assign report_push_entry.application = interp_ingress_symbol.basepoint + CW_INDEX_WIDTH'(CW_FEEDBACK_GAP);
  assign report_push_entry.count = interp_ingress_symbol.count;
  assign report_push_entry.epoch_start = interp_ingress_symbol.epoch_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_write_pointer_q <= '0;
      report_read_pointer_q  <= '0;
      report_count_q         <= '0;
    end else begin
      if (report_push) begin
        report_write_pointer_q <= next_report_pointer(report_write_pointer_q);
      end
      if (report_pop) begin
        report_read_pointer_q <= next_report_pointer(report_read_pointer_q);
      end
      if (report_push && !report_pop) begin
        report_count_q <= report_count_q + 1'b1;
      end else if (report_pop && !report_push) begin
        report_count_q <= report_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (report_push) begin
      report_entry_q[report_write_pointer_q] <= report_push_entry;
    end
  end

  // Loop event queue
  assign event_pop   = (meter_release & meter_attach) | meter_drop;
  assign event_empty = event_count_q == '0;
  assign event_head  = event_entry_q[event_read_pointer_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_write_pointer_q <= '0;
      event_read_pointer_q  <= '0;
      event_count_q         <= '0;
    end else begin
      if (loops_ingress_valid) begin
        event_write_pointer_q <= next_event_pointer(event_write_pointer_q);
      end
      if (event_pop) begin
        event_read_pointer_q <= next_event_pointer(event_read_pointer_q);
      end
      if (loops_ingress_valid && !event_pop) begin
        event_count_q <= event_count_q + 1'b1;
      end else if (event_pop && !loops_ingress_valid) begin
        event_count_q <= event_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (loops_ingress_valid) begin
      event_entry_q[event_write_pointer_q] <= loops_ingress_event;
    end
  end

  // Release rules
  assign meter_report_due = ~report_empty & (report_head.application == meter_index_q);

  // Event source m - L against the next event of the queue. A head older than m - L was passed over where L
  // shrank, so it is popped without a release, one a cycle, while the sample waits.
  assign meter_delay = (!meter_delay_seen_q || report_head.epoch_start) ? cw_loop_delay(
      ctrl_chan_pending_cfg.mode
  ) : meter_delay_q;

  // ARTM reports in a row before the head, counted up to L - 1. A slip is kept only when the head and the
  // L - 1 reports before it are ARTM, so its discards never meet a window of another mode, which can end at 34.
  assign meter_artm = (!meter_delay_seen_q || report_head.epoch_start) ?
      (ctrl_chan_pending_cfg.mode == CW_MODE_ARTM) : (meter_artm_run_q != '0);
  assign meter_slip_kept = meter_artm & (meter_artm_run_q == ARTM_RUN_WIDTH'(ARTM_RUN_FULL));
  assign meter_source_lead = $signed(
      report_head.count - CW_SYMBOL_WIDTH'(meter_delay) - meter_next_source_q
  );
  assign meter_skip = meter_report_due & meter_source_lead[CW_SYMBOL_WIDTH-1];
  assign meter_attach = meter_report_due & (meter_source_lead == '0);
  assign meter_drop = meter_report_due & ~meter_skip & ~meter_attach & ~event_empty;
  assign meter_event_missing = meter_report_due & ~meter_skip & (event_empty | ~meter_attach);
  assign meter_credit = (meter_inflight_q < INFLIGHT_WIDTH'(CW_INFLIGHT_MAX)) | interp_ingress_taken;
  assign meter_hold = ~meter_credit | ~mf_ingress_room | meter_event_missing;
  assign meter_release = ~fifo_empty & ~meter_hold & (meter_holdoff_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meter_holdoff_q  <= '0;
      meter_inflight_q <= '0;
      meter_index_q    <= '0;
      meter_next_source_q <= '0;
      meter_delay_seen_q <= 1'b0;
      meter_delay_q <= '0;
      meter_artm_run_q <= '0;
    end else begin
      if (meter_release) begin
        meter_holdoff_q <= HOLDOFF_WIDTH'(CW_SAMPLE_SPACING - 1);
        meter_index_q   <= meter_index_q + 1'b1;
      end else if (meter_holdoff_q != '0) begin
        meter_holdoff_q <= meter_holdoff_q - 1'b1;
      end
      if (meter_release && !interp_ingress_taken) begin
        meter_inflight_q <= meter_inflight_q + 1'b1;
      end else if (interp_ingress_taken && !meter_release) begin
        meter_inflight_q <= meter_inflight_q - 1'b1;
      end
      if (event_pop) begin
        meter_next_source_q <= meter_next_source_q + 1'b1;
      end
      if (!meter_delay_seen_q || report_pop) begin
        meter_delay_q <= meter_delay;
      end
      if (report_pop) begin
        meter_delay_seen_q <= 1'b1;
        if (!meter_artm) begin
          meter_artm_run_q <= '0;
        end else if (meter_artm_run_q != ARTM_RUN_WIDTH'(ARTM_RUN_FULL)) begin
          meter_artm_run_q <= meter_artm_run_q + 1'b1;
        end
      end
    end
  end

  // Record of the released sample
  always_comb begin
    meter_event = event_head;
    if (!meter_slip_kept) begin
      meter_event.slip = '0;
    end
  end

  always_comb begin
    meter_meta.index = meter_index_q;
    meter_meta.feedback.correction_valid = meter_attach;
    meter_meta.feedback.correction = meter_attach ? meter_event : '0;
    meter_meta.feedback.epoch_switch = meter_report_due & report_head.epoch_start;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_s1 <= 1'b0;
    end else begin
      release_valid_s1 <= meter_release;
    end
  end

  always_ff @(posedge clk) begin
    if (meter_release) begin
      release_sample_s1 <= fifo_entry_q[fifo_read_pointer_q];
      release_meta_s1   <= meter_meta;
    end
  end

  // Active DC shift, taken from the pending set until the first sample and at every epoch switch
  assign dc_shift = (!dc_seen_q || release_meta_s1.feedback.epoch_switch) ?
      ctrl_chan_pending_cfg.dc_shift : dc_shift_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_seen_q         <= 1'b0;
      dc_shift_active_q <= '0;
      dc_valid_s2       <= 1'b0;
      dc_valid_s3       <= 1'b0;
    end else begin
      if (!dc_seen_q) begin
        dc_shift_active_q <= ctrl_chan_pending_cfg.dc_shift;
      end else if (release_valid_s1) begin
        dc_shift_active_q <= dc_shift;
      end
      if (release_valid_s1) begin
        dc_seen_q <= 1'b1;
      end
      dc_valid_s2 <= release_valid_s1;
      dc_valid_s3 <= dc_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (release_valid_s1) begin
      dc_shift_s2 <= dc_shift;
    end
  end

  for (genvar c = 0; c < COMPONENTS; c++) begin : g_dc
    logic signed [            CW_SAMPLE_WIDTH-1:0] sample_in;
    logic signed [            DC_OFFSET_WIDTH-1:0] offset;
    logic signed [            CW_SAMPLE_WIDTH-1:0] saturated;
    logic signed [       DC_ACCUMULATOR_WIDTH-1:0] step;
    logic signed [CW_SAMPLE_WIDTH+DC_FRACTION-1:0] scaled;

    assign sample_in = release_sample_s1[c*CW_SAMPLE_WIDTH+:CW_SAMPLE_WIDTH];
    assign offset = dc_accumulator_q[c][DC_ACCUMULATOR_WIDTH-1:DC_FRACTION];
    assign scaled = {sample_in, {DC_FRACTION{1'b0}}};

    // Difference and error
    always_ff @(posedge clk) begin
      if (release_valid_s1) begin
        dc_input_s2[c] <= sample_in;
        dc_corrected_s2[c] <= DC_CORRECTED_WIDTH'(sample_in) - DC_CORRECTED_WIDTH'(offset);
        dc_error_s2[c] <= DC_ERROR_WIDTH'(scaled) - DC_ERROR_WIDTH'(dc_accumulator_q[c]);
      end
    end

    // Saturation and accumulator update
    assign saturated = dc_corrected_s2[c] > DC_CORRECTED_WIDTH'(SAMPLE_MAX) ? SAMPLE_MAX :
        dc_corrected_s2[c] < DC_CORRECTED_WIDTH'(SAMPLE_MIN) ? SAMPLE_MIN :
        CW_SAMPLE_WIDTH'(dc_corrected_s2[c]);

    // With a shift of at least one the step and the new accumulator stay inside 29 bits
    assign step = DC_ACCUMULATOR_WIDTH'(dc_error_s2[c] >>> dc_shift_s2);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dc_accumulator_q[c] <= '0;
      end else if (dc_valid_s2) begin
        dc_accumulator_q[c] <= (dc_shift_s2 == '0) ? '0 : dc_accumulator_q[c] + step;
      end
    end

    always_ff @(posedge clk) begin
      if (dc_valid_s2) begin
        dc_output_s3[c] <= (dc_shift_s2 == '0) ? dc_input_s2[c] : saturated;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dc_valid_s2) begin
      dc_saturated_s3 <= is_full_scale(dc_input_s2[0]) | is_full_scale(dc_input_s2[1]);
    end
  end

  // Stall status: the source is refused while the meter, free to release by spacing, holds a sample for
  // credit, room or an event
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= 1'b0;
    end else begin
      stall_q <= ctrl_ingress_enable & s_axis_tvalid & ~s_axis_tready & ~fifo_empty &
          (meter_holdoff_q == '0) & meter_hold;
    end
  end

  // Outputs
  assign ingress_agc_valid = dc_valid_s3;
  assign ingress_agc_record.sample.i = dc_output_s3[0];
  assign ingress_agc_record.sample.q = dc_output_s3[1];
  assign ingress_agc_record.index = release_meta_s1.index;
  assign ingress_agc_record.feedback = release_meta_s1.feedback;
  assign ingress_ctrl_input_saturation = dc_valid_s3 & dc_saturated_s3;
  assign ingress_ctrl_input_stall = stall_q;

endmodule
