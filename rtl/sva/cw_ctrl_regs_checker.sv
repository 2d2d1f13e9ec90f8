// Checker for cw_ctrl_regs: status set and clear, counters and the epoch handshake
module cw_ctrl_regs_checker
  import cw_pkg::*;
#(
    parameter int unsigned STATUS_WIDTH = 8,
    parameter int unsigned NUM_COUNTS   = 4,
    parameter int unsigned DATA_WIDTH   = 32
) (
    input logic clk,
    input logic rst_n,

    input logic [STATUS_WIDTH-1:0] status_q,
    input logic [STATUS_WIDTH-1:0] status_set,
    input logic [STATUS_WIDTH-1:0] status_clear,

    input logic [NUM_COUNTS-1:0][DATA_WIDTH-1:0] count_q,
    input logic [NUM_COUNTS-1:0]                 count_increment,
    input logic [NUM_COUNTS-1:0]                 count_clear,

    input logic         chan_ctrl_core_in_reset,
    input logic         chan_ctrl_apply_take,
    input logic         apply_pending_q,
    input logic         apply_running_q,
    input logic         apply_write,
    input logic         pending_copy,
    input cw_chan_cfg_t pending_q,
    input logic         commit,
    input logic         regs_bus_error
);

  logic armed;
  logic checks_on;

  cw_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  assign checks_on = rst_n & armed;

  localparam logic [DATA_WIDTH-1:0] CountFull = '1;

  // Status bits
  for (genvar bit_index = 0; bit_index < STATUS_WIDTH; bit_index++) begin : g_status
    SetWins :
    assert property (@(posedge clk) disable iff (!checks_on)
      status_set[bit_index] |=> status_q[bit_index]);

    ClearAlone :
    assert property (@(posedge clk) disable iff (!checks_on)
      status_clear[bit_index] && !status_set[bit_index] |=> !status_q[bit_index]);

    Sticky :
    assert property (@(posedge clk) disable iff (!checks_on)
      !status_clear[bit_index] && !status_set[bit_index] |=> $stable(
        status_q[bit_index]
    ));
  end

  // Counters
  for (genvar index = 0; index < NUM_COUNTS; index++) begin : g_count
    ClearMeetsIncrement :
    assert property (@(posedge clk) disable iff (!checks_on)
      count_clear[index] && count_increment[index] |=> count_q[index] == DATA_WIDTH'(1));

    ClearAlone :
    assert property (@(posedge clk) disable iff (!checks_on)
      count_clear[index] && !count_increment[index] |=> count_q[index] == '0);

    Counts :
    assert property (@(posedge clk) disable iff (!checks_on)
      !count_clear[index] && count_increment[index] && count_q[index] != CountFull
      |=> count_q[index] == $past(
        count_q[index]
    ) + 1'b1);

    Saturates :
    assert property (@(posedge clk) disable iff (!checks_on)
      !count_clear[index] && count_q[index] == CountFull |=> count_q[index] == CountFull);

    Holds :
    assert property (@(posedge clk) disable iff (!checks_on)
      !count_clear[index] && !count_increment[index] |=> $stable(
        count_q[index]
    ));
  end

  // Epoch handshake
  CommitOnlyWithoutError :
  assert property (@(posedge clk) disable iff (!checks_on) commit |-> !regs_bus_error);

  PendingOrRunning :
  assert property (@(posedge clk) disable iff (!checks_on) !(apply_pending_q && apply_running_q));

  ApplyNeverWhileBusy :
  assert property (@(posedge clk) disable iff (!checks_on)
    apply_write |-> !apply_pending_q && !apply_running_q);

  PendingSetStable :
  assert property (@(posedge clk) disable iff (!checks_on) !pending_copy |=> $stable(pending_q));

  CopyOnlyOnTakeOrReset :
  assert property (@(posedge clk) disable iff (!checks_on)
    pending_copy |-> (apply_pending_q && chan_ctrl_apply_take) || chan_ctrl_core_in_reset);

  NothingBusyInReset :
  assert property (@(posedge clk) disable iff (!checks_on)
    chan_ctrl_core_in_reset |=> !apply_pending_q && !apply_running_q);

endmodule

bind cw_ctrl_regs cw_ctrl_regs_checker #(
    .STATUS_WIDTH(StatusWidth),
    .NUM_COUNTS  (NumCounts),
    .DATA_WIDTH  (DATA_WIDTH)
) u_cw_ctrl_regs_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .status_q               (status_q),
    .status_set             (status_set),
    .status_clear           (status_clear),
    .count_q                (count_q),
    .count_increment        (count_increment),
    .count_clear            (count_clear),
    .chan_ctrl_core_in_reset(chan_ctrl_core_in_reset),
    .chan_ctrl_apply_take   (chan_ctrl_apply_take),
    .apply_pending_q        (apply_pending_q),
    .apply_running_q        (apply_running_q),
    .apply_write            (apply_write),
    .pending_copy           (pending_copy),
    .pending_q              (pending_q),
    .commit                 (commit),
    .regs_bus_error         (regs_bus_error)
);
