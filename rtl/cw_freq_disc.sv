// Frequency discriminator of SOQPSK acquisition. We sum the last interpolants into a prefilter, take the angle
// of that sum with a vectoring CORDIC, and turn it against the angle of the same interpolant phase one symbol
// earlier. Four times that turn, wrapped to 16 bits, is summed over the four interpolants of a symbol and
// scaled by the FREQ_DISC gain, and the step waits in a small table indexed by symbol count until the loops
// ask for it. Nothing here loads outside a SOQPSK epoch with freq_disc_enable set.
module cw_freq_disc
  import cw_pkg::*;
#(
    parameter int unsigned PREFILTER_LENGTH   = 4,
    parameter int unsigned SYMBOL_QUEUE_DEPTH = 4,
    parameter int unsigned STEP_TABLE_DEPTH   = 16
) (
    input logic clk,
    input logic rst_n,

    // Only the mode and the discriminator fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cw_chan_cfg_t ctrl_chan_pending_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic            interp_mf_valid,
    input cw_interpolant_t interp_mf_interpolant,

    input  logic                              loops_disc_request,
    input  logic        [CW_SYMBOL_WIDTH-1:0] loops_disc_count,
    output logic signed [   CW_NCO_WIDTH-1:0] disc_loops_step
);

  localparam int unsigned PHASES = 4;
  localparam int unsigned PREFILTER_GROWTH = $clog2(PREFILTER_LENGTH);
  localparam int unsigned PREFILTER_WIDTH = CW_SAMPLE_WIDTH + PREFILTER_GROWTH;
  localparam int unsigned CORDIC_WORK_WIDTH = PREFILTER_WIDTH + 3;
  localparam int unsigned CORDIC_ITERATIONS = 14;
  localparam int unsigned ANGLE_WIDTH = 16;
  localparam int unsigned TURN_WIDTH = 16;
  localparam int unsigned ERROR_WIDTH = TURN_WIDTH + $clog2(PHASES);
  localparam int unsigned PRODUCT_WIDTH = ERROR_WIDTH + CW_GAIN_MANT_WIDTH + 1;
  localparam int unsigned SCALED_WIDTH = PRODUCT_WIDTH + 16;
  localparam int unsigned QUEUE_POINTER_WIDTH = $clog2(SYMBOL_QUEUE_DEPTH);
  localparam int unsigned TABLE_INDEX_WIDTH = $clog2(STEP_TABLE_DEPTH);

  localparam logic signed [CW_NCO_WIDTH-1:0] STEP_MAX = {1'b0, {(CW_NCO_WIDTH - 1) {1'b1}}};
  localparam logic signed [CW_NCO_WIDTH-1:0] STEP_MIN = {1'b1, {(CW_NCO_WIDTH - 1) {1'b0}}};

  // Arctangents of 2^-i in 2^-16 turn, rounded
  localparam logic [CORDIC_ITERATIONS-1:0][ANGLE_WIDTH-1:0] ARCTANGENT = {
    16'd1,
    16'd3,
    16'd5,
    16'd10,
    16'd20,
    16'd41,
    16'd81,
    16'd163,
    16'd326,
    16'd652,
    16'd1297,
    16'd2555,
    16'd4836,
    16'd8192
  };

  typedef struct packed {
    logic                           run;
    logic [CW_GAIN_MANT_WIDTH-1:0]  mant;
    logic [CW_GAIN_SHIFT_WIDTH-1:0] shift;
  } disc_cfg_t;

  typedef struct packed {
    logic [CW_SYMBOL_WIDTH-1:0]     count;
    logic [CW_GAIN_MANT_WIDTH-1:0]  mant;
    logic [CW_GAIN_SHIFT_WIDTH-1:0] shift;
  } symbol_entry_t;

  if (SYMBOL_QUEUE_DEPTH != (1 << QUEUE_POINTER_WIDTH) || STEP_TABLE_DEPTH != (1 << TABLE_INDEX_WIDTH))
  begin : g_bad_depth
    $error("the symbol queue and the step table need a power-of-two depth");
  end

  function automatic logic signed [CW_NCO_WIDTH-1:0] saturate_step(
      logic signed [SCALED_WIDTH-1:0] value);
    if (value > SCALED_WIDTH'(STEP_MAX)) begin
      return STEP_MAX;
    end else if (value < SCALED_WIDTH'(STEP_MIN)) begin
      return STEP_MIN;
    end
    return CW_NCO_WIDTH'(value);
  endfunction

  // Epoch and gate
  logic                                                     configured_q;
  logic                                                     epoch_q;
  disc_cfg_t                                                active_cfg_q;
  disc_cfg_t                                                pending_disc_cfg;
  logic                                                     symbol_start;
  logic                                                     epoch_switch;
  logic                                                     run;
  logic                                                     take;

  // Prefilter
  cw_sample_t    [   PREFILTER_LENGTH-2:0]                  history_q;
  logic signed   [    PREFILTER_WIDTH-1:0]                  prefilter_i;
  logic signed   [    PREFILTER_WIDTH-1:0]                  prefilter_q;
  logic signed   [    PREFILTER_WIDTH-1:0]                  prefilter_i_p1;
  logic signed   [    PREFILTER_WIDTH-1:0]                  prefilter_q_p1;
  logic          [                    1:0]                  phase_p1;
  logic                                                     valid_p1;

  // CORDIC
  logic                                                     cordic_valid;
  logic          [        ANGLE_WIDTH-1:0]                  cordic_angle;
  logic          [                    1:0]                  cordic_phase;

  // Turn and symbol sum
  logic          [             PHASES-1:0][ANGLE_WIDTH-1:0] angle_history_q;
  logic signed   [         TURN_WIDTH-1:0]                  angle_difference;
  logic signed   [         TURN_WIDTH-1:0]                  turn_t1;
  logic          [                    1:0]                  phase_t1;
  logic                                                     valid_t1;
  logic signed   [        ERROR_WIDTH-1:0]                  error_sum;
  logic signed   [        ERROR_WIDTH-1:0]                  error_q;
  logic                                                     symbol_done;

  // Symbol queue
  symbol_entry_t                                            queue_q          [SYMBOL_QUEUE_DEPTH];
  logic          [QUEUE_POINTER_WIDTH-1:0]                  queue_write_q;
  logic          [QUEUE_POINTER_WIDTH-1:0]                  queue_read_q;
  symbol_entry_t                                            queue_head;

  // Gain
  logic          [ CW_GAIN_MANT_WIDTH-1:0]                  mant_e1;
  logic          [CW_GAIN_SHIFT_WIDTH-1:0]                  shift_e1;
  logic          [    CW_SYMBOL_WIDTH-1:0]                  count_e1;
  logic                                                     valid_e1;
  logic signed   [      PRODUCT_WIDTH-1:0]                  product_g1;
  logic          [CW_GAIN_SHIFT_WIDTH-1:0]                  shift_g1;
  logic          [    CW_SYMBOL_WIDTH-1:0]                  count_g1;
  logic                                                     valid_g1;
  logic signed   [       SCALED_WIDTH-1:0]                  scaled;
  logic signed   [       CW_NCO_WIDTH-1:0]                  step_table_q     [  STEP_TABLE_DEPTH];

  // Configuration of the epoch, taken with the first interpolant of its first symbol
  assign pending_disc_cfg = '{
          run:
          (
          (
          ctrl_chan_pending_cfg.mode == CW_MODE_SOQPSK_MIL
          ) || (
          ctrl_chan_pending_cfg.mode == CW_MODE_SOQPSK_TG
          )
          ) &&
          ctrl_chan_pending_cfg.freq_disc_enable,
          mant: ctrl_chan_pending_cfg.freq_disc_mant,
          shift: ctrl_chan_pending_cfg.freq_disc_shift
      };

  assign symbol_start = interp_mf_valid && (interp_mf_interpolant.phase == 2'd0);
  assign epoch_switch = symbol_start &&
      (!configured_q || (interp_mf_interpolant.tag.epoch != epoch_q));
  assign run = epoch_switch ? pending_disc_cfg.run : active_cfg_q.run;
  assign take = interp_mf_valid && run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      configured_q <= 1'b0;
      epoch_q      <= 1'b0;
      active_cfg_q <= '0;
    end else if (epoch_switch) begin
      configured_q <= 1'b1;
      epoch_q      <= interp_mf_interpolant.tag.epoch;
      active_cfg_q <= pending_disc_cfg;
    end
  end

  // Prefilter over the interpolant and the ones before it
  always_comb begin
    prefilter_i = PREFILTER_WIDTH'(interp_mf_interpolant.sample.i);
    prefilter_q = PREFILTER_WIDTH'(interp_mf_interpolant.sample.q);
    for (int tap = 0; tap < PREFILTER_LENGTH - 1; tap++) begin
      prefilter_i = prefilter_i + PREFILTER_WIDTH'(history_q[tap].i);
      prefilter_q = prefilter_q + PREFILTER_WIDTH'(history_q[tap].q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
    end else if (take) begin
      history_q <= {history_q[PREFILTER_LENGTH-3:0], interp_mf_interpolant.sample};
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      prefilter_i_p1 <= prefilter_i;
      prefilter_q_p1 <= prefilter_q;
      phase_p1       <= interp_mf_interpolant.phase;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
    end else begin
      valid_p1 <= take;
    end
  end

  // Angle
  cw_cordic_vectoring #(
      .INPUT_WIDTH(PREFILTER_WIDTH),
      .WORK_WIDTH (CORDIC_WORK_WIDTH),
      .ANGLE_WIDTH(ANGLE_WIDTH),
      .ITERATIONS (CORDIC_ITERATIONS),
      .TAG_WIDTH  (2),
      .ARCTANGENT (ARCTANGENT)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_p1),
      .in_x     (prefilter_i_p1),
      .in_y     (prefilter_q_p1),
      .in_tag   (phase_p1),
      .out_valid(cordic_valid),
      .out_angle(cordic_angle),
      .out_tag  (cordic_phase)
  );

  // Turn against the same phase one symbol earlier, times four and wrapped
  assign angle_difference = TURN_WIDTH'(cordic_angle - angle_history_q[cordic_phase]) <<< 2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      angle_history_q <= '0;
    end else if (cordic_valid) begin
      angle_history_q[cordic_phase] <= cordic_angle;
    end
  end

  always_ff @(posedge clk) begin
    if (cordic_valid) begin
      turn_t1  <= angle_difference;
      phase_t1 <= cordic_phase;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_t1 <= 1'b0;
    end else begin
      valid_t1 <= cordic_valid;
    end
  end

  // Sum over the symbol
  assign error_sum   = ((phase_t1 == 2'd0) ? '0 : error_q) + ERROR_WIDTH'(turn_t1);
  assign symbol_done = valid_t1 && (phase_t1 == 2'(PHASES - 1));

  always_ff @(posedge clk) begin
    if (valid_t1) begin
      error_q <= error_sum;
    end
  end

  // Symbol queue, count and gain of every symbol in flight
  always_ff @(posedge clk) begin
    if (take && symbol_start) begin
      queue_q[queue_write_q] <= '{
          count: interp_mf_interpolant.tag.count,
          mant: epoch_switch ? pending_disc_cfg.mant : active_cfg_q.mant,
          shift: epoch_switch ? pending_disc_cfg.shift : active_cfg_q.shift
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
    end else begin
      if (take && symbol_start) begin
        queue_write_q <= queue_write_q + 1'b1;
      end
      if (symbol_done) begin
        queue_read_q <= queue_read_q + 1'b1;
      end
    end
  end

  assign queue_head = queue_q[queue_read_q];

  // Gain, g(e, mant, shift)
  always_ff @(posedge clk) begin
    if (symbol_done) begin
      mant_e1  <= queue_head.mant;
      shift_e1 <= queue_head.shift;
      count_e1 <= queue_head.count;
    end
    if (valid_e1) begin
      product_g1 <= error_q * $signed({1'b0, mant_e1});
      shift_g1   <= shift_e1;
      count_g1   <= count_e1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_e1 <= 1'b0;
      valid_g1 <= 1'b0;
    end else begin
      valid_e1 <= symbol_done;
      valid_g1 <= valid_e1;
    end
  end

  assign scaled = (SCALED_WIDTH'(product_g1) <<< 16) >>> shift_g1;

  // Steps wait here for the loops, which read the entry of their own symbol
  always_ff @(posedge clk) begin
    if (valid_g1) begin
      step_table_q[count_g1[TABLE_INDEX_WIDTH-1:0]] <= saturate_step(scaled);
    end
  end

  always_ff @(posedge clk) begin
    if (loops_disc_request) begin
      disc_loops_step <= step_table_q[loops_disc_count[TABLE_INDEX_WIDTH-1:0]];
    end
  end

  // Only the low bits of the count index the table
  logic unused_count;
  assign unused_count = ^{count_g1[CW_SYMBOL_WIDTH-1:TABLE_INDEX_WIDTH],
                          loops_disc_count[CW_SYMBOL_WIDTH-1:TABLE_INDEX_WIDTH]};

endmodule
