// Checker for cw_out_buffer
module cw_out_buffer_checker
  import cw_pkg::*;
#(
    parameter int unsigned POINTER_WIDTH = 8
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          m_axis_tvalid,
    input logic                          m_axis_tready,
    input logic [                   7:0] m_axis_tdata,
    input logic [                   1:0] m_axis_tuser,
    input logic                          bitout_outbuf_valid,
    input logic                          ctrl_outbuf_drop_clear,
    input logic [CW_COUNTER32_WIDTH-1:0] outbuf_ctrl_drop_count,
    input logic                          outbuf_ctrl_overflow,
    input logic [     POINTER_WIDTH-1:0] level,
    input logic [     POINTER_WIDTH-1:0] write_pointer_q,
    input logic [     POINTER_WIDTH-1:0] read_pointer_q,
    input logic                          write,
    input logic                          drop,
    input logic                          reset_edge,
    input logic                          pending_q,
    input logic                          write_discontinuity
);

  logic armed;
  logic armed_in_reset;
  logic checks_on;

  cw_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  cw_checker_arm #(
      .CLEAR_BY_RESET(1'b0)
  ) u_arm_in_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed_in_reset)
  );

  assign checks_on = rst_n & armed;

  // AXI4-Stream output
  NoValidInReset :
  assert property (@(posedge clk) disable iff (!armed_in_reset) !rst_n |-> !m_axis_tvalid);

  ValidKnown :
  assert property (@(posedge clk) disable iff (!checks_on) !$isunknown(m_axis_tvalid));

  BeatKnown :
  assert property (@(posedge clk) disable iff (!checks_on) m_axis_tvalid |-> !$isunknown(
      {m_axis_tdata, m_axis_tuser}
  ));

  ValidHeldUntilTaken :
  assert property (@(posedge clk) disable iff (!checks_on)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid);

  BeatStableUntilTaken :
  assert property (@(posedge clk) disable iff (!checks_on) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ));

  ReservedBitsZero :
  assert property (@(posedge clk) disable iff (!checks_on)
    m_axis_tvalid |-> m_axis_tdata[3:1] == 3'b000);

  // FIFO
  LevelInRange :
  assert property (@(posedge clk) disable iff (!checks_on) level <= POINTER_WIDTH'(CW_OUT_FIFO_DEPTH));

  DropOnlyWhenFull :
  assert property (@(posedge clk) disable iff (!checks_on)
    drop |-> bitout_outbuf_valid && level == POINTER_WIDTH'(CW_OUT_FIFO_DEPTH));

  EveryBitWrittenOrCounted :
  assert property (@(posedge clk) disable iff (!checks_on) bitout_outbuf_valid |-> $onehot(
      {write, drop, reset_edge}
  ));

  LevelMatchesPointers :
  assert property (@(posedge clk) disable iff (!checks_on)
    level == POINTER_WIDTH'(write_pointer_q - read_pointer_q));

  ResetEmptiesFifo :
  assert property (@(posedge clk) disable iff (!checks_on) reset_edge |=> level == '0);

  // Drop accounting
  PendingMarksNextWrite :
  assert property (@(posedge clk) disable iff (!checks_on) write && pending_q |-> write_discontinuity);

  PendingAfterLoss :
  assert property (@(posedge clk) disable iff (!checks_on) drop || reset_edge |=> pending_q);

  OverflowPulse :
  assert property (@(posedge clk) disable iff (!checks_on) drop |=> outbuf_ctrl_overflow);

  OverflowOnlyAfterDrop :
  assert property (@(posedge clk) disable iff (!checks_on) !drop |=> !outbuf_ctrl_overflow);

  DropCountOne :
  assert property (@(posedge clk) disable iff (!checks_on)
    ctrl_outbuf_drop_clear && drop |=> outbuf_ctrl_drop_count == 1);

  DropCountNeverFalls :
  assert property (@(posedge clk) disable iff (!checks_on)
    !ctrl_outbuf_drop_clear |=> outbuf_ctrl_drop_count >= $past(
      outbuf_ctrl_drop_count
  ));

endmodule

bind cw_out_buffer cw_out_buffer_checker #(
    .POINTER_WIDTH(POINTER_WIDTH)
) u_cw_out_buffer_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .m_axis_tvalid         (m_axis_tvalid),
    .m_axis_tready         (m_axis_tready),
    .m_axis_tdata          (m_axis_tdata),
    .m_axis_tuser          (m_axis_tuser),
    .bitout_outbuf_valid   (bitout_outbuf_valid),
    .ctrl_outbuf_drop_clear(ctrl_outbuf_drop_clear),
    .outbuf_ctrl_drop_count(outbuf_ctrl_drop_count),
    .outbuf_ctrl_overflow  (outbuf_ctrl_overflow),
    .level                 (level_q),
    .write_pointer_q       (write_pointer_q),
    .read_pointer_q        (read_pointer_q),
    .write                 (write),
    .drop                  (drop),
    .reset_edge            (reset_edge),
    .pending_q             (pending_q),
    .write_discontinuity   (write_entry.discontinuity)
);
