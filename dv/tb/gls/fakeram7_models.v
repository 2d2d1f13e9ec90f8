// Simulation models of the two ASAP7 RAM macros behind cw_sram_1p, for the gate-level netlist

module cw_fakeram7_model #(
    parameter WORDS = 256,
    parameter ADDRESS_BITS = 8,
    parameter BITS = 32
) (
    output reg  [        BITS-1:0] rd_out,
    input       [ADDRESS_BITS-1:0] addr_in,
    input                          we_in,
    input       [        BITS-1:0] wd_in,
    input                          clk,
    input                          ce_in
);
  reg [BITS-1:0] memory[0:WORDS-1];

  // A write leaves rd_out unknown, as the wrapper promises nothing there
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        memory[addr_in] <= wd_in;
        rd_out <= {BITS{1'bx}};
      end else begin
        rd_out <= memory[addr_in];
      end
    end
  end
endmodule

module fakeram7_256x32 (
    output [31:0] rd_out,
    input  [ 7:0] addr_in,
    input         we_in,
    input  [31:0] wd_in,
    input         clk,
    input         ce_in
);
  cw_fakeram7_model #(
      .WORDS(256),
      .ADDRESS_BITS(8),
      .BITS(32)
  ) u_model (
      .rd_out(rd_out),
      .addr_in(addr_in),
      .we_in(we_in),
      .wd_in(wd_in),
      .clk(clk),
      .ce_in(ce_in)
  );
endmodule

module fakeram7_64x256 (
    output [255:0] rd_out,
    input  [  5:0] addr_in,
    input          we_in,
    input  [255:0] wd_in,
    input          clk,
    input          ce_in
);
  cw_fakeram7_model #(
      .WORDS(64),
      .ADDRESS_BITS(6),
      .BITS(256)
  ) u_model (
      .rd_out(rd_out),
      .addr_in(addr_in),
      .we_in(we_in),
      .wd_in(wd_in),
      .clk(clk),
      .ce_in(ce_in)
  );
endmodule
