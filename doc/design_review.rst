Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan, and a second
set of cases was found later by reading the plan. Each row gives the failing case, its severity, the fix now in
the design and the test or run that covers it. "Not yet covered" means no test exercises the case today, and
the row says why.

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
     - Not yet covered. ``make power`` needs ARTM.
   * - R8
     - Both fakeram macros clocked on every edge cost more than an ARTM channel's datapath and break the 3 %
       target for a disabled channel.
     - high
     - Each macro is clocked through its own gate inside ``cw_sram_1p``, enabled only on access cycles.
     - The gated-clock assertions of the ``cw_sram_1p`` checker in every test that uses a RAM, and the
       ``cw_sram_1p`` proof. The power figure is not yet measured.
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
     - ``make synth`` of the full design (573,751 cells, no negative slack before placement). Every unit
       was synthesized and ten were placed with positive slack, and none was routed, so ``make pnr`` is not
       yet covered.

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
       reacquisitions and flushing epochs at depth 48, nothing discarded). SOQPSK-TG at the same rate still
       discards samples (``[tg_real_time_source]``, listed in :doc:`known_issues`). ARTM at 10 Msym/s with 8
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
       during the cache load of a flushing epoch, the core clock stops within two edges of the end of the load,
       coefficient reads in HOLD take 5 cycles, bits after RUN identical to the model).
   * - S3
     - ARTM needs one pulse set per index (4/16 and 5/16), 18 filters in all, but the plan gave it one set of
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
       SOQPSK-TG ``L = 9``, while SOQPSK-MIL and ARTM keep 8. Tracing ``[tg_real_time_source]`` showed the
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
       checks that no start locks on a false trellis, but fails on its lock time (:doc:`known_issues`). ``make lock-artm``
       gives the lock metric levels and the lock rate over random starts.
