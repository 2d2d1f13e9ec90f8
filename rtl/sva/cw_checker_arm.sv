// Arming of the bound checkers
module cw_checker_arm (
    input  logic clk,
    input  logic rst_n,
    output logic armed
);

  // Flops start random in simulation, so the checks wait for a rising clock edge with rst_n low, which
  // resets every flop on a free clock. Verilator can report a clock edge at time zero that not every
  // flop sees, so an edge at time zero does not count. The flag that the checks read changes on the
  // next falling edge, never at an edge where the checks sample. The flags have no reset of their own
  // and need their declared start values.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  logic armed_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (!rst_n && $time > 0) begin
      reset_seen <= 1'b1;
    end
  end

  always @(negedge clk) begin
    armed_q <= reset_seen;
  end

  assign armed = armed_q;

endmodule
