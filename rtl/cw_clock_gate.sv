// Clock gate, behavioural latch or the ASAP7 integrated cell
module cw_clock_gate (
    input  logic clk_i,
    input  logic enable_i,
    input  logic test_enable_i,
    output logic clk_o
);

`ifdef CW_ASAP7

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (enable_i),
      .SE  (test_enable_i),
      .GCLK(clk_o)
  );

`else

  logic enable_latch;

  // Open only while the clock is low
  always_latch begin
    if (!clk_i) begin
      enable_latch = enable_i | test_enable_i;
    end
  end

  assign clk_o = clk_i & enable_latch;

`endif

endmodule
