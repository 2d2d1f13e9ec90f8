// Shapes and constants shared by the modules of the branch-metric unit
package cw_branch_metric_pkg;

  import cw_pkg::*;

  // Hypothesis table of one symbol, indexed by the lookup hypothesis
  localparam int unsigned CW_BM_ENTRIES = 16;
  localparam int unsigned CW_BM_ENTRY_WIDTH = $clog2(CW_BM_ENTRIES);
  localparam int unsigned CW_BM_BIAS_WIDTH = 16;

  // General multipliers
  localparam int unsigned CW_BM_MULTIPLIERS = 4;
  localparam int unsigned CW_BM_A_WIDTH = 18;
  localparam int unsigned CW_BM_B_WIDTH = 17;
  localparam int unsigned CW_BM_PRODUCT_WIDTH = CW_BM_A_WIDTH + CW_BM_B_WIDTH;
  localparam int unsigned CW_BM_SUM_WIDTH = CW_BM_PRODUCT_WIDTH + 2;
  localparam int unsigned CW_BM_SHIFT_WIDTH = 5;
  localparam int unsigned CW_BM_STEP_WIDTH = 5;

  // Rotations
  localparam int unsigned CW_BM_TILT_WIDTH = 5;
  localparam int unsigned CW_BM_TRIG_WIDTH = 16;
  localparam int unsigned CW_BM_ROTATION_SHIFT = 14;
  localparam int unsigned CW_BM_ROTATED_WIDTH = 17;

  typedef struct packed {
    logic signed [CW_HYP_WIDTH-1:0] q;
    logic signed [CW_HYP_WIDTH-1:0] i;
  } cw_bm_entry_t;

  typedef struct packed {
    logic signed [CW_BM_ROTATED_WIDTH-1:0] q;
    logic signed [CW_BM_ROTATED_WIDTH-1:0] i;
  } cw_bm_rotated_t;

  typedef struct packed {
    logic signed [CW_BM_TRIG_WIDTH-1:0] sin;
    logic signed [CW_BM_TRIG_WIDTH-1:0] cos;
  } cw_bm_trig_t;

  // Table writes from the preparation, one enable per entry and per bias
  typedef struct packed {
    logic [CW_BM_ENTRIES-1:0]                       entry_write;
    cw_bm_entry_t [CW_BM_ENTRIES-1:0]               entry;
    logic [CW_BM_ENTRIES-1:0]                       bias_write;
    logic [CW_BM_ENTRIES-1:0][CW_BM_BIAS_WIDTH-1:0] bias;
    logic [CW_BM_ENTRIES-1:0]                       psp_bias_write;
    logic [CW_BM_ENTRIES-1:0][CW_BM_BIAS_WIDTH-1:0] psp_bias;
  } cw_bm_table_write_t;

  // Fine-phase gear of a record, which travels with the carrier phase three symbols ahead of it
  typedef struct packed {
    logic                         psp_on;
    logic [CW_PSP_RATE_WIDTH-1:0] psp_rate;
  } cw_bm_gear_t;

  // One prepared symbol. The entries and biases are indexed by the lookup hypothesis (SOQPSK alpha -1,
  // 0, +1 in entries 0 to 2, PCM/FM e, ARTM 4 c + u), and early_late is the record the loop input of this
  // symbol reads (y_el(m - 5) in PCM/FM). PCM/FM adds turn, which is R[31:16] of the record, to every
  // phase of its lanes and loop inputs, and turn is 0 in every other mode. fine is set on an ARTM record
  // of an epoch with artm_acq_enable, whose rotations read the NCO table, and only such a record keeps
  // the fine-phase gear it came with. psp_bias is the ARTM tail term Ibias_p[u', u] of the record's own
  // parity, indexed 4 u' + u, which the pass of the next symbol takes off its phase errors.
  typedef struct packed {
    cw_symbol_tag_t                                 tag;
    cw_mode_e                                       mode;
    logic                                           fine;
    cw_bm_gear_t                                    gear;
    logic [CW_BM_TILT_WIDTH-1:0]                    tilt;
    logic [CW_PHASE_WIDTH-1:0]                      phase_step;
    logic [CW_PHASE_WIDTH-1:0]                      turn;
    cw_cplx16_t                                     early_late;
    cw_bm_entry_t [CW_BM_ENTRIES-1:0]               entry;
    logic [CW_BM_ENTRIES-1:0][CW_BM_BIAS_WIDTH-1:0] bias;
    logic [CW_BM_ENTRIES-1:0][CW_BM_BIAS_WIDTH-1:0] psp_bias;
  } cw_bm_slot_t;

  // Record of the symbol before, which the ARTM phase errors and loop inputs of a pass read
  typedef struct packed {
    cw_bm_entry_t [CW_BM_ENTRIES-1:0]               entry;
    logic [CW_BM_ENTRIES-1:0][CW_BM_BIAS_WIDTH-1:0] psp_bias;
  } cw_bm_previous_t;

  // A job is four products a[j] * b[j] summed in pairs as p0 + p1, p2 - p3, p0 - p1 and p2 + p3, each
  // with the rounding constant of the shift added
  typedef enum logic [2:0] {
    CW_BM_OWNER_SOQPSK,
    CW_BM_OWNER_PCMFM,
    CW_BM_OWNER_ARTM,
    CW_BM_OWNER_DECISION,
    CW_BM_OWNER_TURN
  } cw_bm_owner_e;

  typedef struct packed {
    cw_bm_owner_e                                           owner;
    logic [CW_BM_STEP_WIDTH-1:0]                            step;
    logic [CW_BM_SHIFT_WIDTH-1:0]                           shift;
    logic signed [CW_BM_MULTIPLIERS-1:0][CW_BM_A_WIDTH-1:0] a;
    logic signed [CW_BM_MULTIPLIERS-1:0][CW_BM_B_WIDTH-1:0] b;
  } cw_bm_job_t;

  typedef struct packed {
    cw_bm_owner_e                                             owner;
    logic [CW_BM_STEP_WIDTH-1:0]                              step;
    logic signed [CW_BM_MULTIPLIERS-1:0][CW_BM_SUM_WIDTH-1:0] total;
  } cw_bm_result_t;

  // cr[a] and sr[a] of the ARTM rotations, pi/16 per step
  localparam logic [8:0][CW_BM_TRIG_WIDTH-1:0] CW_BM_QUARTER_COS = {
    16'd0, 16'd3196, 16'd6270, 16'd9102, 16'd11585, 16'd13623, 16'd15137, 16'd16069, 16'd16384
  };

  function automatic cw_bm_trig_t cw_bm_rotation(logic [CW_BM_TILT_WIDTH-1:0] index);
    logic signed [CW_BM_TRIG_WIDTH-1:0] rising;
    logic signed [CW_BM_TRIG_WIDTH-1:0] falling;
    rising  = $signed(CW_BM_QUARTER_COS[4'd8-{1'b0, index[2:0]}]);
    falling = $signed(CW_BM_QUARTER_COS[index[2:0]]);
    case (index[4:3])
      2'd0: return '{sin: rising, cos: falling};
      2'd1: return '{sin: falling, cos: -rising};
      2'd2: return '{sin: -rising, cos: -falling};
      default: return '{sin: -falling, cos: rising};
    endcase
  endfunction

  // ARTM weights W2_p[c, u] in Q3.12 and energies dE_p[c, u] in Q4.12 for c = 0, 1, as {p, c, u}, from
  // the numerics tables. Rows c = 2, 3 follow from the symmetry of both tables.
  function automatic cw_cplx16_t cw_bm_artm_weight(logic [3:0] index);
    case (index)
      4'b0_000: return '{q: 16'sd9336, i: 16'sd23466};
      4'b0_001: return '{q: 16'sd12217, i: 16'sd6807};
      4'b0_010: return '{q: 16'sd9318, i: -16'sd10329};
      4'b0_011: return '{q: 16'sd920, i: -16'sd25460};
      4'b0_100: return '{q: -16'sd961, i: 16'sd9545};
      4'b0_101: return '{q: 16'sd2879, i: 16'sd4213};
      4'b0_110: return '{q: 16'sd4809, i: -16'sd1938};
      4'b0_111: return '{q: 16'sd4728, i: -16'sd8061};
      4'b1_000: return '{q: -16'sd9336, i: 16'sd23466};
      4'b1_001: return '{q: 16'sd961, i: 16'sd9545};
      4'b1_010: return '{q: 16'sd4728, i: -16'sd8061};
      4'b1_011: return '{q: 16'sd920, i: -16'sd25460};
      4'b1_100: return '{q: -16'sd12217, i: 16'sd6807};
      4'b1_101: return '{q: -16'sd2879, i: 16'sd4213};
      4'b1_110: return '{q: 16'sd4809, i: -16'sd1938};
      default:  return '{q: 16'sd9318, i: -16'sd10329};
    endcase
  endfunction

  function automatic logic [CW_BM_BIAS_WIDTH-1:0] cw_bm_artm_energy(logic [3:0] index);
    case (index)
      4'b0_000: return 16'd19446;
      4'b0_001: return 16'd20427;
      4'b0_010: return 16'd19577;
      4'b0_011: return 16'd19699;
      4'b0_100: return 16'd20678;
      4'b0_101: return 16'd20355;
      4'b0_110: return 16'd19566;
      4'b0_111: return 16'd19266;
      4'b1_000: return 16'd13789;
      4'b1_001: return 16'd14929;
      4'b1_010: return 16'd13521;
      4'b1_011: return 16'd14023;
      4'b1_100: return 16'd14778;
      4'b1_101: return 16'd14627;
      4'b1_110: return 16'd13841;
      default:  return 16'd13924;
    endcase
  endfunction

  // ARTM tail constants dI_p[u', u] in signed Q4.12 for u' = 0, 1, as {p, u'[0], u}, generated by
  // cwmodel.fixed_artm.measure_psp_bias. Rows u' = 2, 3 follow from dI_p[3 - u', 3 - u] = -dI_p[u', u].
  function automatic logic signed [CW_BM_BIAS_WIDTH-1:0] cw_bm_artm_psp_bias(logic [3:0] index);
    case (index)
      4'b0_000: return -16'sd5294;
      4'b0_001: return 16'sd5486;
      4'b0_010: return 16'sd21613;
      4'b0_011: return 16'sd32006;
      4'b0_100: return -16'sd12583;
      4'b0_101: return -16'sd2366;
      4'b0_110: return 16'sd13141;
      4'b0_111: return 16'sd22888;
      4'b1_000: return 16'sd4087;
      4'b1_001: return 16'sd12876;
      4'b1_010: return 16'sd23898;
      4'b1_011: return 16'sd32410;
      4'b1_100: return -16'sd5003;
      4'b1_101: return 16'sd3068;
      4'b1_110: return 16'sd13222;
      default:  return 16'sd20757;
    endcase
  endfunction

endpackage
