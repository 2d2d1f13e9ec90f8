Known issues
============

Each line is a test that fails today, a target that is missed, a feature that is not built yet, or a weakness
found by a probe or by reading. A test listed under "Failing tests" still runs in ``make test``, and its test
file marks it as an expected failure, so it cannot fail CI. It leaves this list when it passes.

Failing tests
-------------

* ``test_cw_demod[artm_wrong_estimate_later_cell]``. The estimate is forced wrong with ``EST_LENGTH_LOG2 = 0``
  (a sum over one symbol) on seed 315 at 4 samples per symbol, +1 % and -100 ppm, so that cell 0 lands on the
  wrong parity and the other parity comes only with cell 3. With the recommended settings cell 0, on the wrong
  parity, clears the cell threshold of 0.686 (the wrong parity reaches up to about 0.70 in the cell levels of
  :doc:`verification`), so no other cell is tried, TRACK never comes, and the channel reacquires when
  PHASE_DWELL runs out at symbol 2,599. The model has not locked by symbol 3,000, so the test's claim fails. The
  RTL is bit-identical to the model throughout. With cells of 350 symbols at 0.66 and the earlier integrator
  gain the same start locked in cell 3 at symbol 2,423. A wrong cell that passes costs the rest of the dwell,
  see "Missed targets".
* ``dv/model/tests/test_soqpsk_class.py::test_quarter_turn_with_the_timing_limit_keeps_the_lock[soqpsk_tg]``.
  SOQPSK-TG seed 2 of the quarter-turn run with the recommended ``timing_limit`` (300 ppm) loses its lock 58
  symbols after the turn, before the other class takes the lead (see the quarter-turn entry under
  "Weaknesses"). The SOQPSK-MIL case of the same test passes with its limit of 700 ppm.
* ``test_netlist_from_x[short_frame_from_x]`` (``make gls`` only, outside CI). On the one-channel netlists of the
  RTL of commits 7660337 and d26ee24, started from X in Icarus, ``s_axis_tready`` goes X at edge 2,106, in the first
  loop corrections. On the netlist of commit 71c5d09 the same loss came at edge 2,094, and there the X was traced to
  pessimism of Icarus: on the first beat of each filter the netlist computes bit 29 of the matched-filter
  accumulator (``cw_mf_bank.sv``) from its old value on two paths that cancel, so the bit never leaves X, and from
  there the X reaches ``counter_kick`` and the interpolator step. The flop is data, and we gave it no reset. With
  that bit driven to its value in a diagnostic run, no other X reached a control output, and the short frame passed,
  bit for bit. The X of the later netlists was not traced again. The netlist of commit 7660337 leaves reset and
  brings the channel up with every control output known (``bring_up_from_x`` passes), and it passes
  ``test_cw_demod[bit_identical_4000_symbols]`` in Verilator. :doc:`verification`, "Gate-level simulation", has the
  trace.

Missed targets
--------------

* Carrier error at the end of FREQ_ACQ near 0.1 % (:doc:`design_review`, F7). ``make acquisition`` measures
  0.26 % rms for SOQPSK-MIL and 0.58 % rms for SOQPSK-TG with the frequency discriminator, limited by the
  noise of the fourth power and the self-noise of the boxcar (:doc:`numerics`, "Acquisition pull-in"). With
  the symbol-domain carrier phase the acquisition phase loop pulls in about 2 % on its own, so this residual no
  longer costs a lock in ``make acquisition``.
* SOQPSK-TG acquisition with its tracking gain of 0.01 has less room at the start of TRACK. The gain alone
  found a true lock in 182 of the 200 starts of ``make acquisition``, because the tracking loop let the
  frequency error left by the acquisition integrator swing the phase until ``M`` fell below the lock-off
  threshold. The 200 of 200 of the recommended settings rest on the acquisition integrator at ``Kp / 50`` and
  the slope limit of 0.05 % together (199 with the integrator alone). The median lock moved from symbol 769
  to 830, and in the hold run at 9.4 dB the start at 4 samples per symbol locked on its second attempt (symbol
  1,865, against 853 at the gain of 0.02). SOQPSK-MIL keeps its tracking gain of 0.02 and was not tried at
  0.01 (:doc:`numerics`, "Tracking gain").
