// Toggles clk at every solver step, for proofs run with multiclock on
module cw_formal_clock (
    input wire clk
);

  reg started = 1'b0;

  always @($global_clock) begin
    started <= 1'b1;
    if (started) assume (clk != $past(clk));
  end

endmodule
