// Register bank of one channel in the control unit
//
// Holds the configuration shadows, the pending set the channel reads, the APPLY handshake, the sticky status
// bits with their interrupt enables, the saturating counters and the read path of the core's status values.
// The APB front end in cw_ctrl presents an access for one cycle (the first cycle of the access phase). We
// answer hit, error and read data in that cycle and commit a write at its closing edge.
module cw_ctrl_regs
  import cw_pkg::*;
#(
    parameter  int unsigned EBN0_WIDTH   = 16,
    localparam int unsigned OFFSET_WIDTH = 10,
    localparam int unsigned DATA_WIDTH   = 32
) (
    input logic clk,
    input logic rst_n,

    input  logic                    bus_regs_valid,
    input  logic                    bus_regs_write,
    input  logic [OFFSET_WIDTH-1:0] bus_regs_offset,
    input  logic [  DATA_WIDTH-1:0] bus_regs_write_data,
    output logic                    regs_bus_hit,
    output logic                    regs_bus_error,
    output logic                    regs_bus_coef,
    output logic [  DATA_WIDTH-1:0] regs_bus_read_data,
    output logic                    regs_ctrl_irq,

    output cw_chan_cfg_t ctrl_chan_pending_cfg,
    output logic         ctrl_chan_apply_pending,
    output logic         ctrl_chan_apply_flushing,
    output logic         ctrl_chan_drop_clear,

    input logic                                      chan_ctrl_core_in_reset,
    input logic                                      chan_ctrl_core_clock,
    input logic                                      chan_ctrl_apply_take,
    input logic                [CW_SYMBOL_WIDTH-1:0] chan_ctrl_epoch_symbol,
    input logic                                      chan_ctrl_epoch_done,
    input cw_seq_state_e                             chan_ctrl_seq_state,
    input logic                                      chan_ctrl_locked,
    input logic                                      chan_ctrl_parity,
    input logic                [  CW_GAIN_WIDTH-1:0] chan_ctrl_agc_gain,
    input logic                [   CW_NCO_WIDTH-1:0] chan_ctrl_fll_frequency,
    input logic                [     EBN0_WIDTH-1:0] chan_ctrl_ebn0,
    input logic                                      chan_ctrl_overflow,
    input logic                                      chan_ctrl_input_stall,
    input logic                                      chan_ctrl_input_saturation,
    input logic                                      chan_ctrl_agc_saturation,
    input logic                                      chan_ctrl_lock_loss,
    input logic                                      chan_ctrl_reacquire,
    input logic                [     DATA_WIDTH-1:0] chan_ctrl_drop_count,
    input cw_artm_est_result_t                       chan_ctrl_artm_est_result
);

  // Word offsets in the channel window
  localparam logic [OFFSET_WIDTH-1:0] RegMode = 10'h000;
  localparam logic [OFFSET_WIDTH-1:0] RegIngress = 10'h001;
  localparam logic [OFFSET_WIDTH-1:0] RegAgcGainInit = 10'h002;
  localparam logic [OFFSET_WIDTH-1:0] RegAgcGainLimit = 10'h003;
  localparam logic [OFFSET_WIDTH-1:0] RegAgcReference = 10'h004;
  localparam logic [OFFSET_WIDTH-1:0] RegAgcCtrl = 10'h005;
  localparam logic [OFFSET_WIDTH-1:0] RegNcoFrequencyInit = 10'h006;
  localparam logic [OFFSET_WIDTH-1:0] RegFllShift = 10'h007;
  localparam logic [OFFSET_WIDTH-1:0] RegCounterStep = 10'h008;
  localparam logic [OFFSET_WIDTH-1:0] RegCounterReciprocal = 10'h009;
  localparam logic [OFFSET_WIDTH-1:0] RegParityOffset = 10'h00A;
  localparam logic [OFFSET_WIDTH-1:0] RegTapCount = 10'h00B;
  localparam logic [OFFSET_WIDTH-1:0] RegMfShift = 10'h00C;
  localparam logic [OFFSET_WIDTH-1:0] RegTracebackDepth = 10'h00D;
  localparam logic [OFFSET_WIDTH-1:0] RegMarginShift = 10'h00E;
  localparam logic [OFFSET_WIDTH-1:0] RegTapStart = 10'h00F;
  localparam logic [OFFSET_WIDTH-1:0] RegPhaseKpAcq = 10'h010;
  localparam logic [OFFSET_WIDTH-1:0] RegPhaseKiAcq = 10'h011;
  localparam logic [OFFSET_WIDTH-1:0] RegPhaseKpTrk = 10'h012;
  localparam logic [OFFSET_WIDTH-1:0] RegPhaseKiTrk = 10'h013;
  localparam logic [OFFSET_WIDTH-1:0] RegTimingKpAcq = 10'h014;
  localparam logic [OFFSET_WIDTH-1:0] RegTimingKiAcq = 10'h015;
  localparam logic [OFFSET_WIDTH-1:0] RegTimingKpTrk = 10'h016;
  localparam logic [OFFSET_WIDTH-1:0] RegTimingKiTrk = 10'h017;
  localparam logic [OFFSET_WIDTH-1:0] RegFreqDwell = 10'h018;
  localparam logic [OFFSET_WIDTH-1:0] RegPhaseDwell = 10'h019;
  localparam logic [OFFSET_WIDTH-1:0] RegTrackDwell = 10'h01A;
  localparam logic [OFFSET_WIDTH-1:0] RegLockCtrl = 10'h01B;
  localparam logic [OFFSET_WIDTH-1:0] RegLockOnThreshold = 10'h01C;
  localparam logic [OFFSET_WIDTH-1:0] RegLockOffThreshold = 10'h01D;
  localparam logic [OFFSET_WIDTH-1:0] RegPhaseKfAcq = 10'h01E;
  localparam logic [OFFSET_WIDTH-1:0] RegFreqAidDwell = 10'h01F;
  localparam logic [OFFSET_WIDTH-1:0] RegArtmEnergyGain = 10'h020;
  localparam logic [OFFSET_WIDTH-1:0] RegPcmfmPhaseStep = 10'h021;
  localparam logic [OFFSET_WIDTH-1:0] RegTimingLimit = 10'h022;
  localparam logic [OFFSET_WIDTH-1:0] RegFreqDisc = 10'h023;
  localparam logic [OFFSET_WIDTH-1:0] RegPhaseSlopeLimit = 10'h024;
  localparam logic [OFFSET_WIDTH-1:0] RegArtmAcq = 10'h025;
  localparam logic [OFFSET_WIDTH-1:0] RegArtmCell = 10'h026;
  localparam logic [OFFSET_WIDTH-1:0] RegArtmCellThreshold = 10'h027;
  localparam logic [OFFSET_WIDTH-1:0] RegPcmfmFeedForward = 10'h028;
  localparam logic [OFFSET_WIDTH-1:0] RegPcmfmExpected = 10'h030;
  localparam logic [OFFSET_WIDTH-1:0] RegPcmfmEnergy = 10'h038;
  localparam logic [OFFSET_WIDTH-1:0] RegApply = 10'h040;
  localparam logic [OFFSET_WIDTH-1:0] RegStatus = 10'h041;
  localparam logic [OFFSET_WIDTH-1:0] RegIrqEnable = 10'h042;
  localparam logic [OFFSET_WIDTH-1:0] RegState = 10'h043;
  localparam logic [OFFSET_WIDTH-1:0] RegAgcGain = 10'h044;
  localparam logic [OFFSET_WIDTH-1:0] RegFllFrequency = 10'h045;
  localparam logic [OFFSET_WIDTH-1:0] RegEbn0 = 10'h046;
  localparam logic [OFFSET_WIDTH-1:0] RegEpochSymbol = 10'h047;
  localparam logic [OFFSET_WIDTH-1:0] RegInputSatCount = 10'h048;
  localparam logic [OFFSET_WIDTH-1:0] RegAgcSatCount = 10'h049;
  localparam logic [OFFSET_WIDTH-1:0] RegDropCount = 10'h04A;
  localparam logic [OFFSET_WIDTH-1:0] RegLockLossCount = 10'h04B;
  localparam logic [OFFSET_WIDTH-1:0] RegReacqCount = 10'h04C;
  localparam logic [OFFSET_WIDTH-1:0] RegArtmEstResult = 10'h04D;

  // PCM/FM tables, one word per entry
  localparam int unsigned IndexWidth = 3;
  localparam int unsigned SelectWidth = OFFSET_WIDTH - IndexWidth;
  localparam logic [SelectWidth-1:0] TableFeedForward = RegPcmfmFeedForward[OFFSET_WIDTH-1:IndexWidth];
  localparam logic [SelectWidth-1:0] TableExpected = RegPcmfmExpected[OFFSET_WIDTH-1:IndexWidth];
  localparam logic [SelectWidth-1:0] TableEnergy = RegPcmfmEnergy[OFFSET_WIDTH-1:IndexWidth];

  // Coefficient words 0x800 to 0xBFC
  localparam logic [1:0] CoefWindow = 2'b10;

  // Status bits
  localparam int unsigned StatusOverflow = 0;
  localparam int unsigned StatusInputStall = 1;
  localparam int unsigned StatusLockLoss = 2;
  localparam int unsigned StatusReacquire = 3;
  localparam int unsigned StatusLock = 4;
  localparam int unsigned StatusEpochDone = 5;
  localparam int unsigned StatusInputSaturation = 6;
  localparam int unsigned StatusAgcSaturation = 7;
  localparam int unsigned StatusWidth = 8;

  // Last interpolant a matched-filter window may reach. With a loop delay of 8 symbols a window that ends
  // later can need a sample that the meter holds back until the correction of that very record exists, which
  // stops the channel for good. APPLY refuses such a set in every mode, because a new epoch applies the first
  // corrections of the epoch before it.
  localparam int unsigned TapWindowMax = 34;
  localparam int unsigned TapWindowWidth = CW_TAP_COUNT_WIDTH + 1;

  // Counters held here (the drop counter is in the output buffer)
  localparam int unsigned CountInputSaturation = 0;
  localparam int unsigned CountAgcSaturation = 1;
  localparam int unsigned CountLockLoss = 2;
  localparam int unsigned CountReacquire = 3;
  localparam int unsigned NumCounts = 4;

  localparam cw_chan_cfg_t CfgReset = '{
      mode: CW_MODE_SOQPSK_MIL,
      agc_gain_init: 16'h1000,
      agc_gain_max: 16'hFFFF,
      counter_step: 32'h8000_0000,
      counter_reciprocal: 16'h4000,
      traceback_depth: 6'(CW_DEPTH_MIN),
      default: '0
  };

  cw_chan_cfg_t                                         shadow_q;
  cw_chan_cfg_t                                         staged_q;
  cw_chan_cfg_t                                         pending_q;
  logic                                                 shadow_clk;
  logic                                                 reset_kick_q;
  logic                                                 staged_clk;
  logic                                                 pending_clk;

  logic                                                 read_hit;
  logic                                                 read_only;
  logic                                                 coef_hit;
  logic                                                 code_reserved;
  logic                                                 apply_refused;
  logic                                                 window_too_long;
  logic         [     DATA_WIDTH-1:0]                   read_data;
  logic                                                 commit;
  logic                                                 shadow_write;
  logic         [     DATA_WIDTH-1:0]                   wdata;
  logic         [    SelectWidth-1:0]                   table_select;
  logic         [     IndexWidth-1:0]                   table_index;
  logic                                                 feed_forward_hit;
  logic                                                 expected_hit;
  logic                                                 energy_hit;

  logic                                                 core_in_reset;
  logic                                                 apply_write;
  logic                                                 apply_pending_q;
  logic                                                 apply_running_q;
  logic                                                 apply_take;
  logic                                                 pending_copy;
  logic                                                 flushing_change;
  logic                                                 epoch_finished;
  logic         [CW_SYMBOL_WIDTH-1:0]                   epoch_symbol_q;

  logic         [    StatusWidth-1:0]                   status_q;
  logic         [    StatusWidth-1:0]                   status_set;
  logic         [    StatusWidth-1:0]                   status_clear;
  logic         [    StatusWidth-1:0]                   irq_enable_q;
  logic                                                 locked_q;

  logic         [      NumCounts-1:0][  DATA_WIDTH-1:0] count_q;
  logic         [      NumCounts-1:0]                   count_increment;
  logic         [      NumCounts-1:0][OFFSET_WIDTH-1:0] count_offset;
  logic         [      NumCounts-1:0]                   count_clear;

  assign wdata = bus_regs_write_data;

  assign table_select = bus_regs_offset[OFFSET_WIDTH-1:IndexWidth];
  assign table_index = bus_regs_offset[IndexWidth-1:0];
  assign feed_forward_hit = table_select == TableFeedForward && table_index < IndexWidth'(CW_PCMFM_TAPS);
  assign expected_hit = table_select == TableExpected;
  assign energy_hit = table_select == TableEnergy;

  // Read path and decode
  always_comb begin
    read_hit  = 1'b1;
    read_only = 1'b0;
    read_data = '0;
    case (bus_regs_offset)
      RegMode: read_data[CW_MODE_WIDTH-1:0] = shadow_q.mode;
      RegIngress: begin
        read_data[3:0] = shadow_q.dc_shift;
        read_data[8]   = shadow_q.agc_enable;
      end
      RegAgcGainInit: read_data[15:0] = shadow_q.agc_gain_init;
      RegAgcGainLimit: read_data = {shadow_q.agc_gain_max, shadow_q.agc_gain_min};
      RegAgcReference: read_data[23:0] = shadow_q.agc_reference;
      RegAgcCtrl: begin
        read_data[3:0]   = shadow_q.agc_window_log2;
        read_data[12:8]  = shadow_q.agc_attack_shift;
        read_data[20:16] = shadow_q.agc_decay_shift;
        read_data[26:24] = shadow_q.agc_track_subsample_log2;
      end
      RegNcoFrequencyInit: read_data = shadow_q.nco_frequency_init;
      RegFllShift: read_data[4:0] = shadow_q.fll_shift;
      RegCounterStep: read_data = shadow_q.counter_step;
      RegCounterReciprocal: read_data[15:0] = shadow_q.counter_reciprocal;
      RegParityOffset: read_data[0] = shadow_q.parity_offset;
      RegTapCount: begin
        read_data[5:0]   = shadow_q.tap_count[0];
        read_data[13:8]  = shadow_q.tap_count[1];
        read_data[21:16] = shadow_q.tap_count[2];
        read_data[29:24] = shadow_q.tap_count[3];
      end
      RegTapStart: begin
        read_data[3:0]   = shadow_q.tap_start[0];
        read_data[11:8]  = shadow_q.tap_start[1];
        read_data[19:16] = shadow_q.tap_start[2];
        read_data[27:24] = shadow_q.tap_start[3];
      end
      RegMfShift: read_data[3:0] = shadow_q.mf_shift;
      RegTracebackDepth: read_data[5:0] = shadow_q.traceback_depth;
      RegMarginShift: read_data[3:0] = shadow_q.margin_shift;
      RegPhaseKpAcq: read_data[12:0] = {shadow_q.phase_kp_acq_shift, shadow_q.phase_kp_acq_mant};
      RegPhaseKiAcq: read_data[12:0] = {shadow_q.phase_ki_acq_shift, shadow_q.phase_ki_acq_mant};
      RegPhaseKpTrk: read_data[12:0] = {shadow_q.phase_kp_trk_shift, shadow_q.phase_kp_trk_mant};
      RegPhaseKiTrk: read_data[12:0] = {shadow_q.phase_ki_trk_shift, shadow_q.phase_ki_trk_mant};
      RegTimingKpAcq: read_data[12:0] = {shadow_q.timing_kp_acq_shift, shadow_q.timing_kp_acq_mant};
      RegTimingKiAcq: read_data[12:0] = {shadow_q.timing_ki_acq_shift, shadow_q.timing_ki_acq_mant};
      RegTimingKpTrk: read_data[12:0] = {shadow_q.timing_kp_trk_shift, shadow_q.timing_kp_trk_mant};
      RegTimingKiTrk: read_data[12:0] = {shadow_q.timing_ki_trk_shift, shadow_q.timing_ki_trk_mant};
      RegFreqDwell: read_data[15:0] = shadow_q.freq_dwell;
      RegPhaseDwell: read_data[15:0] = shadow_q.phase_dwell;
      RegTrackDwell: read_data[15:0] = shadow_q.track_dwell;
      RegLockCtrl: begin
        read_data[3:0]  = shadow_q.lock_shift;
        read_data[11:8] = shadow_q.ebn0_window_log2;
      end
      RegLockOnThreshold: read_data[CW_LOCK_WIDTH-1:0] = shadow_q.lock_on_threshold;
      RegLockOffThreshold: read_data[CW_LOCK_WIDTH-1:0] = shadow_q.lock_off_threshold;
      RegPhaseKfAcq: read_data[12:0] = {shadow_q.phase_kf_acq_shift, shadow_q.phase_kf_acq_mant};
      RegFreqAidDwell: read_data[15:0] = shadow_q.freq_aid_dwell;
      RegArtmEnergyGain: read_data[15:0] = shadow_q.artm_energy_gain;
      RegPcmfmPhaseStep: read_data[15:0] = shadow_q.pcmfm_phase_step;
      RegTimingLimit: read_data[30:0] = shadow_q.timing_limit;
      RegFreqDisc: begin
        read_data[12:0] = {shadow_q.freq_disc_shift, shadow_q.freq_disc_mant};
        read_data[16]   = shadow_q.freq_disc_enable;
      end
      RegPhaseSlopeLimit: read_data = shadow_q.phase_slope_limit;
      RegArtmAcq: begin
        read_data[0]     = shadow_q.artm_acq_enable;
        read_data[4:1]   = shadow_q.artm_est_length_log2;
        read_data[12:8]  = shadow_q.psp_shift;
        read_data[19:16] = shadow_q.psp_gear_shift;
      end
      RegArtmCell: read_data = {shadow_q.psp_gear_time, shadow_q.cell_dwell};
      RegArtmCellThreshold: read_data[CW_LOCK_WIDTH-1:0] = shadow_q.cell_threshold;
      RegApply:
      read_data[2:0] = {
        ctrl_chan_apply_flushing, apply_pending_q, apply_pending_q | apply_running_q
      };
      RegStatus: read_data[StatusWidth-1:0] = status_q;
      RegIrqEnable: read_data[StatusWidth-1:0] = irq_enable_q;
      RegState: begin
        read_only      = 1'b1;
        read_data[2:0] = chan_ctrl_seq_state;
        read_data[4]   = chan_ctrl_locked;
        read_data[5]   = chan_ctrl_parity;
        read_data[8]   = chan_ctrl_core_clock;
      end
      RegAgcGain: begin
        read_only       = 1'b1;
        read_data[15:0] = chan_ctrl_agc_gain;
      end
      RegFllFrequency: begin
        read_only = 1'b1;
        read_data = chan_ctrl_fll_frequency;
      end
      RegEbn0: begin
        read_only = 1'b1;
        read_data = DATA_WIDTH'(signed'(chan_ctrl_ebn0));
      end
      RegEpochSymbol: begin
        read_only       = 1'b1;
        read_data[15:0] = epoch_symbol_q;
      end
      RegInputSatCount: read_data = count_q[CountInputSaturation];
      RegAgcSatCount: read_data = count_q[CountAgcSaturation];
      RegDropCount: read_data = chan_ctrl_drop_count;
      RegLockLossCount: read_data = count_q[CountLockLoss];
      RegReacqCount: read_data = count_q[CountReacquire];
      RegArtmEstResult: begin
        read_only        = 1'b1;
        read_data[1:0]   = chan_ctrl_artm_est_result.slip;
        read_data[2]     = chan_ctrl_artm_est_result.flip;
        read_data[5:4]   = chan_ctrl_artm_est_result.runner_up_slip;
        read_data[6]     = chan_ctrl_artm_est_result.runner_up_flip;
        read_data[9:8]   = chan_ctrl_artm_est_result.cell_index;
        read_data[13:12] = chan_ctrl_artm_est_result.third_slip;
        read_data[14]    = chan_ctrl_artm_est_result.third_flip;
      end
      default: begin
        read_hit = feed_forward_hit | expected_hit | energy_hit;
        if (feed_forward_hit) begin
          read_data[15:0] = shadow_q.pcmfm_feed_forward[table_index];
        end
        if (expected_hit) begin
          read_data = shadow_q.pcmfm_expected[table_index];
        end
        if (energy_hit) begin
          read_data[15:0] = shadow_q.pcmfm_energy[table_index];
        end
      end
    endcase
  end

  assign coef_hit = bus_regs_offset[OFFSET_WIDTH-1:OFFSET_WIDTH-2] == CoefWindow;

  // Reserved codes and a second APPLY are refused whole
  always_comb begin
    code_reserved = 1'b0;
    case (bus_regs_offset)
      RegMode: code_reserved = wdata[CW_MODE_WIDTH-1:0] > CW_MODE_ARTM;
      RegTracebackDepth: begin
        code_reserved = !(wdata[5:0] inside {6'd16, 6'd24, 6'd32, 6'd40, 6'd48});
      end
      RegTapCount: begin
        code_reserved = wdata[5:0] > 6'(CW_MAX_TAPS) || wdata[13:8] > 6'(CW_MAX_TAPS)
            || wdata[21:16] > 6'(CW_MAX_TAPS) || wdata[29:24] > 6'(CW_MAX_TAPS);
      end
      default: code_reserved = 1'b0;
    endcase
  end

  always_comb begin
    window_too_long = 1'b0;
    for (int pulse = 0; pulse <= CW_NUM_PULSES; pulse++) begin
      if (TapWindowWidth'(shadow_q.tap_count[pulse]) + TapWindowWidth'(shadow_q.tap_start[pulse])
          > TapWindowWidth'(TapWindowMax)) begin
        window_too_long = 1'b1;
      end
    end
  end

  assign apply_refused = bus_regs_offset == RegApply && wdata[0]
      && (apply_pending_q || apply_running_q || window_too_long);

  assign regs_bus_hit = read_hit | coef_hit;
  assign regs_bus_coef = coef_hit;
  assign regs_bus_error = ~regs_bus_hit | (bus_regs_write & (read_only | code_reserved | apply_refused));
  assign regs_bus_read_data = read_data;

  assign commit = bus_regs_valid & bus_regs_write & read_hit & ~regs_bus_error;
  assign shadow_write = commit & (bus_regs_offset < RegApply);

  // The three banks also clock during reset, so a reset that is already low at time zero, with no falling
  // edge for the simulator to see, still loads the reset values
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_kick_q <= 1'b1;
    end else begin
      reset_kick_q <= 1'b0;
    end
  end

  // Shadow bank
  cw_clock_gate u_shadow_clock_gate (
      .clk_i        (clk),
      .enable_i     (shadow_write | reset_kick_q),
      .test_enable_i(1'b0),
      .clk_o        (shadow_clk)
  );

  always_ff @(posedge shadow_clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= CfgReset;
    end else if (shadow_write) begin
      case (bus_regs_offset)
        RegMode: shadow_q.mode <= cw_mode_e'(wdata[CW_MODE_WIDTH-1:0]);
        RegIngress: begin
          shadow_q.dc_shift   <= wdata[3:0];
          shadow_q.agc_enable <= wdata[8];
        end
        RegAgcGainInit: shadow_q.agc_gain_init <= wdata[15:0];
        RegAgcGainLimit: begin
          shadow_q.agc_gain_min <= wdata[15:0];
          shadow_q.agc_gain_max <= wdata[31:16];
        end
        RegAgcReference: shadow_q.agc_reference <= wdata[23:0];
        RegAgcCtrl: begin
          shadow_q.agc_window_log2          <= wdata[3:0];
          shadow_q.agc_attack_shift         <= wdata[12:8];
          shadow_q.agc_decay_shift          <= wdata[20:16];
          shadow_q.agc_track_subsample_log2 <= wdata[26:24];
        end
        RegNcoFrequencyInit: shadow_q.nco_frequency_init <= wdata;
        RegFllShift: shadow_q.fll_shift <= wdata[4:0];
        RegCounterStep: shadow_q.counter_step <= wdata;
        RegCounterReciprocal: shadow_q.counter_reciprocal <= wdata[15:0];
        RegParityOffset: shadow_q.parity_offset <= wdata[0];
        RegTapCount: begin
          shadow_q.tap_count[0] <= wdata[5:0];
          shadow_q.tap_count[1] <= wdata[13:8];
          shadow_q.tap_count[2] <= wdata[21:16];
          shadow_q.tap_count[3] <= wdata[29:24];
        end
        RegTapStart: begin
          shadow_q.tap_start[0] <= wdata[3:0];
          shadow_q.tap_start[1] <= wdata[11:8];
          shadow_q.tap_start[2] <= wdata[19:16];
          shadow_q.tap_start[3] <= wdata[27:24];
        end
        RegMfShift: shadow_q.mf_shift <= wdata[3:0];
        RegTracebackDepth: shadow_q.traceback_depth <= wdata[5:0];
        RegMarginShift: shadow_q.margin_shift <= wdata[3:0];
        RegPhaseKpAcq: {shadow_q.phase_kp_acq_shift, shadow_q.phase_kp_acq_mant} <= wdata[12:0];
        RegPhaseKiAcq: {shadow_q.phase_ki_acq_shift, shadow_q.phase_ki_acq_mant} <= wdata[12:0];
        RegPhaseKpTrk: {shadow_q.phase_kp_trk_shift, shadow_q.phase_kp_trk_mant} <= wdata[12:0];
        RegPhaseKiTrk: {shadow_q.phase_ki_trk_shift, shadow_q.phase_ki_trk_mant} <= wdata[12:0];
        RegTimingKpAcq: {shadow_q.timing_kp_acq_shift, shadow_q.timing_kp_acq_mant} <= wdata[12:0];
        RegTimingKiAcq: {shadow_q.timing_ki_acq_shift, shadow_q.timing_ki_acq_mant} <= wdata[12:0];
        RegTimingKpTrk: {shadow_q.timing_kp_trk_shift, shadow_q.timing_kp_trk_mant} <= wdata[12:0];
        RegTimingKiTrk: {shadow_q.timing_ki_trk_shift, shadow_q.timing_ki_trk_mant} <= wdata[12:0];
        RegFreqDwell: shadow_q.freq_dwell <= wdata[15:0];
        RegPhaseDwell: shadow_q.phase_dwell <= wdata[15:0];
        RegTrackDwell: shadow_q.track_dwell <= wdata[15:0];
        RegLockCtrl: begin
          shadow_q.lock_shift       <= wdata[3:0];
          shadow_q.ebn0_window_log2 <= wdata[11:8];
        end
        RegLockOnThreshold: shadow_q.lock_on_threshold <= wdata[CW_LOCK_WIDTH-1:0];
        RegLockOffThreshold: shadow_q.lock_off_threshold <= wdata[CW_LOCK_WIDTH-1:0];
        RegPhaseKfAcq: {shadow_q.phase_kf_acq_shift, shadow_q.phase_kf_acq_mant} <= wdata[12:0];
        RegFreqAidDwell: shadow_q.freq_aid_dwell <= wdata[15:0];
        RegArtmEnergyGain: shadow_q.artm_energy_gain <= wdata[15:0];
        RegPcmfmPhaseStep: shadow_q.pcmfm_phase_step <= wdata[15:0];
        RegTimingLimit: shadow_q.timing_limit <= wdata[30:0];
        RegFreqDisc: begin
          {shadow_q.freq_disc_shift, shadow_q.freq_disc_mant} <= wdata[12:0];
          shadow_q.freq_disc_enable <= wdata[16];
        end
        RegPhaseSlopeLimit: shadow_q.phase_slope_limit <= wdata;
        RegArtmAcq: begin
          shadow_q.artm_acq_enable      <= wdata[0];
          shadow_q.artm_est_length_log2 <= wdata[4:1];
          shadow_q.psp_shift            <= wdata[12:8];
          shadow_q.psp_gear_shift       <= wdata[19:16];
        end
        RegArtmCell: begin
          shadow_q.cell_dwell    <= wdata[15:0];
          shadow_q.psp_gear_time <= wdata[31:16];
        end
        RegArtmCellThreshold: shadow_q.cell_threshold <= wdata[CW_LOCK_WIDTH-1:0];
        default: begin
          if (feed_forward_hit) begin
            shadow_q.pcmfm_feed_forward[table_index] <= wdata[15:0];
          end
          if (expected_hit) begin
            shadow_q.pcmfm_expected[table_index] <= wdata;
          end
          if (energy_hit) begin
            shadow_q.pcmfm_energy[table_index] <= wdata[15:0];
          end
        end
      endcase
    end
  end

  // Epoch handshake. The APPLY write takes a snapshot of the shadows, so the flushing flag the interpolator
  // samples at its strobe and the set copied a cycle later always agree, whatever software writes meanwhile.
  assign core_in_reset = chan_ctrl_core_in_reset;
  assign apply_write = commit & (bus_regs_offset == RegApply) & wdata[0];
  assign apply_take = apply_pending_q & chan_ctrl_apply_take & ~core_in_reset;

  // A core in reset takes no strobe, so the copy is made at once and the core starts from it
  assign pending_copy = apply_take | (core_in_reset & (apply_pending_q | apply_write));
  assign epoch_finished = apply_running_q & chan_ctrl_epoch_done & ~core_in_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_pending_q <= 1'b0;
    end else if (pending_copy) begin
      apply_pending_q <= 1'b0;
    end else if (apply_write) begin
      apply_pending_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_running_q <= 1'b0;
    end else if (core_in_reset || epoch_finished) begin
      apply_running_q <= 1'b0;
    end else if (apply_take) begin
      apply_running_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_symbol_q <= '0;
    end else if (core_in_reset) begin
      epoch_symbol_q <= '0;
    end else if (apply_take) begin
      epoch_symbol_q <= chan_ctrl_epoch_symbol;
    end
  end

  // Snapshot and pending set
  cw_clock_gate u_staged_clock_gate (
      .clk_i        (clk),
      .enable_i     (apply_write | reset_kick_q),
      .test_enable_i(1'b0),
      .clk_o        (staged_clk)
  );

  always_ff @(posedge staged_clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_q <= CfgReset;
    end else if (apply_write) begin
      staged_q <= shadow_q;
    end
  end

  cw_clock_gate u_pending_clock_gate (
      .clk_i        (clk),
      .enable_i     (pending_copy | reset_kick_q),
      .test_enable_i(1'b0),
      .clk_o        (pending_clk)
  );

  always_ff @(posedge pending_clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= CfgReset;
    end else if (pending_copy) begin
      pending_q <= apply_write ? shadow_q : staged_q;
    end
  end

  assign flushing_change = staged_q.mode != pending_q.mode
      || staged_q.counter_step != pending_q.counter_step
      || staged_q.counter_reciprocal != pending_q.counter_reciprocal
      || staged_q.tap_count != pending_q.tap_count
      || staged_q.tap_start != pending_q.tap_start
      || staged_q.mf_shift != pending_q.mf_shift
      || staged_q.traceback_depth != pending_q.traceback_depth
      || staged_q.parity_offset != pending_q.parity_offset
      || staged_q.artm_acq_enable != pending_q.artm_acq_enable;

  assign ctrl_chan_pending_cfg = pending_q;
  assign ctrl_chan_apply_pending = apply_pending_q;
  assign ctrl_chan_apply_flushing = apply_pending_q & flushing_change;

  // Status events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q <= 1'b0;
    end else if (locked_q != chan_ctrl_locked) begin
      locked_q <= chan_ctrl_locked;
    end
  end

  always_comb begin
    status_set                        = '0;
    status_set[StatusOverflow]        = chan_ctrl_overflow;
    status_set[StatusInputStall]      = chan_ctrl_input_stall;
    status_set[StatusLockLoss]        = chan_ctrl_lock_loss;
    status_set[StatusReacquire]       = chan_ctrl_reacquire;
    status_set[StatusLock]            = chan_ctrl_locked & ~locked_q;
    status_set[StatusEpochDone]       = epoch_finished;
    status_set[StatusInputSaturation] = chan_ctrl_input_saturation;
    status_set[StatusAgcSaturation]   = chan_ctrl_agc_saturation;
  end

  assign status_clear = (commit && bus_regs_offset == RegStatus) ? wdata[StatusWidth-1:0] : '0;

  // A set meeting a clear wins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else if (|{status_set, status_clear}) begin
      status_q <= (status_q & ~status_clear) | status_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (commit && bus_regs_offset == RegIrqEnable) begin
      irq_enable_q <= wdata[StatusWidth-1:0];
    end
  end

  assign regs_ctrl_irq = |(status_q & irq_enable_q);

  // Saturating counters
  assign count_increment[CountInputSaturation] = chan_ctrl_input_saturation;
  assign count_increment[CountAgcSaturation] = chan_ctrl_agc_saturation;
  assign count_increment[CountLockLoss] = chan_ctrl_lock_loss;
  assign count_increment[CountReacquire] = chan_ctrl_reacquire;
  assign count_offset[CountInputSaturation] = RegInputSatCount;
  assign count_offset[CountAgcSaturation] = RegAgcSatCount;
  assign count_offset[CountLockLoss] = RegLockLossCount;
  assign count_offset[CountReacquire] = RegReacqCount;

  for (genvar index = 0; index < NumCounts; index++) begin : g_count
    assign count_clear[index] = commit && bus_regs_offset == count_offset[index];

    // A clear meeting an increment leaves 1
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[index] <= '0;
      end else if (count_clear[index]) begin
        count_q[index] <= DATA_WIDTH'(count_increment[index]);
      end else if (count_increment[index] && count_q[index] != '1) begin
        count_q[index] <= count_q[index] + 1'b1;
      end
    end
  end

  // DROP_COUNT lives in the channel's output buffer. The clear is registered here because it travels to
  // every channel, so it takes effect one edge after the other counters' clears.
  logic drop_clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_clear_q <= 1'b0;
    end else begin
      drop_clear_q <= commit && bus_regs_offset == RegDropCount;
    end
  end

  assign ctrl_chan_drop_clear = drop_clear_q;

endmodule
