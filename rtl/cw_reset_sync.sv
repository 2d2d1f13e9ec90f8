// Reset synchronizer, asynchronous assert and synchronous release
module cw_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  // The last stage is kept apart because it drives asynchronous resets, the others only data
  logic [STAGES-2:0] stage_q;
  logic              release_q;

  if (STAGES < 2 || STAGES > 3) begin : g_bad_stages
    $error("cw_reset_sync takes 2 or 3 stages, not %0d", STAGES);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q   <= '0;
      release_q <= 1'b0;
    end else begin
      stage_q   <= (STAGES - 1)'({stage_q, 1'b1});
      release_q <= stage_q[STAGES-2];
    end
  end

  assign rst_sync_n = release_q;

endmodule
