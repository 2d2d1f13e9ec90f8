// Order, count balance and drop counter checks for cw_out_buffer, the simulation side of its proof
module cw_out_buffer_formal_checker
  import cw_pkg::*;
#(
    parameter int unsigned POINTER_WIDTH = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                                   chan_reset,
    input logic                                   bitout_outbuf_valid,
    input cw_out_entry_t                          bitout_outbuf_entry,
    input logic                                   ctrl_outbuf_drop_clear,
    input logic          [CW_COUNTER32_WIDTH-1:0] outbuf_ctrl_drop_count,
    input logic                                   m_axis_tvalid,
    input logic                                   m_axis_tready,
    input logic          [                   7:0] m_axis_tdata,
    input logic          [                   1:0] m_axis_tuser,

    input logic          [POINTER_WIDTH-1:0] level,
    input logic          [POINTER_WIDTH-1:0] read_pointer_q,
    input logic                              write,
    input logic                              pending_q,
    input cw_out_entry_t                     slice_q,
    input cw_out_entry_t                     fifo_q        [CW_OUT_FIFO_DEPTH]
);

  localparam int unsigned IndexWidth = POINTER_WIDTH - 1;
  localparam int unsigned CountWidth = CW_COUNTER32_WIDTH;
  localparam logic [CountWidth-1:0] CountFull = '1;

  logic armed;
  logic checks_on;

  cw_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  assign checks_on = rst_n & armed;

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

  // One written bit at a time is followed to its delivery or discard. A free-running LFSR picks
  // which one, where the proof leaves the choice to the solver.
  logic          [             15:0] pick_lfsr_q;
  logic                              pick;
  logic                              tracking_q;
  logic          [POINTER_WIDTH-1:0] ahead_q;
  cw_out_entry_t                     tracked_q;
  logic                              tracked_in_slice;
  logic                              tracked_taken;
  logic          [POINTER_WIDTH-1:0] ahead_start;
  logic          [   IndexWidth-1:0] tracked_index;

  assign pick = pick_lfsr_q[0];
  assign tracked_in_slice = tracking_q && ahead_q == '0 && m_axis_tvalid;
  assign tracked_taken = tracked_in_slice && m_axis_tready;
  assign ahead_start = level + POINTER_WIDTH'(m_axis_tvalid) - POINTER_WIDTH'(take);
  assign tracked_index = IndexWidth'(read_pointer_q + ahead_q - POINTER_WIDTH'(m_axis_tvalid));

  // Count balance. The loss of cycle n is read from the counter in cycle n + 1. The balance
  // stops for good once the counter reaches its upper half, which covers saturation and a test
  // that presets the counter through the simulator.
  logic [CountWidth-1:0] offered_q;
  logic [CountWidth-1:0] taken_q;
  logic [CountWidth-1:0] lost_before_q;
  logic [CountWidth-1:0] drop_count_prev_q;
  logic                  clear_prev_q;
  logic                  accounting_off_q;
  logic [CountWidth-1:0] lost_last;
  logic [CountWidth-1:0] lost_total;
  logic [CountWidth-1:0] held;
  logic [CountWidth-1:0] discarded;

  assign lost_last = clear_prev_q ? outbuf_ctrl_drop_count
      : outbuf_ctrl_drop_count - drop_count_prev_q;
  assign lost_total = lost_before_q + lost_last;
  assign held = CountWidth'(level) + CountWidth'(m_axis_tvalid);
  assign discarded = CountWidth'(level) + CountWidth'(bitout_outbuf_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_reset_prev_q <= 1'b0;
      pending_model_q   <= 1'b0;
      pick_lfsr_q       <= 16'hACE1;
      tracking_q        <= 1'b0;
      ahead_q           <= '0;
      tracked_q         <= '0;
      offered_q         <= '0;
      taken_q           <= '0;
      lost_before_q     <= '0;
      drop_count_prev_q <= '0;
      clear_prev_q      <= 1'b0;
      accounting_off_q  <= 1'b0;
    end else begin
      chan_reset_prev_q <= chan_reset;

      if (drop || reset_edge) begin
        pending_model_q <= 1'b1;
      end else if (write) begin
        pending_model_q <= 1'b0;
      end

      // Follow one bit
      pick_lfsr_q <= {pick_lfsr_q[0], pick_lfsr_q[15:1]} ^ (pick_lfsr_q[0] ? 16'hB400 : 16'h0000);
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
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!checks_on);

  // Every bit offered is taken, held or counted as lost
  CountBalance :
  assert property (!accounting_off_q && !outbuf_ctrl_drop_count[CountWidth-1]
    |-> offered_q - taken_q - lost_total == held);

  // The followed bit comes out once, in its place, with its discontinuity flag
  TrackedBitInOrder :
  assert property (tracked_taken |-> m_axis_tdata == {tracked_q.reliability, 3'b000, tracked_q.bit_value}
        && m_axis_tuser == {tracked_q.locked, tracked_q.discontinuity});

  // Drop counter against a clear in the same cycle
  DropCountClearMeetsDrop :
  assert property (ctrl_outbuf_drop_clear && drop |=> outbuf_ctrl_drop_count == CountWidth'(1));

  DropCountClearMeetsDiscard :
  assert property (ctrl_outbuf_drop_clear && reset_edge |=> outbuf_ctrl_drop_count == $past(
      discarded
  ));

  DropCountClearAlone :
  assert property (ctrl_outbuf_drop_clear && !drop && !reset_edge |=> outbuf_ctrl_drop_count == '0);

  DropCountSaturates :
  assert property (!ctrl_outbuf_drop_clear && outbuf_ctrl_drop_count == CountFull
    |=> outbuf_ctrl_drop_count == CountFull);

  // The slice never idles while the FIFO holds a bit
  SliceRefilled :
  assert property ((!m_axis_tvalid || m_axis_tready) && level != '0 && !reset_edge |=> m_axis_tvalid);

  // Invariants the proof needs
  PendingMatches :
  assert property (pending_model_q == pending_q);

  TrackedInside :
  assert property (tracking_q |-> ahead_q < level + POINTER_WIDTH'(m_axis_tvalid));

  TrackedInSlice :
  assert property (tracked_in_slice |-> slice_q == tracked_q);

  TrackedInFifo :
  assert property (tracking_q && !tracked_in_slice |-> fifo_q[tracked_index] == tracked_q);

endmodule

bind cw_out_buffer cw_out_buffer_formal_checker #(
    .POINTER_WIDTH(POINTER_WIDTH)
) u_cw_out_buffer_formal_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .chan_reset            (chan_reset),
    .bitout_outbuf_valid   (bitout_outbuf_valid),
    .bitout_outbuf_entry   (bitout_outbuf_entry),
    .ctrl_outbuf_drop_clear(ctrl_outbuf_drop_clear),
    .outbuf_ctrl_drop_count(outbuf_ctrl_drop_count),
    .m_axis_tvalid         (m_axis_tvalid),
    .m_axis_tready         (m_axis_tready),
    .m_axis_tdata          (m_axis_tdata),
    .m_axis_tuser          (m_axis_tuser),
    .level                 (level_q),
    .read_pointer_q        (read_pointer_q),
    .write                 (write),
    .pending_q             (pending_q),
    .slice_q               (slice_q),
    .fifo_q                (fifo_q)
);
