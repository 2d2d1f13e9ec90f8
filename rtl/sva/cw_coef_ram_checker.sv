// Checker for cw_coef_ram
module cw_coef_ram_checker
  import cw_pkg::*;
#(
    parameter int unsigned LOAD_WORDS_MAX = 64,
    parameter int unsigned BURST_WIDTH = 7
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          core_in_reset,
    input logic                          ctrl_coef_request,
    input logic                          ctrl_coef_write,
    input logic [CW_COEF_ADDR_WIDTH-1:0] ctrl_coef_address,
    input logic [CW_COEF_DATA_WIDTH-1:0] ctrl_coef_write_data,
    input logic                          coef_ctrl_done,
    input logic                          mf_coef_read_request,
    input logic                          coef_mf_read_ready,
    input logic                          coef_mf_read_valid,
    input logic                          grant_load,
    input logic                          grant_apb,
    input logic                          access_q,
    input logic                          access_apb_q,
    input logic [       BURST_WIDTH-1:0] burst_count_q
);

  logic armed;
  logic checks_on;

  cw_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  assign checks_on = rst_n & armed;

  // An APB access waits for at most one full cache load, then takes the RAM for one cycle and
  // reports done one cycle later
  localparam int unsigned APB_WAIT_MAX = LOAD_WORDS_MAX + 2;
  localparam int unsigned WAIT_WIDTH = $clog2(APB_WAIT_MAX + 2);

  logic [WAIT_WIDTH-1:0] apb_wait_q;

  // Cycles since the request rose
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_wait_q <= '0;
    end else if (!ctrl_coef_request || coef_ctrl_done) begin
      apb_wait_q <= '0;
    end else if (apb_wait_q <= WAIT_WIDTH'(APB_WAIT_MAX)) begin
      apb_wait_q <= apb_wait_q + 1'b1;
    end
  end

  // APB port
  ApbWaitBound :
  assert property (@(posedge clk) disable iff (!checks_on)
    ctrl_coef_request |-> apb_wait_q <= WAIT_WIDTH'(APB_WAIT_MAX));

  ApbRequestHeld :
  assert property (@(posedge clk) disable iff (!checks_on)
    ctrl_coef_request && !coef_ctrl_done |=> ctrl_coef_request && $stable(
      ctrl_coef_write
  ) && $stable(
      ctrl_coef_address
  ) && $stable(
      ctrl_coef_write_data
  ));

  ApbRequestDropsAfterDone :
  assert property (@(posedge clk) disable iff (!checks_on) coef_ctrl_done |=> !ctrl_coef_request);

  ApbDoneForRequest :
  assert property (@(posedge clk) disable iff (!checks_on) coef_ctrl_done |-> ctrl_coef_request);

  // Arbiter
  OneGrant :
  assert property (@(posedge clk) disable iff (!checks_on) !(grant_load && grant_apb));

  LoadGrantedOnRequest :
  assert property (@(posedge clk) disable iff (!checks_on)
    grant_load |-> mf_coef_read_request && coef_mf_read_ready && !core_in_reset);

  NoLoadInCoreReset :
  assert property (@(posedge clk) disable iff (!checks_on) core_in_reset |-> !grant_load);

  BurstBound :
  assert property (@(posedge clk) disable iff (!checks_on)
    burst_count_q <= BURST_WIDTH'(LOAD_WORDS_MAX));

  LoadDataAfterAccess :
  assert property (@(posedge clk) disable iff (!checks_on) coef_mf_read_valid == $past(
      access_q && !access_apb_q
  ));

  ApbDoneAfterAccess :
  assert property (@(posedge clk) disable iff (!checks_on) coef_ctrl_done == $past(access_apb_q));

  // The access flops clear at the first edge in reset and issue nothing while it lasts, so an access in
  // flight when rst_n falls is the last one
  AccessEndsInReset :
  assert property (@(posedge clk) disable iff (!armed) !rst_n |=> !access_q && !access_apb_q);

  StrobesKnown :
  assert property (@(posedge clk) disable iff (!checks_on) !$isunknown(
      {coef_ctrl_done, coef_mf_read_ready, coef_mf_read_valid}
  ));

endmodule

bind cw_coef_ram cw_coef_ram_checker #(
    .LOAD_WORDS_MAX(LOAD_WORDS_MAX),
    .BURST_WIDTH   (BURST_WIDTH)
) u_cw_coef_ram_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .core_in_reset       (core_in_reset),
    .ctrl_coef_request   (ctrl_coef_request),
    .ctrl_coef_write     (ctrl_coef_write),
    .ctrl_coef_address   (ctrl_coef_address),
    .ctrl_coef_write_data(ctrl_coef_write_data),
    .coef_ctrl_done      (coef_ctrl_done),
    .mf_coef_read_request(mf_coef_read_request),
    .coef_mf_read_ready  (coef_mf_read_ready),
    .coef_mf_read_valid  (coef_mf_read_valid),
    .grant_load          (grant_load),
    .grant_apb           (grant_apb),
    .access_q            (access_q),
    .access_apb_q        (access_apb_q),
    .burst_count_q       (burst_count_q)
);
