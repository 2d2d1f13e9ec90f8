// RAM wrapper that keeps one word, for proofs that follow one stored word
//
// Only the word at tracked_address_q is stored, and a read of any other address returns free data. The
// address is a free value taken in reset and held, and the harness ties it to the write it follows. A
// register without reset that only keeps its value would not do, because synthesis treats it as
// undefined and the solver may then change it in every cycle. Timing is that of cw_sram_1p: read data appear in
// the cycle after a read and hold until the next read.
module cw_sram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDRESS_WIDTH = $clog2(DEPTH)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     chip_select,
    input  logic                     write_enable,
    input  logic [ADDRESS_WIDTH-1:0] address,
    input  logic [        WIDTH-1:0] write_data,
    output logic [        WIDTH-1:0] read_data
);

  logic [ADDRESS_WIDTH-1:0] tracked_address_q;
  logic [        WIDTH-1:0] tracked_word_q;
  logic [        WIDTH-1:0] free_data;
  logic [ADDRESS_WIDTH-1:0] free_address;
  logic                     access;

  assign access = chip_select;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_address_q <= free_address;
    end
    if (access && write_enable && address == tracked_address_q) begin
      tracked_word_q <= write_data;
    end
    if (access && !write_enable) begin
      read_data <= address == tracked_address_q ? tracked_word_q : free_data;
    end
  end

endmodule
