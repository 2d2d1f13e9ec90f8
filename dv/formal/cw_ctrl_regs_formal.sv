// Formal harness for cw_ctrl_regs
module cw_ctrl_regs_formal
  import cw_pkg::*;
#(
    parameter  int unsigned EBN0_WIDTH   = 16,
    localparam int unsigned OFFSET_WIDTH = 10,
    localparam int unsigned DATA_WIDTH   = 32
) (
    input logic clk,
    input logic rst_n,

    input logic                    bus_regs_valid,
    input logic                    bus_regs_write,
    input logic [OFFSET_WIDTH-1:0] bus_regs_offset,
    input logic [  DATA_WIDTH-1:0] bus_regs_write_data,

    input logic                                chan_ctrl_core_in_reset,
    input logic                                chan_ctrl_core_clock,
    input logic                                chan_ctrl_apply_take,
    input logic          [CW_SYMBOL_WIDTH-1:0] chan_ctrl_epoch_symbol,
    input logic                                chan_ctrl_epoch_done,
    input cw_seq_state_e                       chan_ctrl_seq_state,
    input logic                                chan_ctrl_locked,
    input logic                                chan_ctrl_parity,
    input logic          [  CW_GAIN_WIDTH-1:0] chan_ctrl_agc_gain,
    input logic          [   CW_NCO_WIDTH-1:0] chan_ctrl_fll_frequency,
    input logic          [     EBN0_WIDTH-1:0] chan_ctrl_ebn0,
    input logic                                chan_ctrl_overflow,
    input logic                                chan_ctrl_input_stall,
    input logic                                chan_ctrl_input_saturation,
    input logic                                chan_ctrl_agc_saturation,
    input logic                                chan_ctrl_lock_loss,
    input logic                                chan_ctrl_reacquire,
    input logic          [     DATA_WIDTH-1:0] chan_ctrl_drop_count,
    input cw_artm_est_result_t                 chan_ctrl_artm_est_result
);

  localparam int unsigned StatusWidth = 8;
  localparam int unsigned NumCounts = 4;
  localparam logic [OFFSET_WIDTH-1:0] RegStatus = 10'h041;
  localparam logic [OFFSET_WIDTH-1:0] RegDropCount = 10'h04A;
  localparam logic [NumCounts-1:0][OFFSET_WIDTH-1:0] CountOffset = {
    10'h04C, 10'h04B, 10'h049, 10'h048
  };
  localparam logic [DATA_WIDTH-1:0] CountFull = '1;

  logic                          regs_bus_hit;
  logic                          regs_bus_error;
  logic                          regs_bus_coef;
  logic         [DATA_WIDTH-1:0] regs_bus_read_data;
  logic                          regs_ctrl_irq;
  cw_chan_cfg_t                  ctrl_chan_pending_cfg;
  logic                          ctrl_chan_apply_pending;
  logic                          ctrl_chan_apply_flushing;
  logic                          ctrl_chan_drop_clear;

  cw_ctrl_regs #(
      .EBN0_WIDTH(EBN0_WIDTH)
  ) u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .bus_regs_valid            (bus_regs_valid),
      .bus_regs_write            (bus_regs_write),
      .bus_regs_offset           (bus_regs_offset),
      .bus_regs_write_data       (bus_regs_write_data),
      .regs_bus_hit              (regs_bus_hit),
      .regs_bus_error            (regs_bus_error),
      .regs_bus_coef             (regs_bus_coef),
      .regs_bus_read_data        (regs_bus_read_data),
      .regs_ctrl_irq             (regs_ctrl_irq),
      .ctrl_chan_pending_cfg     (ctrl_chan_pending_cfg),
      .ctrl_chan_apply_pending   (ctrl_chan_apply_pending),
      .ctrl_chan_apply_flushing  (ctrl_chan_apply_flushing),
      .ctrl_chan_drop_clear      (ctrl_chan_drop_clear),
      .chan_ctrl_core_in_reset   (chan_ctrl_core_in_reset),
      .chan_ctrl_core_clock      (chan_ctrl_core_clock),
      .chan_ctrl_apply_take      (chan_ctrl_apply_take),
      .chan_ctrl_epoch_symbol    (chan_ctrl_epoch_symbol),
      .chan_ctrl_epoch_done      (chan_ctrl_epoch_done),
      .chan_ctrl_seq_state       (chan_ctrl_seq_state),
      .chan_ctrl_locked          (chan_ctrl_locked),
      .chan_ctrl_parity          (chan_ctrl_parity),
      .chan_ctrl_agc_gain        (chan_ctrl_agc_gain),
      .chan_ctrl_fll_frequency   (chan_ctrl_fll_frequency),
      .chan_ctrl_ebn0            (chan_ctrl_ebn0),
      .chan_ctrl_overflow        (chan_ctrl_overflow),
      .chan_ctrl_input_stall     (chan_ctrl_input_stall),
      .chan_ctrl_input_saturation(chan_ctrl_input_saturation),
      .chan_ctrl_agc_saturation  (chan_ctrl_agc_saturation),
      .chan_ctrl_lock_loss       (chan_ctrl_lock_loss),
      .chan_ctrl_reacquire       (chan_ctrl_reacquire),
      .chan_ctrl_drop_count      (chan_ctrl_drop_count),
      .chan_ctrl_artm_est_result (chan_ctrl_artm_est_result)
  );

  // One clock edge every two solver steps
  cw_formal_clock u_clock (.clk(clk));

  // Reset at the start, then run
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // Status events as seen at the ports. EPOCH_DONE needs the running flag of the epoch handshake.
  logic                                   locked_prev_q;
  logic [StatusWidth-1:0]                 status_event;
  logic [StatusWidth-1:0]                 status_clear;
  logic [  NumCounts-1:0]                 count_increment;
  logic [  NumCounts-1:0]                 count_clear;
  logic [  NumCounts-1:0][DATA_WIDTH-1:0] count_read;
  logic                                   write_access;

  assign write_access = bus_regs_valid & bus_regs_write;

  always_comb begin
    status_event = {
      chan_ctrl_agc_saturation,
      chan_ctrl_input_saturation,
      u_dut.apply_running_q & chan_ctrl_epoch_done & !chan_ctrl_core_in_reset,
      chan_ctrl_locked & !locked_prev_q,
      chan_ctrl_reacquire,
      chan_ctrl_lock_loss,
      chan_ctrl_input_stall,
      chan_ctrl_overflow
    };
    status_clear    = (write_access && bus_regs_offset == RegStatus)
        ? bus_regs_write_data[StatusWidth-1:0] : '0;
    count_increment = {
      chan_ctrl_reacquire, chan_ctrl_lock_loss, chan_ctrl_agc_saturation, chan_ctrl_input_saturation
    };
    for (int index = 0; index < NumCounts; index++) begin
      count_clear[index] = write_access && bus_regs_offset == CountOffset[index];
      count_read[index]  = u_dut.count_q[index];
    end
  end

  // ARTM gain, phase slope limit, ARTM acquisition, PCM/FM tables and the gap between them
  logic                  table_offset;
  logic                  gap_offset;
  logic [DATA_WIDTH-1:0] table_mask;

  assign table_offset = bus_regs_offset inside {
    10'h020, 10'h021, [10'h024 : 10'h027], [10'h028 : 10'h02E], [10'h030 : 10'h03F]
  };
  assign gap_offset = bus_regs_offset == 10'h02F;

  always_comb begin
    case (bus_regs_offset)
      10'h024, 10'h026, 10'h030, 10'h031, 10'h032, 10'h033, 10'h034, 10'h035, 10'h036, 10'h037: begin
        table_mask = '1;
      end
      10'h025: table_mask = DATA_WIDTH'(32'h000F_1F1F);
      10'h027: table_mask = DATA_WIDTH'(32'h000F_FFFF);
      default: table_mask = DATA_WIDTH'(16'hFFFF);
    endcase
  end

  // Previous cycle
  logic [ StatusWidth-1:0]                 status_event_prev_q;
  logic [ StatusWidth-1:0]                 status_clear_prev_q;
  logic [ StatusWidth-1:0]                 status_prev_q;
  logic [   NumCounts-1:0]                 count_increment_prev_q;
  logic [   NumCounts-1:0]                 count_clear_prev_q;
  logic [   NumCounts-1:0][DATA_WIDTH-1:0] count_prev_q;
  logic                                    drop_clear_write_prev_q;
  logic                                    table_write_prev_q;
  logic [OFFSET_WIDTH-1:0]                 offset_prev_q;
  logic [  DATA_WIDTH-1:0]                 write_data_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_prev_q           <= 1'b0;
      status_event_prev_q     <= '0;
      status_clear_prev_q     <= '0;
      status_prev_q           <= '0;
      count_increment_prev_q  <= '0;
      count_clear_prev_q      <= '0;
      count_prev_q            <= '0;
      drop_clear_write_prev_q <= 1'b0;
      table_write_prev_q      <= 1'b0;
      offset_prev_q           <= '0;
      write_data_prev_q       <= '0;
    end else begin
      locked_prev_q           <= chan_ctrl_locked;
      status_event_prev_q     <= status_event;
      status_clear_prev_q     <= status_clear;
      status_prev_q           <= u_dut.status_q;
      count_increment_prev_q  <= count_increment;
      count_clear_prev_q      <= count_clear;
      count_prev_q            <= count_read;
      drop_clear_write_prev_q <= write_access && bus_regs_offset == RegDropCount;
      table_write_prev_q      <= write_access & table_offset;
      offset_prev_q           <= bus_regs_offset;
      write_data_prev_q       <= bus_regs_write_data;
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      if (bus_regs_offset == RegStatus) begin
        StatusRead : assert (regs_bus_read_data == DATA_WIDTH'(u_dut.status_q));
      end

      // A write to DROP_COUNT clears the counter in the output buffer one edge later
      DropClearOnWrite : assert (ctrl_chan_drop_clear == drop_clear_write_prev_q);

      if (table_offset) begin
        TableHit : assert (regs_bus_hit && !regs_bus_error);
      end
      if (gap_offset) begin
        GapMiss : assert (!regs_bus_hit && regs_bus_error);
      end
      if (table_write_prev_q && bus_regs_offset == offset_prev_q) begin
        TableReadBack : assert (regs_bus_read_data == (write_data_prev_q & table_mask));
      end

      // Reachability of the cases above
      EventMeetsClear : cover ((status_event_prev_q & status_clear_prev_q) != '0);
      EpochDoneMeetsClear : cover (status_event_prev_q[5] && status_clear_prev_q[5]);
      IncrementMeetsClear : cover ((count_increment_prev_q & count_clear_prev_q) != '0);
      TableWriteRead : cover (table_write_prev_q && bus_regs_offset == offset_prev_q);
      CountReadTwo :
      cover (bus_regs_offset == CountOffset[0] && regs_bus_read_data == DATA_WIDTH'(2));
    end
  end

  // W1C against a status event in the same cycle
  for (genvar index = 0; index < StatusWidth; index++) begin : g_status
    always_ff @(posedge clk) begin
      if (started && rst_n) begin
        if (status_event_prev_q[index]) begin
          StatusEventWins : assert (u_dut.status_q[index]);
        end else if (status_clear_prev_q[index]) begin
          StatusClearAlone : assert (!u_dut.status_q[index]);
        end else begin
          StatusSticky : assert (u_dut.status_q[index] == status_prev_q[index]);
        end
      end
    end
  end

  // Saturating counters against a clear in the same cycle
  for (genvar index = 0; index < NumCounts; index++) begin : g_count
    always_ff @(posedge clk) begin
      if (started && rst_n) begin
        if (bus_regs_offset == CountOffset[index]) begin
          CountRead : assert (regs_bus_read_data == count_read[index]);
        end

        if (count_clear_prev_q[index]) begin
          CountClear : assert (count_read[index] == DATA_WIDTH'(count_increment_prev_q[index]));
        end else if (count_increment_prev_q[index] && count_prev_q[index] != CountFull) begin
          CountIncrement : assert (count_read[index] == count_prev_q[index] + 1'b1);
        end else begin
          CountHold : assert (count_read[index] == count_prev_q[index]);
        end
      end
    end
  end

endmodule
