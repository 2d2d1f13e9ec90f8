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

  logic armed;
  logic checks_on;

  cw_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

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
