Known issues
============

Each line is a test that fails today, a target that is missed, a feature that is not built yet, or a weakness
found by a probe or by reading. A test listed under "Failing tests" still runs in ``make test`` and is
reported as an expected failure, so it cannot fail CI, and it leaves this list when it passes.

Failing tests
-------------

* ``test_cw_demod[artm_lock_from_random_start]``. With the ARTM lock metric on the ACS distance (:doc:`numerics`,
  "ARTM lock metric") only one of the four starts locks within its 3,200-symbol frame. The start with seed 206
  (-2 %, +100 ppm) locks at symbol 2,225 on the right parity (model BER after lock below 1 %), and the starts
  with seeds 203 to 205 reacquire twice and never lock. The RTL follows the model on every bit of all four, so
  the cause is the frequency acquisition described under "Missed targets" below. The seeds were kept. The
  check that no start locks on a false trellis passes.
* ``dv/model/tests/test_fixed_channel_artm.py::test_parity_retry_flips_once_then_locks``. The retry runs once
  as it should and the channel locks on the new parity at symbol 773, but with a BER of 0.04 after lock (2 to
  8 bit errors in every 100 symbols), where the former lock metric locked at symbol 641 with 2 errors in 500
  symbols. The case has a carrier offset of 0.001 cycles per symbol and the FLL frozen, and ``M`` stays near
  0.5 of the decided correlation on the right parity, so the lock is declared on a phase loop that has not
  settled on the offset (see "Weaknesses").
* ``dv/model/tests/test_soqpsk_class.py::test_quarter_turn_with_the_timing_limit_keeps_the_lock[soqpsk_tg]``.
  SOQPSK-TG seed 2 of the quarter-turn run with the recommended ``timing_limit`` (300 ppm) loses its lock 58
  symbols after the turn, before the other class takes the lead (see the quarter-turn entry under
  "Weaknesses"). The SOQPSK-MIL case of the same test passes with its limit of 700 ppm.
* ``test_cw_demod[tg_lock_from_random_start]``. With the recommended settings the start with seed 203 (-2 %,
  -100 ppm) does not lock within 3,000 symbols, and the model agrees. The starts with seeds 202, 204 and 205
  lock at symbols 670, 754 and 2,825. With the former settings and the aid the first three starts locked (the
  fourth was added this release). ``test_cw_demod[lock_from_random_start]`` (SOQPSK-MIL) passes with all four
  of its starts.

Missed targets
--------------

* Lock within 3,000 symbols at Eb/N0 = 12 dB with 2 % carrier offset and 100 ppm, in every start, for
  SOQPSK-TG. With the recommended settings (:doc:`interface`), that is the frequency discriminator in
  FREQ_ACQ, the four-state SOQPSK trellis and the timing limit, the bit-exact model finds a true lock in time
  on 192 of 200 random starts of SOQPSK-TG in ``make acquisition``, against 160 at the start of this release
  (table in :doc:`verification`). The misses time out with the carrier still off by up to 1.9 % at the end of
  FREQ_ACQ, which is the noise and self-noise of the discriminator on the partial-response pulse. SOQPSK-MIL
  locks all 200. This is the third attempt at the target, and the SOQPSK-TG miss stays. The lock rate is
  measured in the model only. The RTL follows the model bit for bit in the top-level lock tests and in
  ``test_cw_demod[disc_bit_identical_across_freq_acq]`` and ``[disc_tg_bit_identical_across_freq_acq]``.
* Carrier error at the end of FREQ_ACQ near 0.1 % (:doc:`design_review`, F7). ``make acquisition`` measures
  0.26 % rms for SOQPSK-MIL and 0.58 % rms for SOQPSK-TG with the frequency discriminator, limited by the
  noise of the fourth power and the self-noise of the boxcar (:doc:`numerics`, "Acquisition pull-in").
