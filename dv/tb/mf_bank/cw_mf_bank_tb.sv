// Test harness: the MF bank on the channel core clock and reset, its coefficient RAM on the block
// clock and reset, both resets held low from time 0
module cw_mf_bank_tb
  import cw_pkg::*;
;

  localparam int unsigned PENDING_WIDTH = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic core_rst_n = 1'b0;
  logic core_clock_enable = 1'b1;
  logic core_clock_ignore_busy = 1'b0;
  logic core_clk;

  cw_chan_cfg_t ctrl_chan_pending_cfg;
  logic interp_mf_apply_take;
  logic interp_mf_valid;
  cw_interpolant_t interp_mf_interpolant;
  logic [PENDING_WIDTH-1:0] interp_mf_pending;
  logic mf_ingress_room;
  logic mf_bm_valid;
  logic mf_bm_ready;
  cw_mf_record_t mf_bm_record;
  logic mf_ctrl_load_busy;

  logic ctrl_coef_request;
  logic ctrl_coef_write;
  logic [CW_COEF_ADDR_WIDTH-1:0] ctrl_coef_address;
  logic [CW_COEF_DATA_WIDTH-1:0] ctrl_coef_write_data;
  logic coef_ctrl_done;
  logic [CW_COEF_DATA_WIDTH-1:0] coef_ctrl_read_data;

  logic mf_coef_read_request;
  logic [CW_COEF_ADDR_WIDTH-1:0] mf_coef_read_address;
  logic coef_mf_read_ready;
  logic coef_mf_read_valid;
  logic [CW_COEF_DATA_WIDTH-1:0] coef_mf_read_data;

  // HOLD stops the core clock only once a running cache load has captured its last word
  cw_clock_gate u_core_clock_gate (
      .clk_i        (clk),
      .enable_i     (core_clock_enable | (mf_ctrl_load_busy & !core_clock_ignore_busy)),
      .test_enable_i(1'b0),
      .clk_o        (core_clk)
  );

  cw_mf_bank #(
      .PENDING_WIDTH(PENDING_WIDTH)
  ) u_mf_bank (
      .clk                  (core_clk),
      .rst_n                (core_rst_n),
      .ctrl_chan_pending_cfg(ctrl_chan_pending_cfg),
      .interp_mf_apply_take (interp_mf_apply_take),
      .interp_mf_valid      (interp_mf_valid),
      .interp_mf_interpolant(interp_mf_interpolant),
      .interp_mf_pending    (interp_mf_pending),
      .mf_ingress_room      (mf_ingress_room),
      .mf_bm_valid          (mf_bm_valid),
      .mf_bm_ready          (mf_bm_ready),
      .mf_bm_record         (mf_bm_record),
      .mf_coef_read_request (mf_coef_read_request),
      .mf_coef_read_address (mf_coef_read_address),
      .coef_mf_read_ready   (coef_mf_read_ready),
      .coef_mf_read_valid   (coef_mf_read_valid),
      .coef_mf_read_data    (coef_mf_read_data),
      .mf_ctrl_load_busy    (mf_ctrl_load_busy)
  );

  cw_coef_ram u_coef_ram (
      .clk                 (clk),
      .rst_n               (rst_n),
      .core_in_reset       (!core_rst_n),
      .ctrl_coef_request   (ctrl_coef_request),
      .ctrl_coef_write     (ctrl_coef_write),
      .ctrl_coef_address   (ctrl_coef_address),
      .ctrl_coef_write_data(ctrl_coef_write_data),
      .coef_ctrl_done      (coef_ctrl_done),
      .coef_ctrl_read_data (coef_ctrl_read_data),
      .mf_coef_read_request(mf_coef_read_request),
      .mf_coef_read_address(mf_coef_read_address),
      .coef_mf_read_ready  (coef_mf_read_ready),
      .coef_mf_read_valid  (coef_mf_read_valid),
      .coef_mf_read_data   (coef_mf_read_data)
  );

endmodule
