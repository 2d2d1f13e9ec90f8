Design review
=============

The proposed design was reviewed before the RTL was written, from the requirements and the proposal alone, and
a second set of cases was found later by reading the proposal again. Each row gives the failing case, its
severity, the fix now in the design and the test or run that covers it. "Not yet covered" means no test
exercises the case today, and the row says why.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - ARTM in steady state. The trellis runs on the tilted phase but the matched filters see the true phase,
       which moves by a data-independent -3 pi h per symbol. Without a correction every branch reference slips
       by about 152 degrees a symbol and ARTM never locks.
     - high
     - The branch-metric unit keeps the common tilt in a 5-bit accumulator in units of pi/16, 0 at every flush,
       and folds it into the index of every rotation (:doc:`numerics`, "Branch metrics and trellis, ARTM CPM").
     - ``test_branch_metric.py`` checks every ARTM branch metric and loop input against the bit-exact model
       over 330 symbols with flushes. The steady state is ``test_top.py::test_cw_demod[artm_bit_identical_8_sps]``
       and ``[artm_bit_identical_4_sps]`` (more than 2,500 symbols in tracking, every bit against the model).
   * - R2
     - Software loads coefficients or reads a counter of a channel in OFF or HOLD. The access waits on a
       stopped or reset unit and hangs APB for every channel.
     - high
     - Registers live in the always-on control unit. The coefficient RAM and its arbiter are always on and
       outside the channel reset. A cache load has priority and an APB access waits at most one load.
     - ``test_top.py::test_cw_demod[coefficient_access_by_power_state]`` (write and read-back in OFF, HOLD
       and RUN, PREADY bound), the ``ApbWaitBound`` assertion of the coefficient RAM checker and the
       ``cw_ctrl`` proof in ``dv/formal``.
   * - R3
     - A live change of mode or traceback depth switches every unit at one strobe while old records are in
       flight, so about 110 old bits come out wrong, or bits are skipped or repeated.
     - high
     - Configuration epochs. APPLY copies the shadows at a symbol strobe, the epoch bit travels on the symbol
       tag and each unit switches with the first record of the new epoch. Flushing changes end the old trellis
       with a final traceback.
     - ``test_detector.py`` runs depth changes with flushes and final tracebacks against an independent
       Viterbi, ``test_top.py::test_cw_demod[apply_without_flush]`` a live APPLY against the model, and
       ``[mode_and_depth_changes_live]`` APPLYs on a running channel from SOQPSK-MIL to ARTM, PCM/FM and
       SOQPSK-TG and from depth 48 to 16 and back, every bit against the model with each epoch placed at
       EPOCH_SYMBOL.
   * - R4
     - The sink stalls with a beat presented and software puts the channel in OFF or soft reset. TVALID drops
       without a handshake and FIFO bits vanish uncounted.
     - high
     - The output FIFO, slice, drop counter and pending discontinuity are always on and reset only by
       ``rst_n``. A presented beat stays until accepted, and a channel reset counts the FIFO contents as
       dropped.
     - ``test_output.py::test_output_channel_reset``, ``test_top.py::test_cw_demod[channel_reset_and_off]``
       and the ``cw_out_buffer`` proof (a presented beat stays stable across a channel reset).
   * - R5
     - A fixed meter lets a backlog arrive back to back after an input gap, and slow configurations overflow
       the stage buffers at a time that depends on TVALID timing, which the model never sees.
     - high
     - Credit meter. A sample is released only when the symbol stages have room and every feedback due by
       then exists, so a slow channel holds its input instead. A sticky input-stall bit reports it, and the
       stage buffers carry overflow assertions.
     - ``test_front.py`` (meter rules, holds for late events and for room) and
       ``test_top.py::test_cw_demod[input_pause_and_burst]`` and ``[bit_identical_4000_symbols]`` (random
       input gaps, bits identical to the model), and ``[slow_pulses_stall_input]`` at the top level (32-tap
       windows from a source that never pauses, one sample taken per 16 cycles, INPUT_STALL set, every bit
       identical to the model).
   * - R6
     - Phase loop entering PHASE_ACQ with a 1 rad step. With the integrator on the frequency and the
       proportional term only offsetting the phase, the loop has no damping and diverges at delay L.
     - high
     - The proportional term is a one-time step of the NCO phase and the integrator steps the frequency, an
       ordinary second-order loop. The loop equations and the margin at the delay are in :doc:`numerics`.
     - ``test_top.py::test_cw_demod[phase_step_in_tracking]`` and ``[lock_from_random_start]`` for
       SOQPSK-MIL, ``[tg_phase_step_in_tracking]`` and ``[tg_lock_from_random_start]`` for SOQPSK-TG,
       ``[pcmfm_phase_step_in_tracking]`` and ``[pcmfm_lock_from_random_start]`` for PCM/FM,
       ``[artm_phase_step_in_tracking]`` and ``[artm_lock_from_random_start]`` for ARTM.
   * - R7
     - SOQPSK at 20 Mb/s runs at 20 Msym/s, so its input and filter work equal or exceed ARTM at 10 Msym/s and
       the 40 % power target is missed.
     - high
     - Measurement point fixed at 20 Mb/s and 80 Msample/s for both modes. SOQPSK is kept lean: short pulses,
       packed survivor words, a flop pulse cache with the coefficient macro idle, FLL and the full-rate AGC
       detector stopped in TRACK.
     - ``make power`` on the one-channel netlist, SOQPSK-MIL at 20 Mb/s against ARTM (README, "Measured
       results").
   * - R8
     - Both fakeram macros clocked on every edge cost more than an ARTM channel's datapath and break the 3 %
       target for a disabled channel.
     - high
     - Each macro is clocked through its own gate inside ``cw_sram_1p``, enabled only on access cycles.
     - The gated-clock assertions of the ``cw_sram_1p`` checker in every test that uses a RAM, and the
       ``cw_sram_1p`` proof. ``make power`` measures the disabled channel (README, "Measured results").
   * - R9
     - The FIFO holds b0 to b63, the sink stalls and b64 to b99 are dropped. A flag on the next bit delivered
       marks b0, not b100. A counter clear in the same cycle as a drop double-counts.
     - high
     - A discontinuity bit is stored in every FIFO entry and written with the first bit after the gap. An
       increment and a clear in the same cycle leave the counter at 1.
     - ``test_output.py``, ``test_top.py::test_cw_demod[output_overflow]`` and the ``cw_out_buffer`` proof
       (order, count balance, discontinuity, increment against clear).
   * - R10
     - An ARTM flush at D = 48 hands out up to 110 bits at once and a 64-entry FIFO drops some of them even with
       the sink at line rate.
     - medium
     - 128-entry FIFO, a reversal buffer that holds a whole final traceback, and new-trellis decisions that
       never overwrite a word the final traceback still reads.
     - ``test_top.py::test_cw_demod[artm_flush_at_depth_48]`` (three flushes of a running ARTM channel with the
       sink at line rate, DROP_COUNT 0, every bit against the model), and
       ``test_acs.py::artm_final_traceback_at_line_rate`` (two 55-symbol final tracebacks at D = 48 with a bit
       taken every 24 cycles, no drop, FIFO peak 106 of 128).
   * - R11
     - One channel is past 40,000 cells, and four channels would take hours and about 60 GB to route.
     - medium
     - Layout runs unit by unit from one configuration and SDC, and the full design is synthesized and timed.
     - ``make synth`` of the full design and ``make pnr UNIT=cw_xxx`` with ``make pnr-report``. The units laid
       out so far and their results are in :doc:`verification` ("Layout"), so ``make pnr`` is covered in part.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - At 80 Msample/s a meter that releases at most one sample every 6 cycles never works off a backlog. Every
       hold (a flush, a cache load, a short symbol) leaves samples in the input FIFO for good, and once it is
       full a real-time source has to discard samples.
     - high
     - The meter releases one sample every 5 cycles when credit allows, and every sample-rate unit takes a
       sample every 5 cycles, so a backlog drains at one sample per 30 cycles of an 80 Msample/s source. The
       survivor memory traces out a flushed trellis while the new one runs, so the ACS does not wait for the
       final traceback.
     - ``test_front.py`` (back-to-back input released exactly every 5 cycles),
       ``test_top.py::test_cw_demod[input_pause_and_burst]`` and ``[real_time_source_through_holds]`` (SOQPSK-MIL
       at 80 Msample/s from a source that discards a sample arriving while the previous one waits, through
       reacquisitions and flushing epochs at depth 48, nothing discarded), and the same for SOQPSK-TG with the
       short windows (``[tg_real_time_source]``). ARTM at 10 Msym/s with 8
       samples per symbol from the same source (``[artm_real_time_source_holds]``) discards nothing through a
       parity retry, flushing changes of depth between 48 and 40, a cache load of new taps and a gain epoch.
   * - S2
     - Software enters HOLD while the MF bank loads its pulse cache. The core clock stops with the load
       holding the coefficient RAM, so every later APB access to the RAM waits forever.
     - high
     - The channel keeps its core clock running in HOLD until a running load has captured its last word, and
       only then gates it.
     - ``test_mf_bank.py::test_mf_bank[frozen_load_keeps_apb_bound]`` at the unit, and
       ``test_top.py::test_cw_demod[power_states_beside_running_channels]`` at the top level (HOLD written
       during the cache load of a flushing epoch, the core clock runs on past the HOLD write and stops at most
       8 edges after the end of the load, coefficient reads in HOLD take 5 cycles, bits after RUN identical to
       the model).
   * - S3
     - ARTM needs one pulse set per index (4/16 and 5/16), 18 filters in all, but the proposal gave it one set of
       four slots loaded once per epoch, so every second symbol used the wrong pulses.
     - high
     - Slots 8 to 11 hold the even set and 12 to 15 the odd set. The cache holds both, and each symbol's
       parity bit selects one (:doc:`numerics`, "Matched-filter bank").
     - ``test_mf_bank.py::test_mf_bank[every_mode]`` (ARTM even and odd sets by parity).
   * - S4
     - The locked flag was sampled from live status at the output, so a stalled sink changed which bits were
       marked locked.
     - medium
     - The locked flag belongs to the symbol. The sequencer hands it to the survivor memory with each symbol,
       and it travels with the traced symbol into its own FIFO entry.
     - ``test_top.py::test_cw_demod[bit_identical_4000_symbols]`` compares the locked flag of every bit with
       the model under random output stalls.

Found when the detectors were joined
------------------------------------

These cases were found by the top-level tests and the model sweeps once PCM/FM and ARTM ran through a whole
channel. Both have a fix in the design now.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - T1
     - PCM/FM at 20 Msym/s and 4 samples per symbol. The centred 24-tap SRC window of record ``m`` ends 30
       interpolants after the start of symbol ``m``, so the record is complete only about 36 cycles before
       its loop event is due at ``A(m + 8)``. The MF burst, the hypothesis preparation, the trellis pass, the
       decision and the loop update take about 65 cycles one after the other, so the meter holds the input
       on every symbol and the channel runs at about 55 cycles per symbol against 24. With the full 32-tap
       windows at 8 samples per symbol the record ends after the loop event is due, and a symbol takes about
       146 cycles.
     - high
     - The loop delay depends on the mode (:doc:`numerics`, "Feedback timing"). PCM/FM uses ``L = 12`` and
       SOQPSK-TG ``L = 10``, while SOQPSK-MIL and ARTM keep 8. Tracing ``[tg_real_time_source]`` showed the
       same cause there, the meter waited for the loop event on most symbols. The event of a symbol carries
       the correction computed ``L`` symbols earlier, with ``L`` of that symbol's own epoch. The meter counts
       the corrections it has taken from its queue, so where ``L`` grows at a change of mode a few symbols
       carry no correction, and where it shrinks the meter drops the corrections it passed over.
     - ``test_top.py::test_cw_demod[pcmfm_throughput]`` (24 cycles per symbol, no INPUT_STALL),
       ``[tg_real_time_source]`` (no sample discarded), ``[mode_and_depth_changes_live]`` (SOQPSK-MIL, ARTM,
       PCM/FM and SOQPSK-TG in turn, so ``L`` grows and shrinks, bit-identical with the model), and the
       checks ``EventMatchesSymbol``, ``EventHeadInOrder`` and ``DropOnlyPassedOver`` of
       ``cw_ingress_checker``. ``test_front.py::front_random`` changes the mode at random epochs.
   * - T2
     - ARTM started on the wrong index parity. The trellis finds a path whose decided correlation is as large
       as on the right parity, so the lock metric passes the lock-on threshold, the sequencer goes to TRACK
       and LOCKED, and the parity retry, which runs only when PHASE_ACQ runs out of dwell, never runs. The
       bits are wrong at a rate near 0.2.
     - high
     - In ARTM the lock filter ``L_i`` takes the ACS distance ``d*`` of the best state, clamped to 20 bits,
       in place of ``|C_i|`` (:doc:`numerics`, "ARTM lock metric"). ``cw_acs`` latches ``d*`` with the best
       state, the loop input carries it (``best_distance``) and ``cw_acq_seq`` filters it. ``M`` then settles
       at 0.66 of the decided correlation on the right parity, 0.35 on the wrong one and 0.29 with the timing
       0.3 symbol off, so with thresholds of 0.5 and 0.38 a false start runs out of ``phase_dwell`` and the
       retry runs.
     - ``test_acs.py`` checks ``d*`` of every ARTM symbol against the model, ``test_detector.py`` and
       ``test_branch_metric.py`` the loop input field, and ``test_loops.py`` the lock filter on it. At the top
       level ``test_cw_demod[artm_wrong_parity_start]`` starts on the wrong parity with no fade, flips once
       and locks on the right one with every bit identical to the model. ``[artm_lock_from_random_start]``
       checks that no start locks on a false trellis. ``make lock-artm`` gives the lock metric levels and the
       lock rate over random starts.

Review of the fourth-power frequency discriminator
--------------------------------------------------

This review covers the discriminator proposed at the end of :doc:`numerics` ("Acquisition pull-in"), the turn
of ``x(n)^4 * conj(x(n-1))^4`` on the on-time interpolant, run in FREQ_ACQ. It was worked from the
specification and the reference documents only, with no RTL. The figures come from a small NumPy probe of
the waveforms of the reference documents at the symbol rate, not from the bit-exact model. The probe assumes
noise white over the sample rate in front of the interpolator, unit amplitude, a first-order loop of 0.01 per
symbol with a delay of 12 symbols, and 100 runs of 300 symbols per point. Where it quotes a residual, that is
the standard deviation of the carrier error at the end of FREQ_ACQ in percent of the symbol rate, against the
0.8 % that the cross-product FLL leaves today.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - F1
     - SOQPSK-MIL at 12 dB, +2 %, timing exact. The interpolant has no filter in front of it, so its SNR is
       Es/N0 less ``10 log10`` of the samples per symbol, 6.0 dB at 4 and 3.0 dB at 8 (3.0 and 0.0 dB at the
       9.0 dB of BER 1e-4). The fourth power costs 16 to 23 dB on top, leaving -10 dB, -16 dB, -16 dB and
       -23 dB. The FLL then ends FREQ_ACQ with a residual of 3.0 % to 3.8 % at 4 samples per symbol and 17 %
       at 8, worse than today. Taking the angle in place of the power gives 0.8 % and 1.1 %, no better than
       today, and the angle noise wraps past +-1/8 cycle per symbol so often that the slope drops to about a
       quarter (+2 % ends at +1.0 %). With the noise limited to the symbol rate before the fourth power the
       residual is 0.3 % for the power and 0.1 % for the angle at 12 dB, and 0.7 % and 0.4 % at 9.0 dB.
     - high
     - Done. A boxcar over the last four interpolants (``CW_FREQ_DISC_TAPS``) takes the noise to about the symbol
       rate, and the CORDIC works on its sum (:doc:`numerics`, "Frequency discriminator"). On noise-free data the
       boxcar leaves 0.8 to 1.1 rad rms of self-noise in the turn of the chosen phase in both modes, about as
       much as the noise at 12 dB, and a boxcar of 2 or 8 did worse in the floating-point probe.
     - ``make acquisition`` reports the carrier error at the end of every FREQ_ACQ. With the recommended settings
       it is 0.26 % rms for SOQPSK-MIL and 0.58 % for SOQPSK-TG (0.95 % and 0.99 % with the cross-product FLL),
       so the 0.1 % of F7 is not reached (:doc:`known_issues`).
   * - F2
     - SOQPSK-MIL with the timing a quarter and half a symbol off. In FREQ_ACQ the timing loop runs on
       trellis decisions taken with up to 2 % of carrier offset and without its integrator, so the on-time
       interpolant lies wherever the start put it. The mean of the discriminator falls to 0.41 of its on-time
       value at a quarter symbol and to 0.02 at half a symbol. Without noise a +2 % start still has +0.6 % and
       +1.9 % left after 300 symbols. At 12 dB and half a symbol the stage has no restoring force and its noise
       walks the FLL to a residual of 5.7 %, worse than today. Note that ``I_timing`` keeps its wound-up value
       through a reacquisition, so after the fast-clock false lock of :doc:`known_issues` (up to 2,600 ppm)
       the timing slides 0.8 symbol during the next FREQ_ACQ and passes through the null on exactly the starts
       that need a second attempt.
     - high
     - Done in another form. The stage takes the turn of each phase against the same phase one symbol earlier,
       but uses the phase whose turns have been quietest, not the sum. In the probe the sum of the four phases
       wrapped at random on the phase in mid-transition and ended FREQ_ACQ 0.5 % to 0.7 % off for SOQPSK-MIL and
       2 % to 3 % off for SOQPSK-TG. ``I_timing`` is now cleared on a reacquisition and a loss of lock.
     - ``dv/model/tests/test_frequency_discriminator.py::test_quietest_phase_follows_the_timing`` and the four fixed starts of
       ``make acquisition`` with the timing half a symbol off at +2 % and -2 %. All four lock in both modes, and
       at 4 samples per symbol SOQPSK-MIL ends FREQ_ACQ within 0.1 % on both.
   * - F3
     - SOQPSK-TG on the on-time interpolant. The windows place the PAM pulse of symbol ``m`` from interpolant
       ``4m`` (a 12-tap ``g0`` window from tap 12 is centred at 4.5 T of the 9 T pulse), so the on-time
       interpolant lies a whole number of symbols from the centre of each TG frequency pulse. The symbol in
       mid-transition there adds about half of its quarter turn, which the fourth power makes a half
       turn. The mean is -0.015 of the ideal without noise, and a +2 % start ends FREQ_ACQ at +2.0 %. The best
       instant is half a symbol later (interpolant phase 2, mean 0.43), but its self-noise alone is 1.25 rad
       per symbol, and even with the noise filtered as in F1 the residual is 0.5 % to 0.65 % at 12 dB and 1.1 % at
       9.4 dB. SOQPSK-TG is the mode with most misses, and the stage gains it little.
     - high
     - Done by the phase choice of F2, which finds the best instant of SOQPSK-TG on its own. The slope there is
       about half that of SOQPSK-MIL.
     - ``make acquisition`` (SOQPSK-TG) locked 183 of 200 starts with the stage on the two-state trellis,
       against 160 without it. With the recommended settings of this release it locks 200 of 200
       (:doc:`verification`, "Acquisition in the model").
   * - F4
     - PCM/FM and ARTM with the stage running. In PCM/FM (probed with an unfiltered NRZ pulse) a symbol turns
       the phase by +-0.7 pi, which the fourth power makes +-0.8 pi, so the mean is -0.60 on time and -0.79 at
       a quarter symbol. The gain is negative and the loop drives the NCO away from the carrier to the wrap at
       1/8 cycle per symbol (12.5 %). In ARTM the indexes 4/16 and 5/16 with quaternary data and the 3RC pulse
       leave a mean below 0.05 at every timing, so the stage feeds pure noise into ``F_fll``. Neither mode is
       served. A data-free power for ARTM would need the 32nd power for its pi/16 grid, and the 3RC pulse keeps
       the phase off any grid at the symbol instants.
     - high
     - Done. The stage runs only in an epoch of mode SOQPSK-MIL or SOQPSK-TG with ``freq_disc_enable`` set, and
       the step is gated by the epoch of the symbol that computed it. PCM/FM and ARTM keep the cross-product FLL,
       and ARTM stays a known miss.
     - ``dv/model/tests/test_frequency_discriminator.py::test_disabled_stage_leaves_the_cross_product_fll``. The PCM/FM and
       ARTM settings leave the stage disabled, so their model runs do not change. The PCM/FM lock figures now
       come from the PCM/FM steps of ``make acquisition``, and ``make lock-artm`` was run again for the ARTM
       acquisition (:doc:`verification`, "Acquisition in the model" and "ARTM acquisition in the model").
   * - F5
     - Amplitude and word width of the power form. The gain grows with ``|x|^8``, so an amplitude 1.4 dB away
       from the AGC reference changes it by a factor of 12.6. With a delay ``D`` of about 12 symbols a
       first-order loop is stable only below ``2 sin(pi / (2 (2D + 1)))``, about 0.126, so a nominal 0.01
       oscillates 1.4 dB above the reference and pulls +2 % in only to +1.6 % in 300 symbols 1.4 dB below it.
       The AGC starts from ``agc_gain_init`` and settles during this same FREQ_ACQ. The 12-bit interpolant gives
       a 25-bit square, a 49-bit fourth power (about 2^38 at the AGC level of 724 LSB) and a 98-bit product,
       and the proposal gives no rounding or saturation for any of them, so the model and the RTL are free to
       differ.
     - high
     - Done. The angle form with a vectoring CORDIC of 14 iterations, 2 guard bits, 18-bit operands and the
       arctangent table in 2^-16 turn, given bit-exactly in :doc:`numerics`. The turn is ``wrap_16(4 * (theta -
       h))`` and does not depend on the amplitude.
     - ``dv/model/tests/test_frequency_discriminator.py`` checks the table, the angle against ``atan2`` at several amplitudes
       and the corners of the input range. ``dv/tb/freq_disc/test_freq_disc.py`` checks every step of the RTL
       stage against the model at full scale and at the AGC level, and
       ``test_cw_demod[disc_bit_identical_across_freq_acq]`` runs the channel bit-identical through FREQ_ACQ.
   * - F6
     - Units of the update. ``F_fll`` is in 2^-32 turn per sample, while the discriminator gives 4 times the
       turn per symbol. The conversion needs the samples per symbol, which can be any value from 4 to 8
       (6.15 at 13 Msym/s and 80 Msample/s), and the proposal gives no gain or rule for it.
     - medium
     - Done. Register FREQ_DISC (0x08C) with MANT, SHIFT and ENABLE, a gain ``g(D, mant, shift)`` with
       ``sat_32``, and its mapping to a loop gain per symbol with the samples per symbol folded in
       (``cwmodel.freq_disc.register_value``).
     - ``test_register_value`` in ``dv/model/tests/test_frequency_discriminator.py``. The register joined the interface tables
       and the top-level register test with the register commit.
   * - F7
     - The stage beside the cross-product FLL and the frequency aid. Both discriminators would update
       ``F_fll`` in FREQ_ACQ, and the cross-product keeps adding its data wander of 0.8 %. It has no off value
       (an ``fll_shift`` of 31 still moves the register) and ``fll_shift`` belongs to the epoch, so the
       sequencer cannot turn it off, and the order and saturation of two updates on one sample are not
       defined. The frequency aid of PHASE_ACQ is what drags the carrier away today (start 52 from 0.25 % to
       2.2 %, SOQPSK-MIL at 9.5 dB from below 0.3 % to between 1 % and 2.3 %). The stage stops with FREQ_ACQ and the
       aid then runs as before, so the proposal does not remove its false equilibria.
     - high
     - Done. The cross-product update is 0 in a SOQPSK epoch with ``freq_disc_enable`` set, and the recommended
       settings have ``freq_aid_dwell`` 0. The residual is 0.26 % and 0.58 % rms, not 0.1 %.
     - ``make acquisition`` with the traced SOQPSK-TG starts 25 and 52, which lock at symbols 812 and 2,035, and
       ``test_steps_only_in_freq_acq_and_only_through_events`` for the update rule.
   * - F8
     - Timing of the update. The proposal gives no application index. If the estimate rides the loop event
       of symbol ``n + L``, the last estimates of FREQ_ACQ reach the NCO on the same sample as the freeze of
       that state change, while the FLL runs only "when the sequencer state in effect at NCO sample ``j`` is
       FREQ_ACQ", so one reading applies them and another drops them. A change of mode also skips or delays
       corrections, and ``x(n - 1)`` has no rule across a flush, an epoch or a reacquisition.
     - medium
     - Done. Field ``fll_step`` of the loop correction of symbol ``n``, an event of symbol ``n + L`` gated by
       ``st(n)``, added after the per-sample update of its sample with ``sat_32`` whatever the FLL state, and
       skipped with its correction where ``L`` shrinks. The stage state starts at 0 and is kept across flushes,
       epochs and reacquisitions. :doc:`numerics` gives an example of a FREQ_ACQ exit.
     - ``test_steps_only_in_freq_acq_and_only_through_events`` checks the gate and that ``F_fll`` moves only by
       the steps at their application samples in the model. ``front_disc_steps`` in
       ``dv/tb/front/test_front.py`` checks the steps beside the cross-product FLL and in saturation, and
       ``test_cw_demod[disc_bit_identical_across_freq_acq]`` and ``[disc_tg_bit_identical_across_freq_acq]``
       cross the end of FREQ_ACQ. :doc:`architecture` shows the path through the step table.
   * - F9
     - Cost at 480 MHz. The power form needs 6 real products per interpolant used (8 with the whole complex
       product), so 24 to 32 per symbol with the four-phase sum of F2. At 20 Msym/s there are 24 cycles per
       symbol, which takes two multipliers per channel at up to 25 by 25 bits. The four multipliers of the
       MF bank carry 88 products per symbol at 20 Msym/s in PCM/FM and those of the branch-metric unit belong
       to the trellis, so none is spare.
     - low
     - Done. The stage has no multiplier, a CORDIC of 14 shift-add iterations and a few accumulators. Note that
       it runs in every state of an enabled SOQPSK epoch, because the state of a symbol is not known when its
       interpolants arrive, so it is not idle in TRACK.
     - ``make power``, see D2.
   * - F10
     - Dwell budget. The stage runs in 300 of the 1,000 symbols of an attempt. Today's rates correspond to
       about 0.69 (SOQPSK-MIL) and 0.46 (SOQPSK-TG) per attempt if attempts are independent, and no miss in
       200 starts needs at least 0.83. Removing the aid (F7) allows an earliest lock at
       ``freq_dwell + track_dwell + 1`` (429 with today's dwell). A ``freq_dwell`` of 600 for a lower
       residual keeps that at 729, but with ``phase_dwell`` at 700 only two attempts fit,
       since the third could lock no earlier than 3,329.
     - medium
     - Done. ``freq_dwell`` 500 and ``phase_dwell`` 500, so three attempts fit, with earliest locks at 700,
       1,700 and 2,700 symbols in SOQPSK-MIL now that TRACK waits for the first slope window.
     - ``make acquisition``: 196 of 200 SOQPSK-MIL and 183 of 200 SOQPSK-TG starts locked on the two-state
       trellis, and 200 of 200 in both modes lock with the recommended settings of this release
       (:doc:`verification`).

At 0 % offset we found no bias in the SOQPSK modes, because the mean of the turn is symmetric in the
offset. The stage is now in :doc:`numerics` and in the bit-exact model with all of the changes above, except
that it picks one phase in place of the four-phase sum (F2), and ``make acquisition`` shows the gain, so it can
go to RTL. It misses the residual of 0.1 % that F7 asks for.

Review of the four-state SOQPSK trellis
---------------------------------------

This review covers the SOQPSK trellis that keeps both path classes (:doc:`numerics`, "Branch metrics and
trellis, SOQPSK" and "One symbol late"). It was worked from the specification and the requirements only, with
no RTL and no model code. The figures it quotes are those of the specification, recomputed by hand.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - C1
     - SOQPSK-MIL at 4 samples per symbol in LOCKED with the recommended TIMING_LIMIT of 644,245 (300 ppm of a
       ``counter_step`` of 2^31), and the carrier turned by a quarter turn. The old class keeps the lead until
       the new one has climbed the floor. It gains about a third of the decided correlation (11,586) per
       symbol, so ``2^18`` takes about 68 symbols, which matches the 34 to 80 measured. All that time the late
       path biases ``e_t`` towards a fast clock, and the timing integrator reached 7.4e5, which is 345 ppm. With
       the limit on, this is a loss of lock with a flush and a new attempt, so the channel is out for at least
       729 symbols (629 with the discriminator settings) instead of 80. The specification does not say whether
       the quarter-turn run had the limit on. Either it was off, or the run lost its lock, which the table
       does not show, and :doc:`known_issues` quotes the 340 ppm without comparing it with the limit.
     - medium
     - Partly fixed. SOQPSK-MIL now takes a limit of 700 ppm, chosen for the timing overshoot of a true lock
       in acquisition (:doc:`numerics`, "Acquisition pull-in"), and keeps its lock through the quarter turn.
       SOQPSK-TG keeps 300 ppm and loses it in one of three runs. Lowering ``CW_CLASS_FLOOR`` to ``2^17``
       would halve the takeover time and the wind-up, but the 9 dB frames and the clean open-loop starts
       would then have to be run again, because a lower floor lets noise hand the lead to the wrong class
       more easily. This is an RTL change and is not in this release (:doc:`known_issues`).
     - ``python -m cwmodel.soqpsk_class --no-starts --step --timing-limit``. The former run had the limit off,
       because the probe takes the settings of ``cwmodel.ber_fixed``, which clear ``timing_limit``. With 300
       ppm the lock was lost in all three SOQPSK-MIL runs, 60 to 78 symbols after the turn. With the
       recommended limits no SOQPSK-MIL run loses it (peaks of 316 to 344 ppm) and SOQPSK-TG seed 2 does, at
       symbol 1,058. ``test_soqpsk_class.py::test_quarter_turn_with_the_timing_limit_keeps_the_lock`` passes
       for SOQPSK-MIL and is an expected failure for SOQPSK-TG.
   * - C2
     - Quarter turn at a traceback depth of 48. The first block traced from a state of the new class hands out
       symbols ``r - D - 7`` to ``r - D``. When the takeover comes less than ``D + 7`` symbols after the turn,
       some of these lie before the turn, on the path of the new class, which then followed the data one
       symbol late. With a takeover 34 symbols after the turn, about 21 symbols before it are handed out from
       that path and about half of their bits are wrong, although the old class had them right. At ``D = 16``
       no such symbol is handed out. The figure of 1 to 29 bit errors does not say at which depth it was
       measured.
     - low
     - Give the depth of the quarter-turn run and run it at ``D = 16`` and ``D = 48``, so that the error count
       after a turn is known for both ends of the range.
     - The run of C1 was at ``D = 32``. ``python -m cwmodel.soqpsk_class --no-starts --step --depth 16`` and
       ``--depth 48``, with and without ``--timing-limit``, give the counts in the table below. ``D = 16``
       gives the most errors in every run and ``D = 48`` the fewest in SOQPSK-MIL. The symbols before the turn
       that the finding counts appear to be outweighed by the wrong decisions of the old class after the turn,
       which a deeper traceback hands out less often.
   * - C3
     - Cycle margin of the loop delay. ``L`` was sized for each mode on a margin of 12 cycles between the
       correction of symbol ``n`` and the earliest release of sample ``A(n + L)``, read with the two-state ACS.
       The four-state pass takes 11 cycles instead of 9, so SOQPSK-MIL (``L = 8``) and SOQPSK-TG (``L = 9``,
       at 80 Msample/s and 4 samples per symbol with the short windows) lose two cycles of that margin. No
       test checks the margin itself, only the throughput.
     - low
     - The margin is read with four states, and SOQPSK-TG, which fell below the rule of "Feedback timing" at
       ``L = 9``, runs at ``L = 10``.
     - The ``margin_`` top-level tests read the margin with a probe of the meter (:doc:`verification`,
       "Loop-delay margin"), and every mode keeps the rule, SOQPSK-TG with the short windows at 4 samples per
       symbol among them (``test_cw_demod[margin_soqpsk_tg_4_sps]``).
   * - C4
     - Open-loop lock metric. "Acquisition pull-in" gives unlocked peaks of 0.47 (SOQPSK-MIL) and 0.51
       (SOQPSK-TG) over 800 symbols, while the table of "One symbol late" gives 0.514 and 0.547 with two states
       and 0.519 and 0.559 with four. With 0.559 the SOQPSK-TG ``lock_on_threshold`` of 0.6 is 0.04 above the
       unlocked peak, not the 0.1 that :doc:`known_issues` states.
     - low
     - Quote one set of unlocked figures, from the four-state trellis and a named run, and correct the SOQPSK-TG
       margin in :doc:`known_issues`.
     - ``python -m cwmodel.soqpsk_class --no-starts --unlocked`` on the four-state trellis gives a mean and
       peak of 0.427 and 0.519 for SOQPSK-MIL and 0.470 and 0.559 for SOQPSK-TG. These are now the figures
       of :doc:`numerics`, and :doc:`known_issues` gives the SOQPSK-TG margin as 0.04.

The quarter-turn runs of C1 and C2 turn the carrier by 90 degrees at symbol 1,000 of a channel that runs at
15 dB and 4 samples per symbol in LOCKED, with seeds 1 to 3. Symbols are counted from the turn. The first
table shows when the other class took the lead with the limit off (the first symbol from which the best state
stays in that class for 16 symbols), and what the limit then did. The takeover and ``I_timing`` do not
depend on ``D``, because the loops run on the zero-delay decisions.

========== ==== ================= ================================ =============================
mode       seed other class leads largest ``|I_timing|``, no limit with ``timing_limit`` 644,245
========== ==== ================= ================================ =============================
SOQPSK-MIL 1    at 75             679,270 (316 ppm)                lock lost at 74
SOQPSK-MIL 2    at 80             703,759 (328 ppm)                lock lost at 78
SOQPSK-MIL 3    at 72             737,824 (344 ppm)                lock lost at 60
SOQPSK-TG  1    at 34             384,417 (179 ppm)                no loss
SOQPSK-TG  2    at 58             684,760 (319 ppm)                lock lost at 58
SOQPSK-TG  3    at 34             471,242 (219 ppm)                no loss
========== ==== ================= ================================ =============================

The second table counts the bit errors from 10 symbols before the turn to 500 after it, for seeds 1, 2 and 3.
The probe relocks at once after a loss, because its dwells are one symbol long, so the counts with the limit
leave out the attempt of at least 629 symbols that the recommended dwells would add.

=================== ====== ============= =============
``timing_limit``    ``D``  SOQPSK-MIL    SOQPSK-TG
=================== ====== ============= =============
0                   16     29, 38, 29    14, 29, 9
0                   32     21, 29, 19    1, 19, 2
0                   48     15, 17, 10    3, 9, 6
644,245             16     31, 40, 35    14, 29, 9
644,245             32     23, 31, 35    1, 19, 2
644,245             48     17, 19, 35    3, 9, 6
=================== ====== ============= =============

We worked the following cases through the definitions and found them as specified. A fresh trellis starts
states 0 to 3 with phases 0, 1/4, 1/4 and 0 turn, which puts them in classes 0, 0, 1 and 1, and both
candidates of an ending state keep the class, so the class of the signal is present at every carrier quarter
turn. A half turn within a class is absorbed by a short error event, as in the two-state trellis. At the wrap,
with ``lambda_best = 0x000100`` the floor is ``0xFC0100``, a metric of ``0xFD0000`` is kept and one of
``0xFB0000`` is lifted, as the modular rule intends. Every predecessor then lies within ``2^18`` below
``lambda_best``, and a branch metric is below ``2^17`` in magnitude, so the new metrics span at most ``2^19``, as
claimed. A tie between classes keeps the lower state, so class 0 gives the zero-delay decision, which costs
nothing. The floor cannot touch the leading class, whose two states stay within ``2^18 - 1`` of each other. A
flush ends the old trellis from the best of four states and starts the new one with ``lambda_best = 0``. The
class counts trellis symbols and never reads the tag parity, and every change of mode or of ``parity_offset``
flushes.

The four-state trellis can go to RTL as specified. C1 should be settled first, because it decides whether a
quarter-turn slip in LOCKED costs 80 symbols or a whole attempt. The repeat run with the limit lost the lock in
four of six runs, so C1 stays open.

Review of the angle-form frequency discriminator
------------------------------------------------

This review covers the stage that replaced the fourth-power proposal above, as :doc:`numerics` now specifies
it ("Frequency discriminator" under "FLL", and "Acquisition pull-in"), and checks each of F1 to F10 against
that text. It was worked from the specification only. The figures come from a small floating-point NumPy probe
of SOQPSK-MIL with the stage as specified (boxcar of four interpolants, angle, turn per phase, quietest phase,
fold), noise white over the sample rate, interpolants on the sample grid, a first-order loop of 0.015 per
symbol at ``kappa = 1`` with a delay of 12 symbols, 500 symbols of FREQ_ACQ, and 100 starts per point with
offsets uniform within +-2 % and a random timing. At 4 samples per symbol and 12 dB it ends FREQ_ACQ with
0.27 % to 0.29 % rms over two seeds, close to the 0.26 % of ``make acquisition``. The CORDIC was checked
against ``atan2`` on 160,000 random inputs and at the corners of the input range.

============ ===================== ====================================================================
row          answered              remark
============ ===================== ====================================================================
F1           in part               The boxcar limits the noise to about the symbol rate only at 4
                                   samples per symbol (D1).
F2           in another form       The quietest phase replaces the sum, and the starts half a symbol off
                                   lock. The ``I_timing`` clear it names is specified only in the
                                   version without the stage (D3).
F3           yes                   The phase choice finds the SOQPSK-TG instant on its own.
F4           yes                   Gated by the mode of the epoch that computed the step. The PCM/FM and
                                   ARTM settings leave the stage off, so their runs stand.
F5           yes                   The CORDIC is bit-exact. The largest ``|x|`` or ``|y|`` is 76,312, against
                                   131,071 for 18 bits, at ``s = (-8192, -8192)``. The angle error is at
                                   most 10 units above ``|s| = 1,000``, 37 above 250, 6 at the AGC level
                                   (``|s|`` near 2,900) and 4 at full scale.
F6           yes                   ``K = kappa * mant * S * 2^(2 - shift)`` recomputed. 246 and 18 give
                                   0.0150 at 4 samples per symbol, 246 and 19 at 8, and 160 and 18 give
                                   0.0150 at 6.15.
F7           in part               The cross-product update and the aid are off, but the residual is
                                   0.26 % and 0.58 % rms, not 0.1 % (listed in :doc:`known_issues`).
F8           yes                   The example of the exit holds (symbol 599, event of 607, NCO from
                                   ``A(607) + 4``). A restart now clears the stage (D4).
F9           yes                   No multiplier, and the stage runs only while the FLL run flag is set
                                   (D2).
F10          yes                   500 and 500 symbols, earliest locks at 700, 1,700 and 2,700.
============ ===================== ====================================================================

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - D1
     - SOQPSK-MIL at 8 samples per symbol and 12 dB. The interpolants come every second sample, so each
       carries the noise of one sample at an SNR of ``Es/N0 - 9 dB``, and the boxcar of four adds 6 dB, which
       leaves 9 dB instead of the 12 dB quoted for 4 samples per symbol (and about 10 dB at 6.15). The probe
       ends FREQ_ACQ with 0.52 % to 0.56 % rms at 8 samples per symbol and 0.37 % to 0.42 % at 6.15, against
       0.27 % to 0.29 % at 4. Without noise all three end near 0.045 %, so the difference is the noise. The
       cubic interpolator lowers the noise of an interpolant by up to 2 dB between samples, which narrows the
       gap but does not close it. The specification quotes one residual per mode over both rates.
     - medium
     - Report the residual of ``make acquisition`` per rate. If 8 samples per symbol is worse, take the
       boxcar over the derotated samples of one symbol at the sample rate (4 to 8 samples, a register
       value) and read it at the basepoint of each interpolant, so the stage uses every sample.
     - ``make acquisition``, which now splits the carrier error at the end of FREQ_ACQ by rate. Over every
       FREQ_ACQ of the 200 starts it is 0.28 % rms at 4 samples per symbol and 0.25 % at 8 for SOQPSK-MIL,
       and 0.63 % and 0.62 % for SOQPSK-TG, so 8 samples per symbol is not worse and the boxcar stays. The
       down-converter model of the testbench limits the noise to 1.25 times the symbol rate before it
       resamples, while the probe had noise white over the sample rate. A down-converter that passes noise
       over the whole sample rate has not been run.
   * - D2
     - Power in tracking. The stage runs in every sequencer state of an enabled SOQPSK epoch, because
       ``st(n)`` is known only after the interpolants of symbol ``n`` have passed it, so its CORDIC and
       filters toggle in TRACK and LOCKED, where every step it makes is dropped. R7 keeps SOQPSK under 40 % of
       an ARTM channel by stopping the FLL and the full-rate AGC detector in TRACK, and that target is not yet
       measured.
     - medium
     - Run the stage only while the state in effect at the sample-rate units is FREQ_ACQ (the FLL run flag,
       which changes at ``A(n + L)``), clear ``h``, ``q`` and the boxcar when it starts, and give ``D = 0``
       for a symbol whose boxcar or ``h[p*]`` has not been filled since then. Each FREQ_ACQ then loses about
       ``L + 2`` of its 500 symbols. Otherwise keep the stage as it is and measure its share in ``make
       power``.
     - Done as proposed. A symbol runs the stage when the flag is set at its basepoint ``s(m)``, and the
       stage clears when it starts, with ``D = 0`` for the first two symbols after a clear (:doc:`numerics`,
       "Frequency discriminator"). The RTL takes the flag from the events on the samples into the
       interpolator. ``test_freq_disc[fll_flag_and_restarts]`` checks the gating and the zero steps of the
       symbols that do not run, and the checker asserts that the flops hold when the stage does not run.
       ``make power TOP=cw_channel`` now gives the stage 0.05 mW of the SOQPSK-MIL channel, against 0.52 mW
       when it ran in every state.
   * - D3
     - The figures of the stage (196 and 183 of 200 true locks, the residuals, the fixed starts and the traced
       starts 25 and 52) were measured on the two-state trellis with no timing limit, because the stage was
       built before both. The four-state trellis alone moved SOQPSK-TG from 160 to 174 of 200, and the limit
       adds a loss of lock that the stage never ran with. Its four SOQPSK-MIL misses are locks lost within the
       check, which may be the case the limit acts on. The two versions of the documents also edit the same
       text. "Acquisition pull-in" gives an earliest lock of 729 on one and 629 on the other, the aid,
       discriminator and timing-limit paragraphs overlap, and the recommended settings table has PCM/FM
       columns in one version only. The ``I_timing`` clear that F2 asked for is in "Synchronization loops" in
       one version only. A text merge can therefore state lock figures for a configuration that has never run.
       With the worst SOQPSK-TG lock at 2,998 symbols, two inside the target, a small change can move starts
       across it.
     - medium
     - Merge the documents by hand, run ``make acquisition`` with the four-state trellis, the timing limit and
       the stage together, and replace the rows and residuals with those figures.
     - ``make acquisition`` on the merged design, with the four-state trellis, the timing limit and the stage
       together. Its figures replace the former rows in :doc:`verification`.
   * - D4
     - A flushing epoch from SOQPSK-MIL to SOQPSK-TG, or a change of ``counter_step``, restarts the sequencer
       in FREQ_ACQ, but ``h``, ``q`` and the boxcar are kept. The quietest phase depends on the pulse and on
       the windows of the mode (F3 found the SOQPSK-TG instant half a symbol from the on-time interpolant),
       so for some tens of symbols (``q`` has a time constant of 16) the stage can use a phase that lies in
       mid-transition in the new mode, whose mean slope the stage's own probe found to be negative. The
       first symbol also turns against an ``h`` of the old mode, which moves the carrier by up to 0.094 % of
       the symbol rate at a gain of 0.015.
     - low
     - Clear ``h``, ``q`` and the boxcar at a restart, as at the channel start, and give ``D = 0`` to the first
       symbol after a clear, so neither the start nor a restart steps on a stale angle.
     - Done as proposed, with ``D = 0`` and ``q`` held for the first two symbols after a clear, because the
       second still turns against angles of partial boxcars. ``test_freq_disc[fll_flag_and_restarts]`` draws
       epochs that change the mode or the counter step while the stage runs, and the checker asserts the
       clear. ``test_top.py::test_cw_demod[mode_and_depth_changes_live]`` passes with the stage enabled,
       but its changes come in LOCKED, where the stage is stopped, so a restart while the stage runs is
       covered by the unit bench only.

The gain mapping and the word widths hold at every rate. The stage answers F2 to F6 and F8 to F10, and F1 and F7
in part. It can stay in the model and in RTL, but the lock figures must be measured again on the merged
design before they stand in :doc:`verification`, and the residual at 8 samples per symbol must be known before
the target of F7 is judged. ``make acquisition`` now reports it (D1).

Review of the symbol-domain carrier phase
-----------------------------------------

Concrete cases were worked through the carrier phase ``Theta`` and the slope rule of the TRACK entry from the
requirements and the changed specification alone (rows T3 to T13). The rows V1 to V5 come from the earlier
review of the proposal for this change and say what is built now. The ARTM frequency estimator of V1
and V4 was superseded before it was built, by the timing and parity estimate of the ARTM acquisition
(:doc:`numerics`, "ARTM timing and parity estimate", and :doc:`verification`, "Superseded ARTM frequency and
parity estimator").

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - T12
     - With the recommended SOQPSK settings (``freq_aid_dwell`` 0, PHASE_SLOPE_LIMIT 274,877,907,
       ``freq_dwell`` 500) the transition table needs the lock metric, the dwell and the slope rule, while the
       sentence under it said that PHASE_ACQ goes to TRACK on the lock metric alone. The table gives LOCKED at
       symbol 692 and the sentence at 629.
     - high
     - The sentence names the slope rule. The dwell budget of "Acquisition pull-in" is restated for windows
       that start at ``t = freq_aid_dwell + L`` (earliest lock at 700 in SOQPSK-MIL, 701 in SOQPSK-TG).
     - ``test_top.py::test_cw_demod[track_entry_held_by_slope_rule]``,
       ``test_loops.py::test_loops_phase_slope``, ``test_sequencer.py::test_slope_rule_waits_for_a_quiet_window``.
   * - T13
     - At a reacquisition the sequencer text kept "the phase and timing steps computed from ``n``" while the
       carrier phase rule sets ``Theta(n) = 0``, and "Feedback timing" still listed a phase step in the loop
       correction. A reacquisition at ``n = 999`` with ``P(999) = 2^24`` gave two values of ``Theta(999)``.
     - medium
     - The text says that ``P(n)`` is dropped (``Theta(n) = 0``) and that only the timing step is kept, and the
       event's field list has no phase step.
     - ``test_loops.py::test_loops`` (every ``Theta`` beat against the bench model, which counts the clears),
       ``test_sequencer.py::test_carrier_phase_turns_records_three_symbols_later``.
   * - T3
     - The parity-flip and reacquire rows fired on a good lock that only failed the slope rule. ARTM on the
       right parity with ``phase_dwell`` 500 flipped to the wrong parity at ``t = 499`` because the window of
       ``t`` = 384 to 447 had failed, and then reacquired. SOQPSK and PCM/FM threw a held phase lock away.
     - medium
     - While ``M > lock_on_threshold`` both rows wait until ``t + 1 >= phase_dwell + 128``, so a held lock
       gets at most two more windows. The compare is exact on 17 bits.
     - ``test_loops.py::test_loops_slope_after_aid`` (locks that spend the extension and locks that enter
       TRACK in it), ``test_sequencer.py::test_held_lock_gets_two_more_windows``, checker
       ``DwellRowsWaitForLock``. No top-level test is built to reach the extension.
   * - T4
     - The recommended ARTM limit of 164,926,744 (0.06 %) used the SOQPSK lock-in of ``Kp / 8``. The ARTM
       detector saturates near ``+-pi/16``, so the tracking lock-in is about ``Kp / 32`` (0.031 % at 0.01), and at
       0.06 % the steady tracking error is 21.6 degrees, beyond +-11.25 degrees.
     - medium
     - An ARTM limit must not exceed half the tracking lock-in, 85,899,346 at the ARTM tracking gain of 0.02
       (42,949,673 at the former 0.01), with the reason in "Acquisition pull-in". The recommended settings of
       the former ARTM acquisition leave the rule off (0), because the noisy ARTM window sum held right-parity
       locks back even at 0.016 %. With the ARTM acquisition the limit applies to the fine-phase steps instead
       (:doc:`numerics`, "ARTM cells").
     - ``test_top.py::test_cw_demod[artm_bit_identical_8_sps]`` and ``[artm_bit_identical_4_sps]`` with
       ``artm_config``.
   * - T5
     - PCM/FM with ``freq_aid_dwell`` 250: the windows ended at ``t`` = 63, 127, 191 and 255, TRACK was
       allowed from ``t = 250``, and at ``t`` = 250 to 254 ``slope_ok`` came from the window of 128 to 191,
       inside the aid, whose integrator steps reach the NCO only ``L = 12`` symbols later. A stale
       ``slope_ok`` let TRACK start with a residual far over the limit.
     - medium
     - ``Sw``, the window count ``w`` and ``slope_ok`` are cleared at every PHASE_ACQ symbol with
       ``t < freq_aid_dwell + L``, so the first window starts at ``t = freq_aid_dwell + L`` (262 in PCM/FM).
     - ``test_loops.py::test_loops_slope_after_aid``,
       ``test_sequencer.py::test_slope_windows_start_after_the_aid_and_its_events``, checkers
       ``SlopeHeldDuringAid`` and ``SlopeClearDuringAid``, ``test_top.py::test_cw_demod[pcmfm_bit_identical_20_msym]``.
   * - T6
     - With a nonzero limit and ``phase_dwell`` below 64 the first window never ends, so TRACK is never
       reached and the channel reacquires for ever without a status bit.
     - low
     - The specification and the register description require ``phase_dwell >= freq_aid_dwell + L + 64`` with a
       nonzero limit. The recommended settings meet it (500 against 72 and 73, 650 against 326).
     - Not yet covered. It is a rule for software, and the block does not check it.
   * - T7
     - The integrator delay ``L'`` of the margin analysis counted ``L`` and the matched-filter latency on top
       of each other. SOQPSK-TG at 4 samples per symbol has ``L'`` near 6, not 12, and PCM/FM near 14, which
       moves the margins (TG 51.4 degrees, stated 62.5).
     - low
     - ``L'`` is derived from the event's application index and the centre of the ``y[0]`` window, and the
       margins of "Acquisition pull-in" come from the script with those delays.
     - ``python -m cwmodel.phase_pull_in --margin`` (55.9, 51.4, 69.3 and 58.9 degrees in acquisition for
       SOQPSK-MIL, SOQPSK-TG, PCM/FM and ARTM).
   * - T8
     - ``R = 0`` is not an identity turn (``p = 0`` reads cosine 16383 and sine 50), so ``y = (1000, 1000)``
       becomes ``(1003, 997)``. A design that bypasses the rotator at ``R = 0`` differs on the first three
       records and on every SOQPSK and ARTM record in FREQ_ACQ.
     - low
     - The specification says that the turn always applies and gives this example.
     - ``test_branch_metric.py`` (``first_records_after_reset``), against the bench's own turn.
   * - T9
     - The argument that ``Theta(m - 3)`` is in time assumed a preparation latency that was not stated. At 24
       cycles per symbol the branch-metric unit may take about 31 cycles, about 19 while the meter drains a
       backlog at the 5-cycle spacing.
     - low
     - The specification states the budget and that a late ``Theta`` only delays the preparation, with the
       values unchanged.
     - ``test_branch_metric.py`` (``carrier_phase_waits`` with the loops several symbols late,
       ``preparation_cycles`` against the cycle budgets).
   * - T10
     - Figures disagreed: ``|C|`` of about 16000 for SOQPSK-MIL against 11,586 in the settings, ``Kp / Ki`` near
       100 against 25 and 50, ``Kp`` near 0.15 against 0.2 in SOQPSK, ``D`` of 3 against 4 in ARTM, and the
       records that use ``r = 0`` after a restart.
     - low
     - The text gives 11,600, the ratios and gains of the recommended settings, ``D`` of 4 in ARTM and records
       503 to ``p + 2``.
     - Not yet covered. Text only.
   * - T11
     - VERSION still read 0x00000100 although the map gained PHASE_SLOPE_LIMIT (0x090) and the sequencer
       changed.
     - low
     - MINOR was raised to 1 (0x00000101) in the RTL, the C header and :doc:`interface`, and has been raised
       again since.
     - ``test_top.py::test_cw_demod[block_reset_in_traffic]``, which reads VERSION against the header.
   * - V1
     - ARTM timing 0.7 symbol late: the estimator finds the 4/16 symbols on even tags, the timing loop then
       moves them to odd tags, and PHASE_ACQ runs its whole dwell on the wrong parity (about 3 starts in 8).
     - high
     - The chosen phase is applied as a timing step in a stated direction in the same event as the FLL step,
       and the parity is named for the symbol count after that step.
     - Superseded before it was built. The timing and parity estimate applies its chosen phase as a slip of
       whole interpolants with the parity flip in the same event that enters the cell (:doc:`numerics`, "ARTM
       cells"), and ``test_top.py::test_cw_demod[artm_late_starts_4_sps]`` locks on a slipped cell with the
       right parity, bit for bit.
   * - V2
     - PCM/FM with the turn on the record: the feed-forward filter, whose main tap is five symbols back, makes
       the proportional delay 8, and at ``Kp = 0.16`` the margin is 17 degrees. The ARTM loop input is one
       symbol late.
     - high
     - Built. In PCM/FM ``r`` is added to the lane phases and to ``chi``, never to the records, and the
       specification gives each mode's whole proportional delay (3, or 4 in ARTM).
     - ``test_top.py::test_cw_demod[pcmfm_pull_in_without_fll]``, ``[pcmfm_bit_identical_20_msym]``,
       ``test_branch_metric.py`` (``pcmfm_records``).
   * - V3
     - SOQPSK-TG in LOCKED with ``Theta`` at 130 degrees when software changes the traceback depth: a clear
       at the flush turns the records by -130 degrees, and the tracking loop loses lock in a fair share of
       cases.
     - medium
     - Built. ``Theta`` is cleared only where ``I_phase`` is (entering FREQ_ACQ, a restart) and kept across a
       flush, a parity retry and an epoch that does not restart.
     - ``test_top.py::test_cw_demod`` ``[mil_depth_change_at_large_theta]``, ``[tg_...]``, ``[pcmfm_...]`` and
       ``[artm_depth_change_at_large_theta]``, bit-identical with no lock loss.
   * - V4
     - The ARTM estimator on ``y0`` at all four interpolant phases needs 200 products per symbol against the
       184 that the matched-filter bank has at 10 Msym/s, so the channel falls behind an 80 Msample/s source.
     - medium
     - At most two extra phases, or the extra phases cycled over blocks of symbols.
     - Superseded before it was built. The timing and parity estimate takes the angle of each interpolant on
       the CORDIC of the frequency discriminator and no matched-filter products, and
       ``[artm_cell_flushes_real_time]`` discards no sample of an 80 Msample/s source through eight cell entries.
   * - V5
     - SOQPSK-TG leaves FREQ_ACQ 0.4 % off. ``Theta`` holds the lock at ``Kp = 0.16``, then TRACK cuts ``Kp`` to
       0.02, which needs 72 degrees for the same offset, so the phase slips and the fast-clock false lock
       follows.
     - medium
     - Built. TRACK waits for a 64-symbol window in which the proportional steps add up to no more than
       PHASE_SLOPE_LIMIT (0.1 % of the symbol rate in SOQPSK-MIL and PCM/FM, 0.05 % in SOQPSK-TG, which now
       tracks at 0.01), with the fixes of T3 and T5.
     - ``test_top.py::test_cw_demod[track_entry_held_by_slope_rule]``, ``[mil_pull_in_without_fll]`` (the
       phase loop alone from +-2 %), ``test_loops.py::test_loops_phase_slope`` and
       ``test_loops_slope_after_aid``.

ARTM lock filter in LOCKED
--------------------------

The ARTM hold at the Eb/N0 of BER 1e-4 changed one rule of the sequencer (the lock filters run one shift
slower in LOCKED) and the recommended ARTM tracking gain (0.02 at a damping of 1). The cases below were worked
through it from the requirements and the changed specification alone.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - H1
     - Cases worked with no fault in the rule: ``lock_shift`` 15, which gives a shift of 16 against the 21-bit
       filters and the 5-bit shift of the RTL; the symbol that enters LOCKED (its update still uses
       ``lock_shift``) and the one that loses the lock (the clear wins); a live change of mode in LOCKED,
       which always restarts and clears the filters; a flush or PARITY_OFFSET epoch in LOCKED, which keeps the
       filters; a fade to noise, noticed about half as fast (375 symbols against 188 for a noise level of 0.32).
       Faults found: the tracking margins of the text still carried the former ARTM figure of 62.7 degrees,
       the ARTM dwells were given nowhere in the specification, and no RTL test runs a shift above 5.
     - low
     - Rule kept. The text gives 58.9 to 61.6 degrees for SOQPSK and PCM/FM in tracking and the ARTM dwells
       (600, 300, 128) in :doc:`interface`.
     - ``dv/model/tests/test_sequencer.py::test_artm_lock_filter_is_one_step_slower_in_locked_only`` (shifts
       5 and 16 in the model), ``dv/tb/loops/test_loops.py`` (shifts up to 5 in the RTL, and
       ``test_loops_slow_lock_filters`` with ``lock_shift`` 15, so 16 for ARTM in LOCKED, through a hold and a
       fade to a loss of lock), ``python -m cwmodel.lock_sweep --hold 100000`` (0 lock losses, least lock
       metric 0.44). A real ARTM loss of lock in LOCKED, from a signal at the top level, is not yet covered.

Found by proofs and gate-level simulation
-----------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - P1
     - ARTM, a non-flushing APPLY that changes only PARITY_OFFSET. Symbols 0 and 1 of the trellis carry tag
       parity 1, a flush at symbol 2 starts the final traceback, and the survivor memory traces symbol 0 with
       the parity of the trellis's first symbol xor the symbol offset (0), so it hands out state 18 where
       parity 1 gives 26. Found by a bounded proof of the output path with a free parity per symbol.
     - high
     - A change of ``parity_offset`` is a flushing change, so the parity alternates inside every trellis and
       the survivor memory may keep one parity per trellis (:doc:`numerics`, "Configuration epochs").
     - ``test_top.py::test_cw_demod[artm_parity_offset_apply]`` and ``[mil_parity_offset_apply]``, the
       ``ParityAlternatesInTrellis`` assertion of the survivor checker in every simulation.
   * - P2
     - The one-channel netlist started from X in Icarus: ``m_axis_tvalid`` goes X twelve cycles after the
       channel's core reset is released, because the mode of the record in preparation in
       ``cw_branch_metric`` had no reset and selects the multiplier jobs.
     - medium
     - The mode and adopt flag of the record in preparation are reset like other control state.
     - ``make gls`` (``bring_up_from_x``) on the netlist of the fixed RTL, which leaves reset and brings the
       channel up with every control output known. The later X of ``counter_kick`` is pessimism of Icarus in
       the matched-filter accumulator (:doc:`verification`, "Gate-level simulation").

Found by reading the RTL
------------------------

A read-only review of the RTL against the specification found the cases below. Each fix came with a test that
failed on the RTL before it and passes after it, except for L5 and L6, which change no behaviour.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - L1
     - AGC with ``agc_gain_min`` 5000 above ``agc_gain_max`` 3000, ``agc_gain_init`` 4096, reference 0, a
       window of one sample, attack shift 0 and the input (1000, 0) at every sample. The gain sum falls below
       both limits, and the clamp tested the maximum first, so the gain was 5000 from sample 5 where
       :doc:`numerics` ("AGC") gives 3000. The front testbench had the same order in its own model, so its
       random crossed limits could not catch it.
     - medium
     - The clamp takes the minimum first and then the maximum. The front testbench takes the clamp from
       ``cwmodel.fixed_front``, and the AGC checker asserts after every update that the gain is at most the
       maximum, and at least the minimum when the limits do not cross.
     - ``test_front.py`` (``front_agc_crossed_limits``, and the random sessions, which draw crossed limits
       in one configuration of ten), ``GainAtMostMax`` and ``GainAtLeastMin`` of the AGC checker.
   * - L2
     - APPLY and then HOLD written during a pulse-cache load. The load keeps the core clock running in HOLD, a
       sample still in the core gives a symbol strobe, and the snapshot was copied in HOLD (a load from edge
       1839 after the start, HOLD written at 1846 with PENDING high, the copy at 1852), where
       :doc:`interface` has the copy wait for RUN. The last core edge after a HOLD write has the same hazard
       without a load.
     - medium
     - The interpolator sees the pending flag only while POWER is RUN. The channel checker asserts that every
       take reaching the control unit was decided in RUN (``TakeOnlyInRun``).
     - ``test_top.py::test_cw_demod[apply_waits_through_hold]`` (APPLY and HOLD back to back in traffic),
       ``[apply_at_last_core_edge]`` (the last core edge after a HOLD write), ``TakeOnlyInRun`` in every
       top-level simulation. A load in HOLD can no longer meet a pending APPLY, because the start load ends
       before record 0 lets the first APPLY through and a staging load follows a take (row E2).
   * - L3
     - Control flops without a reset: the closed-trellis bookkeeping, write address and traceback position of
       ``cw_survivor``, the active configuration, load positions and issue counters of ``cw_mf_bank``, the
       flush and flip requests and decided basepoints of ``cw_interp`` and the pass contexts of ``cw_acs``.
       Flags with a reset kept them from being used before they were written, but control state must not
       rely on that, and an X there reaches the outputs in a simulation of the netlist.
     - medium
     - Each has an asynchronous reset to 0, with its enable as before. The data registers beside them (the
       counter kick, the staging word, the ring and the cache) stay without one.
     - ``test_top.py::test_cw_demod[control_flops_reset_in_off]``, which reads every one of these flops after
       ``rst_n`` and in OFF after traffic.
   * - L4
     - TAP_START.EL 15 with TAP_COUNT.EL 32, a window that ends at interpolant 47. The symbol at the head of
       the matched-filter queue waits for 47 interpolants while the ring holds at most 40, so
       ``s_axis_tready`` stayed low until a channel reset. Each TAP_COUNT field was checked, but never the end
       of the window.
     - low
     - APPLY is refused with PSLVERR when ``tap_start + tap_count`` of any pulse exceeds 34
       (``CW_TAP_WINDOW_MAX``), within the 36 that the ring always reaches and the end that the loop delay of 8
       allows (:doc:`numerics`, "Matched-filter bank"). The window check of the model uses the same limit.
     - ``test_top.py::test_cw_demod[apply_refuses_long_window]``.
   * - L5
     - The comments of ``cw_survivor`` and the memory table of :doc:`architecture` described words of 16
       symbols for 2 states, which no mode uses.
     - low
     - The survivor RAM holds 8 symbols per word for 4 states and one for 32. A block traceback at
       ``D = 48`` takes 64 cycles with 4 states, as ``steady_throughput`` of ``test_detector.py`` logs it.
     - Not a behaviour, nothing to test.
   * - L6
     - Filter indices and coefficient slots coded as literals in the slot map of ``cw_mf_bank``.
     - low
     - Named constants in the unit.
     - ``test_mf_bank.py``, unchanged.

Review of the ARTM acquisition
------------------------------

The ARTM acquisition went through three reviews. Two worked cases from the requirements through two forms of
the proposal: a first form with non-data-aided timing, FLL gears and a search over parity and carrier bins (rows
W1 to W5), and the per-survivor form that replaced it (rows X1 to X5). The third worked cases from the
requirements through the changed specification of "ARTM timing and parity estimate", "ARTM cells" and
"Per-survivor phase" (rows Y1 to Y7). That review ran beside the first RTL, not before it, and its fixes went
into the specification, the model and the RTL before they were joined.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - W1
     - A start at +2 % at 8 samples per symbol. The error of any frequency estimate from the data is bounded below
       by the random walk of the data phase, 0.32 / sqrt(N) cycles per symbol, or 1.2 % rms after 700 symbols, so
       about 29 % of starts fall outside a span of +-1.25 %, and a search over the whole span with bins of 0.5 %
       needs 3,600 symbols.
     - high
     - No frequency estimate or bin search is relied on. The per-survivor phase takes the whole +-2 % in the
       trellis, and the change of the best state's fine phase drives the NCO integrator.
     - ``make lock-artm`` over 200 starts per rate with offsets drawn over the whole +-2 %;
       ``test_top.py::test_cw_demod[artm_lock_from_random_start]`` (+2 % and -2 % at 8 samples per symbol) and
       ``[artm_late_starts_4_sps]`` (+2 % and -2 % at 4).
   * - W2
     - A residual of 0.2 % from the centre of a bin. A score over 96 symbols scatters by about 0.08 against a gap
       of 0.16 to the wrong parity, so the best of ten cells is right in only 52 % to 61 % of starts.
     - high
     - Nothing is ranked by the lock metric. PHASE_ACQ starts on the estimated timing and parity, and a cell is
       judged once, after ``cell_dwell`` symbols, against ``cell_threshold``, whose value comes from the lock
       metric of right and wrong cells in the model.
     - The lock-metric levels of ``make lock-artm`` (its last lines) and its worst lock time.
   * - W3
     - A start 0.45 symbol late. The timing derivative of ``|y0|^2`` has a self-noise near 1.1 symbol rms per
       symbol, so a loop quiet enough for 1/8 symbol needs 950 symbols from 0.45.
     - high
     - That derivative is not used. The timing comes from the contrast of the squared turns at four window
       phases and is applied as an interpolant slip, and the timing loop waits until the cell has passed.
     - ``test_top.py::test_cw_demod[artm_late_starts_4_sps]`` (0.45 symbol late at +2 %).
   * - W4
     - The search picks the right cell, the step into it clears the loops and the lock filters, PHASE_ACQ pulls
       in again, and the dwell ends before the lock metric has risen, so the retry flips to the worse parity.
     - high
     - Each cell is entered once and locks in place, with no re-entry and no flip that keeps loop state.
     - ``make lock-artm`` worst lock time; ``[artm_wrong_estimate_later_cell]``.
   * - W5
     - The wrong parity is picked. From PHASE_ACQ the decision-directed timing drags 0.3 to 0.4 symbol and the
       phase loop drags the NCO, and the retry keeps both, so the right parity starts near the false timing.
     - medium
     - Each cell entry clears ``I_phase``, ``Theta`` and the fine phases, and the timing loop waits for
       ``passed``, so a wrong cell drags nothing.
     - ``[artm_wrong_estimate_later_cell]`` (cell 0 forced onto the wrong parity). It fails today and is listed in
       :doc:`known_issues`: the wrong cell clears the cell threshold, so no later cell is tried within 3,000
       symbols, although every bit of the RTL matches the model.
   * - X1
     - A +2 % start on the right cell. The fine phases carry the offset, so the lock metric passes after about 200
       symbols while the NCO is still 0.3 % to 0.6 % off, five to ten times the tracking lock-in, and TRACK slips
       pi/8 every 10 to 20 symbols.
     - high
     - The fine-phase slope rule is always on in such an epoch, over windows of 256 symbols of the best state's
       fine-phase change, and TRACK needs both the lock metric and a passing window in the slow gear.
     - ``make lock-artm`` (the NCO error at TRACK entry of every start, and the BER after lock); the +2 % starts of
       ``[artm_lock_from_random_start]``.
   * - X2
     - A half-symbol timing step through the counter. The step is clamped to 0.34375 to 1.5 interpolants per
       sample, so one event moves the grid at most 21/128 symbol later or 1/8 earlier at 4 samples per symbol.
     - high
     - The timing moves by a slip of whole interpolants, always later, at the first basepoint at or after the
       event's application index, with the parity named for the count after the slip.
     - ``test_interp.py`` (slips of 1, 2 and 3, on a flip, against the bench model);
       ``[artm_late_starts_4_sps]`` bit for bit through the slip.
   * - X3
     - Two timing cells leave a residual of up to 0.25 symbol, outside the linear range of the timing error,
       where the lock metric stays below a middle threshold that is safe against the wrong parity.
     - high
     - The estimate names the timing on a quarter-symbol grid, and the cells try the runner-up and the third
       phase before the other parity.
     - The choice rates of :doc:`verification` ("ARTM timing and parity estimate");
       ``[artm_late_starts_4_sps]`` (0.25 symbol late at -2 %).
   * - X4
     - One pair of accumulators names the wrong parity in 22 % to 35 % of starts near half a symbol, because the
       contrast falls to 1.00 there.
     - medium
     - Eight accumulators, four window phases by two parities, and a squarer. Over 200 starts per rate at 12 dB
       the parity came out right in every start with sums of 512 symbols.
     - ``test_artm_timing_estimate.py``; the study of :doc:`verification`; ``test_freq_disc.py`` (the sample side
       against the model).
   * - X5
     - The proposal moved the best fine phase into ``Theta`` at TRACK entry. The sequencer decides TRACK well
       after the pass ends, and ``Theta`` turns records only three symbols on, so two fine-phase steps go unfolded.
     - medium
     - No phase is moved. The gear of the records from TRACK entry on is off, so the fine phases freeze, and the
       tracking loop works on the error measured after them.
     - The hand-over check of ``[artm_lock_from_random_start]`` (no bit error around TRACK entry); the loop
       checker's ``GearFollowsCell`` and ``GearOffInTracking`` (the gear sent at TRACK entry, for record
       ``n + 3``, is off, and so is every gear in tracking).
   * - Y1
     - Cells 0, 1 (other parity) and 2 (runner-up): the parity is right in every start, while neither ``p*`` nor
       ``p2`` is within 1/8 symbol in 3 % to 5 % of starts. Their cell 2 fails too, and the reacquisition that
       follows cannot lock within 3,000 symbols.
     - high
     - Four cells, by measured chance: ``p*``, ``p2``, ``p3`` and the other parity at the timing of cell 0.
     - ``make lock-artm`` (the cell that locked, per start); ``[artm_wrong_estimate_later_cell]`` (expected failure,
       see W5).
   * - Y2
     - A gear-down at a fixed time with the NCO still 0.5 % off. The slow gear lags by more than pi/8, the trellis
       carries the carrier in pi/8 turns, the steps sum to almost nothing, and the slope rule passes with the NCO
       far off.
     - high
     - The gear comes down only after a passing window in the fast gear, and TRACK waits for a passing window
       in the slow gear.
     - ``make lock-artm`` (NCO error at TRACK entry); ``test_loops.py`` ARTM acquisition cases.
   * - Y3
     - A restarting epoch (ARTM_ACQ.ENABLE 1 to 0) in PHASE_ACQ. The gear of the first three records of the
       new epoch was made by the old one, so a step lands in a trellis without the fine phase and leaves its
       phases off the pi/8 grid for good.
     - medium
     - The trellis takes a step only on a record whose own epoch is ARTM with the acquisition on, and the first
       three records after a restart have no gear.
     - The branch-metric checker (step 0 without the fine phase); ``[artm_acq_epochs_live]`` (SOQPSK-MIL in
       cell 0); ``[artm_acq_restarts_in_cell]`` (ENABLE 1 to 0 three symbols into cell 0, so that all three
       records carry the gear of the cell).
   * - Y4
     - PHASE_SLOPE_LIMIT 0 turned the rule off, so an ARTM cell that passed entered TRACK with the NCO off.
     - medium
     - In such an epoch the rule is always on, and a limit of 0 passes only a window whose steps sum to 0.
       :doc:`interface` gives the recommended ARTM values.
     - ``test_loops.py`` ARTM acquisition cases.
   * - Y5
     - The estimate is scored at its last symbol, but at 100 ppm the cells are judged up to 750 symbols later with
       the timing loop still, so a runner-up 0.1 symbol off drifts to the edge of the linear range.
     - medium
     - No change of rule. ``make lock-artm`` draws +100 and -100 ppm and reports the cell that locked.
     - ``make lock-artm``.
   * - Y6
     - EST_LENGTH_LOG2 of 13 or more saturated the 26-bit sums, so every ``D_p`` went to 0 and the decision was
       fixed whatever the signal.
     - low
     - The sums are 32 bits, which no value of the 4-bit field saturates.
     - ``test_artm_timing_estimate.py::test_longest_sums_never_saturate`` (2^15 energies of 2^16 - 1, in the
       sequencer of the channel model at FREQ_DWELL 65535 and EST_LENGTH_LOG2 15).
   * - Y7
     - The order of the slope update and the judge within one symbol was open, so model and RTL could enter
       TRACK one symbol apart.
     - low
     - The order is stated: lock filters, the slope rule with ``passed`` from before the symbol, then the first
       row of the table that applies, so TRACK never starts on the judge symbol.
     - ``test_loops.py`` ARTM acquisition cases (every symbol against the model).

Found by reading the ARTM acquisition RTL
-----------------------------------------

The RTL of the estimate, the slip and the per-survivor phase was read against the specification before the
sequencer was joined, without simulating it. The datapaths matched the specification bit for bit. The rows
below are what the reading found, with the fix.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - Z1
     - The package kept 26-bit estimate sums and three cells after the specification had moved to 32 bits and
       four cells, so ``k = 15`` saturated every sum and a start on the right timing and the wrong parity
       reacquired after cell 2.
     - high
     - ``CW_ARTM_EST_SUM_WIDTH = 32`` and four cells with ``p3`` and ``f3`` in ARTM_EST_RESULT.
     - ``test_loops.py::test_loops_artm_acq`` and ``test_loops_artm_estimate`` (sums past 2^26, every cell)
   * - Z2
     - ``artm_acq_enable`` restarted the sequencer in the RTL and the model but was not in the specification's
       lists, so a SOQPSK epoch that only toggled it restarted against the text.
     - medium
     - The specification lists it as a flushing and restarting field in every mode.
     - ``test_top.py::test_cw_demod[artm_acq_apply_flushing]``
   * - Z3
     - With ``artm_acq_enable = 0`` the tail-term jobs, the copy of the previous tail table, ``full_phase_s2`` and
       ``previous_s2`` still loaded on every ARTM record, against the rule that unused features do not toggle.
     - medium
     - Gated by the record's fine-phase flag; the best-phase registers keep only the 12 bits that the step reads.
     - The unit benches (values unchanged); not measured by ``make power``
   * - Z4
     - Three ACS assertions restated the assignments they checked, and the interpolator's drop check compared two
       counts that move together, so none of them could fire.
     - low
     - ``ArtmWrittenPhase``, ``ArtmBestPhaseStep``, ``BankWriteAfterScan`` and a beat-by-beat
       ``DropsNeverReachBank``, each shown to fire on a deliberate fault in a copy.
     - ``test_acs.py`` and ``test_interp.py`` with assertions on

Defects found on legal input
----------------------------

Each row below broke a rule of the specification on input that the specification allows. Each mend came with a
test that fails on the RTL before it and passes after it, except E7, which is a constraint and is covered by the
layouts.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - E1
     - SOQPSK-MIL at 8 samples per symbol with the early-late window from interpolant 15 with 21 taps (ending at
       36, then legal). The meter holds ``A(n + 8)`` until the correction of symbol ``n`` exists, and that
       record needs a sample at or after ``A(n + 8)``, so the channel took 80 samples and no more. The same
       holds for a live change into a mode with ``L = 8`` from an epoch whose windows end later.
     - high
     - APPLY refuses a window past 34 in every mode (``CW_TAP_WINDOW_MAX``), and the counter step never falls
       below ``11 * 2^26``, so the record is complete before ``A(n + 8)`` is needed (:doc:`numerics`,
       "Matched-filter bank").
     - ``test_top.py::test_cw_demod[long_window_refused]`` (36 refused, 34 runs bit for bit at 8 samples per
       symbol), ``[apply_refuses_long_window]``, ``[window_at_limit_steady_source]`` (a window ending at 34 at
       8 and 4 samples per symbol from a source that never pauses), ``[live_change_into_window_at_limit]`` (a
       live change from PCM/FM into SOQPSK-MIL, both ending at 34), the clamp of
       ``test_interp.py::test_interp[loop_events]``
   * - E2
     - A coefficient write made after an epoch had started reached that epoch, because the pulse cache was
       loaded only when the epoch's first symbol reached the head of the matched-filter queue. The first load
       after a channel start had the same timing.
     - high
     - The bank reads the new epoch's taps into a staging cache right after the epoch starts and copies them
       into the pulse cache when the first symbol reaches the head. The start set is loaded as the core leaves
       reset.
     - ``test_top.py::test_cw_demod[coefficient_write_after_epoch_start]``,
       ``[tg_coefficient_write_after_epoch_start]`` (slot 3 in SOQPSK-TG),
       ``test_mf_bank.py::test_mf_bank[writes_after_epoch_start]``
   * - E3
     - An APPLY written 50 to 150 cycles after POWER to RUN started an epoch at symbol 1 to 7, before record 0
       had reached the later units, which then took the new set for the records before it.
     - high
     - After a core reset the interpolator takes no APPLY until record 0 has reached the acquisition sequencer,
       the last unit that adopts the set with its first record. ``NoEpochBeforeStartSet`` checks it.
     - ``test_top.py::test_cw_demod[early_epoch_after_start]``, ``[early_artm_epoch_after_start]``, and
       ``[early_epoch_slow_source]``, which checks the new rule but also passes on the RTL before the mend
   * - E4
     - ``rst_n`` falling close to the edge that presents an APB coefficient write to the RAM. The asynchronous
       clear switched the address multiplexer, chip enable and write enable over separate branches of the reset
       tree, so another word could be written.
     - high
     - The flops that drive the RAM pins change only at clock edges. The access flops and the write flag clear
       synchronously, address and data have no reset, and the wrapper no longer gates the enable with
       ``rst_n``.
     - ``test_coef_ram.py::test_coef_ram[reset_during_write]`` (reset at five points of the write cycle, every
       word read back)
   * - E5
     - A soft reset or OFF. The always-on registers captured core flops in the cycle in which the core clear
       lands over untimed arcs, so an event could be counted in part.
     - medium
     - Every core value into an always-on flop or port is masked with the synchronous ``core_in_reset`` in
       ``cw_channel``, and reads the core's reset value while it is high.
     - ``test_top.py::test_cw_demod[late_core_clear_not_counted]``, ``CoreEventsMaskedInReset`` and
       ``CoreValuesMaskedInReset``
   * - E6
     - Two kinds of assertion fired on legal input. In the first, Verilator 5.052 shares one sampled variable
       across the instances of a generate loop for a generate-local antecedent of ``|=>`` or of an implication
       with ``$past`` in its consequent, and for ``$past`` or ``$stable`` of a generate-local signal, so
       instances 1 to 3 checked the wrong values. In the second, checkers compared values across a core reset
       that started and ended with the core clock stopped.
     - low
     - The checkers in generate loops of ``rtl/sva`` read only indexed vectors, in antecedents, consequents and
       sampled-value functions alike, and every checker is disarmed across a reset in which its clock had no
       edge, up to its first clock edge after it (``cw_checker_arm``).
     - ``test_top.py::test_cw_demod[count_clear_beside_other_counts]``, ``[count_clears_of_every_counter]``
       (each counter cleared beside the others), ``[core_resets_with_clock_stopped]``
   * - E7
     - The minimum port budgets (5 % of the period at the inputs, 2 % at the outputs) added up to more than the
       clock uncertainty, so a path between two units could miss hold by up to 96 ps with both units passing.
     - medium
     - Both minimum budgets are 0 (:doc:`verification`, "Layout").
     - ``make pnr`` of each unit on the new constraints, see :doc:`verification` ("Layout"). Hold is not timed
       on the assembled block, so between units it rests on the chip clock tree (:doc:`known_issues`)

Review of the mends
~~~~~~~~~~~~~~~~~~~

The cases below were worked through the proposed mends from the requirements alone before the mends were
joined.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - G1
     - A window limit of 32, first proposed, refused the recommended PCM/FM set at 8 samples per symbol, whose
       windows start at 2 with 32 taps.
     - high
     - Limit 34 with the step floor of E1. One interpolant past the on-time interpolant of ``n + 8`` is then
       decided by sample ``s(n + 8) + 5``.
     - ``[long_window_refused]`` at 34, ``[pcmfm_bit_identical_low_rate]`` at 8 samples per symbol
   * - G2
     - Short windows and a backlog bring the epoch's first symbol to the head of the queue before the staging
       burst has ended, and the copy would take a half-loaded cache.
     - high
     - The copy waits for the staging load's last word, and the symbol waits at the head.
     - ``test_mf_bank.py::test_mf_bank[writes_after_epoch_start]``, ``RecordFromEpochTaps`` of the bank checker
   * - G3
     - HOLD written so that the take is on the last core edge. The load request rises only after that edge, so
       the clock would stop with the staging load not started.
     - high
     - The load busy flag covers the take cycle and the reset, so HOLD keeps the core clock until the last
       read.
     - ``[apply_at_last_core_edge]``, ``[apply_waits_through_hold]``
   * - G4
     - The bit output was thought to adopt the set after the sequencer.
     - none
     - No change. The bit output reads no part of the pending set, and the mode of a bit comes with its
       survivor record.
     - ``[early_epoch_after_start]``
   * - G5
     - The synchronous clear of the RAM access flops samples the asynchronous ``rst_n``, and their data inputs
       come from flops that clear asynchronously, so a reset in the setup window can leave them metastable.
     - low
     - None beyond the usual synchronizer argument. A resolved flop gives one access or none with stable
       address and data. Listed in :doc:`known_issues`.
     - not covered, simulation cannot show it
   * - G6
     - ``s_axis_tready`` left the ingress FIFO through its clear arc, so the source could see a beat taken one
       edge after the last one that the table allows.
     - high
     - The ingress enable is masked with ``core_in_reset`` like the other core values.
     - ``InputClosedInReset`` in every top-level test, ``[each_reset_in_traffic]``
   * - G7
     - Masking STATE with zeros would read IDLE in reset, where the specification gives FREQ_ACQ.
     - medium
     - The masked values are the core's reset values.
     - ``[late_core_clear_not_counted]`` (STATE read after each reset), ``CoreValuesMaskedInReset``
   * - G8
     - With an input minimum of 50 ps and an output minimum of 0, first proposed, a path between two units kept
       only one uncertainty less the skew between their leaves.
     - medium
     - Both minimum budgets are 0, so such a path keeps one uncertainty whenever the leaves are less than one
       uncertainty apart.
     - ``make pnr``

Review of the joined mends
~~~~~~~~~~~~~~~~~~~~~~~~~~

A review of the RTL after the mends were joined found the case below. The rule that settles it was reviewed
once before it was built, and that review widened it from the epoch in which the slip lands to every symbol
between the slip's source and its event, and made the cut of ARTM pulses to 16 taps part of the
specification.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - H2
     - The slip of an ARTM cell entry still in flight at a change into SOQPSK-MIL lands in the new epoch. At
       5.0 to 5.33 samples per symbol its discards fall between the on-time interpolant of ``m_e + 8`` and the
       last interpolant of a window that ends at 34, which APPLY accepts, so the record of ``m_e`` needs a
       sample that the meter holds for its own correction, and the channel stops. An epoch of another mode
       shorter than the loop delay, followed by ARTM again, exposes it the same way.
     - high
     - A slip is applied only when every symbol from its source to its event is ARTM, and the meter clears it
       otherwise. ARTM windows end at 31 or earlier, because the bank takes at most 16 taps of an ARTM pulse.
     - ``[slip_into_window_at_limit]``, ``[artm_acq_epochs_live]`` (no discard in the SOQPSK-MIL epoch),
       ``test_fixed_channel_artm.py`` (slips dropped across a short epoch, kept across an ARTM epoch, a long
       ARTM pulse cut to 16 taps), ``test_front.py`` (the meter's slip against the rule, random slips)
