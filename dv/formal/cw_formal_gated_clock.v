// Step-level checks of a gated clock against its source clock and enable
module cw_formal_gated_clock (
    input wire clk,
    input wire enable,
    input wire gated_clk
);

  reg started = 1'b0;

  always @($global_clock) begin
    started <= 1'b1;
    if (started) begin
      // High only inside a high phase of clk
      if (gated_clk) GatedHighInHighPhase : assert (clk);

      // Rises only with clk, after the enable was high in the low phase
      if (gated_clk && !$past(gated_clk)) GatedRiseOnEnabledEdge : assert (!$past(clk) && $past(enable));

      // Falls only with clk, so there is no runt pulse
      if (!gated_clk && $past(gated_clk)) GatedFallWithClock : assert (!clk);

      // Every enabled cycle gives a pulse
      if (clk && !$past(clk) && $past(enable)) GatedPulseWhenEnabled : assert (gated_clk);

      // Reachability, including an enable that changes inside a high phase
      GatedPulse : cover (gated_clk && !$past(gated_clk));
      EnableMovesWhileHigh : cover (clk && $past(clk) && gated_clk && enable != $past(enable));
    end
  end

endmodule
