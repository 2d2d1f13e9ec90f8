// APB wait-state checks for cw_ctrl seen from its ports, the simulation side of its proof
module cw_ctrl_formal_checker
  import cw_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = CW_NUM_CHANNELS,
    parameter int unsigned ADDR_WIDTH   = 16,
    parameter int unsigned DATA_WIDTH   = 32,
    parameter int unsigned STRB_WIDTH   = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [ADDR_WIDTH-1:0] apb_paddr,
    input logic [DATA_WIDTH-1:0] apb_pwdata,
    input logic [STRB_WIDTH-1:0] apb_pstrb,
    input logic                  apb_pready,

    input logic [      NUM_CHANNELS-1:0] ctrl_coef_request,
    input logic                          ctrl_coef_write,
    input logic [CW_COEF_ADDR_WIDTH-1:0] ctrl_coef_address,
    input logic [CW_COEF_DATA_WIDTH-1:0] ctrl_coef_write_data,
    input logic [      NUM_CHANNELS-1:0] coef_ctrl_done,
    input logic                          coef_wait_q
);

  localparam int unsigned WindowWidth = 4;
  localparam int unsigned CycleWidth = 3;

  logic armed;
  logic checks_on;

  cw_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  assign checks_on = rst_n & armed;

  // Transfer class. A coefficient access is a well-formed access to the coefficient words of an
  // existing channel, and every other access is a register access.
  logic                   access;
  logic [WindowWidth-1:0] window;
  logic                   coef_access;

  assign access = apb_psel & apb_penable;
  assign window = apb_paddr[ADDR_WIDTH-1-:WindowWidth];
  assign coef_access = window != '0 && window <= WindowWidth'(NUM_CHANNELS)
      && apb_paddr[11:10] == 2'b10 && apb_paddr[1:0] == 2'b00 && (!apb_pwrite || &apb_pstrb);

  // Length of the access phase so far
  logic                  waiting_prev_q;
  logic                  coef_done_prev_q;
  logic [CycleWidth-1:0] access_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_prev_q   <= 1'b0;
      coef_done_prev_q <= 1'b0;
      access_cycles_q  <= '0;
    end else begin
      waiting_prev_q   <= access & !apb_pready;
      coef_done_prev_q <= |(ctrl_coef_request & coef_ctrl_done);
      if (access && !apb_pready) begin
        if (access_cycles_q != '1) begin
          access_cycles_q <= access_cycles_q + 1'b1;
        end
      end else begin
        access_cycles_q <= '0;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!checks_on);

  // Register accesses have exactly one wait state
  RegisterWaitState :
  assert property (access && !coef_access && access_cycles_q == '0 |-> !apb_pready);

  RegisterReady :
  assert property (access && !coef_access && access_cycles_q == CycleWidth'(1) |-> apb_pready);

  // A coefficient access completes in the cycle after the RAM reports done
  CoefficientReady :
  assert property (access && coef_access |-> apb_pready == coef_done_prev_q);

  CoefficientRequest :
  assert property (access && coef_access && access_cycles_q != '0 && !apb_pready
    |-> ctrl_coef_request == NUM_CHANNELS'(1) << (window - 1'b1) && ctrl_coef_write == apb_pwrite
        && ctrl_coef_address == apb_paddr[9:2] && ctrl_coef_write_data == apb_pwdata);

  NoRequestOutside :
  assert property (!(access && coef_access) |-> ctrl_coef_request == '0);

  // Invariants the proof needs
  AccessCountMatches :
  assert property ((access_cycles_q != '0) == waiting_prev_q);

  RequestMatchesWait :
  assert property ((ctrl_coef_request != '0) == coef_wait_q);

  WaitOnlyInCoefficientAccess :
  assert property (coef_wait_q |-> access && coef_access && access_cycles_q != '0);

  RegisterAccessShort :
  assert property (access && !coef_access |-> access_cycles_q <= CycleWidth'(1));

endmodule

bind cw_ctrl cw_ctrl_formal_checker #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .ADDR_WIDTH  (ADDR_WIDTH),
    .DATA_WIDTH  (DATA_WIDTH),
    .STRB_WIDTH  (STRB_WIDTH)
) u_cw_ctrl_formal_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .apb_psel            (apb_psel),
    .apb_penable         (apb_penable),
    .apb_pwrite          (apb_pwrite),
    .apb_paddr           (apb_paddr),
    .apb_pwdata          (apb_pwdata),
    .apb_pstrb           (apb_pstrb),
    .apb_pready          (apb_pready),
    .ctrl_coef_request   (ctrl_coef_request),
    .ctrl_coef_write     (ctrl_coef_write),
    .ctrl_coef_address   (ctrl_coef_address),
    .ctrl_coef_write_data(ctrl_coef_write_data),
    .coef_ctrl_done      (coef_ctrl_done),
    .coef_wait_q         (coef_wait_q)
);
