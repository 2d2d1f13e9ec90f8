// Test harness: the control unit with one channel and that channel's coefficient RAM, the channel core held
// in reset
module cw_coef_ram_tb
  import cw_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [15:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr
);

  localparam cw_chan_status_t StatusInReset = '{
      core_in_reset: 1'b1,
      seq_state: CW_SEQ_FREQ_ACQ,
      default: '0
  };

  logic                                  ctrl_coef_request;
  logic                                  ctrl_coef_write;
  logic         [CW_COEF_ADDR_WIDTH-1:0] ctrl_coef_address;
  logic         [CW_COEF_DATA_WIDTH-1:0] ctrl_coef_write_data;
  logic                                  coef_ctrl_done;
  logic         [CW_COEF_DATA_WIDTH-1:0] coef_ctrl_read_data;

  // Outputs towards the channel, unused here
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                  irq;
  cw_power_e                             ctrl_chan_power;
  logic                                  ctrl_chan_core_reset;
  cw_chan_cfg_t                          ctrl_chan_pending_cfg;
  logic                                  ctrl_chan_apply_pending;
  logic                                  ctrl_chan_apply_flushing;
  logic                                  ctrl_chan_drop_clear;
  logic                                  coef_mf_read_ready;
  logic                                  coef_mf_read_valid;
  logic         [CW_COEF_DATA_WIDTH-1:0] coef_mf_read_data;
  /* verilator lint_on UNUSEDSIGNAL */

  cw_ctrl #(
      .NUM_CHANNELS(1)
  ) u_ctrl (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .apb_psel                (apb_psel),
      .apb_penable             (apb_penable),
      .apb_pwrite              (apb_pwrite),
      .apb_paddr               (apb_paddr),
      .apb_pwdata              (apb_pwdata),
      .apb_pstrb               (4'hF),
      .apb_pprot               (3'b000),
      .apb_prdata              (apb_prdata),
      .apb_pready              (apb_pready),
      .apb_pslverr             (apb_pslverr),
      .irq                     (irq),
      .ctrl_chan_power         (ctrl_chan_power),
      .ctrl_chan_core_reset    (ctrl_chan_core_reset),
      .ctrl_chan_pending_cfg   (ctrl_chan_pending_cfg),
      .ctrl_chan_apply_pending (ctrl_chan_apply_pending),
      .ctrl_chan_apply_flushing(ctrl_chan_apply_flushing),
      .ctrl_chan_drop_clear    (ctrl_chan_drop_clear),
      .chan_ctrl_status        (StatusInReset),
      .ctrl_coef_request       (ctrl_coef_request),
      .ctrl_coef_write         (ctrl_coef_write),
      .ctrl_coef_address       (ctrl_coef_address),
      .ctrl_coef_write_data    (ctrl_coef_write_data),
      .coef_ctrl_done          (coef_ctrl_done),
      .coef_ctrl_read_data     (coef_ctrl_read_data)
  );

  cw_coef_ram u_coef_ram (
      .clk                 (clk),
      .rst_n               (rst_n),
      .core_in_reset       (1'b1),
      .ctrl_coef_request   (ctrl_coef_request),
      .ctrl_coef_write     (ctrl_coef_write),
      .ctrl_coef_address   (ctrl_coef_address),
      .ctrl_coef_write_data(ctrl_coef_write_data),
      .coef_ctrl_done      (coef_ctrl_done),
      .coef_ctrl_read_data (coef_ctrl_read_data),
      .mf_coef_read_request(1'b0),
      .mf_coef_read_address('0),
      .coef_mf_read_ready  (coef_mf_read_ready),
      .coef_mf_read_valid  (coef_mf_read_valid),
      .coef_mf_read_data   (coef_mf_read_data)
  );

endmodule
