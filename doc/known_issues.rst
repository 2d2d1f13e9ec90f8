Known issues
============

Each line is a test that fails today, a target that is missed, a feature that is not built yet, or a weakness
found by a probe or by reading. A test listed under "Failing tests" still runs in ``make test`` and is
reported as an expected failure, so it cannot fail CI, and it leaves this list when it passes.

Failing tests
-------------

* ``dv/tb/top/test_top.py::test_cw_demod[lock_from_random_start]`` (expected failure). With the recommended
  settings, seed 103 (-2 %, -100 ppm) does not lock within the 3,200 symbols of its frame, while seeds 102 and
  104 lock at 1,033 and 679 symbols. The RTL output matches the model on all three seeds.

Missed targets
--------------

* Lock within 3,000 symbols at Eb/N0 = 12 dB with 2 % carrier offset and 100 ppm. With the recommended
  settings (aid on, :doc:`interface`) ``make acquisition`` finds a true lock in time on 187 of 200 starts of
  SOQPSK-MIL (median 774, worst 2,884 symbols) and 162 of 200 of SOQPSK-TG (median 794, worst 2,820), table in
  :doc:`verification`. The starts that miss either time out in PHASE_ACQ on three attempts (6 SOQPSK-MIL, 34
  SOQPSK-TG) or reach a false lock (7 and 4). The timeouts come from the noise of the aid at the end of its
  dwell, which is near the 0.5 % lock-in range of the phase loop, and for SOQPSK-TG also from the lock
  threshold, which must sit above the metric of an unlocked channel (:doc:`numerics`, "Acquisition pull-in").
  Meeting the target on every start needs a lock metric that is not biased by the trellis decision and an aid
  with less self-noise, which is an architecture change. ``test_cw_demod[lock_from_random_start]`` fails on
  seed 103 for the same reason (see "Failing tests").
* Power of a disabled channel under 3 % and of an SOQPSK channel under 40 % of an ARTM channel. Not measured,
  because no ARTM channel runs yet and there is no ``make power`` target.
* Line and branch coverage of 90 %. No ``make coverage`` target exists yet.
* ``make pnr`` to a routed layout was not run. ``make synth`` of the whole design has no negative slack at the
  slow corner before placement (worst +180 ps), and ten units were placed with positive slack, but nothing was
  routed, no hold analysis was run, and the gate-level test of the synthesized netlist from X in Icarus does
  not exist yet. The reset nets are unbuffered before placement, so those figures leave out paths from
  ``rst_n``.

Features not built
------------------

* PCM/FM and ARTM CPM detection in the RTL. Both are specified bit for bit in :doc:`numerics` and modelled in
  fixed and floating point. Their branch metrics, ACS, survivor memory and bit output are built, but no
  top-level test runs them yet.

Tests not yet written
---------------------

* A mode change on a live channel, and a reacquisition that lands on the wrong ARTM parity. Both need a second
  mode in the RTL.
* The ARTM parity retry at the top level and in the bit-exact channel model. The unit tests of the loops and
  of the interpolator run it (``test_loops.py::test_loops_parity_retry``, ``test_interp.py::test_interp[parity_flip]``).
* A PCM/FM index far from 0.7 in the RTL. The model covers 0.55, 0.6, 0.8 and 0.9.
* Live traceback depth changes at the top level. The detector unit test runs them.
* HOLD requested during a cache load at the top level. The MF bank unit test runs a load frozen by a stopped
  clock, and the channel keeps its clock on until the load ends.
* A real-time source that discards samples while TREADY is low, to show a backlog always drains.

Weaknesses
----------

* A fresh trellis starts with the feedback phase 0 whatever the carrier phase. In 2 of 12 forced
  reacquisitions on a clean signal with the loops open, the new trellis followed the data one symbol late for
  its whole length. The floating-point detector does the same. With the loops closed the lock detector
  recovers after a lock loss.
* The lock metric ``M`` is biased by the trellis, which picks the path with the largest real part. With no
  lock at all it averages 0.40 of the decided correlation for SOQPSK-MIL and 0.44 for SOQPSK-TG at 12 dB, with
  peaks of 0.47 and 0.51, against 0.69 for a held lock at 9.1 and 9.4 dB. The SOQPSK-TG ``lock_on_threshold``
  of 0.6 leaves about 0.1 on either side, and at 9.4 dB and 8 samples per symbol the hold run of
  ``make acquisition ACQUISITION_FLAGS="--hold 100000"`` needed 5,489 symbols to lock.
* False lock with a fast symbol clock. When TRACK begins with the carrier still off by more than the lock-in
  range of the tracking phase loop, the phase slips, the phase error biases ``e_t`` and the timing integrator
  runs the clock 400 to 2,600 ppm fast, always fast, while ``M`` stays between 0.3 and 0.5. A tracking gain of
  0.02 instead of 0.01 cut these cases from 22 to 7 of 200 SOQPSK-MIL starts and from 19 to 4 of 200
  SOQPSK-TG starts in ``make acquisition``. The timing integrator also keeps its wound-up value through a
  reacquisition, because only ``I_phase`` is cleared on entering FREQ_ACQ. Detecting the state (a timing
  integrator far beyond the 100 ppm of the source, say) would need a new sequencer rule. The trellis that
  settles one symbol late on a noisy start at 9 dB while the timing loop pulls the clock fast, seen earlier
  in 1 frame of 204, is likely the same state, but this was not shown.
* ``ctrl_chan_drop_clear`` is decoded from APB without a register and fans out to every channel. It meets
  timing in the placed control unit with 74 ps to spare, which a full layout may not keep.
* With the earlier aid settings, ``test_cw_demod[channel_reset_and_off]`` saw the beat waiting on ``m_axis``
  taken one clock edge later than the test expects at the OFF step (the soft-reset step passed). The cause is
  not known. The test passes with the recommended settings.
* APPLY.BUSY stays high if the input stops before the first symbol of the new epoch leaves the survivor
  memory. A power-state change or a soft reset clears it.
* The parity check bound to the ACS cannot see a parity flip, so it learns the flip bit from every symbol
  with the flush flag and checks the parity of the other symbols only. The interpolator's checker follows
  the flip events and checks every symbol.
* The bound checkers arm only after they have seen ``rst_n`` go from high to low, or low for three clock
  edges, so a shorter first reset runs without them.
* A carrier phase step of 45 degrees or more in SOQPSK-TG tracking can turn the trellis by a quarter turn. In
  the model, steps of 45 and 57 degrees at 20 dB each cost one of two seeds a lock loss, while 30 degree steps
  settle in about 220 symbols without one, so ``test_cw_demod[tg_phase_step_in_tracking]`` uses 30 degrees.
* The top-level bench checks the ports of a block in reset only from the third clock edge on. Verilator starts
  every net at a random value, and a reset net that starts at 0 has no falling edge, so its flops reset only at
  the first clock edge. Before that edge an idle channel was seen with ``m_axis_tvalid`` high.
* The mutant table was drawn once before any run but first committed after the first run, during which five
  rows were pointed at a narrower test and one row that did not build was replaced.
