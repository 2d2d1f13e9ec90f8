// Single-port RAM wrapper. The array and its read register sit behind their own clock gate,
// which opens only in cycles with an access, so an idle RAM does not toggle. Read data appears
// in the cycle after a read access and holds until the next access. The ASAP7 build maps the
// two sizes the design uses to fakeram macros and stops at elaboration on any other size. The caller
// keeps chip_select low in reset.
module cw_sram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDRESS_WIDTH = $clog2(DEPTH)
) (
    input  logic                     clk,
    // Reset of the bound checkers only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                     rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     chip_select,
    input  logic                     write_enable,
    input  logic [ADDRESS_WIDTH-1:0] address,
    input  logic [        WIDTH-1:0] write_data,
    output logic [        WIDTH-1:0] read_data
);

  logic array_access;
  logic array_clk;

  if (DEPTH < 2) begin : g_bad_depth
    $error("cw_sram_1p needs a depth of at least 2, not %0d", DEPTH);
  end

  // Every macro pin comes straight from the caller's flops. cw_coef_ram clears them synchronously, so a
  // reset gate here would only cut its writes. cw_survivor clears them asynchronously, which is harmless
  // because it restarts at word 0 after a core reset and reads only words written since.
  assign array_access = chip_select;

  cw_clock_gate u_clock_gate (
      .clk_i        (clk),
      .enable_i     (array_access),
      .test_enable_i(1'b0),
      .clk_o        (array_clk)
  );

`ifdef CW_ASAP7

  // The macros also drive rd_out on a write, so read data is only defined after a read
  if (DEPTH == 256 && WIDTH == 32) begin : g_macro_256x32
    fakeram7_256x32 u_macro (
        .clk    (array_clk),
        .ce_in  (array_access),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (DEPTH == 64 && WIDTH == 256) begin : g_macro_64x256
    fakeram7_64x256 u_macro (
        .clk    (array_clk),
        .ce_in  (array_access),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else begin : g_no_macro
    $error("cw_sram_1p has no ASAP7 macro for %0d x %0d", DEPTH, WIDTH);
  end

`else

  logic [WIDTH-1:0] array_q[DEPTH];

  always_ff @(posedge array_clk) begin
    if (array_access) begin
      if (write_enable) begin
        array_q[address] <= write_data;
      end else begin
        read_data <= array_q[address];
      end
    end
  end

`endif

endmodule
