// Checker for cw_ctrl: APB4 rules, the PREADY wait bound and the coefficient request handshake
module cw_ctrl_checker
  import cw_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = CW_NUM_CHANNELS,
    parameter int unsigned ADDR_WIDTH = 16,
    parameter int unsigned DATA_WIDTH = 32,
    parameter int unsigned STRB_WIDTH = 4,
    // Longest access phase, in cycles, of any access
    parameter int unsigned ACCESS_CYCLES_MAX = 72
) (
    input logic clk,
    input logic rst_n,

    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [ADDR_WIDTH-1:0] apb_paddr,
    input logic [DATA_WIDTH-1:0] apb_pwdata,
    input logic [STRB_WIDTH-1:0] apb_pstrb,
    input logic [DATA_WIDTH-1:0] apb_prdata,
    input logic                  apb_pready,
    input logic                  apb_pslverr,
    input logic                  irq,

    input logic access_start,
    input logic coef_start,
    input logic coef_wait_q,

    input logic [      NUM_CHANNELS-1:0] ctrl_coef_request,
    input logic                          ctrl_coef_write,
    input logic [CW_COEF_ADDR_WIDTH-1:0] ctrl_coef_address,
    input logic [CW_COEF_DATA_WIDTH-1:0] ctrl_coef_write_data,
    input logic [      NUM_CHANNELS-1:0] coef_ctrl_done,
    input logic [      NUM_CHANNELS-1:0] irq_summary,
    input logic [      NUM_CHANNELS-1:0] irq_summary_enable_q
);

  // Flops start random in simulation, and a reset synchronizer that powers up low holds its output low
  // for up to two edges without resetting gated flops. So the checks arm only on a reset that reaches
  // every flop: rst_n seen high and then low, or low at three edges in a row. The flags rely on their
  // declared start values and have no reset of their own.
  logic checks_on;
  /* verilator lint_off PROCASSINIT */
  logic reset_was_high = 1'b0;
  logic [1:0] reset_low_edges = 2'd0;
  logic armed = 1'b0;

  always @(posedge clk) begin
    reset_was_high <= rst_n;
    if (rst_n) begin
      reset_low_edges <= 2'd0;
    end else if (reset_low_edges != 2'd3) begin
      reset_low_edges <= reset_low_edges + 2'd1;
    end
    if (!rst_n && (reset_was_high || reset_low_edges == 2'd2)) begin
      armed <= 1'b1;
    end
  end
  /* verilator lint_on PROCASSINIT */

  assign checks_on = rst_n & armed;

  localparam int unsigned CountWidth = $clog2(ACCESS_CYCLES_MAX + 1);

  logic                  access;
  logic [CountWidth-1:0] wait_count_q;

  assign access = apb_psel & apb_penable;

  // Cycles of the current access phase before PREADY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count_q <= '0;
    end else if (access && !apb_pready) begin
      if (wait_count_q != '1) begin
        wait_count_q <= wait_count_q + 1'b1;
      end
    end else begin
      wait_count_q <= '0;
    end
  end

  // Requester rules, a failure here is a testbench fault
  SetupThenAccess :
  assert property (@(posedge clk) disable iff (!checks_on)
    apb_psel && !apb_penable |=> apb_psel && apb_penable);

  AccessHoldsTransfer :
  assert property (@(posedge clk) disable iff (!checks_on) access && !apb_pready |=> access && $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pwdata
  ) && $stable(
      apb_pstrb
  ));

  EnableOnlyWithSelect :
  assert property (@(posedge clk) disable iff (!checks_on) apb_penable |-> apb_psel);

  // Completer rules
  ReadyOnlyInAccess :
  assert property (@(posedge clk) disable iff (!checks_on) apb_pready |-> access);

  ErrorOnlyWithReady :
  assert property (@(posedge clk) disable iff (!checks_on) apb_pslverr |-> apb_pready);

  ReadyOneCycle :
  assert property (@(posedge clk) disable iff (!checks_on) apb_pready |=> !apb_pready);

  ResponseKnown :
  assert property (@(posedge clk) disable iff (!checks_on) apb_pready |-> !$isunknown(
      {apb_pslverr, apb_prdata}
  ));

  ReadDataZeroOnError :
  assert property (@(posedge clk) disable iff (!checks_on) apb_pslverr |-> apb_prdata == '0);

  OutputsKnown :
  assert property (@(posedge clk) disable iff (!checks_on) !$isunknown({apb_pready, irq}));

  // Register accesses take exactly one wait state
  RegisterOneWaitState :
  assert property (@(posedge clk) disable iff (!checks_on) access_start && !coef_start |=> apb_pready);

  CoefficientWaits :
  assert property (@(posedge clk) disable iff (!checks_on) coef_start |=> !apb_pready && coef_wait_q);

  AccessPhaseBound :
  assert property (@(posedge clk) disable iff (!checks_on)
    access && !apb_pready |-> wait_count_q < CountWidth'(ACCESS_CYCLES_MAX - 1));

  // Coefficient request handshake
  OneRequest :
  assert property (@(posedge clk) disable iff (!checks_on) $onehot0(ctrl_coef_request));

  RequestOnlyWhileWaiting :
  assert property (@(posedge clk) disable iff (!checks_on) |ctrl_coef_request |-> coef_wait_q);

  RequestHeld :
  assert property (@(posedge clk) disable iff (!checks_on)
    |(ctrl_coef_request & ~coef_ctrl_done) |=> $stable(
      ctrl_coef_request
  ) && $stable(
      ctrl_coef_write
  ) && $stable(
      ctrl_coef_address
  ) && $stable(
      ctrl_coef_write_data
  ));

  RequestEndsAtDone :
  assert property (@(posedge clk) disable iff (!checks_on)
    |(ctrl_coef_request & coef_ctrl_done) |=> ctrl_coef_request == '0 && apb_pready);

  // Interrupt follows the summary one cycle later
  IrqRegistered :
  assert property (@(posedge clk) disable iff (!checks_on) ##1 irq == $past(
      |(irq_summary & irq_summary_enable_q)
  ));

endmodule

bind cw_ctrl cw_ctrl_checker #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .ADDR_WIDTH  (ADDR_WIDTH),
    .DATA_WIDTH  (DATA_WIDTH),
    .STRB_WIDTH  (STRB_WIDTH)
) u_cw_ctrl_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .apb_psel            (apb_psel),
    .apb_penable         (apb_penable),
    .apb_pwrite          (apb_pwrite),
    .apb_paddr           (apb_paddr),
    .apb_pwdata          (apb_pwdata),
    .apb_pstrb           (apb_pstrb),
    .apb_prdata          (apb_prdata),
    .apb_pready          (apb_pready),
    .apb_pslverr         (apb_pslverr),
    .irq                 (irq),
    .access_start        (access_start),
    .coef_start          (coef_start),
    .coef_wait_q         (coef_wait_q),
    .ctrl_coef_request   (ctrl_coef_request),
    .ctrl_coef_write     (ctrl_coef_write),
    .ctrl_coef_address   (ctrl_coef_address),
    .ctrl_coef_write_data(ctrl_coef_write_data),
    .coef_ctrl_done      (coef_ctrl_done),
    .irq_summary         (irq_summary),
    .irq_summary_enable_q(irq_summary_enable_q)
);
