// Status and counter checks for cw_ctrl_regs driven from its ports, the simulation side of its proof
module cw_ctrl_regs_formal_checker
  import cw_pkg::*;
#(
    parameter int unsigned OFFSET_WIDTH = 10,
    parameter int unsigned DATA_WIDTH   = 32,
    parameter int unsigned STATUS_WIDTH = 8,
    parameter int unsigned NUM_COUNTS   = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                    bus_regs_valid,
    input logic                    bus_regs_write,
    input logic [OFFSET_WIDTH-1:0] bus_regs_offset,
    input logic [STATUS_WIDTH-1:0] bus_regs_write_data,
    input logic [  DATA_WIDTH-1:0] regs_bus_read_data,
    input logic                    regs_bus_hit,
    input logic                    regs_bus_error,
    input logic [  DATA_WIDTH-1:0] table_write_data,
    input logic                    ctrl_chan_drop_clear,

    input logic chan_ctrl_core_in_reset,
    input logic chan_ctrl_epoch_done,
    input logic chan_ctrl_locked,
    input logic chan_ctrl_overflow,
    input logic chan_ctrl_input_stall,
    input logic chan_ctrl_input_saturation,
    input logic chan_ctrl_agc_saturation,
    input logic chan_ctrl_lock_loss,
    input logic chan_ctrl_reacquire,
    input cw_artm_est_result_t chan_ctrl_artm_est_result,

    input logic                                    apply_running_q,
    input logic [STATUS_WIDTH-1:0]                 status_q,
    input logic [  NUM_COUNTS-1:0][DATA_WIDTH-1:0] count_q
);

  localparam logic [OFFSET_WIDTH-1:0] RegStatus = 10'h041;
  localparam logic [OFFSET_WIDTH-1:0] RegDropCount = 10'h04A;
  localparam logic [OFFSET_WIDTH-1:0] RegArtmEstResult = 10'h04D;
  localparam logic [NUM_COUNTS-1:0][OFFSET_WIDTH-1:0] CountOffset = {
    10'h04C, 10'h04B, 10'h049, 10'h048
  };
  localparam logic [DATA_WIDTH-1:0] CountFull = '1;

  logic armed;
  logic checks_on;

  cw_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  assign checks_on = rst_n & armed;

  // Events and clears at the ports. EPOCH_DONE needs the running flag of the epoch handshake.
  logic                    locked_prev_q;
  logic                    write_access;
  logic [STATUS_WIDTH-1:0] status_event;
  logic [STATUS_WIDTH-1:0] status_clear;
  logic [  NUM_COUNTS-1:0] count_increment;
  logic [  NUM_COUNTS-1:0] count_clear;

  assign write_access = bus_regs_valid & bus_regs_write;
  assign status_event = {
    chan_ctrl_agc_saturation,
    chan_ctrl_input_saturation,
    apply_running_q & chan_ctrl_epoch_done & !chan_ctrl_core_in_reset,
    chan_ctrl_locked & !locked_prev_q,
    chan_ctrl_reacquire,
    chan_ctrl_lock_loss,
    chan_ctrl_input_stall,
    chan_ctrl_overflow
  };
  assign status_clear = (write_access && bus_regs_offset == RegStatus) ? bus_regs_write_data : '0;
  assign count_increment = {
    chan_ctrl_reacquire, chan_ctrl_lock_loss, chan_ctrl_agc_saturation, chan_ctrl_input_saturation
  };

  // In Verilator a signal declared in a generate loop has one past value for all instances of the loop, so
  // a property that reads it one edge later can see the value of another instance. The clears are therefore
  // a vector outside the loop, which the properties index.
  always_comb begin
    for (int unsigned index = 0; index < NUM_COUNTS; index++) begin
      count_clear[index] = write_access && bus_regs_offset == CountOffset[index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_prev_q <= 1'b0;
    end else begin
      locked_prev_q <= chan_ctrl_locked;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!checks_on);

  // The read path shows the registers
  StatusRead :
  assert property (bus_regs_offset == RegStatus |-> regs_bus_read_data == DATA_WIDTH'(status_q));

  // W1C against a status event in the same cycle
  for (genvar index = 0; index < STATUS_WIDTH; index++) begin : g_status
    StatusEventWins :
    assert property (status_event[index] |=> status_q[index]);

    StatusClearAlone :
    assert property (status_clear[index] && !status_event[index] |=> !status_q[index]);

    StatusSticky :
    assert property (!status_clear[index] && !status_event[index] |=> $stable(status_q[index]));
  end

  // ARTM gain, phase slope limit, ARTM acquisition and PCM/FM tables: offsets 0x020, 0x021, 0x024 to 0x02E and
  // 0x030 to 0x03F. The masks are those of the register fields.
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

  TableHit :
  assert property (table_offset |-> regs_bus_hit && !regs_bus_error);

  GapMiss :
  assert property (gap_offset |-> !regs_bus_hit && regs_bus_error);

  TableReadBack :
  assert property (write_access && table_offset ##1 bus_regs_offset == $past(
      bus_regs_offset
  ) |-> regs_bus_read_data == ($past(
      table_write_data
  ) & table_mask));

  // ARTM_EST_RESULT shows the channel's decision and cell, and refuses a write
  ArtmEstResultRead :
  assert property (bus_regs_offset == RegArtmEstResult |-> regs_bus_hit &&
      regs_bus_error == bus_regs_write && regs_bus_read_data == DATA_WIDTH'({
    chan_ctrl_artm_est_result.third_flip,
    chan_ctrl_artm_est_result.third_slip,
    2'b00,
    chan_ctrl_artm_est_result.cell_index,
    1'b0,
    chan_ctrl_artm_est_result.runner_up_flip,
    chan_ctrl_artm_est_result.runner_up_slip,
    1'b0,
    chan_ctrl_artm_est_result.flip,
    chan_ctrl_artm_est_result.slip
  }));

  // Saturating counters against a clear in the same cycle
  for (genvar index = 0; index < NUM_COUNTS; index++) begin : g_count
    CountRead :
    assert property (bus_regs_offset == CountOffset[index] |-> regs_bus_read_data == count_q[index]);

    CountClear :
    assert property (count_clear[index] |=> count_q[index] == DATA_WIDTH'($past(
        count_increment[index]
    )));

    CountIncrement :
    assert property (!count_clear[index] && count_increment[index] && count_q[index] != CountFull
      |=> count_q[index] == $past(
        count_q[index]
    ) + 1'b1);

    CountHold :
    assert property (!count_clear[index] && (!count_increment[index] || count_q[index] == CountFull)
      |=> $stable(
        count_q[index]
    ));
  end

  // A write to DROP_COUNT clears the counter in the output buffer one edge later
  DropClearOnWrite :
  assert property (1'b1 |=> ctrl_chan_drop_clear == $past(
      write_access && bus_regs_offset == RegDropCount
  ));

