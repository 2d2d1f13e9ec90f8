// Test harness for cw_interp, holding clock and reset low from time 0
module cw_interp_tb
  import cw_pkg::*;
;

  localparam int unsigned PENDING_WIDTH = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  cw_chan_cfg_t ctrl_chan_pending_cfg;
  logic ctrl_chan_apply_pending;
  logic ctrl_chan_apply_flushing;
  logic interp_ctrl_apply_take;
  logic freq_interp_valid;
  cw_sample_record_t freq_interp_record;
  logic interp_ingress_taken;
  logic interp_ingress_symbol_valid;
  cw_symbol_report_t interp_ingress_symbol;
  logic interp_mf_valid;
  cw_interpolant_t interp_mf_interpolant;
  logic [PENDING_WIDTH-1:0] interp_mf_pending;

  cw_interp #(
      .PENDING_WIDTH(PENDING_WIDTH)
  ) u_interp (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .ctrl_chan_pending_cfg      (ctrl_chan_pending_cfg),
      .ctrl_chan_apply_pending    (ctrl_chan_apply_pending),
      .ctrl_chan_apply_flushing   (ctrl_chan_apply_flushing),
      .interp_ctrl_apply_take     (interp_ctrl_apply_take),
      .freq_interp_valid          (freq_interp_valid),
      .freq_interp_record         (freq_interp_record),
      .interp_ingress_taken       (interp_ingress_taken),
      .interp_ingress_symbol_valid(interp_ingress_symbol_valid),
      .interp_ingress_symbol      (interp_ingress_symbol),
      .interp_mf_valid            (interp_mf_valid),
      .interp_mf_interpolant      (interp_mf_interpolant),
      .interp_mf_pending          (interp_mf_pending)
  );

endmodule
