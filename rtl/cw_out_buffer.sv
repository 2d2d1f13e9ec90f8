// Always-on output side of one channel: the 128-entry output FIFO, the m_axis register slice and the
// drop accounting, reset only by the block reset. A bit that meets a full FIFO is dropped and
// counted, and a channel reset empties the FIFO behind the slice and counts what it held. Either
// way the next bit written carries the discontinuity flag in its own entry.
module cw_out_buffer
  import cw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic chan_reset,

    input logic          bitout_outbuf_valid,
    input cw_out_entry_t bitout_outbuf_entry,

    input  logic                          ctrl_outbuf_drop_clear,
    output logic [CW_COUNTER32_WIDTH-1:0] outbuf_ctrl_drop_count,
    output logic                          outbuf_ctrl_overflow,

    output logic       m_axis_tvalid,
    input  logic       m_axis_tready,
    output logic [7:0] m_axis_tdata,
    output logic [1:0] m_axis_tuser
);

  localparam int unsigned INDEX_WIDTH = $clog2(CW_OUT_FIFO_DEPTH);
  localparam int unsigned POINTER_WIDTH = INDEX_WIDTH + 1;

  cw_out_entry_t fifo_q[CW_OUT_FIFO_DEPTH];
  cw_out_entry_t write_entry;
  logic [POINTER_WIDTH-1:0] write_pointer_q;
  logic [POINTER_WIDTH-1:0] read_pointer_q;
  logic [POINTER_WIDTH-1:0] level_q;
  logic [POINTER_WIDTH-1:0] discarded;
  logic [POINTER_WIDTH-1:0] increment;
  logic [CW_COUNTER32_WIDTH:0] drop_sum;
  logic [CW_COUNTER32_WIDTH-1:0] drop_count_q;
  logic empty;
  logic full;

  logic chan_reset_q;
  logic reset_edge;
  logic write;
  logic drop;
  logic load;
  logic take;
  logic pending_q;
  logic overflow_q;
  logic slice_valid_q;
  cw_out_entry_t slice_q;

  logic control_work;
  logic control_clk;
  logic fifo_clk;

  assign empty = level_q == '0;
  assign full = level_q[INDEX_WIDTH];

  // A level or a pulse on chan_reset acts once, at its first cycle
  assign reset_edge = chan_reset & !chan_reset_q;

  // The bit arriving with a channel reset is discarded along with the FIFO
  assign write = bitout_outbuf_valid & !full & !reset_edge;
  assign drop = bitout_outbuf_valid & full & !reset_edge;
  assign take = slice_valid_q & m_axis_tready;
  assign load = (!slice_valid_q | m_axis_tready) & !empty & !reset_edge;

  // Clocks open only for work. Every enable below is one of these terms. The control clock also runs
  // while rst_n is low, so a reset that is low from time zero, with no falling edge for the simulator
  // to see, clears the control flops at its first clock edge.
  assign control_work = bitout_outbuf_valid | (chan_reset ^ chan_reset_q) | ctrl_outbuf_drop_clear |
      overflow_q | take | (!slice_valid_q & !empty) | !rst_n;

  cw_clock_gate u_control_gate (
      .clk_i        (clk),
      .enable_i     (control_work),
      .test_enable_i(1'b0),
      .clk_o        (control_clk)
  );

  cw_clock_gate u_fifo_gate (
      .clk_i        (clk),
      .enable_i     (write),
      .test_enable_i(1'b0),
      .clk_o        (fifo_clk)
  );

  // FIFO storage
  always_comb begin
    write_entry = bitout_outbuf_entry;
    write_entry.discontinuity = bitout_outbuf_entry.discontinuity | pending_q;
  end

  always_ff @(posedge fifo_clk) begin
    if (write) begin
      fifo_q[write_pointer_q[INDEX_WIDTH-1:0]] <= write_entry;
    end
  end

  // Pointers and level. The level is kept in its own register so that the drop counter add does
  // not wait for a pointer subtraction.
  always_ff @(posedge control_clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      level_q         <= '0;
      chan_reset_q    <= 1'b0;
    end else begin
      if (write) begin
        write_pointer_q <= write_pointer_q + 1'b1;
      end
      if (reset_edge) begin
        read_pointer_q <= write_pointer_q;
      end else if (load) begin
        read_pointer_q <= read_pointer_q + 1'b1;
      end
      if (reset_edge) begin
        level_q <= '0;
      end else if (write != load) begin
        level_q <= write ? level_q + 1'b1 : level_q - 1'b1;
      end
      chan_reset_q <= chan_reset;
    end
  end

  // Output slice
  always_ff @(posedge control_clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_valid_q <= 1'b0;
      slice_q       <= '0;
    end else if (load) begin
      slice_valid_q <= 1'b1;
      slice_q       <= fifo_q[read_pointer_q[INDEX_WIDTH-1:0]];
    end else if (take) begin
      slice_valid_q <= 1'b0;
    end
  end

  // Drop accounting
  assign discarded = level_q + POINTER_WIDTH'(bitout_outbuf_valid);
  assign increment = reset_edge ? discarded : POINTER_WIDTH'(drop);
  assign drop_sum  = {1'b0, drop_count_q} + (CW_COUNTER32_WIDTH + 1)'(increment);

  always_ff @(posedge control_clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_count_q <= '0;
    end else if (ctrl_outbuf_drop_clear) begin
      drop_count_q <= CW_COUNTER32_WIDTH'(increment);
    end else if (drop | reset_edge) begin
      drop_count_q <= drop_sum[CW_COUNTER32_WIDTH] ? '1 : drop_sum[CW_COUNTER32_WIDTH-1:0];
    end
  end

  always_ff @(posedge control_clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q  <= 1'b0;
      overflow_q <= 1'b0;
    end else begin
      if (drop | reset_edge) begin
        pending_q <= 1'b1;
      end else if (write) begin
        pending_q <= 1'b0;
      end
      overflow_q <= drop;
    end
  end

  // Outputs
  assign outbuf_ctrl_drop_count = drop_count_q;
  assign outbuf_ctrl_overflow = overflow_q;

  assign m_axis_tvalid = slice_valid_q;
  assign m_axis_tdata = {slice_q.reliability, 3'b000, slice_q.bit_value};
  assign m_axis_tuser = {slice_q.locked, slice_q.discontinuity};

endmodule