* ARTM lock within 3,000 symbols at Eb/N0 = 12 dB with +-2 % carrier offset and +-100 ppm, every start. With
  the ARTM acquisition of :doc:`numerics` ("ARTM timing and parity estimate", "ARTM cells", "Per-survivor phase")
  and the recommended settings of ``fixed_settings.artm_config``, ``make lock-artm`` over 200 random starts per
  rate (offsets drawn over the whole +-2 % and +-100 ppm, random phase and timing) locks truly, with a BER below
  1 % after lock, in 185 of 200 starts at 8 samples per symbol (worst 2,986 symbols) and 183 of
  200 at 4, with no false lock. Three starts at 8 samples per symbol entered TRACK with the NCO more than 0.03 %
  off (largest 0.044 %), and one at 4 (0.040 %). The former acquisition
  locked 6 of 50 and 2 of 20. Two causes remain. The fine-phase change carries only part of a large carrier
  (0.28 of it at 1 %, 0.11 at 1.5 %, 0.04 at 2 %), so the integrator pulls a large residual in slowly, and the
  NCO loop through ``PHASE_KF_ACQ`` (about 13 symbols of delay) is kicked by single data stretches by 0.5 % to 1 %
  in a right cell, and every cell restarts from an FLL frequency that can be 1.7 % off. Starts whose best and
  runner-up phases both miss the timing need cell 2 or 3, which the cells of 600 symbols push past 1,800
  symbols. Two attempts within the design were measured:
  the zero-delay phase error of the first form of the per-survivor phase (no pull-in beyond about 0.1 %), and the
  one-symbol-late error with the tail constant and the change of the best state's fine phase (the figures
  above). The four starts of ``test_cw_demod[artm_lock_from_random_start]`` all lock within 3,000 symbols, bit
  for bit.
* The ARTM BER of the whole channel meets the 0.25 dB target in tracking but only in part from acquisition
  (``make ber``, recommended settings with the ARTM acquisition on). In tracking, on 1.0e6 bits a point, the
  fixed channel is +0.10 dB from floating point at 8 samples per symbol and +0.22 dB at 4, where the loss grows
  with Eb/N0 (48 errors against 8 of the float detector at 10.5 dB, not traced). From acquisition, counted from
  symbol 6,000 of 12,000, it is +0.04 dB at 8 samples per symbol on 1.0e6 bits a point, but at 9.5 dB one frame
  of 85 locked falsely, entering TRACK at symbol 6,168 with the NCO 0.41 % off, and held that lock with 811 bit
  errors. At 4 samples per symbol the run was reduced to 6.0e5 bits a point for lack of time, and its +0.22 dB
  comes from a crossing that one frame moved, which held its lock only from symbol 7,675 after two
  reacquisitions (+0.02 dB without it). ARTM acquisition near 10 dB can take longer than any settle length
  that a BER run can afford, and a false lock outside the tracking lock-in is not caught by the lock-off
  threshold (:doc:`verification`, "Acquisition in the model").
* Layout at 480 MHz with no negative slack on the constraints of this release. Met for every unit laid out
  (``cw_ctrl`` with one channel of registers) and four of the five sub-modules of ``cw_branch_metric``.
  ``cw_branch_metric_artm`` misses setup at the slow corner by 221.7 ps on 768 outputs, all on paths from an
  input port to an output port, which the budgets of a unit give 40 % of the period. Two other syntheses came
  out worse, and a second layout with the flow's wrapped arithmetic operators ended clock-tree synthesis at
  -380.6 ps and stopped in global routing on congestion. The own logic of ``cw_branch_metric``, ``cw_channel`` and
  ``cw_demod`` outside the units has no layout (:doc:`verification`, "Layout").
* CI time on two cores well under 90 minutes. A clean-clone ``.ci/run`` of commit d111cff restricted to two cores
  (``taskset -c 0,1``), with a layout on the other six cores, passed in 96.8 minutes, 48 of them in the two
  shards of ``make coverage``. No run on an idle two-core machine was made (:doc:`verification`, "CI time").

Features not built
------------------

None at present.

Tests not yet written
---------------------

None at present.

Limits of this release
----------------------

* The gate-level checks of ``make gls`` ran on the one-channel netlist only (``NUM_CHANNELS=1``), because the
  four-channel netlist is too large to simulate. The whole 4,000-symbol test was not run in Icarus, which
  ran a channel at about 5 cycles a second on an earlier netlist, only in Verilator.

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

