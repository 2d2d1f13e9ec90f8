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
     - BER in the model, fixed point against floating point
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
   :widths: 28 52 20

   * - test
     - what it checks
     - target measured
   * - ``test_wrappers.py``
     - RAM wrapper against a Python dictionary, reset synchronizer release timing
     -
   * - ``test_front.py``
     - ingress, AGC and NCO chained against an independent implementation: DC removal, gain updates and
       clamps, subsampling, FLL, phase steps, meter spacing, in-flight bound and holds for late events
     -
   * - ``test_interp.py``
     - every interpolant, phase and tag at 4 samples per symbol +100 ppm (two underflows in one sample),
       8 samples per symbol -100 ppm (no underflow in a nominal symbol), non-integer ratios, counter events
     -
   * - ``test_mf_bank.py``
     - every mode's pulse set, tap counts 0, 1 and 32, ARTM parity sets, cache reload at an epoch, APB against
       a cache load, back-pressure
     - APB wait bound
   * - ``test_detector.py``
     - branch metrics, ACS and traceback against an independent Viterbi, depth changes and flushes,
       reliabilities, loop inputs
     -
   * - ``test_loops.py``
     - loop events and sequencer transitions against an independent implementation
     -
   * - ``test_output.py``
     - bit order, drops, discontinuity, counter clear during drops, channel reset with a stalled sink
     -
   * - ``test_top.py::test_bit_exact``
     - SOQPSK-MIL on one channel, 4,000 symbols, loops closed, random input gaps and output stalls, every bit,
       reliability and flag against the model, other channels idle
     - bit identity
   * - ``test_top.py::test_lock_time``
     - Eb/N0 12 dB, random phase and timing, 2 % carrier offset, 100 ppm, several seeds
     - lock within 3,000 symbols
   * - ``test_top.py::test_overflow``
     - output stall past the FIFO depth, exact drop count, discontinuity on the first bit after the gap,
       counter clear during drops
     -
   * - ``test_top.py::test_reset_*``
     - ``rst_n``, soft reset and OFF in mid-traffic with the sink stalled, accesses and transfers in the first
       cycle after each reset
     -
   * - ``test_top.py::test_coefficients_in_power_states``
     - coefficient write and read-back in OFF, HOLD and RUN
     - PREADY wait bound
   * - ``test_top.py::test_pause_and_burst``
     - a long input pause, then back-to-back samples, bits still identical to the model
     -
   * - ``test_top.py::test_phase_step``
     - a carrier phase step in tracking and its settling
     -

Cases still to be written
-------------------------

These cases from the requirements and the design review have no test yet: a mode change on a live channel, a
reacquisition that lands on the wrong ARTM parity, a PCM/FM index far from 0.7, live traceback depth changes
at the top level, HOLD requested during a cache load, and a real-time source that discards samples while
TREADY is low. The BER comparison of the fixed-point model with the floating-point detector (``make ber``) and
the power comparison (``make power``) are not yet run.

Cover points
------------

The top-level tests count these events, and a run reports any that did not occur: two interpolants in one
sample, a symbol with no strobe in a nominal symbol window, a meter hold for a missing event, a meter hold for
stage room, a FIFO drop, a counter clear meeting an increment, each sequencer transition, a flush with a final
traceback, and an APB access waiting on a cache load.
