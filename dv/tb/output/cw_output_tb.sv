// Test harness: bit output and output buffer as in the channel, records as plain ports
module cw_output_tb
  import cw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic chan_rst_n,
    input logic chan_reset,

    input  logic                       symbol_valid,
    output logic                       symbol_ready,
    input  logic [CW_SYMBOL_WIDTH-1:0] symbol_count,
    input  logic [ CW_STATE_WIDTH-1:0] symbol_state,
    input  logic [                1:0] symbol_decision,
    input  logic [CW_MARGIN_WIDTH-1:0] symbol_margin,
    input  logic                       symbol_locked,
    input  logic                       symbol_trellis_first,
    input  logic [  CW_MODE_WIDTH-1:0] symbol_mode,
    input  logic                       symbol_block_last,

    output logic                            write_valid,
    output logic                            write_bit,
    output logic [CW_RELIABILITY_WIDTH-1:0] write_reliability,
    output logic                            write_locked,
    output logic                            write_discontinuity,

    input  logic        drop_clear,
    output logic [31:0] drop_count,
    output logic        overflow,

    output logic       m_axis_tvalid,
    input  logic       m_axis_tready,
    output logic [7:0] m_axis_tdata,
    output logic [1:0] m_axis_tuser
);

  cw_traced_symbol_t surv_bitout_symbol;
  cw_out_entry_t     bitout_outbuf_entry;
  logic              core_rst_n;

  assign core_rst_n = rst_n & chan_rst_n;

  assign surv_bitout_symbol = '{
          count: symbol_count,
          state: symbol_state,
          decision: symbol_decision,
          margin: symbol_margin,
          locked: symbol_locked,
          trellis_first: symbol_trellis_first,
          mode: cw_mode_e'(symbol_mode)
      };

  cw_bit_out u_bit_out (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .surv_bitout_valid     (symbol_valid),
      .surv_bitout_ready     (symbol_ready),
      .surv_bitout_symbol    (surv_bitout_symbol),
      .surv_bitout_block_last(symbol_block_last),
      .bitout_outbuf_valid   (write_valid),
      .bitout_outbuf_entry   (bitout_outbuf_entry)
  );

  cw_out_buffer u_out_buffer (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .chan_reset            (chan_reset),
      .bitout_outbuf_valid   (write_valid),
      .bitout_outbuf_entry   (bitout_outbuf_entry),
      .ctrl_outbuf_drop_clear(drop_clear),
      .outbuf_ctrl_drop_count(drop_count),
      .outbuf_ctrl_overflow  (overflow),
      .m_axis_tvalid         (m_axis_tvalid),
      .m_axis_tready         (m_axis_tready),
      .m_axis_tdata          (m_axis_tdata),
      .m_axis_tuser          (m_axis_tuser)
  );

  assign write_bit           = bitout_outbuf_entry.bit_value;
  assign write_reliability   = bitout_outbuf_entry.reliability;
  assign write_locked        = bitout_outbuf_entry.locked;
  assign write_discontinuity = bitout_outbuf_entry.discontinuity;

endmodule
