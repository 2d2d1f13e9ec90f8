// Cosine and sine of a 16-bit feedback phase from the NCO quarter-wave table, folded by quadrant
module cw_branch_metric_sine
  import cw_pkg::*;
  import cw_branch_metric_pkg::*;
(
    // The table resolves 2^-10 turn, so the low phase bits are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [CW_PHASE_WIDTH-1:0] sine_phase,
    /* verilator lint_on UNUSEDSIGNAL */
    output cw_bm_trig_t                      sine_trig
);

  localparam int unsigned TABLE_ADDRESS_WIDTH = 8;
  localparam int unsigned TABLE_WIDTH = 14;

  logic [TABLE_ADDRESS_WIDTH-1:0] address;
  logic [        TABLE_WIDTH-1:0] rising;
  logic [        TABLE_WIDTH-1:0] falling;

  assign address = sine_phase[CW_PHASE_WIDTH-3-:TABLE_ADDRESS_WIDTH];

  cw_sine_table u_sine_rising (
      .sine_address(address),
      .sine_value  (rising)
  );

  cw_sine_table u_sine_falling (
      .sine_address(~address),
      .sine_value  (falling)
  );

  always_comb begin
    unique case (sine_phase[CW_PHASE_WIDTH-1-:2])
      2'd0: begin
        sine_trig.cos = CW_BM_TRIG_WIDTH'(falling);
        sine_trig.sin = CW_BM_TRIG_WIDTH'(rising);
      end
      2'd1: begin
        sine_trig.cos = -CW_BM_TRIG_WIDTH'(rising);
        sine_trig.sin = CW_BM_TRIG_WIDTH'(falling);
      end
      2'd2: begin
        sine_trig.cos = -CW_BM_TRIG_WIDTH'(falling);
        sine_trig.sin = -CW_BM_TRIG_WIDTH'(rising);
      end
      default: begin
        sine_trig.cos = CW_BM_TRIG_WIDTH'(rising);
        sine_trig.sin = -CW_BM_TRIG_WIDTH'(falling);
      end
    endcase
  end

endmodule