* ``cw_branch_metric`` has the least synthesis margin of the units (+67.7 ps before placement at 110,529 cells)
  and is laid out only as its sub-modules, so the paths between them and through its own logic (slot tables,
  carrier-phase turn, job control) were never placed and routed. Its worst path before placement runs from the
  lookup phase input into the sine and cosine of a lane (:doc:`verification`, "Synthesis").
* Hold between units rests on the clock tree of the chip. With both minimum port budgets at 0, a path from one
  unit to another keeps the margin of a path inside one unit only if the clock reaches the reference flop of the
  receiving unit (the ``-reference_pin`` of its ``6_final.sdc``) no more than 50 ps after that of the sending
  unit, at each corner. The units keep their own clock trees, and the insertion delays to their reference flops
  differ widely, from 22 ps in ``cw_reset_sync`` to 105 ps in ``cw_coef_ram`` at the fast corner (44 to 204 ps
  at the slow corner), so the tree above the units must make up the difference. Paths through the logic of
  ``cw_channel`` and ``cw_demod`` outside the units (core reset, clock gate, epoch end) are in no layout.
* The maximum port budgets do not add up between units. A sending unit may take 70 % of the period less the
  uncertainty to its output, and a receiving unit as much after its input, so with aligned leaves a path between
  two units meets setup only if the slacks of its two halves add up to 783.2 ps or more (the period less the
  uncertainty and both budgets). No check pairs the halves. The pairs we timed on the finished layouts pass:
  ``loops_seq_phase_step`` leaves ``cw_sync_loops`` with +1,210.9 ps and enters ``cw_acq_seq`` at +38.2 ps, the
  worst input of that unit (+465.9 ps together), and ``disc_loops_est_steps`` from ``cw_freq_disc`` through the
  feed-through of ``cw_sync_loops`` into ``cw_acq_seq`` keeps +375.4 ps over its two crossings.
* In the layout of ``cw_coef_ram`` the clock gate of the RAM wrapper (``u_sram.u_clock_gate.u_icg``) drives the
  clock pin of the macro with no buffer, and its output slews in 384.5 ps at the slow corner against the library
  limit of 320 ps (161.2 ps at the fast corner). Setup and hold at the macro are met on that slew. The sign-off
  rule and ``make pnr-report`` do not check slew, capacitance or fanout limits. The flow's ``6_finish.rpt`` of
  every other unit laid out on these constraints shows none past its limit.
* After a restarting epoch between two ARTM epochs with the acquisition on (a change of ``counter_step``, for
  instance), the first three records take the gear of the epoch before, as :doc:`numerics` ("ARTM cells")
  states. They step fine phases in a trellis that the restart has just flushed. The RTL and the model agree
  bit for bit in ``test_top.py::test_cw_demod[artm_acq_restarts_in_cell]``, which places such an epoch three
  symbols into cell 0.
* The entries below on ARTM frequency acquisition, the parity retry and the ARTM hold describe the former ARTM
  acquisition, which still runs with ``ARTM_ACQ.ENABLE`` at 0.

* The unit test ``epoch_apply`` of ``dv/tb/interp/test_interp.py`` still drives an epoch that changes the
  parity offset without a flush, which the control unit no longer produces.
* ``test_cw_demod[apply_at_last_core_edge]`` finds the last core edge of HOLD through the symbol strobes of
  ``SymbolStrobes``, which reads internal signals, and only one of its delays (14 cycles after a strobe) puts a
  strobe on that edge. A change of the APB or meter timing that moves the edge out of the swept window of 8 to
  19 cycles makes the test fail on its own check that some attempt hit the edge. With the pending flag no
  longer gated by RUN (a fault applied to a copy), APPLY still read PENDING 1 in HOLD, and only the
  EPOCH_SYMBOL check and ``TakeOnlyInRun`` caught it, so reading PENDING back does not show that fault.
* The PCM/FM spread is proved at 7-bit path metrics and 3-bit branch metrics only, and the step to the full
  widths is an argument, not a proof (:doc:`verification`, "Formal proofs"). The ARTM spread is proved at the
  full widths, with a bound of 4 ranges of ``z`` after a pass of parity 1, above the 3 of :doc:`numerics`,
  whose argument looks three passes back. The ARTM proof is three tasks whose results are chained by an
  induction over the passes of a trellis written out in :doc:`verification`, and no single proof holds the
  chain. Every ARTM bound rests on the parity alternating inside a trellis, which holds because every change
  of the parity flushes.