endmodule

bind cw_ctrl_regs cw_ctrl_regs_formal_checker #(
    .OFFSET_WIDTH(OFFSET_WIDTH),
    .DATA_WIDTH  (DATA_WIDTH),
    .STATUS_WIDTH(StatusWidth),
    .NUM_COUNTS  (NumCounts)
) u_cw_ctrl_regs_formal_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .bus_regs_valid            (bus_regs_valid),
    .bus_regs_write            (bus_regs_write),
    .bus_regs_offset           (bus_regs_offset),
    .bus_regs_write_data       (bus_regs_write_data[StatusWidth-1:0]),
    .regs_bus_read_data        (regs_bus_read_data),
    .regs_bus_hit              (regs_bus_hit),
    .regs_bus_error            (regs_bus_error),
    .table_write_data          (bus_regs_write_data),
    .ctrl_chan_drop_clear      (ctrl_chan_drop_clear),
    .chan_ctrl_core_in_reset   (chan_ctrl_core_in_reset),
    .chan_ctrl_epoch_done      (chan_ctrl_epoch_done),
    .chan_ctrl_locked          (chan_ctrl_locked),
    .chan_ctrl_overflow        (chan_ctrl_overflow),
    .chan_ctrl_input_stall     (chan_ctrl_input_stall),
    .chan_ctrl_input_saturation(chan_ctrl_input_saturation),
    .chan_ctrl_agc_saturation  (chan_ctrl_agc_saturation),
    .chan_ctrl_lock_loss       (chan_ctrl_lock_loss),
    .chan_ctrl_reacquire       (chan_ctrl_reacquire),
    .chan_ctrl_artm_est_result (chan_ctrl_artm_est_result),
    .apply_running_q           (apply_running_q),
    .status_q                  (status_q),
    .count_q                   (count_q)
);
