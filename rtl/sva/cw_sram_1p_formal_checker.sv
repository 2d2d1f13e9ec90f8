// Read data check for cw_sram_1p, the simulation side of its proof
module cw_sram_1p_formal_checker #(
    parameter int unsigned WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             chip_select,
    input logic [WIDTH-1:0] read_data
);

  logic armed;
  logic checks_on;

  cw_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  assign checks_on = rst_n & armed;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!checks_on);

  // Read data holds through idle cycles
  ReadDataHolds :
  assert property (!chip_select |=> $stable(read_data));

endmodule

bind cw_sram_1p cw_sram_1p_formal_checker #(
    .WIDTH(WIDTH)
) u_cw_sram_1p_formal_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .chip_select(chip_select),
    .read_data  (read_data)
);