* BER with the loops closed from acquisition near BER 1e-4, SOQPSK-TG. In the ``--acquire`` run of ``make ber``
  with the recommended settings (reduced to 1.0e5 bits a point, 21 frames) the fixed SOQPSK-TG channel reaches
  BER 1e-4 at 9.86 dB against 9.48 dB for the float detector, +0.38 dB, because at 9.0 and 9.5 dB some frames
  lock only after symbol 5,000, where counting starts (fixed BER 6.0e-2 and 7.0e-3). SOQPSK-MIL is at +0.06 dB
  in the same run (:doc:`verification`). The frames were not traced, and the run is too short to resolve the
  curve to better than a few tenths of a dB. With the aid settings before this release SOQPSK-MIL was at
  +0.14 dB and SOQPSK-TG not bracketed.
* ARTM lock within 3,000 symbols at Eb/N0 = 12 dB with +-2 % carrier offset and +-100 ppm. With the lock
  metric of :doc:`numerics` ("ARTM lock metric") and the settings of ``fixed_settings.artm_config`` (FLL gain
  1/4096 per sample, ``freq_dwell`` 600, ``phase_dwell`` 300, thresholds 0.5 and 0.38), ``make lock-artm`` locks
  8 of 50 random starts at 8 samples per symbol in time with a BER below 1 % after lock (worst lock at symbol
  2,216), and 2 of 20 at 4 samples per symbol (worst at symbol 2,483). Two more starts at 8 samples per symbol reached
  LOCKED once with a BER of 1.2 % and 2.8 % after a lock loss, and the other 40 never locked. With the former
  lock metric (``|C_i|``, thresholds 0.4 and 0.25, FLL gain 1/1024, ``phase_dwell`` 800) all starts reached
  LOCKED by symbol 729, but only 3 of 50 and 1 of 20 with a BER below 1 %, the rest on a false lock. The
  remaining miss is frequency acquisition (see "Weaknesses"). The RTL takes the same lock metric, and
  ``test_cw_demod[artm_lock_from_random_start]`` fails on it (see "Failing tests").
* CI within half an hour on every machine is not shown. On a clean clone with 8 cores ``.ci/run`` took 43
  minutes (``make coverage`` 21, ``make mutants-ci`` about 15). A 2-core machine runs 2 shards and has not
  been timed. The simulations of the shards add up to about 98 minutes, so we estimate 75 to 90 minutes
  there, which is inside the 120-minute limit with less room than before.
* ``make pnr`` to a routed layout was not run. One channel (``make synth TOP=cw_channel``) has no negative
  slack at the slow corner before placement (worst +131 ps on data pins), and ten units were placed with
  positive slack, but nothing was routed, no hold analysis was run, and the gate-level test of the synthesized
  netlist from X in Icarus does not exist yet. The reset nets are unbuffered before placement, so the timing
  script leaves out paths from ``rst_n`` and the reset synchronizers and the asynchronous set and reset pins.
* The figure of ``make synth`` for the whole design (1,042,294 cells, worst slack +512 ps before placement) was
  measured on the RTL before this release's changes: the timing limit in ``cw_sync_loops`` and ``cw_acq_seq``,
  the four-state SOQPSK trellis in ``cw_acs``, and the frequency discriminator (``cw_freq_disc`` and its steps
  in ``cw_freq_acq``). The run keeps every unit of every channel as a module and took about 90 minutes, so it
  was not repeated. The changed units were synthesized alone on the final RTL instead (see the README).
* Every mutant row killed. Row m035 (``cw_branch_metric_decision.sv``, the owner check on the multiplier
  results) survives its test because it is equivalent. With the mutant, the correlation and timing registers
  of the loop inputs also take results of the preparation, but never between the two results of a decision
  and the loop input formed from them. ``dv/formal/cw_branch_metric_decision.sby`` proves this by k-induction
  (``make formal``), with SymbiYosys rather than eqy or mcy, so the row is waived in
  ``dv/mutants/waivers.tsv``, the first of the two waivers allowed. Rows m013 and m015 left the table because
  their lines of the former ``cw_branch_metric.sv`` are gone. Row m002 (the warm-up compare of the ingress
  meter) left it too, because the loop delay now depends on the mode and that line is gone.

Features not built
------------------

None at present.

Tests not yet written
---------------------

None at present.

Limits of this release
----------------------

