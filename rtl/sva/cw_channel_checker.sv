// Checker for cw_channel: core reset and clock gating, input port closure and output port stability
module cw_channel_checker
  import cw_pkg::*;
  import cw_checker_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input cw_power_e ctrl_chan_power,
    input logic      ctrl_chan_core_reset,
    input logic      core_rst_n,
    input logic      core_in_reset,
    input logic      core_clock_enable_q,
    input logic      run_q,

    input logic s_axis_tready,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic [7:0] m_axis_tdata,
    input logic [1:0] m_axis_tuser,

    input logic chan_ctrl_apply_take,
    input logic ctrl_chan_apply_pending,
    input logic chan_ctrl_epoch_done,

    // Only the fields that come from the core are read
    /* verilator lint_off UNUSEDSIGNAL */
    input cw_chan_status_t chan_ctrl_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            chan_outbuf_valid,

    // Records entering the units that adopt a set with a record: the branch metrics, the ACS and survivor
    // start, the loops, and the sequencer, which adopts with the loops
    input logic [3:0] unit_record_valid,
    input logic [3:0] unit_record_epoch,

    input cw_mode_e                                           pending_mode,
    input logic     [CW_NUM_PULSES:0][CW_TAP_COUNT_WIDTH-1:0] pending_tap_count,
    input logic                                               coef_mf_read_valid
);

  logic armed;
  logic checks_on;

  cw_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  assign checks_on = rst_n & armed;

  // The synchronous copy tracks the synchronizer exactly
  ResetCopyMatches :
  assert property (@(posedge clk) disable iff (!checks_on) core_in_reset == !core_rst_n);

  ResetWithRequest :
  assert property (@(posedge clk) disable iff (!checks_on) ctrl_chan_core_reset |-> core_in_reset);

  // No transfer into a core that is in reset, stopped or not in RUN
  InputClosedInReset :
  assert property (@(posedge clk) disable iff (!checks_on) core_in_reset |-> !s_axis_tready);

  InputOnlyInRun :
  assert property (@(posedge clk) disable iff (!checks_on)
    s_axis_tready |-> run_q && core_clock_enable_q);

  // Clock gating follows the power state
  ClockRunsInRun :
  assert property (@(posedge clk) disable iff (!checks_on)
    ctrl_chan_power == CW_POWER_RUN |=> core_clock_enable_q);

  ClockStopsInOff :
  assert property (@(posedge clk) disable iff (!checks_on)
    ctrl_chan_power == CW_POWER_OFF |=> !core_clock_enable_q);

  // The load the bank owes from the edge that leaves reset and from every take: the words of the pulses of
  // the pending set, from the slot table of the numerics, counted as the RAM returns them at core edges
  localparam int unsigned LOAD_WORDS_WIDTH = 7;

  function automatic logic [LOAD_WORDS_WIDTH-1:0] load_words(
      cw_mode_e mode, logic [CW_NUM_PULSES:0][CW_TAP_COUNT_WIDTH-1:0] tap_count);
    int unsigned words;
    words = 0;
    for (int unsigned pulse = 0; pulse <= CW_NUM_PULSES; pulse++) begin
      words += (pulse_taps(mode, tap_count[pulse], pulse) + 1) / 2;
    end
    if (mode == CW_MODE_ARTM) words *= 2;
    return LOAD_WORDS_WIDTH'(words);
  endfunction

  logic                        core_edge;
  logic                        coef_return;
  logic [LOAD_WORDS_WIDTH-1:0] load_returned_q;
  logic [LOAD_WORDS_WIDTH-1:0] load_owed;
  logic                        load_due;
  logic                        load_due_q;

  assign core_edge = core_clock_enable_q & ~core_in_reset;
  assign coef_return = coef_mf_read_valid & core_edge;
  assign load_owed = load_words(pending_mode, pending_tap_count);
  assign load_due = core_in_reset | chan_ctrl_apply_take
      | ((load_returned_q + LOAD_WORDS_WIDTH'(coef_return)) < load_owed);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_returned_q <= '0;
      load_due_q <= 1'b1;
    end else begin
      load_due_q <= load_due;
      if (core_in_reset || chan_ctrl_apply_take) begin
        load_returned_q <= '0;
      end else if (coef_return) begin
        load_returned_q <= load_returned_q + 1'b1;
      end
    end
  end

  // HOLD runs the core clock while a load owes words and stops it by the second edge after the last one
  HoldKeepsLoadRunning :
  assert property (@(posedge clk) disable iff (!checks_on)
    ctrl_chan_power == CW_POWER_HOLD && !core_in_reset && load_due |=> core_clock_enable_q);

  HoldStopsAfterLoad :
  assert property (@(posedge clk) disable iff (!checks_on)
    ctrl_chan_power == CW_POWER_HOLD && !core_in_reset && !load_due && !load_due_q |=> !core_clock_enable_q);

  // A returned coefficient word is captured by a core edge
  ReturnCaptured :
  assert property (@(posedge clk) disable iff (!checks_on)
    coef_mf_read_valid && !core_in_reset |-> core_clock_enable_q);

  // Output beat stays until taken, in every power state and across a channel reset
  OutputHeld :
  assert property (@(posedge clk) disable iff (!checks_on)
    m_axis_tvalid && !m_axis_tready
    |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ));

  OutputValidKnown :
  assert property (@(posedge clk) disable iff (!checks_on) !$isunknown(m_axis_tvalid));

  OutputBeatKnown :
  assert property (@(posedge clk) disable iff (!checks_on) m_axis_tvalid |-> !$isunknown(
      {m_axis_tdata, m_axis_tuser}
  ));

  // Epoch handshake towards the control unit
  TakeOnlyWhilePending :
  assert property (@(posedge clk) disable iff (!checks_on) chan_ctrl_apply_take |-> ctrl_chan_apply_pending);

  // The take reaches the control unit one core edge after the strobe that decided it, and the core clock may
  // stop in between, so the power state is kept from the cycle before the last core edge.
  logic run_before_core_edge_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_before_core_edge_q <= 1'b0;
    end else if (core_clock_enable_q) begin
      run_before_core_edge_q <= ctrl_chan_power == CW_POWER_RUN;
    end
  end

  TakeOnlyInRun :
  assert property (@(posedge clk) disable iff (!checks_on) chan_ctrl_apply_take |-> run_before_core_edge_q);

  NoHandshakeInReset :
  assert property (@(posedge clk) disable iff (!checks_on)
    core_in_reset |-> !chan_ctrl_apply_take && !chan_ctrl_epoch_done);

  // The always-on side sees the core's reset values from the edge that requests the reset, whatever the core
  // flops still show in that cycle
  logic [5:0] core_events;

  assign core_events = {
    chan_ctrl_status.input_stall,
    chan_ctrl_status.input_saturation,
    chan_ctrl_status.agc_saturation,
    chan_ctrl_status.lock_loss,
    chan_ctrl_status.reacquire,
    chan_outbuf_valid
  };

  CoreEventsMaskedInReset :
  assert property (@(posedge clk) disable iff (!checks_on) core_in_reset |-> core_events == '0);

  CoreValuesMaskedInReset :
  assert property (@(posedge clk) disable iff (!checks_on)
    core_in_reset |-> chan_ctrl_status.seq_state == CW_SEQ_FREQ_ACQ && !chan_ctrl_status.locked
        && !chan_ctrl_status.parity && chan_ctrl_status.agc_gain == '0
        && chan_ctrl_status.fll_frequency == '0 && chan_ctrl_status.ebn0 == '0
        && chan_ctrl_status.artm_est_result == '0);

  ClockStopsInResetOutsideRun :
  assert property (@(posedge clk) disable iff (!checks_on)
    core_in_reset && ctrl_chan_power != CW_POWER_RUN |=> !core_clock_enable_q);

  // Sets adopted at each unit. A unit adopts the set the core starts with on its first record, and the set of
  // every later epoch on the first record with the toggled epoch bit, so a take must find every unit on the
  // set of the latest epoch.
  localparam int unsigned UNITS = 4;
  localparam int unsigned SET_COUNT_WIDTH = 4;

  logic [          UNITS-1:0]                      unit_record;
  logic [          UNITS-1:0]                      unit_seen_q;
  logic [          UNITS-1:0]                      unit_epoch_q;
  logic [          UNITS-1:0]                      unit_adopts;
  logic [          UNITS-1:0][SET_COUNT_WIDTH-1:0] unit_sets_q;
  logic [          UNITS-1:0]                      unit_behind;
  logic [SET_COUNT_WIDTH-1:0]                      takes_q;

  assign unit_record = unit_record_valid & {UNITS{core_edge}};

  always_comb begin
    for (int unsigned unit = 0; unit < UNITS; unit++) begin
      unit_adopts[unit] = unit_record[unit]
          && (!unit_seen_q[unit] || unit_record_epoch[unit] != unit_epoch_q[unit]);
      unit_behind[unit] = unit_sets_q[unit] != takes_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_seen_q  <= '0;
      unit_epoch_q <= '0;
      unit_sets_q  <= '0;
      takes_q      <= '0;
    end else if (core_in_reset) begin
      unit_seen_q  <= '0;
      unit_epoch_q <= '0;
      unit_sets_q  <= '0;
      takes_q      <= '0;
    end else begin
      for (int unsigned unit = 0; unit < UNITS; unit++) begin
        if (unit_record[unit]) begin
          unit_seen_q[unit]  <= 1'b1;
          unit_epoch_q[unit] <= unit_record_epoch[unit];
        end
        if (unit_adopts[unit]) begin
          unit_sets_q[unit] <= unit_sets_q[unit] + 1'b1;
        end
      end
      if (chan_ctrl_apply_take) begin
        takes_q <= takes_q + 1'b1;
      end
    end
  end

  // No epoch before record 0 has reached every unit, nor before the epoch before it has
  NoEpochBeforeStartSet :
  assert property (@(posedge clk) disable iff (!checks_on)
    chan_ctrl_apply_take && takes_q == '0 |-> &unit_seen_q);

  NoEpochBeforeSwitch :
  assert property (@(posedge clk) disable iff (!checks_on)
    chan_ctrl_apply_take && takes_q != '0 |-> unit_behind == '0);

  // An epoch bit changes at a unit only for an epoch that has been taken
  EpochBitAfterTake :
  assert property (@(posedge clk) disable iff (!checks_on) (unit_adopts & ~unit_behind) == '0);

endmodule

bind cw_channel cw_channel_checker u_cw_channel_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ctrl_chan_power(ctrl_chan_power),
    .ctrl_chan_core_reset(ctrl_chan_core_reset),
    .core_rst_n(core_rst_n),
    .core_in_reset(core_in_reset),
    .core_clock_enable_q(core_clock_enable_q),
    .run_q(run_q),
    .s_axis_tready(s_axis_tready),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tuser(m_axis_tuser),
    .chan_ctrl_apply_take(chan_ctrl_status.apply_take),
    .ctrl_chan_apply_pending(ctrl_chan_apply_pending),
    .chan_ctrl_epoch_done(chan_ctrl_status.epoch_done),
    .chan_ctrl_status(chan_ctrl_status),
    .chan_outbuf_valid(chan_outbuf_valid),
    .unit_record_valid({
      loops_seq_valid,
      bm_loops_valid,
      acs_surv_start_valid && surv_acs_start_ready,
      mf_bm_valid && mf_bm_ready
    }),
    .unit_record_epoch({
      loops_seq_input.tag.epoch,
      bm_loops_input.tag.epoch,
      acs_surv_start_tag.epoch,
      mf_bm_record.tag.epoch
    }),
    .pending_mode(ctrl_chan_pending_cfg.mode),
    .pending_tap_count(ctrl_chan_pending_cfg.tap_count),
    .coef_mf_read_valid(coef_mf_read_valid)
);
