// Four general multipliers of the branch-metric unit, shared by the preparation of every mode and the
// loop inputs. A job issued in one cycle gives its rounded pair sums three cycles later, tagged with
// its owner and step so that each user takes only its own results.
module cw_branch_metric_multiply
  import cw_pkg::*;
  import cw_branch_metric_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       job_multiply_valid,
    input cw_bm_job_t job_multiply_job,

    output logic          multiply_result_valid,
    output cw_bm_result_t multiply_result
);

  logic                                                          valid_s1;
  cw_bm_job_t                                                    job_s1;
  logic                                                          valid_s2;
  cw_bm_owner_e                                                  owner_s2;
  logic         [ CW_BM_STEP_WIDTH-1:0]                          step_s2;
  logic signed  [  CW_BM_SUM_WIDTH-1:0]                          round_s2;
  logic signed  [CW_BM_MULTIPLIERS-1:0][CW_BM_PRODUCT_WIDTH-1:0] product_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1              <= 1'b0;
      valid_s2              <= 1'b0;
      multiply_result_valid <= 1'b0;
    end else begin
      valid_s1              <= job_multiply_valid;
      valid_s2              <= valid_s1;
      multiply_result_valid <= valid_s2;
    end
  end

  // Operands
  always_ff @(posedge clk) begin
    if (job_multiply_valid) begin
      job_s1 <= job_multiply_job;
    end
  end

  // Products
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      owner_s2 <= job_s1.owner;
      step_s2  <= job_s1.step;
      round_s2 <= (job_s1.shift == '0) ? '0 : CW_BM_SUM_WIDTH'(1) <<< (job_s1.shift - 1'b1);
      for (int unsigned lane = 0; lane < CW_BM_MULTIPLIERS; lane++) begin
        product_s2[lane] <= CW_BM_PRODUCT_WIDTH'($signed(job_s1.a[lane]) * $signed(job_s1.b[lane]));
      end
    end
  end

  // Pair sums with the rounding constant
  always_ff @(posedge clk) begin
    if (valid_s2) begin
      multiply_result.owner <= owner_s2;
      multiply_result.step <= step_s2;
      multiply_result.total[0] <= CW_BM_SUM_WIDTH'($signed(
          product_s2[0]
      )) + CW_BM_SUM_WIDTH'($signed(
          product_s2[1]
      )) + round_s2;
      multiply_result.total[1] <= CW_BM_SUM_WIDTH'($signed(
          product_s2[2]
      )) - CW_BM_SUM_WIDTH'($signed(
          product_s2[3]
      )) + round_s2;
      multiply_result.total[2] <= CW_BM_SUM_WIDTH'($signed(
          product_s2[0]
      )) - CW_BM_SUM_WIDTH'($signed(
          product_s2[1]
      )) + round_s2;
      multiply_result.total[3] <= CW_BM_SUM_WIDTH'($signed(
          product_s2[2]
      )) + CW_BM_SUM_WIDTH'($signed(
          product_s2[3]
      )) + round_s2;
    end
  end

endmodule