* The loop delay of a mode covers the windows named in :doc:`numerics` ("Feedback timing"). A window that
  ends later (past about interpolant 21 in SOQPSK-MIL at 4 samples per symbol or ARTM at 8), or the full
  32-tap windows of SOQPSK-TG and PCM/FM at 20 Msym/s, makes the meter hold the input, so the channel falls
  behind an 80 Msample/s source. The values stay bit-exact.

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

* The ARTM spread bound of :doc:`numerics` (three ranges of ``z``) assumes that the parity alternates. A
  non-flushing epoch that changes ``PARITY_OFFSET`` repeats one parity, which still reaches every state within
  three symbols, but two such epochs on consecutive symbols give three symbols of parity 1. Their phase step of
  4 reaches from a phase only itself and the opposite phase, so the three-symbol bound no longer follows. The
  metrics would need a long run of such epochs to come near the 2^23 of the modular compare. No test or proof
  covers it, and ARTM has no spread proof (:doc:`verification`, "Formal proofs").
* The path-metric spread has a proof for SOQPSK only. The PCM/FM task of ``cw_acs_spread.sby`` has not closed
  and is not run by ``make formal`` (:doc:`verification`, "Formal proofs").
* The SOQPSK losses against floating point at BER 1e-4 grew with this release's settings, from +0.05 dB to
  +0.18 dB for SOQPSK-MIL and from +0.03 dB to +0.16 dB for SOQPSK-TG (``make ber``, 1.0e6 bits a point). Both
  runs use the recommended tracking phase gain of 0.02, four times the former one, which acquisition needs
  (:doc:`numerics`, "Acquisition pull-in"), and SOQPSK-TG also its loop delay of 9 symbols. Both stay within
  the 0.25 dB target, with less margin than before. The PCM/FM channel figure of ``make ber`` was measured again
  with its loop delay of 12 symbols (-0.14 dB, against -0.15 dB with 8).
* The loop delay of each mode was sized from the cycle margin between the loop event and the release of its
  sample, read with a monitor of the meter that is not part of the testbench. The tests that guard it check
  the throughput only (``[pcmfm_throughput]``, ``[tg_real_time_source]``), so a change that eats most of the
  margin without a hold would go unnoticed. The four-state SOQPSK pass takes 11 cycles instead of 9, so
  SOQPSK-MIL and SOQPSK-TG have lost two cycles of the margin they were sized on, and it has not been read
  again (:doc:`design_review`, C3). A mode that falls below the rule needs a larger ``L``, which is an RTL
  change.
* The floating-point detector keeps one path class (:doc:`numerics`, "One symbol late") and can still start
  one symbol late on a clean signal with the loops open.
* The first bit of a fresh SOQPSK trellis can be wrong on a clean signal. When the transmitter starts in sign
  state 0 at phase 0, alpha 0 from state 0 and alpha -1 from state 1 (a quarter turn) score exactly alike on
  the first symbol, and the tie keeps candidate 0, so a first bit 0 comes out as 1. The model does the same.
  The detector bench (``soqpsk_mil_noise_free``) accepts this one error on the first bit of each trellis and
  no other.
* The lock metric ``M`` is biased by the trellis, which picks the path with the largest real part. With no
  lock at all it averages 0.427 of the decided correlation for SOQPSK-MIL and 0.470 for SOQPSK-TG at 12 dB,
  with peaks of 0.519 and 0.559 (:doc:`numerics`, "Acquisition pull-in"), against about 0.69 for a held lock
  at the Eb/N0 of BER 1e-4. The SOQPSK-TG ``lock_on_threshold`` of 0.6 is only 0.04 above the unlocked peak
  and 0.09 below the held lock, and its ``lock_off_threshold`` of 0.5 lies below the unlocked peak. The
  SOQPSK-MIL ``lock_on_threshold`` of 0.55 is 0.03 above its unlocked peak, and its ``lock_off_threshold`` of
  0.5 only 0.07 below the least metric of the hold runs at 9.0 dB (0.57), measured on one draw of noise.
