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

  // Flops start random in simulation, and a reset synchronizer that powers up low holds its output low
  // for up to two edges without resetting gated flops. So the checks arm only on a reset that reaches
  // every flop: rst_n seen high and then low, or low at three edges in a row. The flags rely on their
  // declared start values and have no reset of their own.
  logic checks_on;
  /* verilator lint_off PROCASSINIT */
  logic reset_was_high = 1'b0;
  logic [1:0] reset_low_edges = 2'd0;
  logic armed = 1'b0;

  always @(posedge clk) begin
    reset_was_high <= rst_n;
    if (rst_n) begin
      reset_low_edges <= 2'd0;
    end else if (reset_low_edges != 2'd3) begin
      reset_low_edges <= reset_low_edges + 2'd1;
    end
    if (!rst_n && (reset_was_high || reset_low_edges == 2'd2)) begin
      armed <= 1'b1;
    end
  end
  /* verilator lint_on PROCASSINIT */

  assign checks_on = rst_n & armed;

  // Gated clock edge count
  logic [1:0] array_clk_count_q;

  always_ff @(posedge array_clk or negedge rst_n) begin
    if (!rst_n) begin
      array_clk_count_q <= '0;
    end else begin
      array_clk_count_q <= array_clk_count_q + 2'd1;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!checks_on);

  // Access requests
  AccessKnown :
  assert property (chip_select |-> !$isunknown({write_enable, address}));

  AddressInRange :
  assert property (chip_select |-> {1'b0, address} < (ADDRESS_WIDTH + 1)'(DEPTH));

  // One gated edge per access cycle and none in idle cycles
  ArrayClockOnAccess :
  assert property (chip_select |=> array_clk_count_q == $past(array_clk_count_q) + 2'd1);

  ArrayClockIdle :
  assert property (!chip_select |=> $stable(array_clk_count_q));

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
