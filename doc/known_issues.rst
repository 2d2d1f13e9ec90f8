Known issues
============

Each line is a test that fails today, a target that is missed, a feature that is not built yet, or a weakness
found by a probe or by reading. A test listed under "Failing tests" still runs in ``make test`` and is
reported as an expected failure, so it cannot fail CI, and it leaves this list when it passes.

Failing tests
-------------

* The six PCM/FM top-level tests of ``dv/tb/top/top_pcmfm_tests.py`` (``test_cw_demod[pcmfm_*]``) fail,
  because the RTL has no PCM/FM table registers yet (the first write, PCMFM_PHASE_STEP at 0x084, returns
  PSLVERR) and gives zero branch metrics in PCM/FM. They are written from :doc:`numerics` and the model and
  are marked as expected failures until the PCM/FM detector is in the RTL.

Missed targets
--------------

* Lock within 3,000 symbols at Eb/N0 = 12 dB with 2 % carrier offset and 100 ppm. The top-level test passes on
  its three seeds (worst 2,907 symbols), but the bit-exact model, run over 200 random starts of SOQPSK-MIL
  (100 seeds at 4 and at 5.3 samples per symbol), locks in time on only 143. Every failing start times out in
  PHASE_ACQ, because the cross-product FLL leaves about 0.01 cycles per symbol of residual frequency (the SOQPSK
  data modulates its discriminator), while the phase loop pulls in only about 0.005. The frequency aid of
  PHASE_ACQ (:doc:`numerics`, "Synchronization loops") is built and bit-exact between RTL and model, and with
  the acquisition settings ``AID_SETTINGS`` of ``cwmodel.fixed_settings`` the model locks 192 of 200 starts in
  time (median 887 symbols, worst 2,925). The aid stays off in the settings the top-level tests use, because
  with the aid settings one of the three seeds of ``test_cw_demod[lock_from_random_start]`` (seed 103) does
  not lock within 3,200 symbols.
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
  fixed and floating point, but the branch-metric unit gives zero branch metrics in these modes, the trellis
  connectivity in ``cw_trellis_pkg`` is a placeholder, and the new configuration fields (PCM/FM tables, ARTM
  energy gain) have no registers.
* The ARTM parity retry of the sequencer. Its state exists behind a parameter that is off, and the event
  record has no field to carry a parity flip to the interpolator.
* SOQPSK-TG at the top level. The RTL and the model support it, and only the unit tests run it.

Tests not yet written
---------------------

* A mode change on a live channel, and a reacquisition that lands on the wrong ARTM parity. Both need a second
  mode in the RTL.
* Live traceback depth changes at the top level. The detector unit test runs them.
* HOLD requested during a cache load at the top level. The MF bank unit test runs a load frozen by a stopped
  clock, and the channel keeps its clock on until the load ends.
* A real-time source that discards samples while TREADY is low, to show a backlog always drains.

Limits of this release
----------------------

* A PCM/FM channel decodes only the index its tables were designed for. Every survivor steps its feedback
  phase by ``P`` per symbol while the signal steps by pi h, and the phase loop cannot follow the random walk
  that the difference leaves, so a receiver left at the h = 0.7 tables has an error floor on any other index.
  On the whole bit-exact channel with the loops in tracking, over about 1e5 bits a point:

  ============== ======================= =======================
  signal         BER at Eb/N0 = 10 dB    BER at Eb/N0 = 14 dB
  ============== ======================= =======================
  h = 0.6        1.2e-1                  1.0e-1
  h = 0.8        5.8e-2                  5.0e-2
  ============== ======================= =======================

  BER 1e-4 is not reached at any Eb/N0, and the floating-point detector with the same tables has the same
  floor. The figures come from ``python -m cwmodel.ber_fixed --mode pcm_fm --index 0.6 --table-index 0.7
  --ebn0 10 14 --bits 100000`` and the same with ``--index 0.8``. Software must write the tables of the
  signal's own index (``cwmodel.pcmfm.design_tables``), with which the model locks and decodes at 0.55 and
  0.9 as it does at 0.7.

Weaknesses
----------

* A fresh trellis starts with the feedback phase 0 whatever the carrier phase. In 2 of 12 forced
  reacquisitions on a clean signal with the loops open, the new trellis followed the data one symbol late for
  its whole length. The floating-point detector does the same. With the loops closed the lock detector
  recovers after a lock loss.
* The default ``lock_on_threshold`` of the test settings (0.72 of the decided correlation) is not reached
  below about 10 dB, where the lock metric in tracking is 0.65 to 0.70, so at 9 dB the channel reacquires
  every 1,400 symbols. ``make ber`` therefore runs the loops in tracking from the start.
* When the trellis and the loops start on noisy symbols, the trellis can settle on a path one symbol late,
  and the timing loop then pulls the symbol clock fast while the lock metric stays high. In the model this
  spoiled about 1 frame in 204 at 9 dB with noise from the first symbol.
* With the PCM/FM acquisition settings the channel does not hold lock near BER 1e-4. Started in FREQ_ACQ,
  the bit-exact channel counted 7 lock losses and reacquisitions in 9 frames of 6,000 symbols at 7.5 dB
  (BER 5.2e-3) and 1 at 9 dB (BER 8.8e-4), so the PCM/FM run of ``make ber`` also starts in LOCKED
  (``python -m cwmodel.ber_fixed --mode pcm_fm --acquire --ebn0 7.5 9.0 --bits 40000``).
* ``ctrl_chan_drop_clear`` is decoded from APB without a register and fans out to every channel. It meets
  timing in the placed control unit with 74 ps to spare, which a full layout may not keep.
* With the aid settings, ``test_cw_demod[channel_reset_and_off]`` saw the beat waiting on ``m_axis`` taken
  one clock edge later than the test expects at the OFF step (the soft-reset step passed). The cause is not
  known. The test passes with the default settings.
* APPLY.BUSY stays high if the input stops before the first symbol of the new epoch leaves the survivor
  memory. A power-state change or a soft reset clears it.
* The bound checkers arm only after they have seen ``rst_n`` go from high to low, or low for three clock
  edges, so a shorter first reset runs without them.
* The mutant table was drawn once before any run but first committed after the first run, during which five
  rows were pointed at a narrower test and one row that did not build was replaced.
