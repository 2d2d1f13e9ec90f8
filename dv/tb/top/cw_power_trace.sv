// Activity dump of cw_demod, started by the power test
module cw_power_trace;
  logic trace_start;

  // The SAIF is written when the simulation ends, so the window runs from here to the end of the test
  always @(posedge trace_start) begin
    $dumpfile("activity.saif");
    $dumpvars(0, cw_demod);
  end
endmodule

bind cw_demod cw_power_trace u_power_trace ();
