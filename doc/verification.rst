Verification
============

The block is checked against one transaction-level reference model, written in Python from :doc:`numerics`
and :doc:`interface` without reading the RTL. The model has three parts: floating-point transmitters and a
channel (carrier phase and offset, timing offset, symbol-rate error, AWGN, down-converter and 12-bit ADC), a
floating-point detector per waveform from the reference documents, and a bit-exact fixed-point model of a whole
channel with the loops closed. The testbench is cocotb on Verilator with its own small AXI4-Stream and APB
drivers, and every run has the bound assertion checkers switched on.

Where the model and the RTL disagree, :doc:`numerics` decides which one is fixed.

Make targets
------------

.. list-table::
   :header-rows: 1
   :widths: 18 64 18

   * - target
     - what it runs
     - in CI
   * - ``make lint``
     - Verilator ``-Wall`` and slang on the simulation and synthesis builds
     - yes
   * - ``make elab``
     - Yosys reads the design and fails on latches, loops, undriven and multiply driven nets
     - yes
   * - ``make test``
     - every unit, top-level and model test, fixed seeds, assertions on
     - yes
   * - ``make formal``
     - SymbiYosys proofs in ``dv/formal``
     - yes
   * - ``make mutants``
     - the mutant table against the test named in each row
     - rows of the units listed in ``dv/mutants/units_ci.txt``
   * - ``make ber``
     - BER in the model, fixed point against floating point, for PCM/FM on the whole channel model
     - no
   * - ``make synth``, ``make pnr``
     - full-design synthesis, layout of one unit
     - no

Test plan
---------

Unit testbenches exist only for the hardest units: the interpolator, the MF bank, and the detector (branch
metrics, ACS and survivor memory together). The sample-rate front end, the output path and the loops have
small testbenches of their own because the meter, the drop accounting and the loop arithmetic are easiest to
reach there. Everything else is tested at the top level.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - test
     - what it checks
     - target measured
   * - ``dv/tb/wrappers/test_wrappers.py``
     - RAM wrapper against a Python dictionary for both macro sizes, reset synchronizer release
     - 
   * - ``dv/tb/front/test_front.py``
     - ingress, AGC and NCO chained against an independent implementation: DC removal, gain updates and clamps, subsampling, FLL pull-in, phase steps, meter spacing, in-flight bound, holds for late events and for room, index wrap
     - 
   * - ``dv/tb/interp/test_interp.py``
     - every interpolant, phase and tag at 4 samples per symbol +100 ppm (two underflows in one sample), 8 samples per symbol -100 ppm (a symbol longer than 8 samples), 5.3 samples per symbol, counter events, epochs, reset
     - two underflows in one sample, none in a symbol
   * - ``dv/tb/mf_bank/test_mf_bank.py``
     - every mode's pulse set, tap counts 0, 1 and 32, ARTM parity sets, cache reload at every epoch, APB against a cache load, a load frozen by a stopped clock, back-pressure, full-rate budget
     - APB wait bound (66 cycles at the RAM), cycles per record
   * - ``dv/tb/detector/test_detector.py``
     - branch metrics, ACS and traceback against an independent Viterbi, noise-free SOQPSK-MIL, depth epochs and flushes, reliabilities, loop inputs, back-pressure, 16-bit count wrap, survivor layouts for 2, 4 and 32 states
     - cycles per symbol
   * - ``dv/tb/loops/test_loops.py``
     - every loop event, sequencer transition, counter pulse, locked flag and Eb/N0 report against an independent implementation, resets in traffic
     - 
   * - ``dv/tb/output/test_output.py``
     - bit order, drops, discontinuity, counter clear during drops, saturation, channel reset with a stalled sink, no clock edges while idle
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[bit_identical_4000_symbols]``
     - SOQPSK-MIL on one channel, 4,000 symbols, loops closed, random input gaps and output stalls, every bit, reliability and flag against the model, counters and status against the model, other channels idle
     - bit identity
   * - ``dv/tb/top/test_top.py::test_cw_demod[lock_from_random_start]``
     - Eb/N0 12 dB, random phase and timing, 2 % carrier offset, 100 ppm, three seeds
     - lock within 3,000 symbols
   * - ``dv/tb/top/test_top.py::test_cw_demod[output_overflow]``
     - output stall past the FIFO depth, exact drop count, discontinuity on the first bit after each gap, counter clear during drops
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[block_reset_in_traffic]``
     - rst_n in mid-traffic, an APB access and an input transfer in the first cycles after it
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[channel_reset_and_off]``
     - soft reset and OFF in mid-traffic with the sink stalled, TREADY rising in the first cycle after
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[coefficient_access_by_power_state]``
     - coefficient write and read-back in OFF, HOLD and RUN, bits identical to the model across a flushing epoch
     - PREADY wait bound
   * - ``dv/tb/top/test_top.py::test_cw_demod[input_pause_and_burst]``
     - a long input pause, then back-to-back samples, bits identical to the model
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[phase_step_in_tracking]``
     - a 30 degree carrier phase step in tracking, settling identical to the model
     - settling time
   * - ``dv/tb/top/test_top.py::test_cw_demod[apply_without_flush]``
     - a non-flushing APPLY of a new tracking gain in mid-traffic, bits identical to the model
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[pcmfm_bit_identical_20_msym]``
     - PCM/FM at h = 0.7, 20 Msym/s with 4 samples per symbol and the short 24- and 20-tap windows, 4,000
       symbols, loops closed, random input gaps and output stalls, every bit, reliability and flag against the
       model, counters and status against the model
     - bit identity
   * - ``dv/tb/top/test_top.py::test_cw_demod[pcmfm_bit_identical_low_rate]``
     - the same at 8 samples per symbol with the full 32-tap windows
     - bit identity
   * - ``dv/tb/top/test_top.py::test_cw_demod[pcmfm_lock_from_random_start]``
     - PCM/FM at Eb/N0 12 dB, random phase and timing, four seeds at +2 % and +100 ppm, -2 % and -100 ppm,
       +2 % and -100 ppm, -2 % and +100 ppm, bits against the model
     - lock within 3,000 symbols
   * - ``dv/tb/top/test_top.py::test_cw_demod[pcmfm_index_0_55]`` and ``[pcmfm_index_0_9]``
     - PCM/FM at h = 0.55 and h = 0.9 with the tables software designs for that index, lock and bits against
       the model
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[pcmfm_throughput]``
     - PCM/FM at 20 Msym/s from a source that presents a sample every 6 cycles, no INPUT_STALL after lock
       (800 symbols), bits against the model
     - cycles per symbol
   * - ``dv/tb/top/test_header.py``
     - the C register header compiles and every macro has a value
     - 
   * - ``dv/model/tests/``
     - the model itself: transmitters, precoders, PAM reconstruction, float detectors, fixed-point models against the float ones
     - 
   * - ``dv/model/tests/test_fixed_channel_pcmfm.py``
     - the PCM/FM channel model: register fields for h = 0.55, 0.7 and 0.9 at both window lengths, every trellis
       step of the channel against ``cwmodel.fixed_pcmfm``, delay lines kept across a flush, table changes
       without a flush, a mode switch from SOQPSK, lock and bits at three indexes
     - 
   * - ``python -m cwmodel.lock_fixed`` (outside CI)
     - PCM/FM lock time of the bit-exact channel over random starts at Eb/N0 12 dB, 2 % carrier offset and
       100 ppm
     - lock within 3,000 symbols

