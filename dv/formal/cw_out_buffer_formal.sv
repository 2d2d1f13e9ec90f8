// Formal harness for cw_out_buffer
module cw_out_buffer_formal
  import cw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          chan_reset,
    input logic          bitout_outbuf_valid,
    input cw_out_entry_t bitout_outbuf_entry,
    input logic          ctrl_outbuf_drop_clear,
    input logic          m_axis_tready,

    // Picks the written bit that the order check follows
    input logic pick
);

  localparam int unsigned IndexWidth = $clog2(CW_OUT_FIFO_DEPTH);
  localparam int unsigned LevelWidth = IndexWidth + 1;
  localparam int unsigned CountWidth = CW_COUNTER32_WIDTH;
  localparam logic [CountWidth-1:0] CountFull = '1;

  logic [CountWidth-1:0] outbuf_ctrl_drop_count;
  logic                  outbuf_ctrl_overflow;
  logic                  m_axis_tvalid;
  logic [           7:0] m_axis_tdata;
  logic [           1:0] m_axis_tuser;

  cw_out_buffer u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .chan_reset            (chan_reset),
      .bitout_outbuf_valid   (bitout_outbuf_valid),
      .bitout_outbuf_entry   (bitout_outbuf_entry),
      .ctrl_outbuf_drop_clear(ctrl_outbuf_drop_clear),
      .outbuf_ctrl_drop_count(outbuf_ctrl_drop_count),
      .outbuf_ctrl_overflow  (outbuf_ctrl_overflow),
      .m_axis_tvalid         (m_axis_tvalid),
      .m_axis_tready         (m_axis_tready),
      .m_axis_tdata          (m_axis_tdata),
      .m_axis_tuser          (m_axis_tuser)
  );

  // One clock edge every two solver steps
  cw_formal_clock u_clock (.clk(clk));

  // Reset at the start, then run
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

  // Design state the proof looks at
  logic          [LevelWidth-1:0] level;
  logic          [LevelWidth-1:0] write_pointer;
  logic          [LevelWidth-1:0] read_pointer;
  logic                           write;
  logic                           pending;
  cw_out_entry_t                  slice;

  assign level = u_dut.level_q;
  assign write_pointer = u_dut.write_pointer_q;
  assign read_pointer = u_dut.read_pointer_q;
  assign write = u_dut.write;
  assign pending = u_dut.pending_q;
  assign slice = u_dut.slice_q;

  // Port events
  logic chan_reset_prev_q;
  logic reset_edge;
  logic drop;
  logic take;

  assign reset_edge = chan_reset & !chan_reset_prev_q;
  assign drop = bitout_outbuf_valid & !write & !reset_edge;
  assign take = m_axis_tvalid & m_axis_tready;

  // A loss or a channel reset marks the next written bit
  logic          pending_model_q;
  cw_out_entry_t write_expected;

  always_comb begin
    write_expected = bitout_outbuf_entry;
    write_expected.discontinuity = bitout_outbuf_entry.discontinuity | pending_model_q;
  end

  // One bit followed from its write to its delivery or discard
  logic                           tracking_q;
  logic          [LevelWidth-1:0] ahead_q;
  cw_out_entry_t                  tracked_q;
  logic                           tracked_in_slice;
  logic                           tracked_taken;
  logic          [LevelWidth-1:0] ahead_start;
  logic          [IndexWidth-1:0] tracked_index;

  assign tracked_in_slice = tracking_q && ahead_q == '0 && m_axis_tvalid;
  assign tracked_taken = tracked_in_slice && m_axis_tready;
  assign ahead_start = level + LevelWidth'(m_axis_tvalid) - LevelWidth'(take);
  assign tracked_index = IndexWidth'(read_pointer + ahead_q - LevelWidth'(m_axis_tvalid));

  // Count balance: bits offered, bits taken and bits counted as lost. The counter value after an
  // edge is compared with the one before it, so the loss of cycle n is seen in cycle n + 1. The
  // balance stops for good once the counter reaches its upper half, which covers saturation.
  logic [CountWidth-1:0] offered_q;
  logic [CountWidth-1:0] taken_q;
  logic [CountWidth-1:0] lost_before_q;
  logic [CountWidth-1:0] drop_count_prev_q;
  logic                  clear_prev_q;
  logic                  accounting_off_q;
  logic [CountWidth-1:0] lost_last;
  logic [CountWidth-1:0] lost_total;
  logic [CountWidth-1:0] held;

  assign lost_last = clear_prev_q ? outbuf_ctrl_drop_count
      : outbuf_ctrl_drop_count - drop_count_prev_q;
  assign lost_total = lost_before_q + lost_last;
  assign held = CountWidth'(level) + CountWidth'(m_axis_tvalid);

  // Previous cycle, for the stability and counter checks
  logic                  hold_prev_q;
  logic [           7:0] tdata_prev_q;
  logic [           1:0] tuser_prev_q;
  logic                  drop_prev_q;
  logic                  reset_edge_prev_q;
  logic [CountWidth-1:0] discarded_prev_q;
  logic                  refill_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_reset_prev_q <= 1'b0;
      pending_model_q   <= 1'b0;
      tracking_q        <= 1'b0;
      ahead_q           <= '0;
      tracked_q         <= '0;
      offered_q         <= '0;
      taken_q           <= '0;
      lost_before_q     <= '0;
      drop_count_prev_q <= '0;
      clear_prev_q      <= 1'b0;
      accounting_off_q  <= 1'b0;
      hold_prev_q       <= 1'b0;
      tdata_prev_q      <= '0;
      tuser_prev_q      <= '0;
      drop_prev_q       <= 1'b0;
      reset_edge_prev_q <= 1'b0;
      discarded_prev_q  <= '0;
      refill_prev_q     <= 1'b0;
    end else begin
      chan_reset_prev_q <= chan_reset;

      if (drop || reset_edge) begin
        pending_model_q <= 1'b1;
      end else if (write) begin
        pending_model_q <= 1'b0;
      end

      // Follow one bit
      if (!tracking_q) begin
        if (pick && write) begin
          tracking_q <= 1'b1;
          ahead_q    <= ahead_start;
          tracked_q  <= write_expected;
        end
      end else if (tracked_taken || (reset_edge && !tracked_in_slice)) begin
        tracking_q <= 1'b0;
      end else if (take) begin
        ahead_q <= ahead_q - 1'b1;
      end

      // Count balance
      offered_q         <= offered_q + CountWidth'(bitout_outbuf_valid);
      taken_q           <= taken_q + CountWidth'(take);
      lost_before_q     <= lost_total;
      drop_count_prev_q <= outbuf_ctrl_drop_count;
      clear_prev_q      <= ctrl_outbuf_drop_clear;
      if (outbuf_ctrl_drop_count[CountWidth-1]) begin
        accounting_off_q <= 1'b1;
      end

      // Previous cycle
      hold_prev_q       <= m_axis_tvalid & !m_axis_tready;
      tdata_prev_q      <= m_axis_tdata;
      tuser_prev_q      <= m_axis_tuser;
      drop_prev_q       <= drop;
      reset_edge_prev_q <= reset_edge;
      discarded_prev_q  <= CountWidth'(level) + CountWidth'(bitout_outbuf_valid);
      refill_prev_q     <= (!m_axis_tvalid || m_axis_tready) && level != '0 && !reset_edge;
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // Every bit offered is taken, held or counted as lost
      if (!accounting_off_q && !outbuf_ctrl_drop_count[CountWidth-1]) begin
        CountBalance : assert (offered_q - taken_q - lost_total == held);
      end

      // The followed bit comes out once, in its place, with its discontinuity flag
      if (tracked_taken) begin
        TrackedBitInOrder :
        assert (m_axis_tdata == {tracked_q.reliability, 3'b000, tracked_q.bit_value}
        && m_axis_tuser == {tracked_q.locked, tracked_q.discontinuity});
      end

      // A presented beat stays until taken, across a channel reset too
      if (hold_prev_q) begin
        ValidHeldUntilTaken : assert (m_axis_tvalid);
        BeatStableUntilTaken :
        assert (m_axis_tdata == tdata_prev_q && m_axis_tuser == tuser_prev_q);
      end

      // Drop counter against a clear in the same cycle
      if (clear_prev_q && drop_prev_q) begin
        DropCountClearMeetsDrop : assert (outbuf_ctrl_drop_count == CountWidth'(1));
      end
      if (clear_prev_q && reset_edge_prev_q) begin
        DropCountClearMeetsDiscard : assert (outbuf_ctrl_drop_count == discarded_prev_q);
      end
      if (clear_prev_q && !drop_prev_q && !reset_edge_prev_q) begin
        DropCountClearAlone : assert (outbuf_ctrl_drop_count == '0);
      end
      if (!clear_prev_q && drop_count_prev_q == CountFull) begin
        DropCountSaturates : assert (outbuf_ctrl_drop_count == CountFull);
      end

      // A bit is dropped only at a full FIFO, and the slice never idles while the FIFO holds a bit
      if (drop) begin
        DropOnlyWhenFull : assert (level == LevelWidth'(CW_OUT_FIFO_DEPTH));
      end
      if (refill_prev_q) begin
        SliceRefilled : assert (m_axis_tvalid);
      end

      // Reachability of the cases above
      TrackedWithDiscontinuity : cover (tracked_taken && tracked_q.discontinuity);
      HeldAcrossReset : cover (hold_prev_q && reset_edge_prev_q && m_axis_tvalid);
      ClearMeetsDiscard : cover (clear_prev_q && reset_edge_prev_q && discarded_prev_q > 2);
      ClearMeetsDropAtFull : cover (clear_prev_q && drop_prev_q);

      // Invariants that make the proof inductive
      LevelInRange : assert (level <= LevelWidth'(CW_OUT_FIFO_DEPTH));
      LevelMatchesPointers : assert (level == LevelWidth'(write_pointer - read_pointer));
      ResetEdgeMatches : assert (chan_reset_prev_q == u_dut.chan_reset_q);
      PendingMatches : assert (pending_model_q == pending);
      SliceValidMatches : assert (m_axis_tvalid == u_dut.slice_valid_q);
      if (tracking_q) begin
        TrackedInside : assert (ahead_q < level + LevelWidth'(m_axis_tvalid));
        if (tracked_in_slice) begin
          TrackedInSlice : assert (slice == tracked_q);
        end else begin
          TrackedInFifo : assert (u_dut.fifo_q[tracked_index] == tracked_q);
        end
      end
    end
  end

endmodule
