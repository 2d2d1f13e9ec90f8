// Cover properties of the saturation arms of cw_sync_loops, which line coverage cannot count
module cw_sync_loops_cover
  import cw_pkg::*;
#(
    parameter int unsigned SCALED_WIDTH = 48,
    parameter int unsigned GAIN_WIDTH = 32,
    parameter logic signed [GAIN_WIDTH-1:0] GAIN_MAX = {1'b0, {(GAIN_WIDTH - 1) {1'b1}}},
    parameter logic signed [GAIN_WIDTH-1:0] GAIN_MIN = {1'b1, {(GAIN_WIDTH - 1) {1'b0}}}
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         gain_update,
    input logic signed [SCALED_WIDTH:0] gain_value,
    input logic                         integral_update,
    input logic signed [SCALED_WIDTH:0] integral_value
);

  localparam logic signed [SCALED_WIDTH:0] HIGH = (SCALED_WIDTH + 1)'(GAIN_MAX);
  localparam logic signed [SCALED_WIDTH:0] LOW = (SCALED_WIDTH + 1)'(GAIN_MIN);

  logic armed;

  cw_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  default disable iff (!(rst_n & armed));

  // saturate, on the gain product and on either integrator
  SaturateHigh :
  cover property (@(posedge clk)
    (gain_update && gain_value > HIGH) || (integral_update && integral_value > HIGH));

  SaturateLow :
  cover property (@(posedge clk)
    (gain_update && gain_value < LOW) || (integral_update && integral_value < LOW));

endmodule

bind cw_sync_loops cw_sync_loops_cover #(
    .SCALED_WIDTH(SCALED_WIDTH),
    .GAIN_WIDTH  (GAIN_WIDTH),
    .GAIN_MAX    (GAIN_MAX),
    .GAIN_MIN    (GAIN_MIN)
) u_cw_sync_loops_cover (
    .clk(clk),
    .rst_n(rst_n),
    .gain_update(valid_s2_q),
    .gain_value((SCALED_WIDTH + 1)'(scaled)),
    .integral_update(!(emit && phase_clear_q) && phase_integral_update
        || !(emit && timing_clear_q) && valid_s3_q && slot_s3_q == SLOT_TIMING_KI),
    .integral_value((SCALED_WIDTH + 1)'(integral_sum))
);