Formal proofs (``make formal``) are complete k-induction proofs, not bounded runs: the output buffer at its
full 128 entries (order, nothing lost or duplicated, drop accounting, discontinuity, stream stability across a
channel reset), the status and counter rules of the register banks, the APB response rules, and the gated clock
of the RAM wrapper. Each proved property is also a concurrent assertion in a ``*_formal_checker.sv`` bound
checker, so simulation runs it too.

The mutant table ``dv/mutants/mutants.tsv`` holds 30 one-line faults over every channel unit and the control
unit, 15 in control logic and 15 in the datapath, drawn once by ``scripts/draw_mutants.sh``. Every row is
killed by the test it names. The table was drawn before any run and first committed after the first run, and
in that run five rows were pointed at a narrower existing test case, one row (m024, which did not build) left
the table and m031 was drawn in its place, and m025 followed its line when the file grew.

Cases still to be written
-------------------------

These cases from the requirements and the design review have no test yet: a mode change on a live channel, a
reacquisition that lands on the wrong ARTM parity, live traceback depth changes at the top level, HOLD requested during a cache load at
the top level, and a real-time source that discards samples while TREADY is low. The power comparison is not
yet run, because it needs an ARTM channel.

Cover points
------------

The test plan's cover points and the test that reaches each are listed below. The tests reach them by
construction, and only the front-end test counts its holds. Automatic counting and line and branch coverage
(``make coverage``) are not yet built.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - cover point
     - reached in
   * - two interpolants in one sample
     - ``test_interp.py`` (4 samples per symbol, +100 ppm)
   * - no symbol strobe in a nominal symbol window
     - ``test_interp.py`` (8 samples per symbol, -100 ppm)
   * - meter hold for a missing loop event, for stage room
     - ``test_front.py`` (counted)
   * - FIFO drop, counter clear meeting an increment
     - ``test_output.py``, ``test_top.py::test_cw_demod[output_overflow]``, ``cw_out_buffer`` proof
   * - every sequencer transition
     - ``test_loops.py``
   * - flush with a final traceback
     - ``test_detector.py``
   * - APB access waiting on a cache load
     - ``test_mf_bank.py``
