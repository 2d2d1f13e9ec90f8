// Rules of the numerics that more than one checker reads
package cw_checker_pkg;
  import cw_pkg::*;

  // Taps that a pulse of a set gives (numerics, "Matched-filter bank"). ARTM pulses keep at most 16 taps, and
  // a pulse that the mode does not use has none.
  function automatic int unsigned pulse_taps(cw_mode_e mode, logic [CW_TAP_COUNT_WIDTH-1:0] count,
                                             int unsigned pulse);
    int unsigned taps;
    logic used;
    case (mode)
      CW_MODE_SOQPSK_MIL, CW_MODE_SOQPSK_TG: used = pulse != 2;
      CW_MODE_PCMFM: used = pulse == 0 || pulse == CW_NUM_PULSES;
      CW_MODE_ARTM: used = 1'b1;
      default: used = 1'b0;
    endcase
    taps = used ? 32'(count) : 0;
    if (mode == CW_MODE_ARTM && taps > CW_MAX_TAPS / 2) taps = CW_MAX_TAPS / 2;
    if (taps > CW_MAX_TAPS) taps = CW_MAX_TAPS;
    return taps;
  endfunction

endpackage
