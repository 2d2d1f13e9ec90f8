// Coldwater-DEMOD top level: NUM_CHANNELS channels and the control unit on one clock and one reset
module cw_demod
  import cw_pkg::*;
#(
    parameter  int unsigned NUM_CHANNELS    = CW_NUM_CHANNELS,
    localparam int unsigned APB_ADDR_WIDTH  = 16,
    localparam int unsigned APB_DATA_WIDTH  = 32,
    localparam int unsigned APB_STRB_WIDTH  = APB_DATA_WIDTH / 8,
    localparam int unsigned AXIS_IN_WIDTH   = 32,
    localparam int unsigned AXIS_OUT_WIDTH  = 8,
    localparam int unsigned AXIS_USER_WIDTH = 2
) (
    input logic clk,
    input logic rst_n,

    input  logic                      apb_psel,
    input  logic                      apb_penable,
    input  logic                      apb_pwrite,
    input  logic [APB_ADDR_WIDTH-1:0] apb_paddr,
    input  logic [APB_DATA_WIDTH-1:0] apb_pwdata,
    input  logic [APB_STRB_WIDTH-1:0] apb_pstrb,
    input  logic [               2:0] apb_pprot,
    output logic [APB_DATA_WIDTH-1:0] apb_prdata,
    output logic                      apb_pready,
    output logic                      apb_pslverr,

    input  logic [NUM_CHANNELS-1:0]                    s_axis_tvalid,
    input  logic [NUM_CHANNELS-1:0][AXIS_IN_WIDTH-1:0] s_axis_tdata,
    output logic [NUM_CHANNELS-1:0]                    s_axis_tready,

    output logic [NUM_CHANNELS-1:0]                      m_axis_tvalid,
    output logic [NUM_CHANNELS-1:0][ AXIS_OUT_WIDTH-1:0] m_axis_tdata,
    output logic [NUM_CHANNELS-1:0][AXIS_USER_WIDTH-1:0] m_axis_tuser,
    input  logic [NUM_CHANNELS-1:0]                      m_axis_tready,

    output logic irq
);

  logic                                                             block_rst_n;

  cw_power_e       [      NUM_CHANNELS-1:0]                         ctrl_chan_power;
  logic            [      NUM_CHANNELS-1:0]                         ctrl_chan_core_reset;
  cw_chan_cfg_t    [      NUM_CHANNELS-1:0]                         ctrl_chan_pending_cfg;
  logic            [      NUM_CHANNELS-1:0]                         ctrl_chan_apply_pending;
  logic            [      NUM_CHANNELS-1:0]                         ctrl_chan_apply_flushing;
  logic            [      NUM_CHANNELS-1:0]                         ctrl_chan_drop_clear;

  cw_chan_status_t [      NUM_CHANNELS-1:0]                         chan_ctrl_status;

  logic            [      NUM_CHANNELS-1:0]                         ctrl_coef_request;
  logic                                                             ctrl_coef_write;
  logic            [CW_COEF_ADDR_WIDTH-1:0]                         ctrl_coef_address;
  logic            [CW_COEF_DATA_WIDTH-1:0]                         ctrl_coef_write_data;
  logic            [      NUM_CHANNELS-1:0]                         coef_ctrl_done;
  logic            [      NUM_CHANNELS-1:0][CW_COEF_DATA_WIDTH-1:0] coef_ctrl_read_data;

  // Block reset
  cw_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(block_rst_n)
  );

  cw_ctrl #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_ctrl (
      .clk                     (clk),
      .rst_n                   (block_rst_n),
      .apb_psel                (apb_psel),
      .apb_penable             (apb_penable),
      .apb_pwrite              (apb_pwrite),
      .apb_paddr               (apb_paddr),
      .apb_pwdata              (apb_pwdata),
      .apb_pstrb               (apb_pstrb),
      .apb_pprot               (apb_pprot),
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
      .chan_ctrl_status        (chan_ctrl_status),
      .ctrl_coef_request       (ctrl_coef_request),
      .ctrl_coef_write         (ctrl_coef_write),
      .ctrl_coef_address       (ctrl_coef_address),
      .ctrl_coef_write_data    (ctrl_coef_write_data),
      .coef_ctrl_done          (coef_ctrl_done),
      .coef_ctrl_read_data     (coef_ctrl_read_data)
  );

  for (genvar chan = 0; chan < NUM_CHANNELS; chan++) begin : g_channel
    cw_channel u_channel (
        .clk                     (clk),
        .rst_n                   (block_rst_n),
        .ctrl_chan_power         (ctrl_chan_power[chan]),
        .ctrl_chan_core_reset    (ctrl_chan_core_reset[chan]),
        .ctrl_chan_pending_cfg   (ctrl_chan_pending_cfg[chan]),
        .ctrl_chan_apply_pending (ctrl_chan_apply_pending[chan]),
        .ctrl_chan_apply_flushing(ctrl_chan_apply_flushing[chan]),
        .ctrl_chan_drop_clear    (ctrl_chan_drop_clear[chan]),
        .chan_ctrl_status        (chan_ctrl_status[chan]),
        .ctrl_coef_request       (ctrl_coef_request[chan]),
        .ctrl_coef_write         (ctrl_coef_write),
        .ctrl_coef_address       (ctrl_coef_address),
        .ctrl_coef_write_data    (ctrl_coef_write_data),
        .coef_ctrl_done          (coef_ctrl_done[chan]),
        .coef_ctrl_read_data     (coef_ctrl_read_data[chan]),
        .s_axis_tvalid           (s_axis_tvalid[chan]),
        .s_axis_tdata            (s_axis_tdata[chan]),
        .s_axis_tready           (s_axis_tready[chan]),
        .m_axis_tvalid           (m_axis_tvalid[chan]),
        .m_axis_tready           (m_axis_tready[chan]),
        .m_axis_tdata            (m_axis_tdata[chan]),
        .m_axis_tuser            (m_axis_tuser[chan])
    );
  end

endmodule
