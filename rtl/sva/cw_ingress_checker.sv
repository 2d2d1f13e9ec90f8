// Checker for cw_ingress
module cw_ingress_checker
  import cw_pkg::*;
#(
    parameter  int unsigned INPUT_FIFO_DEPTH   = 8,
    parameter  int unsigned REPORT_QUEUE_DEPTH = 4,
    parameter  int unsigned EVENT_QUEUE_DEPTH  = CW_LOOP_DELAY_MAX + 4,
    localparam int unsigned FIFO_COUNT_WIDTH   = $clog2(INPUT_FIFO_DEPTH + 1),
    localparam int unsigned REPORT_COUNT_WIDTH = $clog2(REPORT_QUEUE_DEPTH + 1),
    localparam int unsigned EVENT_COUNT_WIDTH  = $clog2(EVENT_QUEUE_DEPTH + 1),
    localparam int unsigned INFLIGHT_WIDTH     = $clog2(CW_INFLIGHT_MAX + 1)
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           ctrl_ingress_enable,
    input logic                           s_axis_tvalid,
    input logic [                   31:0] s_axis_tdata,
    input logic                           s_axis_tready,
    input logic                           skid_main_valid_q,
    input logic                           skid_spare_valid_q,
    input logic [   FIFO_COUNT_WIDTH-1:0] fifo_count_q,
    input logic                           fifo_push,
    input logic                           fifo_pop,
    input logic [ REPORT_COUNT_WIDTH-1:0] report_count_q,
    input logic                           report_push,
    input logic                           report_pop,
    input logic [     CW_INDEX_WIDTH-1:0] report_push_application,
    input logic [     CW_INDEX_WIDTH-1:0] report_head_application,
    input logic [    CW_SYMBOL_WIDTH-1:0] report_head_count,
    input logic [  EVENT_COUNT_WIDTH-1:0] event_count_q,
    input logic                           event_push,
    input logic                           event_pop,
    input logic [    CW_SYMBOL_WIDTH-1:0] event_head_count,
    input logic                           interp_ingress_taken,
    input logic                           mf_ingress_room,
    input logic [     INFLIGHT_WIDTH-1:0] meter_inflight_q,
    input logic [     CW_INDEX_WIDTH-1:0] meter_index_q,
    input logic                           meter_release,
    input logic                           meter_attach,
    input logic                           meter_event_missing,
    input logic                           meter_drop,
    input logic [CW_LOOP_DELAY_WIDTH-1:0] meter_delay,
    input logic [    CW_SYMBOL_WIDTH-1:0] meter_next_source_q,
    input logic                           ingress_agc_valid,
    input logic                           ingress_ctrl_input_saturation,
    input logic                           ingress_ctrl_input_stall
);

  localparam logic [FIFO_COUNT_WIDTH-1:0] FIFO_FULL = FIFO_COUNT_WIDTH'(INPUT_FIFO_DEPTH);
  localparam logic [REPORT_COUNT_WIDTH-1:0] REPORT_FULL = REPORT_COUNT_WIDTH'(REPORT_QUEUE_DEPTH);
  localparam logic [EVENT_COUNT_WIDTH-1:0] EVENT_FULL = EVENT_COUNT_WIDTH'(EVENT_QUEUE_DEPTH);
  localparam logic [INFLIGHT_WIDTH-1:0] INFLIGHT_FULL = INFLIGHT_WIDTH'(CW_INFLIGHT_MAX);

  // Distance of an application index ahead of the next sample, negative once passed
  logic signed [CW_INDEX_WIDTH-1:0] push_lead;
  logic signed [CW_INDEX_WIDTH-1:0] head_lead;

  assign push_lead = $signed(report_push_application - meter_index_q);
  assign head_lead = $signed(report_head_application - meter_index_q);

  logic       source_waiting;
  logic [3:0] control_outputs;

  assign source_waiting = s_axis_tvalid & ~s_axis_tready;
  assign control_outputs = {
    s_axis_tready, ingress_agc_valid, ingress_ctrl_input_saturation, ingress_ctrl_input_stall
  };

  logic armed;
  logic checks_on;

  cw_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  assign checks_on = rst_n & armed;

  default disable iff (!checks_on);

  // Input port
  ReadyLowWhileDisabled :
  assert property (@(posedge clk) !ctrl_ingress_enable |-> !s_axis_tready);

  SourceHoldsBeat :
  assert property (@(posedge clk) source_waiting |=> s_axis_tvalid && $stable(s_axis_tdata));

  // Skid buffer and FIFO
  SkidFillsInOrder :
  assert property (@(posedge clk) skid_spare_valid_q |-> skid_main_valid_q);

  FifoNoOverflow :
  assert property (@(posedge clk) fifo_push |-> fifo_count_q < FIFO_FULL);

  FifoNoUnderflow :
  assert property (@(posedge clk) fifo_pop |-> fifo_count_q != '0);

  // Report and event queues
  ReportQueueNoOverflow :
  assert property (@(posedge clk) report_push |-> report_count_q < REPORT_FULL || report_pop);

  EventQueueNoOverflow :
  assert property (@(posedge clk) event_push |-> event_count_q < EVENT_FULL || event_pop);

  // A report must arrive before the meter releases the sample at its application index
  ReportInTime :
  assert property (@(posedge clk)
    report_push |-> push_lead > 0 || (push_lead == 0 && !meter_release));

  ReportHeadNotPassed :
  assert property (@(posedge clk) report_count_q != '0 |-> head_lead >= 0);

  // The event computed from symbol n rides on the sample at A(n + L), L of the epoch of n + L
  EventMatchesSymbol :
  assert property (@(posedge clk)
    meter_release && meter_attach |->
      event_head_count + CW_SYMBOL_WIDTH'(meter_delay) == report_head_count);

  EventHeadInOrder :
  assert property (@(posedge clk) event_count_q != '0 |-> event_head_count == meter_next_source_q);

  // Only events passed over where L shrinks are dropped
  DropOnlyPassedOver :
  assert property (@(posedge clk)
    meter_drop |-> event_head_count + CW_SYMBOL_WIDTH'(meter_delay) != report_head_count
      && !meter_release);

  EventPresentAtRelease :
  assert property (@(posedge clk)
    meter_release && meter_attach |-> !meter_event_missing && event_count_q != '0);

  // Release rules
  ReleaseSpacing :
  assert property (@(posedge clk) meter_release |=> !meter_release [* CW_SAMPLE_SPACING - 1]);

  ReleaseNeedsRoom :
  assert property (@(posedge clk) meter_release |-> mf_ingress_room);

  InflightBound :
  assert property (@(posedge clk)
    meter_release && !interp_ingress_taken |-> meter_inflight_q < INFLIGHT_FULL);

  TakenOnlyInFlight :
  assert property (@(posedge clk) interp_ingress_taken |-> meter_inflight_q != '0);

  OutputSpacing :
  assert property (@(posedge clk)
    ingress_agc_valid |=> !ingress_agc_valid [* CW_SAMPLE_SPACING - 1]);

  ControlKnown :
  assert property (@(posedge clk) !$isunknown(control_outputs));

  // Holds and queue levels
  CoverEventHold :
  cover property (@(posedge clk) meter_event_missing && fifo_count_q != '0);

  CoverEventDrop :
  cover property (@(posedge clk) meter_drop);

  CoverFifoFull :
  cover property (@(posedge clk) fifo_count_q == FIFO_FULL);

  CoverInflightLimit :
  cover property (@(posedge clk)
    meter_inflight_q == INFLIGHT_FULL && fifo_count_q != '0 && !interp_ingress_taken);

endmodule

bind cw_ingress cw_ingress_checker #(
    .INPUT_FIFO_DEPTH  (INPUT_FIFO_DEPTH),
    .REPORT_QUEUE_DEPTH(REPORT_QUEUE_DEPTH),
    .EVENT_QUEUE_DEPTH (EVENT_QUEUE_DEPTH)
) u_cw_ingress_checker (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .ctrl_ingress_enable          (ctrl_ingress_enable),
    .s_axis_tvalid                (s_axis_tvalid),
    .s_axis_tdata                 (s_axis_tdata),
    .s_axis_tready                (s_axis_tready),
    .skid_main_valid_q            (skid_main_valid_q),
    .skid_spare_valid_q           (skid_spare_valid_q),
    .fifo_count_q                 (fifo_count_q),
    .fifo_push                    (fifo_push),
    .fifo_pop                     (fifo_pop),
    .report_count_q               (report_count_q),
    .report_push                  (report_push),
    .report_pop                   (report_pop),
    .report_push_application      (report_push_entry.application),
    .report_head_application      (report_head.application),
    .report_head_count            (report_head.count),
    .event_count_q                (event_count_q),
    .event_push                   (loops_ingress_valid),
    .event_pop                    (event_pop),
    .event_head_count             (event_head.count),
    .interp_ingress_taken         (interp_ingress_taken),
    .mf_ingress_room              (mf_ingress_room),
    .meter_inflight_q             (meter_inflight_q),
    .meter_index_q                (meter_index_q),
    .meter_release                (meter_release),
    .meter_attach                 (meter_attach),
    .meter_event_missing          (meter_event_missing),
    .meter_drop                   (meter_drop),
    .meter_delay                  (meter_delay),
    .meter_next_source_q          (meter_next_source_q),
    .ingress_agc_valid            (ingress_agc_valid),
    .ingress_ctrl_input_saturation(ingress_ctrl_input_saturation),
    .ingress_ctrl_input_stall     (ingress_ctrl_input_stall)
);
