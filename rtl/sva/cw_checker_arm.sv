// Arming of the bound checkers, and the start of coverage counting

// One flag for the whole simulation, so that only the first checker out of reset clears the counters. The
// simulator writes out the code of every instance on its own, so a static in the module would not do.
/* verilator lint_off DECLFILENAME */
package cw_coverage_start_pkg;

  bit started = 1'b0;

  // Coverage counts from the end of the first reset, so a point that only the random start values reach
  // does not count. Builds without coverage have no counters to clear.
  function automatic void start_counting();
    if (!started) begin
      started = 1'b1;
`ifdef VERILATOR
      $c("\n#if VM_COVERAGE\n",
         "VL_PRINTF(\"coverage: counters cleared at the end of the first reset, %lu ps\\n\", ",
         "(unsigned long)VL_TIME_Q());\n", "Verilated::threadContextp()->coveragep()->zero();\n",
         "#endif\n");
`endif
    end
  endfunction

endpackage
/* verilator lint_on DECLFILENAME */

module cw_checker_arm #(
    parameter bit CLEAR_BY_RESET = 1'b1
) (
    input  logic clk,
    input  logic rst_n,
    output logic armed
);

  // Flops start random in simulation, so the checks wait for a rising clock edge with rst_n low, which
  // resets every flop on a free clock. Verilator can report a clock edge at time zero that not every
  // flop sees, so an edge at time zero does not count. The flag that the checks read changes on the
  // next falling edge, never at an edge where the checks sample. Both flags start from their declared
  // values, because reset_seen has no reset.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  logic armed_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (!rst_n && $time > 0) begin
      reset_seen <= 1'b1;
    end
  end

  // A reset of a gated clock domain can start and end while its clock is stopped, and disable iff is
  // evaluated only at clock edges. The first edge after such a reset would then compare with values from
  // before it ($past, $stable, the antecedent of |=>), so a reset disarms the checks at once. They arm again
  // after the first clock edge inside the reset, where the flops take their reset values, or else after the
  // first edge following it. Checks that read armed alone therefore run through a reset from its second edge
  // on, and checks of the values from the first edge of a reset take CLEAR_BY_RESET 0.
  if (CLEAR_BY_RESET) begin : g_clear_by_reset
    /* verilator lint_off PROCASSINIT */
    int unsigned edges_q = 0;
    int unsigned edges_at_reset = 0;
    logic rst_n_last = 1'b0;
    /* verilator lint_on PROCASSINIT */

    always @(posedge clk) begin
      edges_q <= edges_q + 1;
    end

    // The edge count at the start of a reset is taken in the process that compares it, with blocking
    // assignments, so the order of the two is fixed
    /* verilator lint_off BLKSEQ */
    always @(negedge clk or negedge rst_n or posedge rst_n) begin
      if (!rst_n && rst_n_last) begin
        edges_at_reset = edges_q;
      end
      rst_n_last = rst_n;
      armed_q <= reset_seen & (edges_q != edges_at_reset);
    end
    /* verilator lint_on BLKSEQ */
  end else begin : g_keep_through_reset
    always @(negedge clk) begin
      armed_q <= reset_seen;
    end
  end

  assign armed = armed_q;

  // First rising edge out of reset
  always @(posedge clk) begin
    if (reset_seen && rst_n) begin
      cw_coverage_start_pkg::start_counting();
    end
  end

endmodule
