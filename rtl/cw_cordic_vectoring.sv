// Pipelined vectoring CORDIC, one micro-rotation per stage
//
// We fold the vector into the right half-plane, scale it up by a few guard bits, and then drive y to zero
// with one shift-add rotation per stage, adding each rotation's arctangent to the angle. Every stage loads
// only with its own valid bit, so an idle CORDIC does not toggle, and a new vector can enter on every cycle.
module cw_cordic_vectoring #(
    parameter int unsigned INPUT_WIDTH = 14,
    parameter int unsigned GUARD = 2,
    parameter int unsigned WORK_WIDTH = 18,
    parameter int unsigned ANGLE_WIDTH = 16,
    parameter int unsigned ITERATIONS = 14,
    parameter int unsigned TAG_WIDTH = 1,
    parameter logic [ITERATIONS-1:0][ANGLE_WIDTH-1:0] ARCTANGENT = '0
) (
    input logic clk,
    input logic rst_n,

    input logic                          in_valid,
    input logic signed [INPUT_WIDTH-1:0] in_x,
    input logic signed [INPUT_WIDTH-1:0] in_y,
    input logic        [  TAG_WIDTH-1:0] in_tag,

    output logic                   out_valid,
    output logic [ANGLE_WIDTH-1:0] out_angle,
    output logic [  TAG_WIDTH-1:0] out_tag
);

  localparam logic [ANGLE_WIDTH-1:0] HALF_TURN = {1'b1, {(ANGLE_WIDTH - 1) {1'b0}}};

  if (WORK_WIDTH < INPUT_WIDTH + GUARD + 2) begin : g_bad_width
    $error("the CORDIC needs two bits of growth over its scaled input");
  end

  logic        [  ITERATIONS:0]                  valid_q;
  logic signed [WORK_WIDTH-1:0]                  x_q     [ITERATIONS+1];
  logic signed [WORK_WIDTH-1:0]                  y_q     [ITERATIONS+1];
  logic        [  ITERATIONS:0][ANGLE_WIDTH-1:0] angle_q;
  logic        [  ITERATIONS:0][  TAG_WIDTH-1:0] tag_q;

  logic signed [WORK_WIDTH-1:0]                  x_wide;
  logic signed [WORK_WIDTH-1:0]                  y_wide;

  // Fold into the right half-plane, then the guard bits
  assign x_wide = WORK_WIDTH'(in_x) <<< GUARD;
  assign y_wide = WORK_WIDTH'(in_y) <<< GUARD;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      x_q[0]     <= in_x[INPUT_WIDTH-1] ? -x_wide : x_wide;
      y_q[0]     <= in_x[INPUT_WIDTH-1] ? -y_wide : y_wide;
      angle_q[0] <= in_x[INPUT_WIDTH-1] ? HALF_TURN : '0;
      tag_q[0]   <= in_tag;
    end
  end

  // Micro-rotations
  for (genvar i = 0; i < ITERATIONS; i++) begin : g_stage
    logic signed [WORK_WIDTH-1:0] x_shifted;
    logic signed [WORK_WIDTH-1:0] y_shifted;
    logic                         clockwise;

    assign x_shifted = x_q[i] >>> i;
    assign y_shifted = y_q[i] >>> i;
    assign clockwise = !y_q[i][WORK_WIDTH-1];

    always_ff @(posedge clk) begin
      if (valid_q[i]) begin
        x_q[i+1]     <= clockwise ? x_q[i] + y_shifted : x_q[i] - y_shifted;
        y_q[i+1]     <= clockwise ? y_q[i] - x_shifted : y_q[i] + x_shifted;
        angle_q[i+1] <= clockwise ? angle_q[i] + ARCTANGENT[i] : angle_q[i] - ARCTANGENT[i];
        tag_q[i+1]   <= tag_q[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[ITERATIONS-1:0], in_valid};
    end
  end

  assign out_valid = valid_q[ITERATIONS];
  assign out_angle = angle_q[ITERATIONS];
  assign out_tag   = tag_q[ITERATIONS];

  // The last stage's x and y are not needed
  logic unused_vector;
  assign unused_vector = ^{x_q[ITERATIONS], y_q[ITERATIONS]};

endmodule