* The frequency discriminator runs in every sequencer state of a SOQPSK epoch with ``freq_disc_enable``
  set, because the state of a symbol is known only after its interpolants have passed the stage. Its flops
  toggle in TRACK and LOCKED although its steps are dropped there. An APPLY that clears the enable once
  locked stops it without a flush, but a later reacquisition then runs on the cross-product FLL. ``make
  power`` puts the stage at 0.52 mW of the 12.5 mW of a SOQPSK-MIL channel at 20 Mb/s. Running the stage only
  while the FLL run flag is set, with ``h``, ``q`` and the boxcar cleared when it starts, would stop this at a
  cost of about ``L + 2`` symbols of each FREQ_ACQ, but it is an RTL change (:doc:`design_review`, D2).
* A restart in FREQ_ACQ keeps the discriminator state. A flushing epoch from SOQPSK-MIL to SOQPSK-TG, or a
  change of ``counter_step``, restarts the sequencer but keeps ``h``, ``q`` and the boxcar, so for some tens
  of symbols the stage can use a phase chosen for the old mode, and its first step turns against an ``h`` of
  the old mode (up to 0.094 % of the symbol rate at a gain of 0.015). Clearing them at a restart changes the
  RTL and the model, and ``test_cw_demod[mode_and_depth_changes_live]`` has not run with FREQ_DISC.ENABLE set
  (:doc:`design_review`, D4).
* False lock with a fast symbol clock. When TRACK begins with the carrier still off by more than the lock-in
  range of the tracking phase loop, the phase slips, the phase error biases ``e_t`` and the timing integrator
  runs the clock 300 to 2,600 ppm fast, always fast, while ``M`` stays between 0.3 and 0.5 (a little higher
  for SOQPSK-TG). The timing limit of the recommended settings (700 ppm for SOQPSK-MIL, 300 ppm for
  SOQPSK-TG) ends such a lock, and a loss of lock clears ``I_timing``, so no start of ``make acquisition``
  holds one any more. The lock is still declared first, because the clock runs off only after LOCKED. A fast
  clock that settles below the limit is left to the lock-off threshold.
* The SOQPSK-TG frequency aid can settle away from the carrier. In one traced start of ``make acquisition``
  (start 52, 4 samples per symbol, +0.09 %) it took the carrier error from 0.25 % to 2.2 % during PHASE_ACQ and
  held it there, and in another (start 25, 8 samples per symbol) to -2.1 %. The trellis explains part of the
  offset with wrong decisions, so the decided correlation does not turn with the carrier. One SOQPSK-TG start
  of the settings study even declared a lock with the carrier 2.15 % off, and with the recommended settings
  two SOQPSK-MIL starts declared one with the carrier 1.0 % and 1.4 % off. A timing gain of 0.005 in
  acquisition removed the effect in four of five traced starts but lost more starts than it saved over 100.
* A path of the wrong class biases ``e_t`` towards a fast clock for as long as it leads. After a quarter turn
  of the carrier in LOCKED with ``timing_limit`` at 0 the other class took the lead within 34 to 80 symbols,
  with 1 to 29 bit errors and the timing integrator up to 737,824 (344 ppm), where the two-state trellis
  slipped a whole symbol (:doc:`numerics`, "One symbol late"). With the recommended limits the SOQPSK-MIL runs
  (700 ppm) keep their lock, while one of three SOQPSK-TG runs (300 ppm) loses it 58 symbols after the turn,
  before the other class leads (``python -m cwmodel.soqpsk_class --no-starts --step --timing-limit``,
  :doc:`design_review`, C1). With a limit of 300 ppm all three SOQPSK-MIL runs lost it too. Such a loss costs
  a new attempt of at least 629 symbols, where the takeover would cost under 100. Lowering
  ``CW_CLASS_FLOOR`` to ``2^17`` should halve the takeover time and the wind-up, but it is an RTL change, and
  the 9 dB frames and the clean open-loop starts would have to be run again, so the floor stays at ``2^18``
  in this release. The fast-clock false lock above still occurs in ``make acquisition``.
  ``cwmodel.ber_fixed`` keeps its noise-free preamble of 256 symbols, although the start it was added for no
  longer slips in the model, so that its figures stay comparable with those measured before.
* No test reaches the clamp of the ARTM lock distance ``d*`` at ``2^20 - 1``. In the model ``d*`` reached at most
  490,453 over 3,000 symbols of random full-scale ARTM records, and the ACS bench drives the branch metrics of
  the model, so the clamp in ``cw_acs`` is checked by review only.
