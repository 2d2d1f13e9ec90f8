// Cover properties of the return-only function arms of cw_branch_metric_artm and of the ARTM tables in
// cw_branch_metric_pkg, which line coverage cannot count
module cw_branch_metric_artm_cover
  import cw_pkg::*;
  import cw_branch_metric_pkg::*;
#(
    parameter int unsigned TOTAL_WIDTH = CW_HYP_WIDTH + 1
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          table_write,
    input logic signed [TOTAL_WIDTH-1:0] first_i,
    input logic signed [TOTAL_WIDTH-1:0] first_q,
    input logic signed [TOTAL_WIDTH-1:0] second_i,
    input logic signed [TOTAL_WIDTH-1:0] second_q,
    input logic                          rotation_job,
    input logic                          weight_job,
    input logic                          energy_job,
    input logic                          tail_job,
    input logic                          tilt_step,
    input logic        [            1:0] rotation_quadrant,
    input logic        [            3:0] weight_index,
    input logic        [            2:0] energy_pair
);

  localparam logic signed [TOTAL_WIDTH-1:0] HIGH = TOTAL_WIDTH'((1 << (CW_HYP_WIDTH - 1)) - 1);
  localparam logic signed [TOTAL_WIDTH-1:0] LOW = -TOTAL_WIDTH'(1 << (CW_HYP_WIDTH - 1));

  logic armed;

  cw_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  default disable iff (!(rst_n & armed));

  // saturate, on the four sums of a table write
  SaturateHigh :
  cover property (@(posedge clk)
    table_write && (first_i > HIGH || first_q > HIGH || second_i > HIGH || second_q > HIGH));

  SaturateLow :
  cover property (@(posedge clk)
    table_write && (first_i < LOW || first_q < LOW || second_i < LOW || second_q < LOW));

  // tilt_index, whose one statement line coverage cannot count, taking a step off the tilt
  TiltIndex :
  cover property (@(posedge clk) rotation_job && tilt_step);

  // cw_bm_rotation, by the top two bits of its index
  Rotation0 :
  cover property (@(posedge clk) rotation_job && rotation_quadrant == 2'd0);

  Rotation1 :
  cover property (@(posedge clk) rotation_job && rotation_quadrant == 2'd1);

  Rotation2 :
  cover property (@(posedge clk) rotation_job && rotation_quadrant == 2'd2);

  Rotation3 :
  cover property (@(posedge clk) rotation_job && rotation_quadrant == 2'd3);

  // cw_bm_artm_weight
  ArtmWeight0 :
  cover property (@(posedge clk) weight_job && weight_index == 4'd0);

  ArtmWeight1 :
  cover property (@(posedge clk) weight_job && weight_index == 4'd1);

  ArtmWeight2 :
  cover property (@(posedge clk) weight_job && weight_index == 4'd2);

  ArtmWeight3 :
  cover property (@(posedge clk) weight_job && weight_index == 4'd3);

  ArtmWeight4 :
  cover property (@(posedge clk) weight_job && weight_index == 4'd4);

  ArtmWeight5 :
  cover property (@(posedge clk) weight_job && weight_index == 4'd5);

  ArtmWeight6 :
  cover property (@(posedge clk) weight_job && weight_index == 4'd6);

  ArtmWeight7 :
  cover property (@(posedge clk) weight_job && weight_index == 4'd7);

  ArtmWeight8 :
  cover property (@(posedge clk) weight_job && weight_index == 4'd8);

  ArtmWeight9 :
  cover property (@(posedge clk) weight_job && weight_index == 4'd9);

  ArtmWeight10 :
  cover property (@(posedge clk) weight_job && weight_index == 4'd10);

  ArtmWeight11 :
  cover property (@(posedge clk) weight_job && weight_index == 4'd11);

  ArtmWeight12 :
  cover property (@(posedge clk) weight_job && weight_index == 4'd12);

  ArtmWeight13 :
  cover property (@(posedge clk) weight_job && weight_index == 4'd13);

  ArtmWeight14 :
  cover property (@(posedge clk) weight_job && weight_index == 4'd14);

  ArtmWeight15 :
  cover property (@(posedge clk) weight_job && weight_index == 4'd15);

  // cw_bm_artm_energy, whose even and odd entries are read together
  ArtmEnergy0 :
  cover property (@(posedge clk) energy_job && energy_pair == 3'd0);

  ArtmEnergy1 :
  cover property (@(posedge clk) energy_job && energy_pair == 3'd0);

  ArtmEnergy2 :
  cover property (@(posedge clk) energy_job && energy_pair == 3'd1);

  ArtmEnergy3 :
  cover property (@(posedge clk) energy_job && energy_pair == 3'd1);

  ArtmEnergy4 :
  cover property (@(posedge clk) energy_job && energy_pair == 3'd2);

  ArtmEnergy5 :
  cover property (@(posedge clk) energy_job && energy_pair == 3'd2);

  ArtmEnergy6 :
  cover property (@(posedge clk) energy_job && energy_pair == 3'd3);

  ArtmEnergy7 :
  cover property (@(posedge clk) energy_job && energy_pair == 3'd3);

  ArtmEnergy8 :
  cover property (@(posedge clk) energy_job && energy_pair == 3'd4);

  ArtmEnergy9 :
  cover property (@(posedge clk) energy_job && energy_pair == 3'd4);

  ArtmEnergy10 :
  cover property (@(posedge clk) energy_job && energy_pair == 3'd5);

  ArtmEnergy11 :
  cover property (@(posedge clk) energy_job && energy_pair == 3'd5);

  ArtmEnergy12 :
  cover property (@(posedge clk) energy_job && energy_pair == 3'd6);

  ArtmEnergy13 :
  cover property (@(posedge clk) energy_job && energy_pair == 3'd6);

  ArtmEnergy14 :
  cover property (@(posedge clk) energy_job && energy_pair == 3'd7);

  ArtmEnergy15 :
  cover property (@(posedge clk) energy_job && energy_pair == 3'd7);

  // cw_bm_artm_psp_bias, which only a record with the fine phase reads, at the energy steps
  ArtmPspBias0 :
  cover property (@(posedge clk) tail_job && energy_pair == 3'd0);

  ArtmPspBias1 :
  cover property (@(posedge clk) tail_job && energy_pair == 3'd0);

  ArtmPspBias2 :
  cover property (@(posedge clk) tail_job && energy_pair == 3'd1);

  ArtmPspBias3 :
  cover property (@(posedge clk) tail_job && energy_pair == 3'd1);

  ArtmPspBias4 :
  cover property (@(posedge clk) tail_job && energy_pair == 3'd2);

  ArtmPspBias5 :
  cover property (@(posedge clk) tail_job && energy_pair == 3'd2);

  ArtmPspBias6 :
  cover property (@(posedge clk) tail_job && energy_pair == 3'd3);

  ArtmPspBias7 :
  cover property (@(posedge clk) tail_job && energy_pair == 3'd3);

  ArtmPspBias8 :
  cover property (@(posedge clk) tail_job && energy_pair == 3'd4);

  ArtmPspBias9 :
  cover property (@(posedge clk) tail_job && energy_pair == 3'd4);

  ArtmPspBias10 :
  cover property (@(posedge clk) tail_job && energy_pair == 3'd5);

  ArtmPspBias11 :
  cover property (@(posedge clk) tail_job && energy_pair == 3'd5);

  ArtmPspBias12 :
  cover property (@(posedge clk) tail_job && energy_pair == 3'd6);

  ArtmPspBias13 :
  cover property (@(posedge clk) tail_job && energy_pair == 3'd6);

  ArtmPspBias14 :
  cover property (@(posedge clk) tail_job && energy_pair == 3'd7);

  ArtmPspBias15 :
  cover property (@(posedge clk) tail_job && energy_pair == 3'd7);

endmodule
bind cw_branch_metric_artm cw_branch_metric_artm_cover #(
    .TOTAL_WIDTH(TOTAL_WIDTH)
) u_cw_branch_metric_artm_cover (
    .clk(clk),
    .rst_n(rst_n),
    .table_write(result_mine && (result_step >= CW_BM_STEP_WIDTH'(STEP_WEIGHT))),
    .first_i(TOTAL_WIDTH'(partial_q[result_unit].i) + TOTAL_WIDTH'($signed(
        multiply_result.total[0]
    ) >>> WEIGHT_SHIFT)),
    .first_q(TOTAL_WIDTH'(partial_q[result_unit].q) + TOTAL_WIDTH'($signed(
        multiply_result.total[1]
    ) >>> WEIGHT_SHIFT)),
    .second_i(TOTAL_WIDTH'(partial_q[~result_unit].i) + TOTAL_WIDTH'($signed(
        multiply_result.total[2]
    ) >>> WEIGHT_SHIFT)),
    .second_q(TOTAL_WIDTH'(partial_q[~result_unit].q) + TOTAL_WIDTH'($signed(
        multiply_result.total[3]
    ) >>> WEIGHT_SHIFT)),
    .rotation_job(issuing_q && job_artm_grant && (step_q < CW_BM_STEP_WIDTH'(STEP_ENERGY))),
    .weight_job(issuing_q && job_artm_grant && (step_q >= CW_BM_STEP_WIDTH'(STEP_WEIGHT))),
    .energy_job(issuing_q && job_artm_grant && (step_q >= CW_BM_STEP_WIDTH'(STEP_ENERGY))
        && (step_q < CW_BM_STEP_WIDTH'(STEP_WEIGHT))),
    .tail_job(issuing_q && job_artm_grant && fine_q && (step_q >= CW_BM_STEP_WIDTH'(STEP_ENERGY))
        && (step_q < CW_BM_STEP_WIDTH'(STEP_WEIGHT))),
    .tilt_step(rotate_multiple != 0),
    .rotation_quadrant(2'((artm_slot_tilt + CW_BM_TILT_WIDTH'((4 + int'(parity_q)) * rotate_multiple)) >> 3)),
    .weight_index({parity_q, table_index}),
    .energy_pair({parity_q, energy_pair})
);
