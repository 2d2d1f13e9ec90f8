// Formal harness for cw_sram_1p, behavioural model
module cw_sram_1p_formal #(
    parameter  int unsigned DEPTH         = 4,
    parameter  int unsigned WIDTH         = 4,
    localparam int unsigned ADDRESS_WIDTH = $clog2(DEPTH)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     chip_select,
    input logic                     write_enable,
    input logic [ADDRESS_WIDTH-1:0] address,
    input logic [        WIDTH-1:0] write_data
);

  logic [WIDTH-1:0] read_data;

  cw_sram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .chip_select (chip_select),
      .write_enable(write_enable),
      .address     (address),
      .write_data  (write_data),
      .read_data   (read_data)
  );

  // The array clock against clk, with no constraint on when clk or any input changes
  cw_formal_gated_clock u_gated_clock (
      .clk      (clk),
      .enable   (chip_select),
      .gated_clk(u_dut.array_clk)
  );

  // Read data holds through idle cycles
  logic             started = 1'b0;
  logic [WIDTH-1:0] read_data_prev_q;
  logic             access_q;

  always_ff @(posedge clk) begin
    started          <= 1'b1;
    read_data_prev_q <= read_data;
    access_q         <= chip_select;
  end

  always_comb begin
    if (started && !access_q) begin
      ReadDataHolds : assert (read_data == read_data_prev_q);
    end
    NewReadData : cover (started && access_q && read_data != read_data_prev_q);
  end

endmodule
