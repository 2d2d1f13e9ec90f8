// Checker for cw_sram_1p
module cw_sram_1p_checker #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned ADDRESS_WIDTH = 8
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     chip_select,
    input logic                     write_enable,
    input logic [ADDRESS_WIDTH-1:0] address,
    input logic                     array_clk
);

  logic armed;
  logic checks_on;

  cw_checker_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  assign checks_on = rst_n & armed;

  // Gated clock edge count. It has no reset because an access issued before a reset completes in it, and
  // the edge checks below stay on through the reset. Only differences of the count are compared.
  logic [1:0] array_clk_count_q;

  always_ff @(posedge array_clk) begin
    array_clk_count_q <= array_clk_count_q + 2'd1;
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!checks_on);

  // Access requests
  AccessKnown :
  assert property (chip_select |-> !$isunknown({write_enable, address}));

  AddressInRange :
  assert property (chip_select |-> {1'b0, address} < (ADDRESS_WIDTH + 1)'(DEPTH));

  // One gated edge per access cycle and none in idle cycles, in reset too
  ArrayClockOnAccess :
  assert property (disable iff (!armed) chip_select |=> array_clk_count_q == $past(
      array_clk_count_q
  ) + 2'd1);

  ArrayClockIdle :
  assert property (disable iff (!armed) !chip_select |=> $stable(array_clk_count_q));

endmodule

bind cw_sram_1p cw_sram_1p_checker #(
    .DEPTH        (DEPTH),
    .ADDRESS_WIDTH(ADDRESS_WIDTH)
) u_cw_sram_1p_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .chip_select (chip_select),
    .write_enable(write_enable),
    .address     (address),
    .array_clk   (array_clk)
);