* The ARTM frequency acquisition leaves too large a residual for the phase loop. The phase loop with the
  trellis pulls in a residual of about 0.003 cycles per symbol (7 of 8 starts locked with the FLL frozen at
  that offset), but the trellis follows any larger residual by deciding wrong symbols whose phase steps add up
  to the carrier turn, so the phase loop settles off frequency and the lock filter rejects it. The cross-product
  FLL wanders on ARTM data by about 0.02 cycles per symbol (standard deviation) at a gain of 1/1024 per sample,
  and by about 0.003 at 1/8192, where it needs over 1,000 symbols to pull in 2 %. Neither the frequency aid of
  PHASE_ACQ (the folded turn of ``C`` averages to zero for the same reason) nor a count of the phase jumps of
  the traced path (probed in the model, it had the wrong sign at 2 %) measures the residual, and a two-gear FLL
  (gain divided by 8 for the second half of FREQ_ACQ, probed in the model) locked none of 16 starts. Figures
  from probes of the bit-exact model at 12 dB and 8 samples per symbol.
* The ARTM timing error of a clean signal is linear only within +-0.15 symbol and has a second stable point
  near 0.42 symbol, and on the wrong parity it has a bias that drags the symbol timing by 0.3 to 0.4 symbol
  during the first dwell, so the retry on the right parity can start from a bad timing. With the new lock
  metric such a start fails its dwells and reacquires instead of locking falsely. With no carrier offset and
  the FLL frozen, 9 of 12 random starts locked correctly in time, and the 3 failures had timing offsets of
  0.51, 0.53 and 0.83 symbol.
