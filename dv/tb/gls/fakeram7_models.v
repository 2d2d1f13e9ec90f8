// Simulation models of the two ASAP7 RAM macros behind cw_sram_1p, for the gate-level netlist

module fakeram7_256x32 (
    output reg  [31:0] rd_out,
    input       [ 7:0] addr_in,
    input              we_in,
    input       [31:0] wd_in,
    input              clk,
    input              ce_in
);
  reg [31:0] mem[0:255];

  // A write leaves rd_out unknown, as the wrapper promises nothing there
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out <= 32'bx;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end
endmodule

module fakeram7_64x256 (
    output reg  [255:0] rd_out,
    input       [  5:0] addr_in,
    input               we_in,
    input       [255:0] wd_in,
    input               clk,
    input               ce_in
);
  reg [255:0] mem[0:63];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out <= 256'bx;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end
endmodule
