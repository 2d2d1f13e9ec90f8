// Open clock gate for single-clock proofs
//
// Every flop behind a cw_clock_gate in the survivor, bit output and output buffer also tests its own
// enable, so passing the clock straight through changes no cycle of theirs. The gates themselves are
// proved in cw_sram_1p.sby and cw_out_buffer.sby.
module cw_clock_gate (
    input  logic clk_i,
    input  logic enable_i,
    input  logic test_enable_i,
    output logic clk_o
);

  logic unused_enable;

  assign unused_enable = enable_i ^ test_enable_i;
  assign clk_o = clk_i;

endmodule