* ARTM without a carrier offset and on the right parity still shows error bursts in tracking at 12 dB (6 and
  12 bit errors in 100-symbol stretches of ``test_cw_demod[artm_parity_retry]``'s model run), which suggests
  cycle slips of the phase loop against the pi/8 steps of the trellis.
* The power figures of ``make power TOP=cw_channel`` give one channel netlist each channel's activity in
  turn, not the netlist of the whole design, and they are taken before placement (no wires, no clock tree).
  Only flop outputs and input ports get activity from the run. About 3,400 of the 28,620 flops of a channel
  find no RTL bit of their name (Yosys names the decision banks of the ACS by flat bit, and some flops have
  no RTL name at all), and they and all the logic take the activity that OpenSTA propagates, which counts no
  glitches and treats the inputs of a gate as independent. The ratios (SOQPSK 35.9 % and OFF 0.25 % of ARTM)
  are therefore estimates, with more margin on the OFF target than on the SOQPSK one.
* The parity check bound to the ACS cannot see a parity flip, so it learns the flip bit from every symbol
  with the flush flag and checks the parity of the other symbols only. The interpolator's checker follows
  the flip events and checks every symbol.
* A carrier phase step of 45 degrees or more in SOQPSK-TG tracking can turn the trellis by a quarter turn. In
  the model, steps of 45 and 57 degrees at 20 dB each cost one of two seeds a lock loss, while 30 degree steps
  settle in about 220 symbols without one, so ``test_cw_demod[tg_phase_step_in_tracking]`` uses 30 degrees.
* A carrier phase step of 20 degrees or more in ARTM tracking is taken by the trellis as a turn of pi/8 and not
  by the phase loop. In the model at 20 dB, steps of 20 and 30 degrees each cost a pair of bit errors on three
  of three seeds without a lock loss, while a 10 degree step is taken up by the NCO in about 100 symbols
  without a bit error, so ``test_cw_demod[artm_phase_step_in_tracking]`` uses 10 degrees. After the take-up
  the NCO phase keeps drifting from its trend before the step, by about 10 degrees in 500 symbols, as the
  residual carrier frequency of ARTM tracking described above would give.
* The ARTM reading of EBN0 moves by only 0.2 to 0.3 dB per dB of Eb/N0 above 11 dB. Even without noise the
  decided correlation of ARTM varies with the data, and a noise-free run of the model reads about 38 (14.2 dB)
  where SOQPSK-MIL reads about 80. A single 256-symbol window can be off by up to 5 dB of Eb/N0 there
  (:doc:`numerics`, "Reading the Eb/N0 estimate", ``make ebn0``).
* The top-level bench checks the ports of a block in reset only from the third clock edge on. Verilator models
  an asynchronous reset by its falling edge, and flops start at random values. When the output of
  ``cw_reset_sync`` starts at 0, the fall of ``rst_n`` gives it no edge, so the flops behind it keep their random
  start values until the first clock edge in reset, where silicon holds them by the level. With the seed 205
  channel 0 showed ``m_axis_tvalid`` high before that edge, so ``test_cw_demod[artm_flush_at_depth_48]`` uses
  the seed 215.
* The PCM/FM hold at the Eb/N0 of BER 1e-4 (7.5 dB) rests on one start per rate with two draws of data and noise.
  With the recommended settings both acquired and then held their lock for 100,000 symbols at 4 and at 8 samples
  per symbol (:doc:`verification`), but acquisition at 7.5 dB still takes several attempts now and then. In the
  run from acquisition of ``make ber`` the 21 frames at 7.5 dB needed 18 reacquisitions before their first locks,
  the latest at symbol 4,817, so frames counted from an earlier symbol than 5,000 would take in the errors of
  acquisition. The recommended tracking phase gain of 0.02, twice the former one, also changes the PCM/FM
  readings of ``make ebn0``, which was not run again, and the PCM/FM channel run of ``make ber`` from LOCKED was
  repeated with it on 2.0e5 bits a point only (-0.06 dB, against -0.14 dB with the former gain on 1.0e6).
* The ARTM lock does not hold at 4 samples per symbol at the Eb/N0 of BER 1e-4 (10.0 dB). Started on the
  right parity and timing with the FLL frozen, the channel lost its lock 3 times in 100,000 symbols and
  flipped its parity 17 times, while at 8 samples per symbol it held with no loss and a least lock metric of
  0.39 against the lock-off threshold of 0.38 (``python -m cwmodel.lock_sweep --hold 100000``). The three
  losses ended poor locks with bit errors (2.3 % in the first), and the fourth lock held for the last 87,000
  symbols, so acquisition declares bad ARTM locks at that Eb/N0, and the lock-off threshold sends them back.
  The ARTM thresholds were left as they are, because the hold at 8 samples per symbol leaves no room above
  0.38 and the wrong parity sits at 0.35 below it. Neither run started from FREQ_ACQ with a carrier offset.
* Line and branch coverage is coarse. A line counts as covered when any channel in any bench reached it, a
  continuous assignment without a conditional operator has no point, and a point reached only from the random
  start values before the first reset counts too. Verilator 5.052 cannot count an arm of a function whose only
  statement is a ``return``, so ``make coverage`` leaves 93 lines and 15 branches of such arms out, among them
  the saturation arms of ``cw_freq_acq.sv``, ``cw_sync_loops.sv`` and ``cw_branch_metric_pcmfm.sv``, and
  whether they run is not known.
* The default arm of the loop-input ``case`` in ``cw_branch_metric_decision.sv`` (lines 276 to 278) and the
  ``DECIDE_ZERO`` default that feeds it (line 116) can only be reached with a mode above 3, which the
  registers refuse. They are reached in simulation only from the random start values.
* No test reaches lines 298 to 300 of ``cw_survivor.sv`` any more, where a flush closes the trellis on the
  cycle in which the last step of a block traceback fires. The previous release reached them, but the SOQPSK
  pass of the ACS grew from 9 to 11 cycles with the four-state trellis and the coincidence no longer happens
  in any test (``make coverage``).
* The mutant table was drawn once before any run but first committed after the first run, during which five
  rows were pointed at a narrower test and one row that did not build was replaced.
* A flush still holds the ACS in two cases. A second flush waits until the trellis closed by the first one is
  traced out (a due block and the final traceback, about 230 cycles for ARTM at ``D = 48``), and a pass of the
  new trellis waits when the closed trellis left too few free words in the survivor RAM. ``test_detector.py``
  reaches the second case (with that wait removed, ``ClosedWordsKept`` in ``cw_survivor_checker`` fails there),
  but no top-level test from a real-time source does. The check runs in simulation only, because
  ``cw_survivor`` has no formal proof.