* The unbounded proof of the survivor hand-out (``cw_survivor.sby``) covers the 4-state modes at a traceback
  depth of 16 with mode and depth held. ARTM, the other depths and depth or mode epochs rest on
  ``cw_survivor_checker.sv`` in simulation. The three units together (``cw_output_path.sby``) are still
  checked only to 18 cycles from reset, and the unbounded argument for the whole path is the composition of
  ``cw_survivor.sby``, ``cw_bit_out_order.sby`` and ``cw_out_buffer.sby`` (:doc:`verification`, "Formal
  proofs"). No cover trace of that proof reaches a hand-out by a block traceback, which lies about 50 cycles
  from reset. Its harness also assumes symbol counts that start at 0 after reset and go up by one per start.
* In a trellis longer than 65,536 symbols, a traceback that steps across symbol 0 of the trellis prefetches
  the next older word under the number 65,535, while the step compares it with 8,191, so the word is read a
  second time. This costs one RAM read and about two cycles once per 65,536 symbols and hands out the right
  fields. It was found while writing the invariants of ``cw_survivor_formal.sv``, whose ``ReadNumber`` and
  ``WordNumber`` compare word numbers in 13 bits for that reason.
* The SOQPSK losses against floating point at BER 1e-4 stay within the 0.25 dB target, with little margin in
  SOQPSK-MIL: +0.17 dB at its tracking phase gain of 0.02, and +0.08 dB for SOQPSK-TG at 0.01 (README,
  ``make ber``). Most of the loss is loop noise (:doc:`numerics`, "Tracking gain"), and
  SOQPSK-MIL was not tried at 0.01.
* The ``margin_`` tests read the loop-delay margin on one seed and 800 symbols per mode, at 0.1 % carrier
  offset and a steady rate. A run with a rate error or with more holds (flushes, cache loads) could show more
  events below 12 cycles. SOQPSK-MIL keeps 89 cycles and more, so a change would have to eat most of that
  before a test fails.
* Around an epoch the loop-delay margin falls below 12 cycles more often. In the 300 symbols of
  ``test_cw_demod[artm_block_end_then_mil]``, 5 of 247 loop events were below 12 cycles (the least 1), all at
  edges 6,946 to 7,094, while the last ARTM passes ran back to back before the change to SOQPSK-MIL. That test
  does not check the margin, and the 99 % figure of the ``margin_`` tests is for steady operation.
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
  0.5 only 0.10 below the least metric of the hold runs at 9.0 dB (0.60), measured on one draw of noise.
* The lock and residual figures of the frequency discriminator were measured before the stage was gated by
  the FLL run flag. Each FREQ_ACQ now starts about ``L + 1`` symbols late on the stage and gives two more
  symbols of ``D = 0`` after the clear, so the figures of ``make acquisition`` may move slightly. They have not
  been measured again. The power of the gated stage is in :doc:`design_review` (D2).
* ``cw_freq_disc`` keeps at most two changes of the FLL run flag that are still ahead of the basepoint of the
  latest symbol it has seen. A third would need three changes within the interpolator latency of about three
  samples, while the events of two symbols are at least two samples apart, so we expect it never to happen.
  This was found by reasoning and is not proven. The checker asserts it (``FlagChangesTracked``), and no run
  has hit it.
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
  The fourth-power estimator of an earlier specification does no better than a guess on the model's records,
  and a serial search over carrier bins 0.4 % apart found a true lock in 4 of 16 starts within 3,000 symbols
  (:doc:`verification`, "Superseded ARTM frequency and parity estimator").
* The ARTM timing error of a clean signal is linear only within +-0.15 symbol and has a second stable point
  near 0.42 symbol, and on the wrong parity it has a bias that drags the symbol timing by 0.3 to 0.4 symbol
  during the first dwell, so the retry on the right parity can start from a bad timing. With the new lock
  metric such a start fails its dwells and reacquires instead of locking falsely. With no carrier offset and
  the FLL frozen, 9 of 12 random starts locked correctly in time, and the 3 failures had timing offsets of
  0.51, 0.53 and 0.83 symbol.
* The power figures of ``make power TOP=cw_channel`` give one channel netlist each channel's activity in turn, not
  the netlist of the whole design, and they are taken before placement (no wires, no clock tree). Only flop outputs
  and input ports get activity from the run. 5,787 of the 33,971 registers of a channel (its flops and two RAM
  macros) find no RTL bit of their name (Yosys names some register arrays by flat bit, the decision banks of the ACS
  among them, and some flops have no RTL name at all), and they and all the logic take the activity that OpenSTA
  propagates, which counts no glitches and treats the inputs of a gate as independent. Which of them make up the
  1,983 more than on the netlist of commit d26ee24 was not traced. The ratios (SOQPSK 31.3 % and OFF 0.40 % of ARTM)
  are therefore estimates, with more margin on the OFF target than on the SOQPSK one.
* The estimate's parity flop ``est_parity_q`` in ``cw_acq_seq.sv`` takes the tag parity of every symbol in
  every state, not only in FREQ_ACQ of an ARTM epoch. In the locked window of ``make power`` it toggles once a
  symbol, and with it the adders of the eight estimate sums, whose flops hold still. The whole of
  ``cw_acq_seq`` takes 0.11 mW of the ARTM channel, so the cost is small, but the operands of the estimate do
  not all hold still outside FREQ_ACQ.
* The parity check bound to the ACS cannot see a parity flip, so it learns the flip bit from every symbol
  with the flush flag and checks the parity of the other symbols only. The interpolator's checker follows
  the flip events and checks every symbol.
* A carrier phase step of 45 degrees or more in SOQPSK-TG tracking can turn the trellis by a quarter turn. In
  the model, steps of 45 and 57 degrees at 20 dB each cost one of two seeds a lock loss, while 30 degree steps
  settle in about 220 symbols without one, so ``test_cw_demod[tg_phase_step_in_tracking]`` uses 30 degrees.
* A carrier phase step of 20 degrees or more in ARTM tracking is taken by the trellis as a turn of pi/8 and not
  by the phase loop. In the model at 20 dB, steps of 20 and 30 degrees each cost a pair of bit errors on three
  of three seeds without a lock loss, while a 10 degree step is taken up by the NCO in about 100 symbols
  without a bit error, so ``test_cw_demod[artm_phase_step_in_tracking]`` uses 10 degrees. These steps were
  measured with the former ARTM tracking gain of 0.01 and not repeated with 0.02. With 0.02 the model run of the
  test takes up 80 % of its 10 degree step in 55 symbols and ends 8.8 degrees from its former trend.
* The ARTM reading of EBN0 moves by only 0.2 to 0.4 dB per dB of Eb/N0 above 11 dB. Even without noise the
  decided correlation of ARTM varies with the data, and a noise-free run of the model reads about 39 (14.8 dB)
  where SOQPSK-MIL reads about 79. A single 256-symbol window can be off by up to 3.6 dB of Eb/N0 there
  (:doc:`numerics`, "Reading the Eb/N0 estimate", ``make ebn0``).
* The ARTM runs of ``make ebn0`` do not hold their lock. With the symbol-domain carrier phase, the 50 ARTM runs
  (8 samples per symbol, a carrier offset of 0.05 % of the symbol rate with the FLL frozen, locked at 15 dB
  before the noise of the point) lost lock 7 times, and only 113 of their 300 windows ran in TRACK or LOCKED
  throughout, against all 300 and no loss with the phase step in the NCO. Without noise after the step, 7 of
  12 windows counted. The runs were not traced. Their offset lies above the lock-in range of about ``Kp / 32``
  (0.03 %) of the ARTM tracking loop at the former tracking gain of 0.01, so the ARTM column of the EBN0 table
  in :doc:`numerics` rests on few windows. The runs were made on the model of commit d7be0e2 and not repeated
  with the recommended tracking gain of 0.02, whose lock-in of about 0.06 % covers that offset.
* The top-level bench checks the ports of a block in reset only from the third clock edge on. Verilator models
  an asynchronous reset by its falling edge, and flops start at random values. When the output of
  ``cw_reset_sync`` starts at 0, the fall of ``rst_n`` gives it no edge, so the flops behind it keep their random
  start values until the first clock edge in reset, where silicon holds them by the level. With the seed 205
  channel 0 showed ``m_axis_tvalid`` high before that edge, so ``test_cw_demod[artm_flush_at_depth_48]`` uses
  the seed 215.
* PCM/FM acquisition leans on the phase loop with the frequency aid. The cross-product FLL ends FREQ_ACQ with
  the carrier 1.5 % rms off at h = 0.7 (worst 5.65 %) in ``make acquisition``, because the mean instantaneous
  frequency of PCM/FM carries the data. Every PCM/FM start of that run locks in time, but at h = 0.55 one of 50
  starts locked only on its second attempt (symbol 1,704), after the phase loop had carried the NCO from
  2.6 % to about 5 % off in its first PHASE_ACQ (:doc:`verification`, "Acquisition in the model"). An attempt
  takes 950 symbols before the sequencer retries, so a start that fails twice still locks near symbol 2,650,
  and one that fails three times misses 3,000 symbols.
* The PCM/FM hold at the Eb/N0 of BER 1e-4 (7.5 dB) rests on one start per rate with two draws of data and noise.
  With the recommended settings both acquired and then held their lock for 100,000 symbols at 4 and at 8 samples
  per symbol (:doc:`verification`), on an earlier model than the SOQPSK hold, and was not run again. With the
  phase step in the NCO, the 21 frames at 7.5 dB of the run from acquisition of ``make ber`` needed 18
  reacquisitions before their first locks, the latest at symbol 4,817. With the symbol-domain carrier phase no
  frame of the same step on 1.0e6 bits a point (203 frames a point) reacquired, but the frames have no carrier
  offset, so acquisition at 7.5 dB from an offset rests on the two hold starts alone. The PCM/FM channel run of ``make ber`` from LOCKED with the
  recommended tracking phase gain of 0.02 was made on 2.0e5 bits a point only (-0.06 dB with the phase step and
  again with the carrier phase, against -0.14 dB with the former gain on 1.0e6).
* Not every run of ``make ber`` was repeated at its full count on the model with the symbol-domain carrier phase
  (commit d7be0e2 and later). The PCM/FM channel in tracking ran on 2.0e5 bits a point, and the ARTM run from
  acquisition at 4 samples per symbol on 6.0e5 (see "Missed targets"). The SOQPSK-MIL run from acquisition and
  the ARTM run in tracking at 4 samples per symbol have since run on 1.0e6 bits a point. The SOQPSK-MIL run at
  5.3 samples per symbol and the detector-level ``fixed_pcmfm`` and ``fixed_artm`` runs were not repeated on
  that model.
* The pull-in ranges that chose the acquisition phase gains rest on four starts an offset (six for the ARTM
  check of the integrator gain), so each range is good to one step of its grid only. PHASE_SLOPE_LIMIT was set
  to 0.1 % of the symbol rate by the rule of :doc:`numerics` and not swept, except that 0.05 % was tried with the
  SOQPSK-TG tracking gain of 0.01 and kept there, and it is off in ARTM, where its
  window sum is too noisy (:doc:`interface`). The hold runs
  at the Eb/N0 of BER 1e-4 and ``make acquisition`` locked with it in every run, but the window sum carries the
  phase noise of the proportional path, so at lower Eb/N0 TRACK can wait a window or more by chance.
* The ARTM hold at the Eb/N0 of BER 1e-4 (10.0 dB) rests on a few records of ``python -m cwmodel.lock_sweep
  --hold 100000`` (:doc:`verification`), all started on the right parity and timing with the FLL frozen and the
  offset pulled in by the phase loop. A slip of the acquisition loop still moves the NCO by 0.125 % of the
  symbol rate, twice the lock-in range of the tracking gain of 0.02, so a TRACK that begins right after one can
  slip a few times with a few bit errors each before it settles. At 10 dB, 2 of 16 locked starts at 8 samples
  per symbol and 5 of 16 at 4 had one burst of 6 to 9 bit errors after their lock, without a loss
  (:doc:`numerics`, "ARTM phase loop"). Since the ARTM lock filters run over 256 symbols in
  LOCKED, a held ARTM lock also notices a real loss (a fade or an NCO that runs off) about half as fast as
  before.
* At 10 dB the ARTM ``phase_dwell`` of 300 symbols is short for the lock filter of 128 symbols. A held lock
  needs about 250 symbols to take ``M`` past 0.5, and seed 1000 of the hold run reached 0.47 at the end of its
  first dwell. The parity retry then ran on the wrong parity, which dragged the NCO up to 0.24 % and the timing
  up to 0.4 symbol away, and the first lock came only at symbol 2,741 after four parity flips. A longer dwell
  moves every ARTM lock time and was not evaluated.
* Line and branch coverage is coarse. A line counts as covered when any channel in any bench reached it, and
  a continuous assignment without a conditional operator has no point. Verilator 5.052 counts a branch-free
  ``always_comb`` block and a function called only from continuous assignments at their first evaluation only,
  so since counting starts at the end of the first reset they read zero although they run, and ``make
  coverage`` lists them as misses (:doc:`verification`, "Coverage"). It cannot count an arm of a function
  whose only statement is a ``return`` at all. Those arms (counted in the coverage row of the README) are left
  out of the figures and read from cover properties in ``rtl/sva/cw_*_cover.sv``.
* The cover properties of the return-only arms repeat the arguments of each call site in the ``bind`` of their
  cover module, because the units are edited elsewhere and their functions cannot be restructured here. A
  change of a call site that keeps the number of arms leaves the cover checking the old condition, and
  ``scripts/coverage_report.py`` notices only a change in the number of return-only arms of a function.
* The default arm of the loop-input ``case`` in ``cw_branch_metric_decision.sv``, the ``default`` lane kind
  of the bias in ``cw_branch_metric_lane.sv`` and the ``default`` of ``filter_used`` in ``cw_mf_bank.sv`` can
  only be reached with a mode above 3, which the registers refuse. They were reached in simulation only from
  the random start values and are reported as misses.
* The mutant target is met with both of the waivers it allows. Row m035 (``cw_branch_metric_decision.sv``, the
  owner check on the multiplier results) survives its test because it is equivalent. With the mutant, the
  correlation and timing registers of the loop inputs also take results of the preparation, but never between the
  two results of a decision and the loop input formed from them. ``dv/formal/cw_branch_metric_decision.sby``
  proves this by k-induction (``make formal``), with SymbiYosys rather than eqy or mcy, so the row is waived in
  ``dv/mutants/waivers.tsv``, the first of the two waivers allowed. Row m053 (``cw_branch_metric.sv``, the reset
  value of ``epoch_q``) is the second. ``configured_q`` forces the first record after a reset to write ``epoch_q``
  before ``adopt`` reads it, and ``dv/formal/cw_branch_metric_m053.sby`` proves by k-induction that ``adopt`` is
  the same with the mutant. Both harnesses model the mutated register beside the unit rather than compile a
  mutated copy. Rows m013 and m015 left the table because their lines of the former ``cw_branch_metric.sv`` are
  gone. Row m002 (the warm-up compare of the ingress meter) left it too, because the loop delay now depends on the
  mode and that line is gone. Row m042 (the turn of ``cw_freq_disc.sv`` times four) left because the ARTM estimate
  rewrote its line, and row m065 because it did not build. After the ARTM acquisition the 41 moved or new rows
  were run on their own (39 killed, m035 and m053 waived), and the ``make mutants-ci`` of commit 2e6bda0 then ran
  every row of the table, with 59 killed and these two waived (see the README).
* No row of the mutant table lies on the lines that the ARTM acquisition added except m060. A trial draw on
  those lines (``scripts/draw_mutants.sh --since``) was run in a working copy before it was committed, so it is
  not in the table: 12 of its 19 rows were killed, 4 did not build, and the reset values of ``timing_hold_q``
  and ``psp_q`` (``cw_sync_loops.sv``) and ``acq_enable_q`` (``cw_acs.sv``) survived, equivalent by reading but
  not proved, with no waiver left (:doc:`verification`, "Mutants").
* The mutant table was drawn once before any run but first committed after the first run, during which five
  rows were pointed at a narrower test and one row that did not build was replaced.
* A flush still holds the ACS in two cases. A second flush waits until the trellis closed by the first one is
  traced out (a due block and the final traceback, about 230 cycles for ARTM at ``D = 48``), and a pass of the new
  trellis waits when the closed trellis left too few free words in the survivor RAM. ``test_detector.py`` reaches
  the second case (with that wait removed, ``ClosedWordsKept`` in ``cw_survivor_checker`` fails there), but no
  top-level test from a real-time source does, and none of the settings we probed gets there. The closest case is
  ``test_cw_demod[artm_block_end_then_mil]``, an ARTM trellis at ``D = 48`` closed right after a block end by a
  live change to SOQPSK-MIL at 4 samples per symbol. The closed trellis then has 56 symbols to hand out, so the
  ninth SOQPSK pass must wait while the oldest of them is still out. In the run on the RTL of commit aed7b25 that
  symbol left 157 cycles after the last ARTM pass started and 113 cycles after the first SOQPSK pass. The SOQPSK
  passes came 12 to 19 cycles apart (15.7 on average), so the eighth started 7 cycles before it left, 63 symbols
  past it and one below the limit of 64, and the ninth 12 cycles after it. The same stimulus with seeds 1, 2 and 3
  gave the same edges within 2 cycles. Probe runs of the same test (not kept) came no closer: an ARTM trellis
  closed one symbol after its block end, or two symbols before it, reached 61, and SOQPSK-TG and PCM/FM as the new
  mode reached 61 and 60, because their bursts are shorter or absent (the PCM/FM passes came every 24 cycles).
  Windows of 4 and of 2 taps for SOQPSK-MIL, outside the recommended settings, left every pass edge unchanged, so
  the matched filters do not set the pace of the burst. A new ARTM trellis passes at most every 39 cycles. A closed
  trellis of another mode than ARTM was not probed. The first case is reached at 80 Msample/s by
  ``test_cw_demod[depth_then_reacquisition]`` (a hold of 42 cycles in SOQPSK-MIL) and ``[depth_then_parity_retry]``
  (35 cycles in ARTM) without a discarded sample. Two flushing APPLYs cannot come that close, because the
  second APPLY waits for BUSY, which falls about ``D + 8`` symbols after the first epoch, so
  ``[depth_then_mode_change]`` sees no such hold. The check runs in simulation only. ``cw_survivor.sby``
  proves the hand-out of ``cw_survivor`` in the 4-state modes only, where the two trellises hold at most 18 of
  the 64 words and the room check never binds.
* The access flops and the write flag that drive the coefficient RAM clear synchronously on ``rst_n``, which
  asserts asynchronously, and the arbiter requests that feed them clear asynchronously. A reset that falls in
  the setup window of the edge can leave one of them metastable for that cycle. Once resolved it gives one
  access or none, with stable address and data, so the RAM contents rest on the usual synchronizer argument
  (:doc:`design_review`, G5). Simulation cannot show it. The same ``rst_n`` also turns on the port clock of
  ``cw_coef_ram`` (``port_active``), so a reset close to a rising edge reaches the enable of that clock gate
  inside its setup window, and the gated clock can give a short pulse. At worst that pulse repeats an access with
  the address and data it holds, the same outcome as above.
* The flops of ``cw_survivor`` that drive its RAM macro (``write_pending_q``, ``write_address_q`` and the
  traceback read flops) clear asynchronously on the core reset. They drive the chip select, write enable, address
  and clock-gate enable of the macro, so a core reset close to a clock edge can give the macro a write at a
  changed address or a short clock pulse. No value that the specification defines changes, because after any core
  reset the survivor memory restarts at word 0 and reads only words written since.
* The checks of the mends of this release follow the records and ports between units rather than the logic
  they check (:doc:`verification`, "Checkers of the epoch mends"). ``NoEpochBeforeStartSet`` and
  ``NoEpochBeforeSwitch`` count the sets that the branch metrics, the ACS and survivor start, the loops and the
  sequencer adopt from the records at their inputs, so a unit that adopted its set at some later point inside it,
  or a new unit that reads the pending set, is covered only once its record is added to the bind of
  ``cw_channel_checker``. ``RecordFromEpochTaps`` of the MF-bank checker compares every record with the numerics
  over the words that its epoch's load read, so it cannot show that those words are the ones the RAM held when
  the epoch started. The MF bank bench (a RAM image at every take) and ``[coefficient_write_after_epoch_start]``
  check that part.
* Two ``$past`` reads in the checkers reach further back than one edge, ``ReportSoonAfterTake`` of the
  interpolator checker (3 edges) and ``LoopStepZeroWithoutPsp`` of the branch-metric checker (7 edges). In the
  first edges after a reset they can read a value from before it. That can only hide a failure there, never
  raise one, and no other delay line of a checker compares across a reset on legal input (:doc:`verification`,
  "Checker delay lines").
* Several top-level tests hold their scenario for their own seed only. In the seed sweep of
  :doc:`verification` the ARTM parity-retry tests met their claim of exactly one parity flip and no
  reacquisition in about half of the other seeds, ``artm_acq_epochs_live`` needs a slip in its second cell 0, and
  the seed search of the large-theta depth-change tests does not skip a candidate whose plain model run
  reacquires, though the next check fails on it. With another seed such a test fails before or after its
  comparison with the model, not in it.
* The counter step floor of ``11 * 2^26`` is reached during ARTM acquisition at 8 samples per symbol, where the
  timing loop dips below the nominal step of ``2^30`` by up to about 35 %. With the earlier floor of ``2^29``,
  2 of the 200 starts of ``make lock-artm`` at 8 samples per symbol took another path (one locked that did not
  before, one locked later). The lock figures of the README and "Missed targets" are those with the new floor.
