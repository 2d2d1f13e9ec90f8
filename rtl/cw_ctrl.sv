// Control unit: APB4 completer, global registers and one register bank per channel
//
// Register accesses take exactly one wait state. The first access cycle decodes, commits a write and
// registers PRDATA, PSLVERR and PREADY for the second. A coefficient access instead raises a request to the
// channel's coefficient RAM and completes in the cycle after the RAM reports it done. The unit runs on the
// free clock and is reset only by the block reset, so every access completes whatever the channels do.
module cw_ctrl
  import cw_pkg::*;
#(
    parameter  int unsigned NUM_CHANNELS = CW_NUM_CHANNELS,
    localparam int unsigned ADDR_WIDTH   = 16,
    localparam int unsigned DATA_WIDTH   = 32,
    localparam int unsigned STRB_WIDTH   = DATA_WIDTH / 8
) (
    input logic clk,
    input logic rst_n,

    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [ADDR_WIDTH-1:0] apb_paddr,
    input  logic [DATA_WIDTH-1:0] apb_pwdata,
    input  logic [STRB_WIDTH-1:0] apb_pstrb,
    // Protection type is accepted and not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [DATA_WIDTH-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,
    output logic                  irq,

    output cw_power_e    [NUM_CHANNELS-1:0] ctrl_chan_power,
    output logic         [NUM_CHANNELS-1:0] ctrl_chan_core_reset,
    output cw_chan_cfg_t [NUM_CHANNELS-1:0] ctrl_chan_pending_cfg,
    output logic         [NUM_CHANNELS-1:0] ctrl_chan_apply_pending,
    output logic         [NUM_CHANNELS-1:0] ctrl_chan_apply_flushing,
    output logic         [NUM_CHANNELS-1:0] ctrl_chan_drop_clear,

    input cw_chan_status_t [NUM_CHANNELS-1:0] chan_ctrl_status,

    output logic [      NUM_CHANNELS-1:0]                         ctrl_coef_request,
    output logic                                                  ctrl_coef_write,
    output logic [CW_COEF_ADDR_WIDTH-1:0]                         ctrl_coef_address,
    output logic [CW_COEF_DATA_WIDTH-1:0]                         ctrl_coef_write_data,
    input  logic [      NUM_CHANNELS-1:0]                         coef_ctrl_done,
    input  logic [      NUM_CHANNELS-1:0][CW_COEF_DATA_WIDTH-1:0] coef_ctrl_read_data
);

  localparam int unsigned WindowWidth = 4;
  localparam int unsigned OffsetWidth = 10;
  localparam int unsigned PowerWidth = 2;

  // Global word offsets
  localparam logic [OffsetWidth-1:0] GlobalId = 10'h000;
  localparam logic [OffsetWidth-1:0] GlobalVersion = 10'h001;
  localparam logic [OffsetWidth-1:0] GlobalChanCount = 10'h002;
  localparam logic [OffsetWidth-1:0] GlobalPower = 10'h004;
  localparam logic [OffsetWidth-1:0] GlobalSoftReset = 10'h005;
  localparam logic [OffsetWidth-1:0] GlobalIrqSummary = 10'h006;
  localparam logic [OffsetWidth-1:0] GlobalIrqSummaryEnable = 10'h007;

  localparam logic [DATA_WIDTH-1:0] IdValue = 32'h4357_444D;
  localparam logic [DATA_WIDTH-1:0] VersionValue = 32'h0000_0102;

  if (NUM_CHANNELS < 1 || NUM_CHANNELS > 15) begin : g_bad_channels
    $error("cw_ctrl takes 1 to 15 channels, not %0d", NUM_CHANNELS);
  end

  logic                                               access_start;
  logic                                               transfer_ok;
  logic      [       WindowWidth-1:0]                 window;
  logic      [       OffsetWidth-1:0]                 word_offset;
  logic                                               global_select;
  logic      [      NUM_CHANNELS-1:0]                 chan_select;

  logic                                               global_hit;
  logic                                               global_error;
  logic      [        DATA_WIDTH-1:0]                 global_read_data;
  logic                                               global_commit;

  logic      [      NUM_CHANNELS-1:0]                 bus_regs_valid;
  logic      [      NUM_CHANNELS-1:0]                 regs_bus_hit;
  logic      [      NUM_CHANNELS-1:0]                 regs_bus_error;
  logic      [      NUM_CHANNELS-1:0]                 regs_bus_coef;
  logic      [      NUM_CHANNELS-1:0][DATA_WIDTH-1:0] regs_bus_read_data;
  logic      [      NUM_CHANNELS-1:0]                 regs_ctrl_irq;
  logic      [      NUM_CHANNELS-1:0]                 chan_ctrl_core_in_reset;

  logic                                               selected_hit;
  logic                                               selected_error;
  logic                                               selected_coef;
  logic      [        DATA_WIDTH-1:0]                 selected_read_data;
  logic                                               response_error;
  logic                                               coef_start;
  logic                                               coef_done;
  logic      [CW_COEF_DATA_WIDTH-1:0]                 coef_read_data;

  logic                                               pready_q;
  logic                                               pslverr_q;
  logic      [        DATA_WIDTH-1:0]                 prdata_q;
  logic                                               coef_wait_q;
  logic                                               coef_write_q;
  logic      [CW_COEF_ADDR_WIDTH-1:0]                 coef_address_q;
  logic      [CW_COEF_DATA_WIDTH-1:0]                 coef_write_data_q;
  logic      [      NUM_CHANNELS-1:0]                 coef_request_q;

  cw_power_e [      NUM_CHANNELS-1:0]                 power_q;
  cw_power_e [      NUM_CHANNELS-1:0]                 power_d;
  logic      [      NUM_CHANNELS-1:0]                 power_code_reserved;
  logic      [      NUM_CHANNELS-1:0]                 soft_reset_write;
  logic      [      NUM_CHANNELS-1:0]                 core_reset_q;
  logic      [      NUM_CHANNELS-1:0]                 irq_summary_enable_q;
  logic      [      NUM_CHANNELS-1:0]                 irq_summary;
  logic                                               irq_q;

  // Transfer decode
  assign access_start = apb_psel & apb_penable & ~pready_q & ~coef_wait_q;
  assign transfer_ok = (apb_paddr[1:0] == 2'b00) & (~apb_pwrite | (&apb_pstrb));
  assign window = apb_paddr[ADDR_WIDTH-1-:WindowWidth];
  assign word_offset = apb_paddr[2+:OffsetWidth];
  assign global_select = window == '0;

  for (genvar chan = 0; chan < NUM_CHANNELS; chan++) begin : g_select
    assign chan_select[chan] = window == WindowWidth'(chan + 1);
    assign bus_regs_valid[chan] = access_start & transfer_ok & chan_select[chan];
  end

  // Global registers
  for (genvar chan = 0; chan < NUM_CHANNELS; chan++) begin : g_power_code
    assign power_code_reserved[chan] = apb_pwdata[PowerWidth*chan+:PowerWidth] == 2'd3;
  end

  always_comb begin
    global_hit = 1'b1;
    global_error = 1'b0;
    global_read_data = '0;
    case (word_offset)
      GlobalId: begin
        global_read_data = IdValue;
        global_error = apb_pwrite;
      end
      GlobalVersion: begin
        global_read_data = VersionValue;
        global_error = apb_pwrite;
      end
      GlobalChanCount: begin
        global_read_data = DATA_WIDTH'(NUM_CHANNELS);
        global_error = apb_pwrite;
      end
      GlobalPower: begin
        global_read_data[PowerWidth*NUM_CHANNELS-1:0] = power_q;
        global_error = apb_pwrite & (|power_code_reserved);
      end
      GlobalSoftReset: global_read_data[NUM_CHANNELS-1:0] = chan_ctrl_core_in_reset;
      GlobalIrqSummary: begin
        global_read_data[NUM_CHANNELS-1:0] = irq_summary;
        global_error = apb_pwrite;
      end
      GlobalIrqSummaryEnable: global_read_data[NUM_CHANNELS-1:0] = irq_summary_enable_q;
      default: global_hit = 1'b0;
    endcase
  end

  assign global_commit = access_start & transfer_ok & global_select & apb_pwrite & global_hit
      & ~global_error;

  for (genvar chan = 0; chan < NUM_CHANNELS; chan++) begin : g_power
    assign power_d[chan] = (global_commit && word_offset == GlobalPower)
        ? cw_power_e'(apb_pwdata[PowerWidth*chan+:PowerWidth]) : power_q[chan];
    assign soft_reset_write[chan] = global_commit && word_offset == GlobalSoftReset
        && apb_pwdata[chan];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_q <= {NUM_CHANNELS{CW_POWER_OFF}};
    end else if (global_commit && word_offset == GlobalPower) begin
      power_q <= power_d;
    end
  end

  // The core reset request rises at the committing edge and a soft reset holds it for one cycle. The
  // channel stretches it through its reset synchronizer.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_reset_q <= '1;
    end else begin
      for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
        core_reset_q[chan] <= power_d[chan] == CW_POWER_OFF || soft_reset_write[chan];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_summary_enable_q <= '1;
    end else if (global_commit && word_offset == GlobalIrqSummaryEnable) begin
      irq_summary_enable_q <= apb_pwdata[NUM_CHANNELS-1:0];
    end
  end

  assign ctrl_chan_power = power_q;
  assign ctrl_chan_core_reset = core_reset_q;

  // Channel register banks
  for (genvar chan = 0; chan < NUM_CHANNELS; chan++) begin : g_chan
    assign chan_ctrl_core_in_reset[chan] = chan_ctrl_status[chan].core_in_reset;

    cw_ctrl_regs #(
        .EBN0_WIDTH(CW_EBN0_WIDTH)
    ) u_regs (
        .clk                       (clk),
        .rst_n                     (rst_n),
        .bus_regs_valid            (bus_regs_valid[chan]),
        .bus_regs_write            (apb_pwrite),
        .bus_regs_offset           (word_offset),
        .bus_regs_write_data       (apb_pwdata),
        .regs_bus_hit              (regs_bus_hit[chan]),
        .regs_bus_error            (regs_bus_error[chan]),
        .regs_bus_coef             (regs_bus_coef[chan]),
        .regs_bus_read_data        (regs_bus_read_data[chan]),
        .regs_ctrl_irq             (regs_ctrl_irq[chan]),
        .ctrl_chan_pending_cfg     (ctrl_chan_pending_cfg[chan]),
        .ctrl_chan_apply_pending   (ctrl_chan_apply_pending[chan]),
        .ctrl_chan_apply_flushing  (ctrl_chan_apply_flushing[chan]),
        .ctrl_chan_drop_clear      (ctrl_chan_drop_clear[chan]),
        .chan_ctrl_core_in_reset   (chan_ctrl_core_in_reset[chan]),
        .chan_ctrl_core_clock      (chan_ctrl_status[chan].core_clock),
        .chan_ctrl_apply_take      (chan_ctrl_status[chan].apply_take),
        .chan_ctrl_epoch_symbol    (chan_ctrl_status[chan].epoch_symbol),
        .chan_ctrl_epoch_done      (chan_ctrl_status[chan].epoch_done),
        .chan_ctrl_seq_state       (chan_ctrl_status[chan].seq_state),
        .chan_ctrl_locked          (chan_ctrl_status[chan].locked),
        .chan_ctrl_parity          (chan_ctrl_status[chan].parity),
        .chan_ctrl_agc_gain        (chan_ctrl_status[chan].agc_gain),
        .chan_ctrl_fll_frequency   (chan_ctrl_status[chan].fll_frequency),
        .chan_ctrl_ebn0            (chan_ctrl_status[chan].ebn0),
        .chan_ctrl_overflow        (chan_ctrl_status[chan].overflow),
        .chan_ctrl_input_stall     (chan_ctrl_status[chan].input_stall),
        .chan_ctrl_input_saturation(chan_ctrl_status[chan].input_saturation),
        .chan_ctrl_agc_saturation  (chan_ctrl_status[chan].agc_saturation),
        .chan_ctrl_lock_loss       (chan_ctrl_status[chan].lock_loss),
        .chan_ctrl_reacquire       (chan_ctrl_status[chan].reacquire),
        .chan_ctrl_drop_count      (chan_ctrl_status[chan].drop_count),
        .chan_ctrl_artm_est_result (chan_ctrl_status[chan].artm_est_result)
    );
  end

  // Response of the selected window
  always_comb begin
    selected_hit = global_select & global_hit;
    selected_error = global_select & global_error;
    selected_coef = 1'b0;
    selected_read_data = global_select ? global_read_data : '0;
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      if (chan_select[chan]) begin
        selected_hit = regs_bus_hit[chan];
        selected_error = regs_bus_error[chan];
        selected_coef = regs_bus_coef[chan];
        selected_read_data = regs_bus_read_data[chan];
      end
    end
  end

  assign response_error = ~transfer_ok | ~selected_hit | selected_error;
  assign coef_start = access_start & ~response_error & selected_coef;
  assign coef_done = |(coef_request_q & coef_ctrl_done);

  always_comb begin
    coef_read_data = '0;
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      if (coef_request_q[chan]) begin
        coef_read_data = coef_ctrl_read_data[chan];
      end
    end
  end

  // APB response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
    end else begin
      pready_q  <= (access_start & ~coef_start) | coef_done;
      pslverr_q <= access_start & ~coef_start & response_error;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata_q <= '0;
    end else if (coef_done) begin
      prdata_q <= coef_write_q ? '0 : coef_read_data;
    end else if (access_start && !coef_start) begin
      prdata_q <= (apb_pwrite || response_error) ? '0 : selected_read_data;
    end
  end

  // Coefficient request, held until the RAM reports done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_wait_q    <= 1'b0;
      coef_request_q <= '0;
    end else if (coef_start) begin
      coef_wait_q    <= 1'b1;
      coef_request_q <= chan_select;
    end else if (coef_done) begin
      coef_wait_q    <= 1'b0;
      coef_request_q <= '0;
    end
  end

  // These drive the RAM pins of an access in flight, so no reset may change them between clock edges. The
  // write flag takes rst_n as a synchronous clear, which the lint waiver allows, and address and data have
  // no reset.
  /* verilator lint_off SYNCASYNCNET */
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      coef_write_q <= 1'b0;
    end else if (coef_start) begin
      coef_write_q <= apb_pwrite;
    end
  end
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk) begin
    if (coef_start) begin
      coef_address_q    <= word_offset[CW_COEF_ADDR_WIDTH-1:0];
      coef_write_data_q <= apb_pwdata;
    end
  end

  assign ctrl_coef_request = coef_request_q;
  assign ctrl_coef_write = coef_write_q;
  assign ctrl_coef_address = coef_address_q;
  assign ctrl_coef_write_data = coef_write_data_q;

  // Interrupt
  assign irq_summary = regs_ctrl_irq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_summary & irq_summary_enable_q);
    end
  end

  assign apb_prdata = prdata_q;
  assign apb_pready = pready_q;
  assign apb_pslverr = pslverr_q;
  assign irq = irq_q;

endmodule
