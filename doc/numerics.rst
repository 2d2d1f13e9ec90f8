Channel numerics
================

This document defines every value a channel computes, exactly enough to build a bit-exact model without the
RTL. The RTL and the model must agree bit for bit whatever the gaps on the input and the stalls on the output,
so every rule here is written in sample and symbol indices, never in clock cycles. Widths and constants carry
their ``cw_pkg`` names. Configuration fields are the fields of ``cw_chan_cfg_t`` (registers in
:doc:`interface`).

Notation: ``>>>`` is an arithmetic shift right (rounds toward minus infinity), ``sat_N(x)`` clamps ``x`` to the
signed N-bit range, ``wrap_N(x)`` keeps the low N bits, and a rounding shift ``rsh(x, s)`` is
``(x + 2^(s-1)) >>> s`` for ``s > 0`` and ``x`` for ``s = 0``. All products are exact. Complex values are
processed per component, I then Q, with the same rule.

Every mode is specified.

Indices and the start of a channel
----------------------------------

A channel starts from its reset state when the channel core leaves reset (``rst_n``, OFF to HOLD or RUN, or
the soft-reset bit). Every counter and accumulator below starts at zero unless its section says otherwise.

``j`` is the input sample index, the number of samples the ingress meter has released since the start, kept
as ``wrap_16``. Every sample-rate unit sees every released sample once, in order, so ``j`` is the same at the
DC remover, the AGC, the NCO and the interpolator input.

``m`` is the symbol count. The interpolator stamps it on the on-time interpolant of every symbol, starting at 0,
kept as ``wrap_16``. ``s(m)`` is the interpolator basepoint (a sample index) at which symbol ``m`` was emitted.

Feedback timing
---------------

A value decided at symbol ``m`` (a loop correction, a sequencer state change, a new configuration epoch or a
flush) is an *event of symbol* ``m`` and reaches the sample-rate units at the application index

``A(m) = s(m) + CW_FEEDBACK_GAP`` with ``CW_FEEDBACK_GAP = 6``.

It applies to the NCO from sample ``A(m)`` on, and to the interpolator counter from basepoint ``A(m)`` on.
Events of different symbols never share an application index, because ``s(m)`` grows by at least two samples
per symbol.

The loop correction computed from the decision of symbol ``n`` (timing step, integrators,
sequencer state, flush and parity flip) is an event of symbol ``n + L``. The loop delay ``L`` depends on the
mode of the configuration epoch:

============ ===== ==============================
mode         ``L`` ``cw_pkg`` constant
============ ===== ==============================
SOQPSK-MIL   8     ``CW_LOOP_DELAY_SOQPSK_MIL``
SOQPSK-TG    10    ``CW_LOOP_DELAY_SOQPSK_TG``
PCM/FM       12    ``CW_LOOP_DELAY_PCMFM``
ARTM         8     ``CW_LOOP_DELAY_ARTM``
============ ===== ==============================

A longer delay costs the loops phase margin, so each mode gets the shortest ``L`` at which the correction of
symbol ``n`` is in the meter's queue at least 12 cycles (two samples at 80 Msample/s) before the meter could
release sample ``A(n + L)``, for 99 % of the symbols. This must hold at 80 Msample/s (a sample every 6 cycles)
at 4 samples per symbol and at 8, with the longest windows that keep up at that rate. The record of symbol ``n`` is complete with
interpolant ``4n + E - 1``, where ``E`` is the largest ``tap_start + tap_count`` among the pulses that the mode
uses with a tap count above 0, and the matched filters,
the trellis and the loops then take about a hundred cycles more. The few symbols below the margin
follow a hold, when the meter releases a backlog at the 5-cycle spacing, and the input FIFO absorbs them.

At 4 samples per symbol these are the short windows of the PCM/FM and SOQPSK-TG settings. Longer ones hold
the input for room in the matched filters whatever ``L`` is, and so do the three full 32-tap SOQPSK-TG
windows at 8 samples per symbol. SOQPSK-MIL (at 4 samples per symbol) and ARTM (at 8) keep ``L = 8``, which
covers windows up to about ``tap_start + tap_count = 21``, far beyond their pulses. A window that ends later, up to the limit of
"Matched-filter bank", makes the meter hold the input now and then, so the channel falls behind the source, but every value stays as
defined here.

The ingress meter makes these rules hold in hardware by holding a sample back until everything it depends on
exists. It releases sample ``j`` only when all of the following hold:

* at least ``CW_SAMPLE_SPACING = 5`` cycles have passed since the previous release,
* the interpolator input has taken sample ``j - CW_INFLIGHT_MAX`` (at most three samples in flight), so the
  interpolator has decided every basepoint up to ``j - 5`` and the NCO knows every ``A(m) <= j``,
* every event whose application index is at most ``j`` has been computed, and every correction skipped before
  it has been computed and dropped,
* the symbol stages have room for a symbol that the samples in flight might complete.

The last rule is a cycle-level credit whose exact form is free, because it changes timing only. An input that
stalls because of it sets the sticky input-stall status bit.

Note that a release spacing of 5 cycles is below the 6 cycles of an 80 Msample/s source. We chose it so that a
backlog built up during a hold (a flush, a cache load, a short symbol) drains again at the full input rate.

Delay at a change of mode
~~~~~~~~~~~~~~~~~~~~~~~~~

The event of symbol ``m`` carries the correction computed from symbol ``m - L``, with ``L`` of the epoch of
symbol ``m``, the one that carries it. Corrections are applied in order and at most once. A symbol for which
``m - L`` is negative, or whose correction was already applied, carries none, which covers the first ``L``
symbols after the start and the first ``L_new - L_old`` symbols of an epoch that makes ``L`` grow. An epoch
that makes ``L`` shrink skips the corrections computed from symbols ``m_e - L_old`` to ``m_e - L_new - 1``.
They are never applied, and neither are the flushes, parity flips and state changes they carry. An epoch
that changes ``L`` always changes the mode, so it flushes and restarts the sequencer in any case.

For example, from SOQPSK-MIL to PCM/FM at ``m_e = 500``, symbol 499 carries the correction of symbol 491,
symbols 500 to 503 carry none, and symbol 504 carries that of 492. From there on symbol ``m`` carries that of
``m - 12``. Back from PCM/FM to SOQPSK-TG (``L = 10``) at ``m_e = 900``, symbol 899 carries the correction of
887, those of 888 and 889 are skipped, and symbol 900 carries that of 890.

We take ``L`` from the epoch of the symbol that carries the event, not from the one that computed it. The
meter then needs only the delay of the current epoch and the symbol of the next correction in its queue, and
the old and the new epoch never meet on one symbol. Note that the corrections computed in the last few symbols
before such an epoch are therefore applied with the delay of the new mode.

Ingress and DC removal
----------------------

The input word carries ``I`` in bits 11:0 and ``Q`` in bits 27:16, two's complement. A component equal to
-2048 or 2047 counts once per sample in the input saturation counter.

The DC remover keeps a 29-bit accumulator ``D`` per component. With ``s = dc_shift``:

* ``s = 0``: the remover is bypassed, ``y = x`` and ``D`` stays 0.
* ``s > 0``: ``y = sat_12(x - (D >>> 16))``, then ``D = D + (((x << 16) - D) >>> s)``.

A sample processed with ``s = 0`` clears ``D``, so a later switch to ``s > 0`` starts from 0.

AGC
---

The gain ``G`` is 16-bit unsigned with 12 fraction bits (Q4.12). It starts at ``agc_gain_init``.

``y = sat_12(rsh(x * G, 12))`` per component. An output component at -2048 or 2047 counts once per sample in
the AGC saturation counter.

The detector measures ``p = y_i^2 + y_q^2`` over windows of ``N = 2^agc_window_log2`` samples, window ``w``
holding samples ``w*N`` to ``w*N + N - 1``. With subsampling active (``u = agc_track_subsample_log2``,
otherwise ``u = 0``), only samples with ``j mod 2^u = 0`` are added, and ``u`` never exceeds the window
exponent. Whether subsampling is active is sampled at the first sample of each window.

At the last sample ``j_e`` of a window, with ``P`` the sum:

* ``avg = P >> (agc_window_log2 - u)``,
* ``e = agc_reference - avg`` (signed),
* ``t = agc_attack_shift`` if ``e < 0``, otherwise ``agc_decay_shift``,
* ``G = clamp(G + (e >>> t), agc_gain_min, agc_gain_max)``.

The new gain is used from sample ``j_e + 1 + CW_AGC_DELAY`` (``CW_AGC_DELAY = 4``) on. With ``agc_enable``
clear the gain is ``agc_gain_init`` and nothing is measured. The first enabled sample after the start, or
after a disabled one, restarts from ``agc_gain_init``, and the gain keeps its value across epochs that leave
the AGC enabled. A window in which an epoch switch lands after its first sample is not evaluated. When
``agc_gain_min`` exceeds ``agc_gain_max``, ``agc_gain_max`` wins, and a subsampling exponent above the window
exponent is clamped to it. Subsampling is active in TRACK and LOCKED.

NCO and derotator
-----------------

The NCO phase ``phi`` is 32 bits in units of 2^-32 turn and starts at 0. Sample ``j`` is derotated with
``phi_j``, and then

``phi_(j+1) = wrap_32(phi_j + F_j)``, ``F_j = sat_32(F_fll(j) + I_phase(j))``

where ``F_fll(j)`` is the FLL register in effect for sample ``j`` and ``I_phase(j)`` the phase-loop integrator
in effect (the value carried by the latest event with ``A <= j``). The NCO takes no phase step. The
proportional step of the phase loop turns the records in the symbol domain instead (see "Symbol-domain carrier
phase").

The sine table has 256 entries ``T[a] = round(16383 * sin(2*pi*(a + 0.5) / 1024))``, ``a = 0..255``, a
generated constant table. With ``p = phi[31:22]``, ``q = p[9:8]`` and ``a = p[7:0]``:

== ================ ================
q  cos              sin
== ================ ================
0  ``T[255 - a]``   ``T[a]``
1  ``-T[a]``        ``T[255 - a]``
2  ``-T[255 - a]``  ``-T[a]``
3  ``T[a]``         ``-T[255 - a]``
== ================ ================

The derotator multiplies by ``exp(-j*phi)``:

* ``y_i = sat_12(rsh(x_i * cos + x_q * sin, 14))``
* ``y_q = sat_12(rsh(x_q * cos - x_i * sin, 14))``

FLL
---

The cross-product discriminator works on the derotated samples ``y``:
``e_j = y_q(j) * y_i(j-1) - y_i(j) * y_q(j-1)``, with ``y(-1) = 0``. While the FLL runs,

``F_fll = sat_32(F_fll + ((e_j << 16) >>> fll_shift))``

and the register value used for NCO sample ``j`` contains the updates of every derotated sample up to
``j - CW_FLL_DELAY`` (``CW_FLL_DELAY = 4``) and none after. ``F_fll`` starts at ``nco_frequency_init`` at the start
of the channel only, and later epochs leave it alone. A new ``fll_shift`` applies from the update of the
switch sample itself. The FLL runs for derotated sample ``j`` when the sequencer state in effect at NCO sample
``j`` is FREQ_ACQ, and is frozen otherwise, keeping its value as part of ``F_j``. It runs from the start,
because the sequencer starts in FREQ_ACQ. FLL_FREQUENCY reads the value used for the latest NCO sample, so
updates and steps of the last ``CW_FLL_DELAY`` samples are not in it yet.

The update ``(e_j << 16) >>> fll_shift`` is 0 when the configuration in effect at NCO sample ``j`` has a
SOQPSK mode and ``freq_disc_enable = 1``, because the frequency discriminator below takes its place. An event
applied at ``A = j`` whose loop correction carries a frequency step adds it after the update of derotated sample
``j``, as ``F_fll = sat_32(F_fll + fll_step)``, whether the FLL runs or is frozen at that sample. The step
therefore reaches the NCO from sample ``j + CW_FLL_DELAY`` on.

Frequency discriminator
~~~~~~~~~~~~~~~~~~~~~~~

In SOQPSK the carrier phase at the symbol instant sits on a quarter-turn grid, so four times that phase carries
no data, and its turn from one symbol to the next is four times the residual carrier frequency. The stage
measures that turn at each of the four interpolant phases, because the timing is still unknown in FREQ_ACQ, and
uses the phase whose turn has been the quietest. It works on angles from a vectoring CORDIC and has no
multiplier.

In an ARTM epoch with ``artm_acq_enable = 1`` the same CORDIC serves "ARTM timing and parity estimate"
instead. The stage runs for symbol ``m`` when the epoch of symbol ``m`` has mode SOQPSK-MIL or SOQPSK-TG with
``freq_disc_enable = 1`` and the FLL run flag (see "FLL") is set at NCO sample ``s(m)``, the basepoint of the
on-time interpolant of symbol ``m``. The flag at sample ``j`` is the ``fll_enable`` of the latest event applied
at ``A <= j``, and 1 before the first, so it is set exactly while the sequencer state in effect at the
sample-rate units is FREQ_ACQ. A symbol that runs the stage gives it all four of its interpolants ``k = 4m`` to
``4m + 3`` (phase ``p = k mod 4``, see "Interpolator"), and a symbol that does not gives it none. Every flop of
the datapath loads only for the interpolants of a running symbol and holds otherwise. The input ``x(k)`` is the
interpolant as it enters the matched-filter bank, 12 bits per component.

The stage lags the sequencer by the loop delay. When symbol ``n`` moves the sequencer out of FREQ_ACQ, the
flag clears at ``A(n + L)``, so the symbols up to about ``n + L + 1`` still run
the stage, and their steps are dropped because their state is no longer FREQ_ACQ. On the way in, the first
``L + 1`` or so symbols of FREQ_ACQ after a reacquisition do not run it and get a step of 0.

**Prefilter.** A boxcar over one symbol, ``s(k) = x(k) + x(k') + x(k'') + x(k''')`` per component, where ``k'``,
``k''`` and ``k'''`` are the last three interpolants the stage took before ``k``, or 0 where there are fewer.
``s`` is exact in 14 bits. The boxcar takes the noise down to about the symbol rate (``CW_FREQ_DISC_TAPS = 4``).

**Angle.** ``theta(k)``, the angle of ``s(k)`` in 2^-16 turn, comes from a CORDIC in vectoring mode:

1. Pre-rotation: if ``s_i < 0``, ``x = -s_i``, ``y = -s_q`` and ``z = 2^15``, otherwise ``x = s_i``, ``y = s_q``
   and ``z = 0``. Then ``x = x << 2`` and ``y = y << 2`` (``CW_FREQ_DISC_GUARD = 2``).
2. For ``i = 0`` to 13 (``CW_FREQ_DISC_ITERATIONS = 14``), with the old ``x`` and ``y`` on the right:
   if ``y >= 0``, ``x = x + (y >>> i)``, ``y = y - (x >>> i)`` and ``z = z + a[i]``, otherwise
   ``x = x - (y >>> i)``, ``y = y + (x >>> i)`` and ``z = z - a[i]``.
3. ``theta(k) = wrap_16(z)``.

``a[i] = round(2^16 * atan(2^-i) / (2 * pi))``, none of which is a tie:

====== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== =====
``i``  0     1     2     3     4     5     6     7     8     9     10    11    12    13
``a``  8192  4836  2555  1297  651   326   163   81    41    20    10    5     3     1
====== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== =====

``x`` and ``y`` are 18-bit signed (``CW_FREQ_DISC_CORDIC_WIDTH = 18``) and never overflow, because the magnitude
after the guard shift is at most ``2^15 * sqrt(2)`` and the CORDIC gain is 1.647. The gain is left in ``x``,
because only the angle is used. The angle is within 10 units of the true one for ``|s|`` above 1,000 and within 40
units above 250. A small ``s`` gives a poor angle, which the noise would spoil anyway, and ``s = 0`` gives
18181.

**Turn per phase.** For interpolant ``k = 4n + p``,
``t_p(n) = wrap_16(4 * (theta(k) - h[p]))`` read as signed, and then ``h[p] = theta(k)``. ``t`` is four times
the turn of ``s`` since the interpolant of the same phase one symbol earlier, so only ``theta[13:0]`` matter,
and the pre-rotation by a half turn drops out. A residual carrier of ``f`` cycles per symbol gives
``t = 2^18 * f`` on a noise-free SOQPSK-MIL symbol instant.

**Phase choice.** At the phase-3 interpolant of symbol ``n`` the stage picks ``p*``, the phase with the smallest
quality value ``q[p]`` as it stands before this symbol (the lowest ``p`` on a tie). Then every phase updates its
own filter, ``q[p] = q[p] + ((|t_p(n)| - q[p]) >>> 4)`` (``CW_FREQ_DISC_QUALITY_SHIFT = 4``). ``q`` is unsigned
16 bits (``|t|`` reaches 2^15). The phase at the symbol instant has the smallest turns, because the data
leaves the others off the grid by up to a half turn.

**Symbol value.** ``D(n) = fold(t_p*(n))``, which maps a turn near the wrap back towards 0:

=============================== ===================
condition                       ``fold(t)``
=============================== ===================
``t > 2^14``                    ``2^15 - t``
``t < -2^14``                   ``-2^15 - t``
otherwise                       ``t``
=============================== ===================

``D`` lies within +-2^14. Without the fold a noise spike that wraps the turn costs a whole turn of the
fourth power, and the loop integrates it.

**Clear.** The stage clears ``h``, ``q`` and the three interpolants of the prefilter to 0 at the first
interpolant of symbol ``m`` when symbol ``m`` runs the stage and either symbol ``m - 1`` did not (this includes
``m = 0``) or ``m`` is the first symbol of an epoch that restarts the sequencer (a change of ``mode``,
``counter_step``, ``counter_reciprocal`` or ``artm_acq_enable`` against the epoch before, see :ref:`epochs`). The first two symbols
after a clear fill the prefilter and ``h``. For these two ``D = 0``, and ``q`` stays 0. ``q`` is updated from
the third symbol on, whose turns are the first against a full prefilter at both ends, and that symbol picks
``p* = 0``.

**Step.** The frequency step of symbol ``n`` is

``fll_step(n) = g(D(n), freq_disc_mant, freq_disc_shift)``

with ``g`` of "Synchronization loops", when ``st(n)`` is FREQ_ACQ and symbol ``n`` ran the stage, and 0
otherwise. It is field ``fll_step`` (signed, ``CW_NCO_WIDTH`` bits) of the loop correction of symbol
``n``, so it is an event of symbol ``n + L``, is applied to ``F_fll`` as given in "FLL", and is skipped with its
correction where ``L`` shrinks (see "Delay at a change of mode"). While the stage runs, the record of symbol
``n`` counts as complete with interpolant ``4n + max(E, 4) - 1``, so ``D(n)`` always exists when the loops take
the record. The SOQPSK windows that software loads all have ``E`` of 8 or more, so this changes nothing in
practice.

**State across events.** Only the clear above resets ``h``, ``q`` and the prefilter. The channel start is a
clear, because symbol 0 runs the stage from the flag's reset value of 1. A flush, a parity flip or an epoch
that keeps the mode and the counter fields leaves them alone while the stage runs. Whenever the stage stops,
for a cleared flag or an epoch that disables it, it starts again with a clear, so no step turns against an
angle from before the stop or from the mode before a restart.

**Loop gain.** With ``S`` samples per symbol, a register value moves the carrier frequency by
``K = kappa * freq_disc_mant * S * 2^(2 - freq_disc_shift)`` of the residual per symbol, where ``kappa`` is the
slope of ``D`` against ``2^18 * f``. ``kappa`` is 1 on a noise-free SOQPSK-MIL signal, about 0.5 for
SOQPSK-TG, and at Eb/N0 = 12 dB about 0.5 and 0.28 (both with a spread of about 0.15 over the timing). Software
writes ``freq_disc_mant * 2^-freq_disc_shift = K / (4 S)`` for the loop gain ``K`` it wants at ``kappa = 1``,
for example 246 and 18 for ``K = 0.015`` at 4 samples per symbol, and 246 and 19 at 8
(``cwmodel.freq_disc.register_value``). The update has the delay ``L`` plus the matched-filter latency, like the
other loops, which costs little at these gains.

**Leaving FREQ_ACQ.** As an example, take SOQPSK-MIL (``L = 8``) with ``freq_dwell = 600`` from the start of the
channel. Symbols 0 to 599 have ``st = FREQ_ACQ``, and symbol 599 moves the sequencer to PHASE_ACQ. The loop
correction of symbol 599 carries ``g(D(599))`` and the freeze of the FLL. It is the event of symbol 607, so at
``A(607)`` the cross-product update is 0, ``F_fll`` takes the step, and the FLL is frozen from that sample on. The
NCO uses the new ``F_fll`` from sample ``A(607) + 4``. The correction of symbol 600 carries a step of 0. The
stage runs for every symbol ``m`` with ``s(m) < A(607)`` and stops with the first symbol at or past it, which is
symbol 609 at 4 samples per symbol and 608 at 8. After a reacquisition the first symbol in FREQ_ACQ is the one after
the symbol that made the transition. Its step and those of the next ``L`` or so symbols are 0 until the flag is
set again, and the stage starts from a clear, so two more symbols pass with ``D = 0``.

Interpolator
------------

The interpolator counter ``eta`` is unsigned with 31 fraction bits (one sample is ``2^31``) and starts at 0.
Basepoint ``b`` is decided when sample ``b + 2`` arrives at the interpolator input, because the cubic needs
``x(b-1)`` to ``x(b+2)``, and samples before 0 are zero. The step of basepoint ``b`` is

``W_b = clamp(counter_step + I_timing(b) + K_b, 11 * 2^26, 3 * 2^30)``

where ``counter_step`` is the register (software writes ``4 * symbol rate / sample rate`` in Q1.31),
``I_timing(b)`` the timing-loop integrator in effect at basepoint ``b``, and ``K_b`` the timing step of the
event applied at exactly ``A = b``. The floor (11.6 samples per symbol) keeps interpolants less than 3 samples
apart, which the window limit of "Matched-filter bank" needs. With ``d = eta_b - W_b``:

* ``d >= 0``: no interpolant, ``eta_(b+1) = d``.
* ``-2^31 <= d < 0``: one interpolant with ``mu = f(eta_b)``, ``eta_(b+1) = d + 2^31``.
* ``d < -2^31``: two interpolants with ``mu = f(eta_b)`` and then ``mu = f(eta_b + 2^31)``,
  ``eta_(b+1) = d + 2^32``.

The fractional interval replaces the division of the multi-h CPM synchronization paper (section III.B) by the
reciprocal register, ``R = counter_reciprocal`` (unsigned Q2.14, software writes ``1 / counter_step``):
``f(v) = min((v * R) >> 29, 65535)``, so ``mu`` is unsigned Q0.16.

The cubic Farrow interpolator evaluates the Lagrange cubic through ``x(b-1)``, ``x(b)``, ``x(b+1)``,
``x(b+2)`` (``a``, ``c0``, ``c1``, ``c2`` below) in integers scaled by 6:

* ``V3 = -a + 3*c0 - 3*c1 + c2``
* ``V2 = 3*a - 6*c0 + 3*c1``
* ``V1 = -2*a - 3*c0 + 6*c1 - c2``
* ``V0 = 6*c0``
* ``t2 = V2 + rsh(V3 * mu, 16)``, ``t1 = V1 + rsh(t2 * mu, 16)``, ``t0 = V0 + rsh(t1 * mu, 16)``
* ``y = sat_12(rsh(t0 * 10923, 16))``

Interpolant ``k`` (counted from the start) has phase ``k mod 4``. Phase 0 is the on-time interpolant of
symbol ``m = k / 4`` and carries the symbol tag:

* ``count = wrap_16(m)`` and ``sample_index = wrap_16(b)``, which is ``s(m)``,
* ``parity = (m + o(m)) mod 2``, with the active offset ``o(m)`` below,
* ``epoch``, the configuration epoch bit (see :ref:`epochs`),
* ``flush``, set on the first symbol of a fresh trellis: symbol 0, the first symbol of a flushing epoch, and
  the first symbol emitted at a basepoint at or after ``A(n)`` of an event of symbol ``n`` that carries a
  flush (a reacquisition, a loss of lock or a parity flip).

The active offset is ``o(m) = parity_offset xor f(m)``. Here ``parity_offset`` is the field of the epoch of
symbol ``m``, so it changes exactly at ``m_e`` like every symbol-rate field. ``f(m)`` is the flip bit of the
interpolator. It is 0 at the channel start, and an event that carries a parity flip toggles it from the first
symbol emitted at a basepoint at or after the event's application index. That symbol is also the one that
carries the event's flush flag, so the new parity starts with a new trellis. An epoch never changes ``f``.
Every unit takes the parity from the tag, and none derives it from the count.

For example, with ``parity_offset = 0``, a flip event of symbol 208 applied at ``A = 850`` and symbols
209 and 210 emitted at basepoints 848 and 852, symbol 209 has parity 1 and symbol 210 has parity 1 as well,
with the flush flag. From there on ``o = 1``.

**Slip.** An event whose field ``slip`` is ``s > 0`` makes the interpolator discard the first ``s``
interpolants that it decides at a basepoint at or after the event's application index. They are not counted,
so the phase and the symbol count go on from the next interpolant as if those had never been decided, and the
symbol strobe moves ``s`` quarter symbols later while the count stays with the records. The flush flag and the
toggled flip bit of the same event go on the first symbol emitted after the discards. The counter runs as
always, so a discard may fall on either interpolant of a basepoint that gives two. Only the entry of an ARTM
cell carries a slip, and it always carries a flush (see "ARTM cells"). For example, a slip of 2 whose first
interpolant at or after the application index would have been phase 3 of symbol 411 discards that one and
phase 0 of symbol 412. The next interpolant becomes phase 3 of symbol 411, and the one after it, which would have
been phase 2 of symbol 412, becomes the on-time interpolant of symbol 412 with the flush flag.

The slip of the event of symbol ``m``, computed from symbol ``n = m - L``, is applied only when every symbol from
``n + 1`` to ``m`` lies in an ARTM epoch. Otherwise the slip is ignored, and the rest of the event (its flush and
parity flip among them) is applied as usual. So a slip still in flight at a change from ARTM into another mode,
or into a short epoch of another mode and back, discards nothing. This keeps the window limit of
"Matched-filter bank", which a slip would otherwise break.

In the channel a slip never arrives while drops of an earlier one are left. Slips come only with cell entries,
at most one per symbol, and two entries lie ``cell_dwell`` symbols or more apart unless an epoch restarts the
sequencer between them. ``cell_dwell`` is at least 1, and the recommended 600 puts 2,400 interpolants between
two slips against their at most three drops. Even entries in successive symbols ``n`` and ``n + 1`` leave room,
because the timing loop neither steps nor integrates in FREQ_ACQ or in a cell that has not passed, so the
counter step holds still around their events. With a step below 4/3 of 2^31 (more than 3 samples per symbol,
which covers the 4 to 8 of the input) the counter then decides at least three interpolants at the basepoints
from ``A(n + L)`` to ``A(n + 1 + L) - 1``, and the drops of the first slip are done before the second arrives.

If a slip arrives anyway while drops are left, the interpolator keeps the larger of its own count and the drops
left, and never adds the two. A slip of 1 that arrives with 2 drops left drops 2 more, for example, and a slip of
3 that arrives with 1 left drops 3.

Matched-filter bank
-------------------

The coefficient RAM has 16 slots of 32 taps, slot ``k`` at word addresses ``16*k`` to ``16*k + 15``, tap
``2*w`` in bits 15:0 and tap ``2*w + 1`` in bits 31:16 of word ``w`` of the slot. Taps are 16-bit signed.

============ ============ ============ ============ ============
mode         ``y[0]``     ``y[1]``     ``y[2]``     ``y_el``
============ ============ ============ ============ ============
SOQPSK-MIL   slot 0 (g0)  slot 1 (g1)  none         slot 2
SOQPSK-TG    slot 3 (g0)  slot 4 (g1)  none         slot 5
PCM/FM       slot 6 (SRC) none         none         slot 7
ARTM, even   slot 8       slot 9       slot 10      slot 11
ARTM, odd    slot 12      slot 13      slot 14      slot 15
============ ============ ============ ============ ============

``tap_count[0..3]`` give the taps used for ``y[0]``, ``y[1]``, ``y[2]`` and ``y_el`` (0 to 32), and
``tap_start[0..3]`` the interpolant at which each window starts (0 to 15). The end of a window is limited as
described below. In ARTM both parity sets share the 128-tap cache, so each ARTM pulse has at most 16 taps,
and a larger ``tap_count`` gives the first 16. A pulse marked none, or with a tap count of 0, gives 0. ARTM
picks the even or odd set by the symbol's parity bit, so the two indexes 4/16 and 5/16 each get their own
pulses. For symbol ``m``, with ``x``
the interpolant stream and ``c`` the taps of the pulse,

``y = sat_16(rsh(sum_(i=0)^(taps-1) x(4*m + start + i) * c[i], mf_shift))``

which is the sampled correlation ``y_k(n)`` of the thesis (equation 3.11) over a window of the pulse. Full
SOQPSK-MIL pulses start at 0. A truncated pulse starts where its window does, for example the 12-tap SOQPSK-TG
windows start at interpolant 12 for ``g0`` and the early-late pulse and 10 for ``g1``, so ``y`` of symbol
``m`` needs interpolants up to ``4*m + 23``. The taps in use are those that the coefficient RAM held when the
configuration epoch of symbol ``m`` started, so a RAM write during an epoch reaches the filters at the next
epoch. The epoch in which a core starts begins as it leaves reset.

A window can end at interpolant 34 at most (``CW_TAP_WINDOW_MAX``), and APPLY refuses a set with a longer one.
The limit comes from the shortest loop delay, 8. The meter holds sample ``A(n + 8)`` until the correction of
symbol ``n`` exists, and that correction needs the record of ``n``, so interpolant ``4n + E - 1`` and the sample
two past its basepoint. With ``E = 34`` that interpolant comes one after the on-time interpolant of symbol
``n + 8``. Because ``W_b`` is never below ``11 * 2^26``, interpolants are less than 3 samples apart, so its
basepoint is at most ``s(n + 8) + 3`` and the last sample it needs, ``s(n + 8) + 5``, arrives before
``A(n + 8)``. One interpolant more can need ``A(n + 8)`` itself, and the channel would then wait for good (at 8
samples per symbol a window ending at 35 does). The limit applies in every mode and to every pulse, used or
not, because the first corrections of an epoch with ``L = 8`` come from the records of the epoch before it.

The discards of a slip (see "Interpolator") could break this. Discards that fall between the on-time
interpolant of symbol ``r + 8`` and interpolant ``4r + 33`` push the latter up to three interpolants later,
where it can need ``A(r + 8)``. Discards before the on-time interpolant move both alike, and the last
interpolant of a window that ends at 33 or earlier is at or before the on-time one, so only a window that ends
at 34 is exposed. The slip of the event of symbol ``m`` discards interpolants from basepoint ``A(m) = s(m) + 6``
on. By then interpolant ``4r + 33`` of every symbol ``r`` up to ``m - 8`` is decided, and with at least 2.67
samples per symbol (the largest counter step) the on-time interpolant of ``r + 8`` comes after the discards for
every ``r`` past ``m - 6``. So only the records of ``m - 7`` and ``m - 6`` can be exposed. The slip is applied
only when every symbol from ``m - 7`` to ``m`` is ARTM, and an ARTM window ends at 31 or earlier (at most 16 taps
from interpolant 15 at most), so no window that ends at 34 meets a discard.

The 40-entry interpolant ring completes every such window. The ingress meter lets a sample in only while the
interpolants held for the oldest waiting symbol, those booked in the interpolator and a margin of 2 for the
samples in flight fit in the ring. When the meter stops on this rule, at most 3 interpolants stay booked,
because the interpolator keeps the two newest basepoints until later samples arrive and a basepoint gives at
most 1.5 interpolants at the largest counter step. The ring then holds at least 36 interpolants from the
on-time one of the waiting symbol, so any window that ends there completes and frees the ring.

Branch metrics and trellis, SOQPSK
----------------------------------

We run the 2-state detector of the thesis (sections 3.3 and 3.4) twice, once for each path class ``k``
(see "One symbol late"). State ``E = 2k + s`` is the sign state ``s`` of the differential precoder in class
``k``. Every state keeps a 24-bit path metric ``lambda`` and a 16-bit feedback phase ``theta`` in units of
2^-16 turn. A fresh trellis starts with ``lambda = 0`` in all four states and
``theta = ((k + s) mod 2) * 2^14``, which is 0, a quarter turn, a quarter turn and 0 for states 0 to 3.

The hypothesis table of symbol ``m`` holds, for ``alpha`` in -1, 0, +1, ``H(alpha) = y0 * conj(beta0(alpha))
+ y1 * conj(beta1(alpha))`` with the pseudo-symbols of the thesis' Table 3.1. With
``k = rsh(y1 * 23170, 15)`` per component (``23170 / 32768`` is ``1 / sqrt(2)``):

============ ===================================== =====================================
``alpha``    ``H_i``                               ``H_q``
============ ===================================== =====================================
-1           ``-y0_q + k_i - k_q``                 ``y0_i + k_i + k_q``
0            ``y0_i + k_i``                        ``y0_q + k_q``
+1           ``y0_q + k_i + k_q``                  ``-y0_i + k_q - k_i``
============ ===================================== =====================================

Each component is 18 bits and never saturates. Rotating by ``-theta`` for ``theta`` in quarter turns is
exact: ``Re[exp(-j*theta) * H]`` is ``H_i``, ``H_q``, ``-H_i``, ``-H_q`` for ``theta[15:14]`` = 0, 1, 2, 3.

Ending state ``E = 2k + s`` has two candidates, both in its own class:

* candidate 0: predecessor ``S = 2k + s``, ``alpha = +1`` for ``s = 0`` and -1 for ``s = 1`` (data bit 1),
* candidate 1: predecessor ``S = 2k + 1 - s``, ``alpha = 0`` (data bit 0).

Before the candidates are added, every metric below the floor ``F = wrap_24(lambda_best - CW_CLASS_FLOOR)``
is read as ``F``, where ``lambda_best`` is the metric of the best state of the symbol before (0 at the first
symbol of a trellis) and ``CW_CLASS_FLOOR = 2^18``. A metric ``a`` is below ``F`` when ``wrap_24(a - F)`` read
as signed is negative. The floor only ever lifts the class that does not fit the signal, which would otherwise
fall behind by about a third of ``|C|`` per symbol and break the modular compare.

For each candidate ``c``, ``z_c = Re[exp(-j*theta(S_c)) * H(alpha_c)]`` and
``m_c = wrap_24(lambda(S_c) + z_c)``, with ``lambda(S_c)`` after the floor. Metrics are compared modulo 2^24:
``a`` beats ``b`` when ``wrap_24(a - b)`` read as signed is positive, so a tie keeps the lower candidate. The
winner ``c*`` gives

* ``lambda'(E) = m_c*`` and ``theta'(E) = wrap_16(theta(S_c*) + alpha_c* * 2^14)`` (equation 3.12),
* the decision ``c*`` and the margin ``min(15, d >> margin_shift)``, where ``d = wrap_24(m_c* - m_other)``
  is the non-negative difference to the other candidate. With four candidates (radix 4) ``m_other`` is the
  best of the losing candidates.

The spread of the path metrics is below ``2^21`` in every mode (in SOQPSK at most ``CW_CLASS_FLOOR`` plus two
branch metrics of 2^17), so the modular compare is exact. The best state
is found by scanning the states in order from 0 and replacing the best whenever a later state beats it, so a
tie keeps the lower state.

Zero-delay decision and loop inputs
-----------------------------------

The zero-delay decision of symbol ``m`` is the winning candidate of the best state. With its predecessor
phase ``theta`` (before the update) and symbol ``alpha``:

* the decided correlation ``C = exp(-j*theta) * H(alpha)``, exact and 20 bits per component,
* the timing error ``e_t = Re[exp(-j*theta) * conj(beta0(alpha)) * y_el]``, where ``conj(beta0)`` is
  ``j``, 1 and ``-j`` for ``alpha`` = -1, 0, +1, also exact.

``y_el`` is the correlation with the early-minus-late pulse, whose taps software loads as the scaled time
derivative of ``g0``. For a receiver that samples late, ``e_t`` is positive, and the phase error ``C_q`` is
positive when the received carrier leads the NCO and the turn ``R(m)`` of "Symbol-domain carrier
phase" together.

Synchronization loops
---------------------

Both loops are proportional-integral with gains given as an 8-bit mantissa and a 5-bit shift:

``g(e, mant, shift) = sat_32(((e * mant) << 16) >>> shift)``

For symbol ``n`` with sequencer state ``st(n)`` (the state before symbol ``n`` is counted, see below):

* the phase loop runs in PHASE_ACQ (acquisition gains), TRACK and LOCKED (tracking gains). With ``e = C_q``,
  its proportional step is ``P(n) = g(e, kp)`` and ``I_phase = sat_32(I_phase + g(e, ki))``. It does nothing
  in FREQ_ACQ, where ``P(n) = 0``,
  and ``I_phase`` is set to 0 whenever the sequencer enters FREQ_ACQ. In PHASE_ACQ with
  ``t < freq_aid_dwell`` the frequency aid below is added first, ``I_phase = sat_32(I_phase + g(e_f, kf))``
  with the gain ``phase_kf_acq``, and the update with ``ki`` follows.
* the timing loop runs in every state, with acquisition gains in FREQ_ACQ and PHASE_ACQ and tracking gains in
  TRACK and LOCKED. With ``e = e_t``, its step is ``g(e, kp)`` and ``I_timing = sat_32(I_timing + g(e, ki))``.
  ``I_timing`` is set to 0 whenever the sequencer enters FREQ_ACQ by a reacquisition or a loss of lock.

The frequency aid measures the turn of the decided correlation from symbol ``n - 1`` to symbol ``n``. With
``a = C(n) >>> CW_FREQ_OPERAND_SHIFT`` and ``b = C(n - 1) >>> CW_FREQ_OPERAND_SHIFT`` per component
(``CW_FREQ_OPERAND_SHIFT = 4``, so both are 16-bit), ``x = a_q * b_i - a_i * b_q`` and
``d = a_i * b_i + a_q * b_q``. The turn is folded into +-45 degrees, because a decision slip turns ``C`` by a
quarter turn:

============================== ===========
condition                      ``f``
============================== ===========
``|x| <= |d|``, ``d >= 0``     ``x``
``|x| <= |d|``, ``d < 0``      ``-x``
``|x| > |d|``, ``x >= 0``      ``-d``
``|x| > |d|``, ``x < 0``       ``d``
============================== ===========

and ``e_f = sat_20(rsh(f, CW_FREQ_ERROR_SHIFT))`` with ``CW_FREQ_ERROR_SHIFT = 6``. ``C(n - 1)`` is the decided
correlation of the symbol before, whatever the state of that symbol, and 0 for symbol 0 of the channel. It is
kept across epochs and flushes. With ``|C|`` the decided correlation amplitude, ``e_f`` is about
``|C|^2 * 2 * pi * f / 2^14`` for a residual ``f`` in cycles per symbol.

``I_phase``, the timing step and ``I_timing`` are an event of symbol ``n + L``. In an ARTM epoch with
``artm_acq_enable = 1`` both loops follow "ARTM cells" in FREQ_ACQ and PHASE_ACQ. ``I_phase`` goes to the NCO
(``I_phase(j)``), the timing step and ``I_timing`` to the interpolator counter (``K_b`` and ``I_timing(b)``).
The proportional phase step ``P(n)`` never reaches the sample-rate units. It goes into the carrier phase
``Theta`` of the next section, which turns the records three symbols later.

The loops are ordinary second-order loops in which the proportional path is a one-time step of the phase and
the integrator steps the frequency. With a delay of ``D`` symbols between the detector and the step, and a
loop gain ``Kp`` per symbol of proportional step, the phase margin is about
``90 degrees - Kp * D * 57.3 degrees`` for a small integrator gain. The timing loop steps the counter and sees
a delay of about ``L`` symbols, so its proportional gain must stay below about 0.05 per symbol. The phase loop
sees ``D`` of 3 symbols (4 in ARTM) in its proportional path and the path through the NCO only in its
integrator (see "Symbol-domain carrier phase"), which allows ``Kp`` up to about 0.2 per symbol. The gain
registers reset to 0 (loops open), and software writes gains that keep the phase ``Kp`` near 0.2 per symbol
in acquisition in SOQPSK, 0.15 in PCM/FM and 0.06 in ARTM, and near 0.02 in tracking (0.01 in SOQPSK-TG).
Where the
frequency aid is used, ``phase_kf_acq`` gives about 0.015 per symbol of frequency correction.

The register values map to loop gains as follows, with ``g = mant * 2^(16 - shift)``:

* phase loop, radians of step of ``Theta`` per radian of phase error: ``Kp = g * |C| * 2*pi / 2^32``, where ``|C|``
  is the decided correlation at the AGC level (about 11,600 for SOQPSK-MIL with the standard taps),
* timing loop at 4 samples per symbol, symbols of timing step per symbol of timing error:
  ``Kp = g * S / 2^33``, where ``S`` is the slope of ``e_t`` (about 6500 per symbol at the same level).

Note that a residual phase error biases ``e_t``, so the timing loop needs the lower gain (near 0.005) while a
carrier offset is still being pulled in.

Symbol-domain carrier phase
---------------------------

The proportional step of the phase loop turns the carrier in the symbol domain, and only the integrator
steps the NCO. The loops keep a carrier phase ``Theta``, unsigned and ``CW_THETA_WIDTH = 32`` bits wide in
units of 2^-32 turn like the NCO phase. The branch-metric unit turns the records of symbol ``m`` (in PCM/FM the
phases of the trellis states) by ``R(m) = Theta(m - D_p)`` before it uses them, with
``D_p = CW_THETA_DELAY = 3`` in every mode. A step added into the NCO phase reached the signal only about
``L`` symbols after its decision, which held ``Kp`` near 0.05 and the
lock-in range of the phase loop near 0.6 % of the symbol rate. Three symbols allow a gain three to four times
higher.

``Theta(-1) = 0`` at the channel start. Once the sequencer has finished symbol ``n``:

1. if symbol ``n`` makes the sequencer enter FREQ_ACQ (a reacquisition or a loss of lock) or an ARTM cell
   (see "ARTM cells"), ``Theta(n) = 0``,
2. otherwise, if ``st(n)`` is PHASE_ACQ, TRACK or LOCKED, ``Theta(n) = wrap_32(Theta(n - 1) + P(n))``,
3. otherwise ``Theta(n) = Theta(n - 1)``.

``P(n)`` is the proportional step of "Synchronization loops", with the acquisition gains in PHASE_ACQ and the
tracking gains in TRACK and LOCKED. Note that it is not the PCM/FM phase step ``P``. The turn of record ``m``
is ``R(m) = Theta(m - 3)``, and ``R(m) = 0`` for the first three symbols after the channel start, counted on
the symbol sequence itself and not on the 16-bit count. Its cosine and sine come from the NCO sine table with
``p = R[31:22]``, exactly as in "NCO and derotator". Note that the turn is applied to every record, also with
``R = 0``, which the table reads as half a step (0.18 degrees) with a gain of 16383/16384, like the NCO at
phase 0. For example, ``y = (1000, 1000)`` gives ``yr = (1003, 997)`` with ``R = 0``, so an implementation
must not bypass the turn there.

The gear of the per-survivor phase (see "ARTM cells") travels with ``Theta(n)`` and acts on the same record
``n + 3``.

Where the turn acts
~~~~~~~~~~~~~~~~~~~

In SOQPSK-MIL, SOQPSK-TG and ARTM every record of symbol ``m`` (``y[0]``, ``y[1]``, ``y[2]`` and ``y_el``, of
which the unused ones are 0 and stay 0) is multiplied by ``exp(-j*R(m))`` before anything else uses it:

* ``yr_i = sat_16(rsh(y_i * cos + y_q * sin, 14))``
* ``yr_q = sat_16(rsh(y_q * cos - y_i * sin, 14))``

Everything in "Branch metrics and trellis, SOQPSK" and "Branch metrics and trellis, ARTM CPM" then uses ``yr``
in place of ``y``, including the hypothesis table, ``C``, ``e_t``, the ARTM distance ``d*`` and the ARTM loop
inputs. The ARTM loop input of symbol ``n`` is built from ``G`` and ``y_el`` of symbol ``n - 1``, which were
turned by ``R(n - 1)``.

In PCM/FM the records are never turned. The feed-forward filter combines record ``m`` with the six before it,
and its main tap is five records back, so a turned record would carry its turn into the metrics of the next
six symbols. With ``r = R(m)[31:16]`` (16 bits, 2^-16 turn) the trellis step of record ``m`` uses

* ``cos`` and ``sin`` of ``wrap_16(psi(S) + r)`` in place of ``psi(S)`` in ``z_c`` and in ``C``,
* ``chi = wrap_16(psi(S*) + s * P + r)`` for ``e_t``.

The update ``psi'(E) = wrap_16(psi(S_c*) + (2 c* - 1) * P)`` is unchanged, so ``r`` never enters the phase
of a survivor.

``C_q`` is therefore the phase error left after the turn. The loops, the frequency aid, the lock metric and
the Eb/N0 estimate take ``C``, ``e_t`` and ``d*`` of the turned records exactly as given in their sections,
and the sequencer sees nothing else of ``Theta`` than the slope rule of "Acquisition sequencer".

Loop delays
~~~~~~~~~~~

The whole proportional delay counts from the symbol whose loop input gives ``P(n)`` to the first record whose
loop input it moves. The integrator keeps the path through the NCO. Its event reaches the NCO at
``A(n + L) = s(n + L) + 6`` samples, which is ``6 * 4 / S`` interpolants after the on-time interpolant of
symbol ``n + L`` at ``S`` samples per symbol, and the first record it moves is the one whose ``y[0]`` window,
centred ``c`` interpolants after its on-time interpolant, lies mostly after that sample. So the integrator
delay is ``L' = L + (6 * 4 / S - c) / 4`` symbols, five more in PCM/FM for the main tap of the feed-forward
filter and one more in ARTM. With the recommended windows (rounded up):

============ ======= ================================ =====================================
mode         ``D_p`` whole proportional delay         integrator delay ``L'`` (symbols)
============ ======= ================================ =====================================
SOQPSK-MIL   3       3                                9 (``L`` = 8, ``c`` = 4, 4 samples)
SOQPSK-TG    3       3                                7 (``L`` = 10, ``c`` = 18, 4 samples)
PCM/FM       3       3                                14 (``L`` = 12, ``c`` = 18, 4 samples)
ARTM         3       4 (loop input one symbol late)   8 (``L`` = 8, ``c`` = 8, 8 samples)
============ ======= ================================ =====================================

The branch-metric unit prepares record ``m`` only once it holds ``Theta(m - 3)``. The loops finish a symbol
within about 30 cycles of its ACS pass, and the ACS pass of record ``m`` comes at least three symbol periods
after that of record ``m - 3``. At 24 cycles per SOQPSK and PCM/FM symbol these are 72 cycles, so the
preparation of record ``m`` may take up to about 31 cycles before its ACS pass without waiting (the ACS pass
itself takes about 11). The budget shrinks to about 19 cycles while the meter drains a backlog at its 5-cycle
spacing (20 cycles a symbol at 4 samples per symbol). Past the budget the preparation waits for the value. The
wait is a condition on symbol indices, so the values never depend on it, and it costs throughput only.

In radians, with ``theta(n) = 2*pi * Theta(n) / 2^32``, the carrier phase ``phi_c(n)`` and the NCO phase
``nu(n)`` at the record of symbol ``n``, the NCO frequency ``omega(n)`` that ``I_phase`` sets (radians per
symbol), the whole proportional delay ``D`` (3, or 4 in ARTM) and the integrator delay ``L'``, the linearized
phase loop is

* ``e(n) = phi_c(n) - nu(n) - theta(n - D)``
* ``theta(n) = theta(n - 1) + Kp * e(n)``
* ``omega(n) = omega(n - 1) + Ki * e(n)``
* ``nu(n) = nu(n - 1) + omega(n - L')``

with ``Kp`` from "Synchronization loops" and ``Ki = S_s * g_i * |C| * 2*pi / 2^32`` for ``S_s`` samples per
symbol and the integrator gain ``g_i = mant * 2^(16 - shift)``. The open-loop gain is

``G(z) = Kp * z^-D / (1 - z^-1) + Ki * z^-L' / (1 - z^-1)^2``

and for a small ``Ki`` its phase margin is about ``90 degrees - Kp * D * 57.3 degrees``, or 45 degrees at
``Kp = 0.26`` with ``D = 3`` and at 0.2 with ``D = 4``. In PHASE_ACQ a residual carrier of ``f`` cycles per
symbol first holds a phase error of ``2*pi*f / Kp``, and ``Theta`` turns by ``f`` per symbol until the
integrator has taken the frequency over, after about ``Kp / Ki`` symbols. The recommended gains of
:doc:`interface` set ``Kp / Ki`` to 25 in SOQPSK-MIL and 50 in SOQPSK-TG, PCM/FM and ARTM in acquisition, and
their margins
are in "Acquisition pull-in".

Starts, flushes and epochs
~~~~~~~~~~~~~~~~~~~~~~~~~~

``Theta`` is cleared exactly where ``I_phase`` is:

* In FREQ_ACQ ``P(n) = 0``, so ``Theta`` holds. The symbol ``n`` that enters FREQ_ACQ by a reacquisition or a
  loss of lock sets ``Theta(n) = 0``, so records ``n + 1`` and ``n + 2`` are still turned by ``Theta(n - 2)``
  and ``Theta(n - 1)``, and record ``n + 3`` on by 0.
* A restart (a flushing epoch that changes the mode or the rate, see "Acquisition sequencer") reads
  ``Theta(m_e - 1)`` as 0 for the update of ``m_e``, which runs in FREQ_ACQ, so ``Theta(m_e) = 0``. Records
  ``m_e`` to ``m_e + 2`` are turned by ``Theta(m_e - 3)`` to ``Theta(m_e - 1)`` as defined, whichever epoch
  computed them. An epoch that changes ``L`` always changes the mode, and ``D_p`` does not depend on the mode,
  so nothing else changes there.
* A flush without a restart (a change of ``traceback_depth``, for instance), a parity flip and an epoch that
  does not restart leave ``Theta`` alone. The fresh trellis starts from its own start phases on records that
  are turned as before, so a lock survives a flush with any ``Theta``. New gains apply to ``P(n)`` from
  ``m_e`` on.

For example, from SOQPSK-MIL to PCM/FM at ``m_e = 500``, the PCM/FM records 500 to 502 use ``r`` from
``Theta(497)`` to ``Theta(499)`` of the SOQPSK-MIL loop, ``Theta(500) = 0``, and records 503 to ``p + 2`` use
``r = 0``, where ``p`` is the first symbol in PHASE_ACQ.

Acquisition sequencer
---------------------

The sequencer is updated once per symbol after the loops, in this order:

1. Lock filters: ``L_i = L_i + ((a - L_i) >>> k)`` and ``L_q = L_q + ((|C_q| - L_q) >>> k)``, both 21-bit
   signed, and ``M = L_i - L_q``. In SOQPSK and PCM/FM ``a = |C_i|``. In ARTM ``a = min(d*, 2^20 - 1)``,
   where ``d*`` is the distance ``d`` of the best state of symbol ``n`` (the one that gives the zero-delay
   decision), before the margin shift. The shift ``k`` is ``lock_shift``, except that it is ``lock_shift + 1``
   (up to 16) when the epoch of symbol ``n`` has ``mode`` ARTM and ``st(n)`` is LOCKED. See "ARTM lock metric"
   below.
2. Transition, with ``t`` the count of symbols already spent in the state:

   ============== ========================================================== ====================
   state          condition                                                  next state
   ============== ========================================================== ====================
   FREQ_ACQ       ``t + 1 >= freq_dwell``                                    PHASE_ACQ
   PHASE_ACQ      ``M > lock_on_threshold``, ``t + 1 > freq_aid_dwell`` and  TRACK
                  the slope rule holds
   PHASE_ACQ      otherwise, ``t + 1 >= phase_dwell + X``, ARTM, ``r = 0``   PHASE_ACQ (parity flip)
   PHASE_ACQ      otherwise, ``t + 1 >= phase_dwell + X``                    FREQ_ACQ (reacquire)
   TRACK          ``M < lock_off_threshold`` or timing limit exceeded        FREQ_ACQ (loss)
   TRACK          otherwise, ``t + 1 >= track_dwell``                        LOCKED
   LOCKED         ``M < lock_off_threshold`` or timing limit exceeded        FREQ_ACQ (loss)
   ============== ========================================================== ====================

   ``t`` is 0 after a transition or a parity flip and counts up otherwise (saturating at 2^16 - 1). The
   state before symbol 0 is FREQ_ACQ.
   In an ARTM epoch with ``artm_acq_enable = 1`` the PHASE_ACQ rows are replaced by those of "ARTM cells",
   and FREQ_ACQ also runs the sums and the decision of "ARTM timing and parity estimate". With ``freq_aid_dwell = 0`` the aid never runs and PHASE_ACQ goes to
   TRACK on the lock metric and the slope rule. ARTM means that the epoch of symbol ``n`` has ``mode`` ARTM,
   and ``r`` is the retry flag described below. ``X`` is 128 (``2^(CW_PHASE_SLOPE_LOG2 + 1)``) when
   ``M > lock_on_threshold`` and 0 otherwise, and the sum is compared exactly (17 bits).
3. A reacquisition or a loss of lock counts in the lock-loss counter (loss only) or the reacquisition counter,
   clears ``L_i`` and ``L_q``, and flushes the trellis as an event of symbol ``n + L``. A parity flip also
   clears ``L_i`` and ``L_q`` and flushes, and its event carries the flip as well.

When symbol ``n`` enters FREQ_ACQ by a reacquisition or a loss, its own event already carries ``I_phase = 0``
and ``I_timing = 0``, and ``Theta(n) = 0``, so ``P(n)`` is dropped, while the timing step computed from ``n``
is kept. The thresholds are unsigned
20-bit values compared with the signed 21-bit ``M``.

The slope rule makes TRACK wait until the integrator has taken the frequency over from the proportional
path, which then no longer turns ``Theta`` steadily. It holds when ``phase_slope_limit`` is 0 (the reset value,
rule off) or when the flag ``slope_ok``, as updated at this symbol, is set. The sequencer sums ``P(n)`` over
windows of ``2^CW_PHASE_SLOPE_LOG2 = 64`` PHASE_ACQ symbols in a signed sum ``Sw`` (exact, 38 bits cover
64 steps of 2^31) and counts the steps of the window in ``w`` (6 bits). At every PHASE_ACQ symbol ``n``,
before the transition:

* if ``t < freq_aid_dwell + L`` (``L`` of the epoch of symbol ``n``), ``Sw``, ``w`` and ``slope_ok`` are
  cleared,
* otherwise, if ``w = 63``, ``slope_ok = (|Sw + P(n)| <= phase_slope_limit)`` and ``Sw`` and ``w`` are
  cleared,
* otherwise ``Sw = Sw + P(n)`` and ``w = w + 1``.

The magnitude is exact and compared unsigned with the 32-bit limit. ``Sw``, ``w`` and ``slope_ok`` are also
cleared on entering PHASE_ACQ and at a parity flip, where ``t`` restarts at 0. The integrator steps of the
frequency aid reach the NCO ``L`` symbols after their symbol, so the first window starts at
``t = freq_aid_dwell + L`` and ends at ``t = freq_aid_dwell + L + 63``. A window that ran during the aid would
measure a carrier that the NCO has not yet taken over, and could let TRACK start on a stale ``slope_ok``.
A residual carrier of ``f`` cycles per symbol that the proportional path carries gives ``|Sw|`` near
``64 * f * 2^32``. For example, a limit of 274,877,907 (0.064 turn) lets TRACK start once the carrier that
``Theta`` follows is below 0.1 % of the symbol rate.

A lock that only fails the slope rule should not be thrown away, so while ``M > lock_on_threshold`` the
parity flip and the reacquisition wait 128 symbols (``X``) beyond ``phase_dwell``, which gives the lock at most
two more windows. If ``M`` falls to the threshold or below in that time, the dwell rows act at once. For
example, SOQPSK-MIL (``L = 8``) with ``freq_aid_dwell = 0`` and ``phase_dwell = 500`` tests its windows at
``t = 71, 135, ..., 519, 583``. A lock held from ``t = 499`` on whose windows at 519 and 583 fail reacquires at
``t = 627`` (``t + 1 = 628``), while TRACK starts after either window if it passes.

With a nonzero limit, ``phase_dwell`` must be at least ``freq_aid_dwell + L + 64``, because the first window
ends at ``t = freq_aid_dwell + L + 63``. A shorter dwell never reaches TRACK and reacquires for ever without
any status bit. The recommended settings meet this in every mode (SOQPSK 500 against 72 and 73, PCM/FM 650
against 326).

The timing limit is exceeded at symbol ``n`` when ``timing_limit`` is not 0 and ``|I_timing| > timing_limit``.
``I_timing`` is the signed 32-bit value after the update of symbol ``n`` (the saturated sum above, before any
clear). Its magnitude is taken exactly, so -2^31 counts as 2^31 and exceeds every limit, and it is compared
unsigned with the 31-bit ``timing_limit``. A limit of 0 (the reset value) turns the rule off, like a zero gain.
Only TRACK and LOCKED check the limit. With the recommended ``timing_ki_acq`` of 0, ``I_timing`` does not move
in FREQ_ACQ and PHASE_ACQ, and after the clear above it is 0 there. In the 400 starts of the probe in
"Acquisition pull-in" no PHASE_ACQ symbol had a nonzero ``I_timing``. A check in PHASE_ACQ could therefore only
fire on a value kept through a restart, and TRACK catches that one at its first symbol anyway.

A flushing epoch that changes ``mode``, ``counter_step``, ``counter_reciprocal`` or ``artm_acq_enable``
restarts the sequencer
before the first symbol of the epoch: that symbol runs in FREQ_ACQ with ``t = 0``, the lock filters,
``I_phase``, ``Theta`` (see "Symbol-domain carrier phase") and the retry flag ``r`` are cleared, and ``I_timing`` and the flip bit ``f`` are kept. A restart
counts in no counter and adds no flush beyond the epoch's own. We keep ``I_timing`` because a restart follows
a change that software made, not a failed lock, so the integrator still holds the rate error of the source
(a change of mode at the same rate does not move it). If the kept value is beyond ``timing_limit``, for
instance after a change of ``counter_step`` that scales the same ``I_timing`` to a larger fraction of the
step, TRACK ends in a loss of lock at its first symbol and the loss clears it.

``st(n)`` is the state before symbol ``n`` is counted. The state change made at symbol ``n`` is an event of
symbol ``n + L`` for the sample-rate units (FLL run or freeze, AGC subsampling), and takes effect in the loops
and the locked flag from symbol ``n + 1``.

The Eb/N0 estimator sums ``|C_i|`` and ``C_i^2`` over windows of ``2^ebn0_window_log2`` symbols. At a window
end, with ``mu = S1 >> k`` and ``v = (S2 >> k) - mu^2`` (0 if negative), it reports
``ebn0_log2 = lg(mu^2) - lg(v)``, where ``lg(x)`` is ``8 * floor(log2 x)`` plus the three bits below the
leading one (zero bits below bit 0 for ``x < 8``, and 0 for ``x = 0``), a signed value in eighths of an octave.
The windows restart at the channel start and at every epoch. It is a status value and feeds nothing.

ARTM lock metric
~~~~~~~~~~~~~~~~

In ARTM the decided correlation cannot tell a right trellis from a false one. With the wrong index parity, or
with the symbol timing a quarter symbol or more away, the trellis still finds a path whose ``C_i`` is within a
few percent of the right one, and ``C_q`` carries a data-dependent part about 0.45 times ``C_i`` even on a clean,
synchronized signal, so ``|C_i| - |C_q|`` is the same on both. What drops on a false path is the distance by
which the best state's winner beats its best losing candidate. On the right path the losers differ from the
received signal by at least the minimum distance of an error event, while on a false path the trellis keeps
choosing between hypotheses that fit about equally badly. So ARTM filters ``d*`` in place of ``|C_i|``, and
keeps ``L_q`` as it is, because a phase error both lowers ``d*`` and raises ``|C_q|``.

``d*`` is the distance ``d = wrap_24(m_c* - m_other)`` of the best state ``E*`` of symbol ``n``, the state
whose winner gives the zero-delay decision ``c*``. It is the unsigned 24-bit value before the
shift by ``margin_shift``, so ``margin_shift`` has no effect on the lock metric. The loop input of symbol ``n``
carries ``min(d*, 2^20 - 1)`` as an unsigned 20-bit value beside ``E*`` and ``c*``, and the sequencer filters it
together with ``|C_q|`` of the same loop input. Note that ``C`` of that loop input is taken one symbol late
(see "Loop inputs") while ``d*`` is not. The first symbol of a trellis carries the ``d*`` of its fresh trellis,
although its ``C`` is 0. In SOQPSK and PCM/FM the loop input carries 0 in place of ``d*``.

The clamp leaves ``M`` in its 21-bit range. Only the lock filter input changes. The thresholds keep
their format and meaning (software writes them as fractions of the decided correlation amplitude), and the
retry, reacquisition and loss rules are those of the table above, so a false lock now runs out of
``phase_dwell`` and triggers the parity retry and then a reacquisition.

At Eb/N0 = 12 dB, with the FLL and the timing loop frozen, ``M`` settles at 0.66 of the decided correlation
amplitude on the right parity and timing, at 0.33 on the wrong parity and at 0.31 with the timing 0.3 symbol
off (``make lock-artm``, its last lines, with the symbol-domain carrier phase, where the phase step in the NCO
gave 0.66, 0.35 and 0.29), while ``|C_i| - |C_q|`` gave 0.50 to 0.53 on all three. So the former acquisition
(``artm_acq_enable = 0``) writes ``lock_on_threshold`` at 0.5 and ``lock_off_threshold`` at 0.38 of that
amplitude. With the ARTM acquisition, ``M`` at symbol 350 of a cell reads 0.85 +- 0.08 on the right timing and
parity and 0.59 +- 0.05 on the wrong parity (:doc:`verification`, "ARTM acquisition in the model"), so the
recommended settings write 0.72 and 0.45 (:doc:`interface`). The SOQPSK and PCM/FM lock metrics are unchanged.

In LOCKED the ARTM lock filters run at half the bandwidth, with ``lock_shift + 1``. ``d*`` depends on the data
as well as on the noise, and a held lock at 10 dB (the Eb/N0 of BER 1e-4) has stretches of a few hundred
symbols where its mean falls by a fifth with no phase or timing error and no bit error. With the 128-symbol
filter ``M`` has a standard deviation of 0.05 about its mean of 0.58 there, and such stretches took it to
0.375 and 0.377, below the lock-off threshold of 0.38, in two of three hold records of 100,000 symbols
(:doc:`verification`). The 256-symbol filter has a standard deviation of 0.036, and on the same records its
least ``M`` was 0.44. PHASE_ACQ and TRACK keep ``lock_shift``,
so the time to lock, the parity retry and the 128 symbols in which TRACK can still drop a false lock do not
change. The filters keep their values when the shift changes, and a loss of lock clears them as before.

Reading the Eb/N0 estimate
~~~~~~~~~~~~~~~~~~~~~~~~~~

The estimator gives the SNR of the decided correlation ``C_i``, not Eb/N0. Even without noise the data and the
pulse windows leave some variance in ``C_i``, so the reading depends on the mode and grows more slowly than
Eb/N0. ARTM shows this most. With no noise at all, the runs described below read about 79 in SOQPSK-MIL, 70
in SOQPSK-TG, 60 in PCM/FM and only 39 in ARTM, so the ARTM reading hardly moves above 11 dB. A reading ``E``
is ``0.376 * E`` dB (an eighth of an octave is ``10 log10(2) / 8`` dB).

We measured the relation in the bit-exact model with ``make ebn0`` (``cwmodel.ebn0_table``). Each run uses the
tracking settings of the mode's top-level tests with windows of 256 symbols, at 4 samples per symbol and
a carrier offset of 0.1 % of the symbol rate (ARTM at 8 samples per symbol and 0.05 %). The channel locks at
15 dB, and from symbol 960 on the noise is that of the point under test. Only windows that start at symbol
1,024 or later and run in TRACK or LOCKED throughout count. Each point has five seeds of six windows. In
SOQPSK and PCM/FM every window counts and no run lost lock. In ARTM the runs lost lock 7 times, and only 113
of the 300 windows ran in TRACK or LOCKED throughout (4 to 15 a point, 7 of 12 without noise), so the ARTM
column rests on few windows (:doc:`known_issues`). The channel locks before the noise rises because below about
10 dB the SOQPSK lock detector does not reach its lock-on threshold from a cold start. The table comes from
``make ebn0 JOBS=1`` on the model of commit d7be0e2, with the symbol-domain carrier phase (2,096 s on one
process of a loaded machine).

The mean reading in eighths of an octave:

============ ============ ============ ============ ============
Eb/N0 (dB)   SOQPSK-MIL   SOQPSK-TG    PCM/FM       ARTM
============ ============ ============ ============ ============
6            29.4         30.8         24.7         27.8
7            31.4         32.6         27.0         28.3
8            33.4         34.5         29.4         30.6
9            35.3         37.0         31.5         31.9
10           37.9         39.4         33.4         33.1
11           40.3         41.5         35.4         34.1
12           42.9         43.6         38.0         34.7
13           44.9         45.7         40.1         35.8
14           47.4         48.3         42.0         36.7
15           50.1         50.6         43.9         37.2
============ ============ ============ ============ ============

Software can read Eb/N0 from EBN0 in two ways, by subtracting one offset per mode from ``0.376 * E`` or by
interpolating in the table above. For example, an SOQPSK-MIL reading of 43 is 16.2 dB, which the table puts
at 12.1 dB and the offset at 11.9 dB. The errors over 6 to 15 dB are:

============ =========== ================== ================== ================== =================
mode         offset (dB) worst error of the worst single       worst single       widest spread of
                         mean, offset (dB)  window, offset     window, table      seed means (dB)
                                            (dB)               (dB)
============ =========== ================== ================== ================== =================
SOQPSK-MIL   4.3         0.8                1.4                1.2                0.6
SOQPSK-TG    4.7         0.9                1.8                1.8                0.6
PCM/FM       2.5         1.0                1.8                1.5                0.6
ARTM         1.9         2.9                3.4                3.6                0.9
============ =========== ================== ================== ================== =================

A single window scatters by 0.3 to 0.5 dB (standard deviation) in every mode. In ARTM a change of 1 dB above
11 dB moves the reading by only 0.2 to 0.4 dB, so that scatter becomes several dB of Eb/N0 there, and the
reading is useful only as "above about 11 dB".

ARTM parity retry
~~~~~~~~~~~~~~~~~

The ARTM trellis locks only if the parity in the tags follows the transmitter's alternation of the indexes
4/16 and 5/16, which the receiver cannot know at the start. So in ARTM a PHASE_ACQ that runs out of dwell
first tries the other parity before it gives up. At such a symbol ``n`` (ARTM, PHASE_ACQ, no lock,
``t + 1 >= phase_dwell``, ``r = 0``) the sequencer

* stays in PHASE_ACQ with ``t = 0`` for symbol ``n + 1``, so the retry has a full ``phase_dwell`` and the
  frequency aid runs again for its first ``freq_aid_dwell`` symbols,
* clears ``L_i`` and ``L_q``, and sets ``r = 1``,
* keeps ``I_phase``, ``I_timing`` and the ``C(n - 1)`` of the frequency aid,
* counts in no counter and sets no status bit, because the state does not change,
* sends the flip with a flush in the event of symbol ``n + L``, applied at ``A(n + L)``.

The interpolator toggles ``f`` at that event (see "Interpolator"), and the first symbol it emits at a basepoint
at or after ``A(n + L)`` carries the flush flag and the new parity. The old trellis ends with its final
traceback, and the new one runs on the new parity from fresh metrics with the tilt ``tau`` at 0. The first
bit of the new trellis carries the discontinuity flag. The symbols from ``n + 1`` up to the one before the
flush symbol still run in the old trellis with the old parity, and they count in the dwell of the retry.

``r`` is 0 at the channel start, is cleared when the sequencer leaves PHASE_ACQ (to TRACK or FREQ_ACQ) and by
a restart, and is otherwise kept. So each acquisition, from FREQ_ACQ to PHASE_ACQ, gets one retry. If the
retry also runs out of dwell, the sequencer goes to FREQ_ACQ as a reacquisition (counted, with its flush).
The flip is not undone, so the next acquisition starts on the parity of the retry. Outside ARTM ``r`` stays 0
and the table reads as if the parity row were not there.

An epoch that changes ``parity_offset`` toggles ``o`` from ``m_e`` whatever ``f`` is, and it neither clears
``f`` nor ``r``. Such an epoch is always a flushing one, in every mode, but it does not restart the sequencer.
As with the flip of a retry, the old trellis ends with its final traceback under the old parity, and the new
one starts at ``m_e`` on the new parity from fresh metrics with ``tau`` at 0. Software reads the active offset
``o`` of the latest symbol in STATE.PARITY, and ``f`` is STATE.PARITY xor PARITY_OFFSET once the epoch has
started.

ARTM timing and parity estimate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An ARTM epoch with ``artm_acq_enable = 1`` finds the symbol timing and the index parity before its trellis
runs, from the signal alone. The phase of the signal turns over one symbol interval mostly with the symbol
whose middle third lies in that interval, because the 3RC phase pulse weighs the three symbols it spans by
0.098, 0.305 and 0.098. A 5/16 symbol therefore gives the turn about 1.3 times the mean square of a 4/16
symbol. We square the turn over one symbol at each of the four interpolant phases and sum it per phase and tag
parity. The phase whose two parity sums differ the most is the on-time one, and the sign of the difference
names the parity of the 4/16 symbols. The squared turn needs no carrier phase and no decision, and a carrier
offset adds the same mean to every turn, so the estimate runs during FREQ_ACQ while the FLL pulls in. The
stage reuses the vectoring CORDIC of "Frequency discriminator" and has no multiplier apart from the square.

**Run condition.** The stage runs for symbol ``m`` when the epoch of symbol ``m`` has mode ARTM with
``artm_acq_enable = 1`` and the FLL run flag is set at ``s(m)``, exactly as in "Frequency discriminator" with
this epoch in place of a SOQPSK one. A running symbol gives the stage its four interpolants ``k = 4m`` to
``4m + 3``, and every flop loads only for them. The input ``x(k)`` is the interpolant as it enters the
matched-filter bank, 12 bits per component.

**Angle.** ``a(k)`` is the angle of ``x(k)`` itself in 2^-16 turn, from the CORDIC of "Frequency
discriminator". ARTM has no boxcar. The boxcar delays the angle by 1.5 interpolants, which leaves the peak
halfway between two phases and lowers the contrast (see :doc:`verification`, "ARTM timing and parity
estimate").

**Symbol energy.** The stage keeps the angle of the latest interpolant of each phase in ``h[p]``. At interpolant
``k = 4m + p`` with ``h[p]`` valid,

* ``Delta_p(m - 1) = wrap_16(a(k) - h[p])``, read as signed,
* ``e_p(m - 1) = min((Delta_p(m - 1)^2) >> 14, 2^16 - 1)``, unsigned 16 bits,

and then ``h[p] = a(k)``. So ``e_p(n)`` is the square of the turn from interpolant ``4n + p`` to ``4n + 4 + p``.
It belongs to symbol ``n``, carries the tag parity ``q(n)`` of symbol ``n`` and is complete with interpolant
``4n + 7``, which the ARTM record (complete with interpolant ``4n + 15``) always covers, so the loops find it
when they take the record of symbol ``n``. The square saturates only at a turn of exactly a half turn. A symbol
without energies (the first after a clear, or one whose successor did not run the stage) adds nothing.

**Clear.** ``h`` is cleared (marked invalid) by the clear rule of "Frequency discriminator": at the first
interpolant of a running symbol ``m`` when symbol ``m - 1`` did not run the stage or ``m`` starts an epoch
that restarts the sequencer.

**Sums.** ``A[p][q]`` (``p`` the phase, ``q`` the tag parity) are eight 32-bit unsigned saturating
accumulators in the sequencer. At a FREQ_ACQ symbol ``n`` they are cleared first when ``t = 0`` or
``t = freq_dwell - 2^k``, with ``k = artm_est_length_log2``, and then ``e_p(n)`` is added to ``A[p][q(n)]`` when
``t >= freq_dwell - 2^k``. When ``freq_dwell`` is ``2^k`` or less, the sums cover the whole of FREQ_ACQ. A sum
therefore takes at most ``2^15`` energies of at most ``2^16 - 1``, so it stays below ``2^31`` and no ``k`` of the
4-bit field saturates it.

**Decision.** At the symbol ``n`` that leaves FREQ_ACQ (``t + 1 >= freq_dwell``), after its energies are in,
with ``D_p = A[p][0] - A[p][1]`` (signed 33 bits):

* ``p*`` is the phase of the largest ``|D_p|``, the lowest ``p`` on a tie,
* ``p2`` is the phase of the largest ``|D_p|`` among the other three, the lowest ``p`` on a tie,
* ``p3`` is the phase of the largest ``|D_p|`` among the remaining two, the lower ``p`` on a tie,
* ``f* = 1`` when ``D_p* <= 0`` and 0 otherwise, and ``f2`` and ``f3`` likewise from ``D_p2`` and ``D_p3``.

The window of tag ``n`` at phase ``p*`` runs from the on-time interpolant of symbol ``n`` after the slip to
that of ``n + 1`` and carries the middle third of symbol ``n - 1``. A positive ``D`` means that the windows of
tag parity 0 hold the 5/16 symbols, so the 4/16 symbols already sit on tag parity 0 and no flip is needed.
``cw_pkg`` names the two constants of this mapping ``CW_ARTM_EST_SLIP_OFFSET = 0`` (the slip is ``p*``) and
``CW_ARTM_EST_FLIP_SENSE = 1``. The decision goes to ARTM_EST_RESULT and into the entry of the first cell below.

The peak of the contrast is flat within 1/8 symbol, so the data decides between the nearest phase and its
neighbour about as often as the noise does. At 12 dB and with sums of 512 symbols the parity comes out right in
every start, while ``p*`` lies within 1/8 symbol of the symbol start in about two starts in three and ``p2`` in
most of the rest (:doc:`verification`). The cells below therefore try ``p2`` and ``p3`` before the other
parity.

ARTM cells
~~~~~~~~~~

In an ARTM epoch with ``artm_acq_enable = 1``, PHASE_ACQ runs as a sequence of at most four cells ``c = 0`` to
3, each on its own timing and parity. A cell is entered by a loop correction that carries an interpolant slip
of ``s`` quarter symbols (field ``slip``, 0 to 3, see "Interpolator"), a parity flip bit and always a flush, as
an event of symbol ``n + L`` like every correction:

====== ================================== ===================== ======================================
cell   entered                            ``s``                 parity flip
====== ================================== ===================== ======================================
0      at the symbol that leaves FREQ_ACQ ``p*``                ``f*``
1      when cell 0 fails                  ``(p2 - p*) mod 4``   ``f2 xor f* xor (p2 < p*)``
2      when cell 1 fails                  ``(p3 - p2) mod 4``   ``f3 xor f2 xor (p3 < p2)``
3      when cell 2 fails                  ``(p* - p3) mod 4``   ``f* xor f3 xor 1 xor (p* < p3)``
====== ================================== ===================== ======================================

Cells 1 and 2 are the runner-up and the third phase with their own parities, and cell 3 the timing of cell 0
with the other parity. Slips only ever discard interpolants, so the total slip since FREQ_ACQ is ``4j + p`` for
the phase ``p`` in use, and the symbol labelled ``m`` is then symbol ``m + j`` of the grid on which the sums were
taken. Its parity needs the flip of the estimate plus ``j mod 2``, and each row of the table flips by the
difference between the totals of two cells. For example, with ``p* = 3``, ``f* = 0``, ``p2 = 0`` and ``f2 = 0``,
cell 0 slips 3, and cell 1 slips 1 and flips, because the runner-up phase now lies a whole symbol on.

The symbol ``n`` that enters a cell sets ``t = 0``, the cell index ``c`` and ``passed = 0``, clears ``L_i``,
``L_q``, ``I_phase``, ``geared``, ``slope_ok`` and the fine-phase slope sums, and sets ``Theta(n) = 0`` (its ``P(n)`` is 0 anyway).
``I_timing`` and the FLL frequency are kept. The flush of the entry clears the path metrics and the fine phases
of the trellis. Entering PHASE_ACQ from FREQ_ACQ is the entry of cell 0.

At every PHASE_ACQ symbol ``n`` of such an epoch the sequencer updates the lock filters, then the fine-phase
slope rule below with ``passed`` as it stood before symbol ``n``, and then takes the first row that applies, so
at most one row acts:

======================================================================== ==============================
condition                                                                action
======================================================================== ==============================
``passed = 0``, ``M > cell_threshold``                                   ``passed = 1``, stay
``passed = 0``, ``t + 1 >= cell_dwell``, ``c < 3``                       enter cell ``c + 1``
``passed = 0``, ``t + 1 >= cell_dwell``, ``c = 3``                       FREQ_ACQ (reacquire)
``passed = 1``, ``M > lock_on_threshold``, ``slope_ok = 1``              TRACK
``passed = 1``, ``t + 1 >= phase_dwell + X``                             FREQ_ACQ (reacquire)
otherwise                                                                stay
======================================================================== ==============================

Here ``X`` is 512 while ``M > lock_on_threshold`` and 0 otherwise. A cell passes as soon as the lock metric
clears ``cell_threshold``, and fails only when ``cell_dwell`` symbols have gone without that. TRACK never starts
on the symbol that sets ``passed``. A reacquisition counts and flushes as
in "Acquisition sequencer". The parity retry never acts in such an epoch, and ``r`` stays 0. ``cell_dwell`` must
be at least 1, and ``phase_dwell`` larger than ``cell_dwell``.

**Loops in a cell.** The timing loop neither steps nor integrates in FREQ_ACQ, where the estimate needs every
phase to keep its place against the symbols, nor in PHASE_ACQ while ``passed = 0``, so a wrong cell drags no
timing. It runs with the acquisition gains in PHASE_ACQ once ``passed = 1``, and as usual in TRACK and LOCKED.
The phase loop takes no proportional step in PHASE_ACQ, ``P(n) = 0``, and its integrator takes the fine-phase
step of the best survivor (see "Per-survivor phase"),
``I_phase = sat_32(I_phase + g(psp_step(n), phase_kf_acq_mant, s))``, with no ``ki`` term and no frequency
aid. The shift ``s`` is ``phase_kf_acq_shift`` while ``geared = 0`` and
``min(31, phase_kf_acq_shift + psp_gear_shift)`` once the fine phases have geared down, with ``passed`` and
``geared`` as they stood before symbol ``n``. The integrator gears down with the fine phases because its input
is their step, and a lower gain keeps the wander of the NCO inside the tracking lock-in. In TRACK and LOCKED both loops run as in "Synchronization loops".

**Fine-phase slope rule and gear.** TRACK needs the NCO to carry the carrier, which the fine phases otherwise
follow whatever the NCO does. The sequencer sums the best state's fine-phase steps over windows of 256 symbols.
A window that passes in the fast gear gears the fine phases down, and TRACK waits for a window that passes in
the slow gear. Gearing down on a passing window, and not at a fixed time, keeps a slow gear from meeting a
carrier that the NCO has not yet taken over, where the trellis would carry the residual in pi/8 turns that
neither the steps nor the integrator see. At every PHASE_ACQ symbol ``n``:

* if ``passed = 0`` or ``t < psp_gear_time``, ``Sp``, ``w``, ``geared`` and ``slope_ok`` are cleared,
* otherwise, if ``w = 255``, the window ends. It passes when ``|Sp + psp_step(n)| <= phase_slope_limit`` and
  ``M > lock_on_threshold``. With ``geared = 1``, ``slope_ok`` takes the outcome of the window, pass or fail.
  With ``geared = 0`` a passing window sets ``geared = 1`` and leaves ``slope_ok`` at 0. ``Sp`` and ``w`` are
  cleared either way,
* otherwise ``Sp = Sp + psp_step(n)`` and ``w = w + 1``.

``Sp`` is signed 24 bits and exact, ``w`` 8 bits, and the magnitude is compared unsigned with the 32-bit
``phase_slope_limit``, which here counts 2^-16 turn per 256 symbols. The rule is always on in such an epoch, so a
limit of 0 passes only a window whose steps sum to exactly 0. A residual carrier of ``f`` cycles per symbol gives
``|Sp|`` near ``256 * f * 2^16``, so for example a limit of 5,033 lets TRACK start below 0.03 % of the symbol
rate. ``phase_dwell`` must leave room for two windows after ``psp_gear_time``.

**Gear.** Once the sequencer has finished symbol ``n``, it sends the gear of record ``n + 3`` with ``Theta(n)``
(see "Symbol-domain carrier phase"), from the fields of the epoch of symbol ``n``. ``psp_on`` is 1 when that
epoch is ARTM with ``artm_acq_enable = 1`` and symbol ``n + 1`` will run in PHASE_ACQ, and
``psp_rate = min(31, psp_shift + (geared ? psp_gear_shift : 0))`` with ``geared`` as it stands after symbol
``n``. The first three records after the channel start have ``psp_on = 0``, and the trellis takes a step only on a
record whose own epoch is ARTM with ``artm_acq_enable = 1``. After a restarting epoch the gear of the first three
records still comes from the epoch before, which steps fine phases only when both epochs run the ARTM
acquisition, and then in a trellis that the restart has just flushed. So the fine phases
move only in PHASE_ACQ of such an epoch and hold still everywhere else. A flip or flush in flight is
applied in whatever epoch its event lands, and a slip only when the symbols between are ARTM (see
"Interpolator").

ARTM_EST_RESULT shows the latest decision with ``p2`` and ``p3`` and the cell of the latest symbol (0 outside
PHASE_ACQ).

Acquisition pull-in
-------------------

This section explains how far each stage pulls the carrier in and how the dwells spend the 3,000 symbols
that the lock target allows, for SOQPSK at 4 and 8 samples per symbol. The last paragraph covers the PCM/FM
thresholds. The register values are in
:doc:`interface` ("Recommended acquisition settings"), and the measured lock times in :doc:`verification`.

**Frequency discriminator.** In SOQPSK the frequency discriminator (see "FLL") pulls the carrier in during
FREQ_ACQ, and the cross-product update and the frequency aid are off. We run it at a loop gain of 0.015 per
symbol at ``kappa = 1``, which is about 0.0075 for SOQPSK-MIL and 0.004 for SOQPSK-TG at 12 dB, where the
slope is lower. With a ``freq_dwell`` of 500 symbols a 2 % offset shrinks to well below 0.1 % in SOQPSK-MIL and
to about 0.3 % in SOQPSK-TG before noise. In ``make acquisition`` the carrier error at the end of FREQ_ACQ is
0.26 % rms for SOQPSK-MIL (median 0.20 %, 90 % of the ends within 0.42 %) and 0.58 % rms for SOQPSK-TG (median
0.40 %, 90 % within 0.96 %), against 0.95 % and 0.99 % rms with the cross-product FLL on the same starts. The
four starts with the timing half a symbol off end FREQ_ACQ within 0.1 % in SOQPSK-MIL at 4 samples per symbol.

What is left is noise and self-noise. At 12 dB the interpolant after the boxcar has an SNR of about 12 dB, so
four times its angle has a noise of about 0.7 rad, and now and then a turn wraps past a half turn, which the
fold limits but does not remove. The boxcar averages the phase over a symbol of data, which leaves 0.8 to
1.1 rad rms of self-noise in the turn of the chosen phase even without noise, in both modes. In SOQPSK-TG the
slope is also about half that of SOQPSK-MIL. The review target of 0.1 % (:doc:`design_review`, F7) is therefore not reached in
either mode, but the error lies within the lock-in range of the acquisition phase loop (about 2 %, see
"Phase-loop pull-in") in every start of ``make acquisition``.

We probed the stage in floating point, with the waveforms of ``cwmodel``, before we wrote it down. The sum of the turns of all four phases, which the
review proposed so that the timing does not matter, ended 300 to 600 symbols of FREQ_ACQ with an rms error of
0.5 % to 0.7 % for SOQPSK-MIL and 2 % to 3 % for SOQPSK-TG, worse than the cross-product FLL. A phase that
lies in mid-transition turns by a half turn on some data patterns, so it wraps at random and its mean slope
turns negative. Taking only the quietest phase, with the fold, brought this to 0.3 % and 0.6 %. A prefilter
of 2 or 8 interpolants in place of 4 did worse (8 spreads the data over two symbols).

**FLL residual.** The cross-product FLL still pulls in PCM/FM and ARTM, and SOQPSK when the stage is disabled.
It is a first-order loop, and with a gain of ``2^-10`` per sample (``fll_shift`` 16 at the AGC reference) its
time constant is 1,024 samples, or ``T = 256`` symbols at 4 samples per symbol. It settles on the mean
instantaneous frequency of the received signal, which in SOQPSK carries the data. The phase moves by a
quarter turn per symbol for ``alpha = +-1`` and stays put for ``alpha = 0``, so the unwrapped phase is a random
walk, and the mean over ``T`` symbols has a standard deviation of about ``sqrt(1/(64 T))`` cycles per symbol,
0.8 % for ``T = 256``. At 8 samples per symbol ``fll_shift`` 17 keeps ``T`` at 256 symbols.

**Phase-loop pull-in.** The trellis absorbs every quarter turn of the carrier, so the phase detector ``C_q``
is periodic in 90 degrees and saturates near +-45 degrees. The proportional path then corrects at most
``Kp * pi/4`` radians per symbol, and the lock-in range is about ``Kp / 8`` cycles per symbol. With the step in
the NCO the loop delay (``L`` plus about 3 symbols) capped ``Kp`` near 0.05, so the phase loop alone never
pulled in more than about 0.6 % of the symbol rate. The symbol-domain carrier phase (see "Symbol-domain
carrier phase") cuts the proportional delay to 3 symbols, 4 in ARTM, and leaves the margin above 45 degrees up
to ``Kp = 0.25`` in SOQPSK and PCM/FM and up to 0.2 in ARTM with ``Ki = Kp / 50``.

We measured the pull-in of the phase loop alone in the bit-exact model with ``python -m
cwmodel.phase_pull_in``. The FLL and the discriminator are off, FREQ_ACQ lasts 16 symbols, and the sequencer
stays in PHASE_ACQ. Each offset is run with both signs and two random starts (carrier phase, timing, +-100
ppm), at 4 samples per symbol (ARTM at 8, on the right parity and timing). A start pulls in when the NCO
frequency, averaged over 64 symbols, comes within 0.05 % of the symbol rate of the carrier within 500 symbols
of PHASE_ACQ and stays there. The range is the largest offset of the grid (0.5 % steps up to 3 %, then 4 %;
ARTM 0.25 % steps) up to which all four starts of every offset pulled in. With the integrator at
``Ki = Kp / 50`` it was, at 12 dB and without noise:

============ ============== ============== ============== ============== ============== ==============
``Kp``       0.04           0.08           0.12           0.15           0.2            0.25
============ ============== ============== ============== ============== ============== ==============
SOQPSK-MIL   0.5 %, 0.5 %   0.5 %, 1.0 %   1.0 %, 1.5 %   1.5 %, 1.5 %   2.0 %, 2.0 %   2.0 %, 2.5 %
SOQPSK-TG    0, 0.5 %       1.0 %, 1.0 %   1.0 %, 1.5 %   1.5 %, 1.5 %   1.5 %, 1.5 %   2.0 %, 1.5 %
PCM/FM, aid  3.0 %, 4.0 %   4.0 %, 4.0 %   4.0 %, 4.0 %   4.0 %, 4.0 %   3.0 %, 4.0 %   4.0 %, 4.0 %
PCM/FM       1.0 %, 1.5 %   3.0 %, 2.0 %   1.5 %, 4.0 %   3.0 %, 2.5 %   3.0 %, 4.0 %   3.0 %, 4.0 %
ARTM         0.25 %, 0.25 % 0.5 %, 0.5 %   0.5 %, 0.5 %   0, 0.5 %       0, 0           0, 0
============ ============== ============== ============== ============== ============== ==============

With ``Ki = Kp / 25`` the SOQPSK ranges at 12 dB were 2.0 %, 2.5 % and 1.0 % for SOQPSK-MIL at ``Kp`` = 0.15,
0.2 and 0.25, and 1.0 %, 1.5 % and 2.5 % for SOQPSK-TG. ``Kp / 100`` gave 1.0 % to 1.5 %, because the
integrator then takes the frequency over too late for the dwell. Four starts an offset resolve the edge only
coarsely, and a single start near the edge moves a range by a step, which explains the dips in the table. We
take ``Kp = 0.2`` for SOQPSK, with ``Ki = Kp / 25`` in SOQPSK-MIL (55.9 degrees) and ``Kp / 50`` in SOQPSK-TG
(57.9 degrees, see "Tracking gain" for the reason), ``Kp = 0.15`` with
``Kp / 50`` for PCM/FM, where the aid stays on (69.3 degrees), and ``Kp = 0.06`` with ``Kp / 50`` for ARTM (58.6
degrees). For ARTM the pull-in alone favoured 0.08 to 0.12, but the two top-level cases of the parity retry
(a right-parity lock with the FLL frozen at 0.1 %, ``test_cw_demod[artm_wrong_parity_start]`` and
``[artm_real_time_source_holds]``) failed in the model with 0.08 and 0.1, where the retry ran out of dwell,
and with 0.04 and ``Kp / 25``. At 0.06 both lock. ``Kp = 0.1`` with ``Kp / 25`` would leave ARTM 46.2
degrees. The tracking gains keep
58.9 to 60.6 degrees in SOQPSK-MIL and PCM/FM, 63.4 in SOQPSK-TG (``Kp = 0.01``), and 71.9 in ARTM (``Kp = 0.02`` at a damping of 1, see "ARTM phase loop" below). The
margins come from ``python -m cwmodel.phase_pull_in --margin``, which evaluates the
loop of "Symbol-domain carrier phase" with the delays ``L'`` of the table there. Pull-in through the integrator beyond the lock-in range is slow against
the dwell, because the beat note averages the detector almost to zero.

**Frequency aid.** The aid of PHASE_ACQ compares consecutive decided correlations and is off in the SOQPSK
settings (``freq_aid_dwell`` 0). With the loops closed the trellis explains part of a carrier offset with wrong
decisions, so the aid can settle away from the carrier. One traced SOQPSK-TG start (random start 52 of
``make acquisition``) went from 0.25 % to 2.2 % during the aid and stayed there, and at 9.5 dB the aid took
SOQPSK-MIL from below 0.3 % to between 1 % and 2.3 %. With the discriminator start 52 locks at symbol 2,035,
on its second attempt.

**Tracking gain.** Before the slope rule, TRACK started as soon as ``M`` was above the threshold, while the
carrier could still be off by up to about 0.3 %. Now TRACK waits until the proportional path carries less than
``phase_slope_limit`` (0.1 % of the symbol rate in the recommended settings, 0.05 % in SOQPSK-TG), and the
tracking loop holds what is left. Its lock-in range
``Kp / 8`` must exceed it, which needs ``Kp = 0.02`` in tracking at 0.1 %. With 0.01 (a lock-in range of 0.125 %) the
phase slipped in the first hundred symbols of TRACK, the phase error biased ``e_t`` (see "Synchronization
loops"), and the timing integrator ran the symbol clock 500 to 2,400 ppm fast. ``M`` stayed between 0.3 and
0.5 in that state, so LOCKED was reached and often held. A tracking gain of 0.02 made this false lock rarer
but did not remove it.

The tracking gain also sets the loop noise that the bit errors pay for. We traced the SOQPSK-TG frames of the
``--acquire`` run of ``make ber`` (``--trace``), which lost 0.32 dB at a tracking gain of 0.02. Every frame
locked by symbol 2,785, 91 to 98 of the 102 frames a point on the first attempt, with the carrier within
0.27 % at the start of the held TRACK, ``|I_timing|`` at most 131 ppm in the counted symbols and the carrier
phase within 0.15 of a quarter turn over them (no quarter turn). The same frames taken straight to LOCKED gave the
same bit errors in all but three frames a point (96 and 96, 68 and 70, 34 and 36 at 9.0, 9.5 and 10.0 dB), so
acquisition cost nothing, and the loss was that of tracking on these frames. At 9.5 dB the float detector made
46 errors. The bit-exact channel with both loops open (the carrier and timing exact) made 46 as well, and
the float detector on the 12-tap windows 44, so neither the fixed-point detector nor the windows lose. The
loops closed in tracking made 68 errors at the gains of 0.02 (phase) and 0.005 (timing), 62 with a timing gain
of 0.0025, 56 with a phase gain of 0.01 and 54 with both. At a phase gain of 0.005 two of the 102 frames
slipped, with about
2,400 errors each. These counts come from a probe script that replaces the gains of
``cwmodel.ber_fixed.channel_config``.

SOQPSK-TG therefore tracks at ``Kp = 0.01``. That gain alone cost acquisition. TRACK begins with the NCO
frequency that the acquisition integrator last held, and at ``Kp / 25`` its noise left the NCO up to 0.1 % off
within the first 16 symbols of TRACK, whatever the slope rule had measured over the window before. At 0.01
the tracking loop then let the phase error grow to 20 to 25 degrees, and ``M`` fell below the lock-off
threshold 30 to 60 symbols into LOCKED. ``make acquisition`` then found a true lock in 182 of its 200
SOQPSK-TG starts. Every miss lost its first lock within the check, and the one that we traced (start 12, with
a probe script around ``cwmodel.acquisition``) lost it this way, as did start 101, the one miss at a tracking
gain of 0.015. An acquisition integrator at ``Kp / 50``,
which halves that noise, brought it to 199, and with ``phase_slope_limit`` at 0.05 % (137,438,953) to 200,
while the slope limit alone gave 184 and a tracking gain of 0.015 gave 199. The lock-in range of 0.125 % is
then 2.5 times the limit. With these settings the ``--acquire`` step of ``make ber`` gives +0.14 dB for
SOQPSK-TG on 1.0e6 bits a point and the run in tracking +0.08 dB (:doc:`verification`).

ARTM needs a smaller limit. Its trellis absorbs the carrier in steps of ``pi/8``, so its detector saturates
near ``+-pi/16`` and the tracking lock-in range is about ``Kp / 32``, or 0.0625 % of the symbol rate at the
ARTM tracking gain of 0.02. A limit of 0.1 % would leave a steady tracking error of about 18 degrees, beyond
the +-11.25 degrees that the trellis tolerates. An ARTM limit must therefore stay at or below half the lock-in
range, 85,899,346 (0.031 % over 64 symbols). The settings of :doc:`interface` for the former ARTM acquisition
leave the rule off, because the noisy ARTM window sum held right-parity locks back at 0.016 % and at 0.06 %. With
the ARTM acquisition the limit applies to the fine-phase steps instead (see "ARTM cells").

**Lock-off threshold.** In the false lock above ``M`` stays between 0.3 and 0.5 for SOQPSK-MIL and somewhat
higher for SOQPSK-TG, while a true lock at 12 dB sits near 0.75 and a held lock at the Eb/N0 of BER 1e-4 did
not go below 0.60 in the hold runs of :doc:`verification` with the frequency discriminator. So we set
``lock_off_threshold`` to 0.5 in both modes. A false lock then falls back to FREQ_ACQ during TRACK or soon
after, and the next attempt usually finds the true lock. With the discriminator, SOQPSK-MIL can reach
LOCKED while the carrier is still 0.1 % to 0.4 % off, and ``M`` then sits between 0.43 and 0.55. With a
threshold of 0.4 five of the 200 starts of ``make acquisition`` held such a lock for a while and then lost it
within the check, and 0.5 drops them at once. With the aid settings a threshold of 0.45 had cost the
SOQPSK-MIL hold run at 9.0 dB a lock loss, where the held lock went down to 0.44. The next attempt starts its
timing loop from ``I_timing = 0``, because a reacquisition and a loss of lock clear the integrator.

**Timing limit.** The source is within +-100 ppm of its nominal rate, so a timing integrator far beyond that
belongs to the fast-clock false lock and never to a true lock. TRACK and LOCKED therefore end in a loss of lock
once ``|I_timing|`` passes ``timing_limit`` (see "Acquisition sequencer"). In the hold runs of
:doc:`verification` (100,000 symbols at the Eb/N0 of BER 1e-4) the largest ``|I_timing|`` in LOCKED was
251 ppm of ``counter_step`` for SOQPSK-MIL and 221 ppm for SOQPSK-TG. Note that SOQPSK-MIL at 9.0 dB tracks the
+100 ppm source at about +180 ppm, so its jitter rides on a bias of 80 ppm. At 12 dB, over the 200 starts of
``make acquisition`` with the limit off, the attempts that ended in a true lock stayed below 252 ppm
(SOQPSK-MIL) and 201 ppm (SOQPSK-TG) in TRACK and LOCKED, while the false locks reached up to 470 ppm and
561 ppm. These peaks come from a probe script that repeats ``cwmodel.acquisition.run_start`` with the trace
kept, which is not a make target. We set ``timing_limit`` to 300 ppm for SOQPSK-TG, rounded from
``3e-4 * counter_step`` (644,245 at 4 samples per symbol and 322,123 at 8), and to 700 ppm for SOQPSK-MIL
(1,503,239 and 751,619). With the discriminator a SOQPSK-MIL start can enter TRACK with the timing still about
0.2 symbol off, because PHASE_ACQ began near the null of the timing detector, and while that error decays
``I_timing`` overshoots to 300 to 470 ppm. At 300 ppm three of the 200 starts lost such a true lock. At 700 ppm
the limit catches only the clock that runs far off, and the lock-off threshold of 0.5 drops the SOQPSK-MIL
false locks that 300 ppm used to end (see "Lock-off threshold").

With the clear and the limit no start of ``make acquisition`` ends in the fast-clock false lock, against two
SOQPSK-MIL and five SOQPSK-TG starts before (the clock more than 300 ppm off the source at the end of the
check). The count of true locks did not change (:doc:`verification`), because the fast clock builds up only
after LOCKED has been declared and the sweep counts the first lock. Such a start now loses that lock within the
1,000 symbols of the check and begins a new attempt with both integrators at 0.

**Dwell budget.** One attempt takes ``freq_dwell + phase_dwell`` = 1,000 symbols (500 and 500), or 1,128 when
a held lock fails the slope rule at the end of the dwell. Without the aid the first slope window ends at
``t = L + 63``, so the earliest lock of an attempt comes ``freq_dwell + L + 64 + track_dwell`` = 700 symbols
after its start in SOQPSK-MIL and 701 in SOQPSK-TG. The three attempts that fit in 3,000 symbols give earliest
locks at 700, 1,700 and 2,700 in SOQPSK-MIL.

**Lock metric.** The trellis picks the path whose decided correlation has the largest real part, so ``M`` is
positive even with no lock at all. We measure it with the loops open on the four-state trellis at 12 dB, over
five runs of 800 symbols at carrier offsets from -1 % to +2 % of the symbol rate (``python -m
cwmodel.soqpsk_class --no-starts --unlocked``). It averages 0.427 of the nominal decided correlation for
SOQPSK-MIL and 0.470 for SOQPSK-TG, with peaks of 0.519 and 0.559, whatever the carrier offset.
``lock_on_threshold`` (0.55 and 0.6) therefore sits only 0.03 and 0.04 above the unlocked peaks, and 0.14 and
0.09 below the held lock of 0.69.

**What still limits.** With the discriminator, the four-state trellis, the symbol-domain carrier phase and the
settings of :doc:`interface`, ``make acquisition`` finds a true lock in 200 of 200 starts of both SOQPSK modes
(worst 1,700 symbols for SOQPSK-MIL and 1,830 for SOQPSK-TG with its tracking gain of 0.01), against 200 and 192 with the phase step in the
NCO. The former SOQPSK-TG misses timed out with the carrier between 0.3 % and 1.9 % off at the end of FREQ_ACQ,
which the phase loop now pulls in. ARTM is not served by the stage (:doc:`design_review`, F4).

**ARTM phase loop.** The ARTM trellis follows the carrier in steps of pi/8 (see "Loop inputs" of the ARTM
trellis), so its phase detector is periodic in pi/8 and saturates at pi/16, a quarter of the SOQPSK range. The
proportional path then corrects at most ``Kp * pi/16`` radians per symbol, and the lock-in range is about
``Kp / 32`` cycles per symbol. A frequency error beyond that in ``I_phase`` is not pulled in. The NCO then runs
off the carrier, the trellis takes a step of pi/8 every ``1 / (16 df)`` symbols with a burst of a few bit
errors, and ``M`` stays between 0.40 and 0.60, where a true lock at 10 dB sits as well, so neither threshold
ends such a lock.

The error that TRACK starts with comes from the acquisition integrator. In PHASE_ACQ both ``Theta`` and
``I_phase`` sum the same phase errors from 0, so the NCO frequency is always ``Ki / Kp`` times the turn of
``Theta``. When the loop slips to the next zero of its detector, ``Theta`` turns by pi/8 and the NCO frequency
jumps by ``(pi/8) * Ki / Kp``, which is 0.125 % of the symbol rate at ``Kp / Ki = 50``. The loop undoes it over
its settling time of the order of a hundred symbols. Between slips the integrator wanders by about 0.025 % rms
at 10 dB (a PHASE_ACQ of 3,000 symbols at a carrier offset of 0.1 %, traced by a probe script). With the
former tracking gain of 0.01 (lock-in 0.031 %, damping 1/sqrt(2)) a TRACK that began during such a jump or
wander kept the NCO off. The lock then slipped and was lost in one of eight starts at 0.1 % (see the table
below). The same mechanism gave the error bursts of the parity retry test at 12 dB while the phase step was
still in the NCO, where seed 3 of ``test_parity_retry_flips_once_then_locks`` kept the NCO 0.09 % to 0.10 % off
in LOCKED with 17 bit errors in 327 symbols (:doc:`verification`).

We therefore track ARTM at ``Kp = 0.02`` with a damping of 1 (``Ki = Kp^2 / 4``, ``Kp / Ki = 200``). The lock-in
range of 0.0625 % is 2.5 times the wander of the acquisition integrator. A slip in tracking moves the NCO by
``(pi/8) * Ki / Kp`` = 0.031 %, half the lock-in range, so the loop comes back from it, where at the damping of
1/sqrt(2) the same slip would take it to the edge. The jump of a slip in PHASE_ACQ is still twice the new
lock-in range, so a TRACK that begins right after one can slip a few times before it settles. The settings
were chosen on starts at 8 samples per symbol (10 dB, carrier offsets of +-0.1 % and +-0.2 %, random carrier
phase, timing within 0.05 symbol, the FLL frozen, 3,000 symbols, a probe script around
``cwmodel.artm_tracking``), and the hold runs of :doc:`verification` then checked them:

========================================= ========= ======== ========================== ===========
tracking gains                            starts    locked   with bit errors after lock lock losses
========================================= ========= ======== ========================== ===========
0.01, damping 1/sqrt(2) (former)          10        8        1                          1
0.02, damping 1                           20        16       2                          0
0.03, damping 1.5                         20        16       2                          0
0.06, ``Kp / 50`` (the acquisition gains) 20        16       8                          0
========================================= ========= ======== ========================== ===========

The former gains were run at +-0.1 % only. The starts that did not lock ran out of their 3,000 symbols in
parity retries, and they are the same four starts for each gain of the 20-start runs. At 0.02 the NCO was at
most 0.037 % off in the first 100 symbols of TRACK, inside the new lock-in range, and the two starts with bit
errors slipped once each (6 and 7 bit errors). At 4 samples per symbol the same 20 starts with the final
settings locked 16, lost none, and five had 6 to 9 bit errors after their lock, with the NCO at most 0.045 % off
in the first 100 symbols of TRACK. The acquisition gains in tracking keep the lock but slip on
noise, with up to 34 bit errors in 2,700 symbols. An acquisition integrator at ``Kp / 100``, which halves the
jump, locked only 11 of the 20 starts and lost two locks, so the acquisition gains stay as they are. The higher
tracking gain adds phase jitter. In the zero-offset hold record of seed 1000 at 8 samples per
symbol it made three error events of four bits where 0.01 made one, which is within the BER of 1e-4 of that
Eb/N0, and the mean of ``M`` in LOCKED stayed at 0.58.

**PCM/FM.** A held PCM/FM lock at 7.5 dB, the Eb/N0 of BER 1e-4, keeps ``M`` near 0.63 of the decided
correlation. With the loops open and no lock, ``M`` averages about 0.27 with peaks of 0.35 with ``lock_shift`` 8
and 0.39 with 7 (3,000 symbols at carrier offsets from 0 to 2 % and at 7.5, 12 and 30 dB, traced by a probe
script). The former ``lock_on_threshold`` of 0.6 sat just under the held level, so at 7.5 dB most attempts ran
out of ``phase_dwell`` and some frames found no lock in 6,000 symbols. We put the lock-on threshold at 0.5, about
halfway, and keep the lock-off threshold at 0.4, above the unlocked peaks, so a false lock still falls back to
FREQ_ACQ. With the lower threshold TRACK can begin while the phase integrator is still pulling in, and at the
former tracking gain of 0.01 the phase then slipped and ``M`` fell through 0.4. The tracking phase loop therefore
runs at 0.02 as in SOQPSK. The lock filter is lengthened to 256 symbols (``lock_shift`` 8), which halves the
variance of ``M``. In the hold runs of :doc:`verification` the least ``M`` in LOCKED was 0.57, where the former
settings had reached 0.44 within 30,000 symbols at 8 samples per symbol. Over the first 12 frames of ``python -m
cwmodel.ber_fixed --mode pcm_fm --acquire --ebn0 7.5``, traced by a probe script, the channel counted:

============================================================ =============== ============= =============
settings                                                     frames locked   latest lock   lock losses
============================================================ =============== ============= =============
lock-on 0.6, ``lock_shift`` 7, tracking gain 0.01 (former)   8 of 9          5,805         2
lock-on 0.5, ``lock_shift`` 7, tracking gain 0.01            12 of 12        2,739         9
lock-on 0.5, ``lock_shift`` 8, tracking gain 0.01            12 of 12        3,915         3
lock-on 0.55, ``lock_shift`` 8, tracking gain 0.01           4 of 12         5,769         0
lock-on 0.5, ``lock_shift`` 8, tracking gain 0.02            12 of 12        2,978         0
============================================================ =============== ============= =============

The last row is the recommended setting. The former settings were traced over 9 frames only.

One symbol late
~~~~~~~~~~~~~~~

Every path of the SOQPSK trellis keeps the parity ``k = (q + s + r) mod 2`` of its feedback phase ``q`` in
quarter turns (``theta[15:14]``), its sign state ``s`` and the symbol count ``r`` of the trellis. Candidate 0
steps ``q`` by one and keeps ``s``, candidate 1 keeps ``q`` and flips ``s``, and ``r`` grows by one on both, so
a path never changes this class. The transmitted symbols have the same parity, counted in the receiver's frame,
and it flips whenever the carrier turns by a quarter turn against the NCO or the symbol count shifts by one.

A path of the other class cannot follow the transmitted symbols, and the closest it gets is the data one symbol
late. If ``alpha(n)`` is a valid SOQPSK sequence, so is ``alpha(n - 1)`` on the sign states one symbol later,
and it lies in the other class. In SOQPSK-MIL its phase matches the signal's exactly while two symbols in a row
are 0, is a quarter turn off while both are nonzero, and ramps in between. Over 4,000 random symbols in floating
point its waveform correlates with the signal at 0.58 (SOQPSK-MIL) and 0.62 (SOQPSK-TG), with no quadrature
part. So a quarter turn of the carrier and a one-symbol shift of the data are only approximately the same, and
the receiver has no output ambiguity, because the data bit ``|alpha|`` does not depend on the carrier phase. A
late output is a detector failure.

On a path of the wrong class the trellis settles near the late data. On a clean SOQPSK-MIL signal with the loops
open it gave ``C_i`` about 0.69 and ``|C_q|`` about 0.4 of the decided correlation, a quarter of the bits wrong
against the data one symbol late, and ``e_t`` biased by about 0.14 of the decided correlation, which the slope
of "Synchronization loops" reads as a third of a symbol of late sampling. The bias always says "late", because
the hypothesis is late, so the timing loop pulls the symbol clock fast until it has slipped by one whole symbol.
That puts the signal back in the class of the trellis, and the bits are right again, one place later. In TRACK
or LOCKED the timing integrator has wound up by then (to about 3.2e6, or 1,500 ppm, in MIL frame 93 below), so
the clock keeps running fast and can slip again. A quarter-turn slip of the phase loop flips the class of the
signal under a running trellis, which is one way into the fast-clock false lock of "Tracking gain".

A trellis that keeps one class cannot avoid this. The former trellis started with ``theta = 0`` in both of its
two states, which put state 0 in class 0 and state 1 in class 1, and since the two candidates of an ending state
came from different classes, the first one or two symbols kept one class for good. We therefore keep both
classes, as four states, and the floor ``CW_CLASS_FLOOR`` holds the class that does not fit within 2^18 of the
best metric, so the other class can take over after a quarter turn of the carrier. The cost is an ACS pass over
four states instead of two, 11 cycles instead of 9, and four decisions per symbol in the survivor memory.

=================================================== ======================= =======================
case (bit-exact model)                              two-state trellis       four states
=================================================== ======================= =======================
clean open-loop starts off the data, SOQPSK-MIL     8 of 32                 0 of 32
clean open-loop starts off the data, SOQPSK-TG      11 of 32                0 of 32
9 dB frames slipped, noise from symbol 0, MIL       4 of 250                0 of 250
9 dB frames slipped, noise from symbol 0, TG        14 of 250               0 of 250
open-loop ``M`` at 12 dB, mean and peak, MIL        0.420, 0.514            0.427, 0.519
open-loop ``M`` at 12 dB, mean and peak, TG         0.464, 0.547            0.470, 0.559
``make acquisition``, true locks, MIL               194 of 200              194 of 200
``make acquisition``, true locks, TG                160 of 200              174 of 200
quarter turn in LOCKED at 15 dB, 3 seeds each mode  slipped, 250 errors     no slip, 1 to 29 errors
=================================================== ======================= =======================

The clean starts are four carrier quarter turns at four start symbols and two seeds, with the carrier and the
symbol timing exact and the loops open (``python -m cwmodel.soqpsk_class``). The floating-point detector, which
keeps one class as the former trellis did, went off the data on the same kind of start. The frames are those of
``cwmodel.ber_fixed`` without the noise-free preamble, taken straight to LOCKED, and a frame counts as slipped
when its bits score best at an offset (``--frames 250``). Three of the former slipped frames (MIL frame 93, TG
frames 118 and 154) also lost more than 20 bits, frame 93 because it slipped three times. The open-loop lock
metric (``--unlocked``) hardly moves, so the lock thresholds of :doc:`interface` stay. In ``make acquisition``
the median lock came at symbol 729 for SOQPSK-MIL and 902 for SOQPSK-TG, against 737 and 1,026 with two states,
and the worst at 2,914 and 2,984, against 2,772 and 2,862. The tracking BER did not move, as ``python -m
cwmodel.ber_fixed --bits 200000 --processes 2`` counted the same bit errors at every point of both modes with
two and four states. For the quarter turn (``--step``) the channel runs as for the frames, with
``timing_limit`` at 0 and ``D = 32``, and the carrier turns by 90 degrees at symbol 1,000. The former trellis
then decoded the late data until the clock had slipped, with about 250 bit errors in the next 500 symbols and
the timing integrator wound up to 3.1e6 to 3.4e6. With four states the other class took the lead 34 to 80
symbols after the turn, the bits were right again from there, and the integrator stayed below 7.4e5. That is
above the recommended ``timing_limit``, which then ends the lock in most of these runs (:doc:`known_issues`).

Survivor memory and traceback
-----------------------------

Symbols are counted from the start of the trellis, ``r = m - m0`` with ``m0`` the symbol carrying the flush
flag. The traceback depth ``D = traceback_depth`` is one of 16, 24, 32, 40, 48. At every block end
(``r mod 8 = 7`` and ``r >= D + 7``) the path is traced from the best state of symbol ``m`` back through the
stored decisions, and symbols ``r - D - 7`` to ``r - D`` are handed out, oldest first. The predecessor of
state ``E`` under decision ``c`` is the predecessor ``S_c`` of that candidate in the trellis section, which in
SOQPSK keeps the class.

A traced symbol carries the state on the path (the ending state at that symbol, whose decision is read),
its decision and margin, and the locked flag of that symbol (1 when ``st`` of that symbol was LOCKED). The
final traceback of a trellis hands out its symbols as one block of up to ``D + 7`` symbols.

``traceback_depth`` takes only the values above. The register refuses any other value.

When a flush starts a new trellis at symbol ``m1``, the old trellis ends with a final traceback from the best
state of symbol ``m1 - 1``, handing out every symbol of the old trellis not yet handed out, oldest first,
before any symbol of the new trellis.

Bit output
----------

The SOQPSK trellis runs on the differential precoder of the thesis (section 2.2.1), whose input is the data
bit itself, so precoder inversion and differential decoding reduce to ``a = |alpha|``: candidate 0 gives bit 1
and candidate 1 gives bit 0. Every bit carries the margin of its symbol as the reliability and the symbol's
locked flag.

The discontinuity flag is set on the first bit of every trellis and on the first bit written after one or
more bits were dropped at a full FIFO or discarded by a channel reset.

Branch metrics and trellis, PCM/FM
----------------------------------

The detector is the 4-state reduced-state detector of the thesis (chapter 5). The SRC receive filter gives one
record per symbol, a 7-tap feed-forward filter turns the records into a short response, and the trellis runs on
the last two data bits with the reference phasor ``b[n-3]`` fed back per survivor. The SRC filter does not
depend on the index ``h``. Everything that does is a configuration field written by software:

======================== ======= ================================= ==========================================
field                    entries format                            content
======================== ======= ================================= ==========================================
``pcmfm_feed_forward``   7       signed 16 bits, Q2.13             feed-forward taps ``f[0]`` to ``f[6]``
``pcmfm_expected``       8       ``cw_cplx16_t``, LSB of ``v``     expected response ``Z[e]``
``pcmfm_energy``         8       unsigned 16 bits, LSB of ``z``    energy term ``W[e]``
``pcmfm_phase_step``     1       unsigned 16 bits, 2^-16 turn      phase step ``P``
======================== ======= ================================= ==========================================

These fields, and ``artm_energy_gain`` of the ARTM section, are taken with the record of the first symbol of an
epoch like every symbol-rate field, and a change of them does not flush.

Slot 6 holds the square-root raised-cosine filter (roll-off 0.2, 32 taps, tap ``i`` at ``t = (i - 16) T/4``)
and slot 7 its early-minus-late pulse ``(T/2) dh/dt``, both with ``tap_start = 2``, so record ``y(m)`` is
centred where the main PAM pulse of ``b[m + 3]`` peaks. At 20 Msym/s the matched-filter bank has 88
products per symbol, so software shortens the windows there to 24 and 20 taps, which costs about 0.03 dB in
the model. Record ``m`` drives the trellis step of data symbol
``n = m - 2``. The unit keeps ``y(m-1)`` to ``y(m-6)`` and ``y_el(m-1)`` to ``y_el(m-5)``, and both delay lines
are cleared only when the channel starts, because a flush does not change the record stream. They shift only on
PCM/FM records, so after an epoch of another mode they hold the last PCM/FM records from before it.

Feed-forward filter and hypotheses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For record ``m``, per component:

* ``v = sat_16(rsh(sum_(k=0)^6 f[k] * y(m - k), 13))``, with the sum exact in 34 bits,
* for ``e`` = 0 to 7, the hypothesis ``w[e] = v * conj(Z[e])``:
  ``w_i[e] = sat_18(rsh(v_i * Z_i[e] + v_q * Z_q[e], 13))`` and
  ``w_q[e] = sat_18(rsh(v_q * Z_i[e] - v_i * Z_q[e], 13))``.

The sine and cosine of a feedback phase ``psi`` come from the NCO sine table, indexed with ``p = psi[15:6]`` in
place of ``phi[31:22]``. They are 15-bit values with an amplitude of 16383, and the phase error of the lookup is
below 2^-11 turn.

Trellis
~~~~~~~

With ``a`` the data bit (1 is sent as +1, ``A = 2a - 1``), the state after data symbol ``n`` is
``E = 2 a[n] + a[n-1]``. Every state keeps a 24-bit path metric ``lambda`` and the phase ``psi`` of its
``b[n-3]`` (16 bits, 2^-16 turn), and a fresh trellis starts with both at 0 in every state. Ending state ``E``
has two candidates ``c``, the bit ``a[n-2]`` that leaves the state, with predecessor ``S = 2 (E mod 2) + c`` and
hypothesis ``e = 2E + c``. The low two bits of ``e`` are ``S``. For each candidate

* ``z_c = rsh(w_i[e] * cos(psi(S)) + w_q[e] * sin(psi(S)), 14) - W[e]``, which is
  ``Re[exp(-j*psi(S)) * w[e]] - W[e]``,
* ``m_c = wrap_24(lambda(S) + z_c)``.

The compare, the tie rule, the decision and the margin are those of SOQPSK. The winner ``c*`` gives
``lambda'(E) = m_c*`` and ``psi'(E) = wrap_16(psi(S_c*) + (2 c* - 1) * P)``.

Zero-delay decision and loop inputs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the best state ``E*`` of record ``m``, its winner ``c*``, predecessor ``S*`` and hypothesis
``e* = 2 E* + c*``, and ``cos``, ``sin`` taken at ``psi(S*)`` before the update:

* ``C_i = rsh(w_i[e*] * cos + w_q[e*] * sin, 14)`` and ``C_q = rsh(w_q[e*] * cos - w_i[e*] * sin, 14)``, so
  ``C = exp(-j*psi(S*)) * w[e*]`` and ``C_i`` is the first term of ``z``,
* ``e_t = rsh(y_el_i * cos(chi) + y_el_q * sin(chi), 14)`` with ``y_el = y_el(m - 5)`` and
  ``chi = wrap_16(psi(S*) + s * P)``, where ``s = 2 * ones(e*) - 3`` is ``A[n-2] + A[n-1] + A[n]`` of the
  hypothesis and ``ones`` counts the bits that are set.

``chi`` is the phase of ``b[n]`` on the decided path, and record ``m - 5`` is the one centred on its pulse. The
loops and the sequencer take ``C`` and ``e_t`` with the tag of record ``m``, exactly as for SOQPSK. The signs
follow SOQPSK, so ``C_q`` is positive when the carrier leads and ``e_t`` is positive when the receiver samples
late.

A traced state ``E`` gives the bit ``E >> 1``, which is ``a[m - 2]``, with the margin of its symbol.

Ranges
~~~~~~

``v`` is 16 bits and ``w`` 18 bits. With the scaling below ``|w|`` stays below ``2^16``, so ``sat_18`` acts
only on tables far larger than the ones software writes. Every ``z`` lies between -250887 and 185352 (19 bits),
``C`` fits in 19 bits and ``e_t`` in 17. Every state is reached from every other in two symbols, so the spread
of the path metrics is at most twice the range of ``z``, 872478, which is below ``2^21``.

Register values
~~~~~~~~~~~~~~~

Software computes the feed-forward taps ``fd`` and the response ``r`` for its ``h`` as a minimum-mean-square-error
decision-feedback design from the second moments of the CPM signal at Eb/N0 = 9 dB, for records of a
unit-amplitude signal through the SRC filter with a peak of 1 (``cwmodel.pcmfm.design_tables``). The expected
response over ``b[n-3]`` is then

``Zd[e] = sum_(l=0)^3 r[l] exp(j*pi*h*s_l)`` with ``s_0 = A[n-2] + A[n-1] + A[n]``, ``s_1 = A[n-2] + A[n-1]``,
``s_2 = A[n-2]`` and ``s_3 = 0``.

Let ``g`` be the record gain, the fixed-point record per unit of that floating-point record, which is
``V * 16383 / 2^mf_shift`` for a signal amplitude of ``V`` LSB at the MF input. With the scale
``U = 8192 / max |Zd[e]|``, lowered if a tap would leave 16 bits, the fields are

* ``Z[e] = round(U * Zd[e])`` per component, and ``W[e] = rsh(Z_i[e]^2 + Z_q[e]^2, 14)``, which is ``|Z|^2 / 2``
  in the units of ``z``,
* ``f[k] = round(2^13 * U * fd[k] / g)``,
* ``P = round(h * 2^15)``, for example 22938 for ``h = 0.7``.

At ``h = 0.7`` and the AGC level (``V = 724``, ``mf_shift = 13``) the taps are -220, 435, -534, 1201, -2958,
10669, 3468 and ``C_i`` averages about 7400.

The short windows of 20 Msym/s keep the centre of each pulse, taps 4 to 27 of the SRC filter with
``tap_start = 6`` and taps 6 to 25 of the early-minus-late pulse with ``tap_start = 8``, and software designs
the tables for the 24-tap SRC window (``cwmodel.fixed_settings.pcmfm_config``). A window off centre would
bias ``e_t``. The rounding of ``P`` leaves a phase error of up to 2^-17 turn per
symbol that adds up with the running sum of ``A``. The phase loop removes it like any slow carrier drift.

Branch metrics and trellis, ARTM CPM
------------------------------------

The detector follows the ARTM CPM paper, section IV.B: three averaged PAM pulses per index and a 32-state
trellis on the tilted phase, reduced to p' = 8 with one phase bit fed back per survivor. The parity ``p`` of
symbol ``n`` (from its tag) selects the index (4/16 for p = 0, 5/16 for p = 1), the pulse set and the tables.
We write ``k = 4 + p``, ``k' = 5 - p`` (the index of the symbol before) and ``u = (alpha + 3) / 2``.

Every pulse starts at its symbol (``tap_start = 0``). Slots 8 to 11 hold the even set and 12 to 15 the odd set
(``y0`` of 4T, ``y1`` of 3T, ``y2`` of 2T, and the early-late pulse of ``y0``), generated by
``cwmodel.artm.coefficient_images``.

Rotations and tilt
~~~~~~~~~~~~~~~~~~

Every ARTM rotation is by a multiple of pi/16. With ``cr[a] = round(16384 * cos(pi*a/16))`` and
``sr[a] = round(16384 * sin(pi*a/16))``, and the index ``a`` taken modulo 32, the rotation
``rot(x, a) = x * exp(-j*pi*a/16)`` is

* ``rot_i(x, a) = rsh(x_i * cr[a] + x_q * sr[a], 14)``
* ``rot_q(x, a) = rsh(x_q * cr[a] - x_i * sr[a], 14)``

=========== ======= ======= ======= ======= ======= ======= ======= ======= =======
``a``       0       1       2       3       4       5       6       7       8
=========== ======= ======= ======= ======= ======= ======= ======= ======= =======
``cr[a]``   16384   16069   15137   13623   11585   9102    6270    3196    0
``sr[a]``   0       3196    6270    9102    11585   13623   15137   16069   16384
=========== ======= ======= ======= ======= ======= ======= ======= ======= =======

The other indexes follow from ``cr[a + 8] = -sr[a]`` and ``sr[a + 8] = cr[a]``. A rotation by a quarter turn is
exact, and the rotation of a 16-bit value fits in 17 bits.

The common tilt ``tau`` (5 bits, pi/16) is 0 at every flush. Symbol ``n`` uses ``tau`` as it is before its own
step, and afterwards ``tau = wrap_5(tau - 3k)``, which is -12 after an even symbol and -15 after an odd one. The
records are never rotated on their own, because the tilt is folded into the index of every rotation below.

Constants and gain
~~~~~~~~~~~~~~~~~~

The weights ``W2_p[c, u]`` and the energies ``dE_p[c, u]`` are fixed, for ``c`` and ``u`` in 0 to 3:

* ``W2_p[c, u] = beta2_p[c, u] * exp(j*pi*k'*(3 - 2c)/16)``, where ``beta2_p[c, u]`` is the averaged
  pseudo-symbol of the 2T pulse over ``theta[n-2]`` for ``alpha[n-1] = 2c - 3`` and ``alpha[n] = 2u - 3``
  (``cwmodel.artm.pseudo_symbol_weights``). The factor takes out the tilt step of the symbol before and the
  phase step of the candidate, so that every ending state can rotate by its own phase.
* ``dE_p[c, u]`` is the energy that symbol ``n`` adds to the three-pulse signal for ``u[n-1] = c`` and
  ``u[n] = u``, averaged over the older symbols, with the pulses sampled at 4 interpolants per symbol
  (``cwmodel.artm.energy_table``).

Each real value is stored as ``round(4096 * value)``, rounding half away from zero, so ``W2_p`` is signed Q3.12
per component and ``dE_p`` unsigned Q4.12. ``cwmodel.fixed_artm.weight_table`` and ``energy_constants`` give
the integers:

======== ================ ================ =========== ===========
``c u``  ``W2_0``         ``W2_1``         ``dE_0``    ``dE_1``
======== ================ ================ =========== ===========
0 0      23466, 9336      23466, -9336     19446       13789
0 1      6807, 12217      9545, 961        20427       14929
0 2      -10329, 9318     -8061, 4728      19577       13521
0 3      -25460, 920      -25460, 920      19699       14023
1 0      9545, -961       6807, -12217     20678       14778
1 1      4213, 2879       4213, -2879      20355       14627
1 2      -1938, 4809      -1938, 4809      19566       13841
1 3      -8061, 4728      -10329, 9318     19266       13924
======== ================ ================ =========== ===========

The rows for ``c`` = 2 and 3 follow from ``W2_p[3 - c, 3 - u] = conj(W2_p[c, u])`` and
``dE_p[3 - c, 3 - u] = dE_p[c, u]``.

The energy gain ``G_e`` is the field ``artm_energy_gain``, unsigned 16 bits in Q12.4. It is half the record
gain ``g``, the fixed-point record per unit of the floating-point record, so software writes
``round(8 * g)`` with ``g = V * s / 2^mf_shift``, where ``V`` is the signal amplitude in LSB at the MF input
and ``s`` the common tap scale of ``cwmodel.artm.coefficient_images``. At the AGC level (``V = 724``,
``mf_shift = 12``) this is 31475.

Hypotheses
~~~~~~~~~~

For symbol ``n``, with the binary components ``gamma0(u) = 2 (u mod 2) - 1`` and
``gamma1(u) = 2 (u div 2) - 1`` of ``alpha``:

* ``G0[u] = rot(y0, tau + k * (2u - 3))``
* ``G1[u] = rot(y1, tau + k * gamma0(u)) + rot(y1, tau + 2k * gamma1(u))``
* ``y2t = rot(y2, tau)`` and ``G2[c, u] = y2t * conj(W2_p[c, u])``, that is
  ``G2_i = rsh(y2t_i * W2_i + y2t_q * W2_q, 12)`` and ``G2_q = rsh(y2t_q * W2_i - y2t_i * W2_q, 12)``
* ``G[c, u] = sat_18(G0[u] + G1[u] + G2[c, u])`` per component
* ``Ebias[c, u] = rsh(G_e * dE_p[c, u], 16)``

``G`` is ``yt0 exp(-j*pi*k*(2u - 3)/16) + yt1 conj(W1[u]) + yt2 conj(W2_p[c, u])`` with the tilted records
``yt = y exp(-j*pi*tau/16)`` and ``W1[u] = exp(j*pi*k*gamma0/16) + exp(j*pi*k*gamma1/8)``.

Trellis
~~~~~~~

The state after symbol ``n`` is ``E = 4 phi + u``, with ``phi`` the tilted phase modulo 8 (units of pi/8) and
``u = u[n]``. Every state keeps a 24-bit path metric and one bit ``t`` in bit 15 of its 16-bit feedback phase
(``theta = 2^15 t``), so that its full tilted phase is ``phi + 8t``. A fresh trellis starts with every metric
and every ``theta`` at 0. Ending state ``E`` has four candidates ``c = u[n-1]``, with

* predecessor ``S = 4 ((phi - k' c) mod 8) + c``,
* full phase ``Th = (phi_S + 8 t(S) + k' c) mod 16``, where ``phi_S = S div 4``, so ``Th mod 8 = phi``,
* ``z_c = rsh(G_i[c, u] * cr[2 Th] + G_q[c, u] * sr[2 Th], 14) - Ebias[c, u]``, which is
  ``Re[exp(-j*pi*Th/8) * G[c, u]] - Ebias[c, u]``,
* ``m_c = wrap_24(lambda(S) + z_c)``.

The compare, the tie rule, the decision and the margin are those of SOQPSK with four candidates. The winner
``c*`` gives ``lambda'(E) = m_c*`` and ``theta'(E) = 2^15 * (Th* >> 3)``. The traceback uses the same
predecessor ``S`` with the parity of the symbol whose decision it reads. Every change of parity (the flip of a
retry or an epoch that changes ``parity_offset``) flushes, so the parity alternates inside a trellis. The
survivor memory therefore keeps only the parity of the first symbol of each trellis and adds the symbol's offset
from it.

Per-survivor phase
~~~~~~~~~~~~~~~~~~

With ``artm_acq_enable = 1`` every state keeps a fine carrier phase in its 16-bit feedback phase ``theta``
(2^-16 turn), which then takes any value and not only 0 and 2^15. Every candidate's hypothesis is turned by its
predecessor's own phase, and the phase error of each predecessor's own path moves the phase of the state that it
reaches. The update is inside the trellis and the next symbol uses it, so the carrier is tracked with a delay of
one symbol instead of the loop delay.

Candidate ``c`` of ending state ``E = 4 phi + u``, with the predecessor ``S`` of "Trellis", uses

* the angle ``A_c = wrap_16(theta(S) + 2^12 * (phi_S + k' c))``, which is ``2^12 * Th`` when ``theta(S)`` is 0 or
  2^15,
* ``cos`` and ``sin`` of ``A_c`` from the NCO sine table, exactly as the PCM/FM lanes read it for a 16-bit phase
  (see "Branch metrics and trellis, PCM/FM"), in place of ``cr[2 Th]`` and ``sr[2 Th]``,
* ``z_c = rsh(G_i[c, u] * cos + G_q[c, u] * sin, 14) - Ebias[c, u]`` as before.

Compare, tie rule, decision and margin use the metrics alone, as before.

**Phase error.** The error of the predecessor ``S`` is taken one symbol late, on its own symbol ``n - 1``. With
``c_S`` the decision of ``S`` in the pass of symbol ``n - 1``, ``u_S = S mod 4``, ``G'`` the hypothesis table of
symbol ``n - 1`` and ``p'`` its parity, and ``cos`` and ``sin`` from the NCO sine table of the full phase of ``S``,
``Phi_S = wrap_16(2^12 * phi_S + theta(S))``,

* ``q_S = rsh(G'_q[c_S, u_S] * cos - G'_i[c_S, u_S] * sin, 14)``,
* ``e_c = q_S - Ibias_p'[u_S, u]``, with ``Ibias_p[u', u] = rsh(G_e * dI_p[u', u], 16)``,
* ``step_c = clamp(rsh(e_c, psp_rate), -2^11, 2^11 - 1)`` when the record's ``psp_on`` is 1 and the pass is not
  the first of a trellis, and 0 otherwise (``psp_on`` and ``psp_rate`` are the gear of "ARTM cells").

The winner gives ``theta'(E) = wrap_16(A_c* - 2^12 * phi + step_c*)``. With a step of 0 and ``theta(S)`` in
{0, 2^15} this is ``2^15 * (Th* >> 3)`` of "Trellis", so the same datapath serves both. A fresh trellis starts
with every ``theta`` at 0. With ``artm_acq_enable = 0`` the rotations keep the exact tables ``cr`` and ``sr`` with
``Th = A_c >> 12``, every step is 0, and nothing differs from "Trellis".

We take the error late because the zero-delay imaginary part of the right path carries about half of ``|G|`` of
self-noise from the tail of the next symbol, which would bury the carrier. One symbol late that tail is known for
each candidate, since ``u`` is the candidate's own symbol, and the constant ``dI`` takes its mean out. What is left
is 0.015 of ``|G|`` on a clean signal and about 0.14 rad at 12 dB. ``dI_p[u', u]`` is signed Q4.12, scaled to the
energy gain ``G_e`` like ``dE``, and antisymmetric, ``dI_p[3 - u', 3 - u] = -dI_p[u', u]``. It is the mean
imaginary part of the one-late correlation on a clean, synchronized signal per parity and symbol pair,
generated by ``cwmodel.fixed_artm.measure_psp_bias``:

============ ====================================== ======================================
``u'``       ``dI_0[u', u]``, ``u`` = 0, 1, 2, 3     ``dI_1[u', u]``, ``u`` = 0, 1, 2, 3
============ ====================================== ======================================
0            -5294, 5486, 21613, 32006              4087, 12876, 23898, 32410
1            -12583, -2366, 13141, 22888            -5003, 3068, 13222, 20757
============ ====================================== ======================================

The rows for ``u'`` = 2 and 3 follow from the antisymmetry.

The step scales the phase error by the amplitude of ``G``, which the AGC holds, so ``psp_rate`` sets the loop
gain with a shift and no divide. With ``|G|`` the decided correlation amplitude at the AGC level (about 16,000)
the gain is ``mu = 2 pi |G| / 2^16 * 2^-psp_rate`` radians of phase per radian of error, 0.38 for ``psp_rate =
2``. The clamp at pi/16 keeps a noise spike from turning a survivor by more than the trellis resolves.

The theta written in the pass of symbol ``n`` is read by the pass of symbol ``n + 1``, exactly as the path
metric, and so is the decision ``c_S``. The loop input of symbol ``n`` carries the change of the best state's
fine phase over the pass, ``psp_step(n) = theta'(E*_n) - theta'(E*_(n-1))`` wrapped to 12 bits and read as signed, 0 for the first symbol of
a trellis, which the phase-loop integrator and the fine-phase slope rule of "ARTM cells" take. The step into the
best state would not do, because the best state moves between survivors and its phase is carried by the
selection more than by its own steps.

**Hand-over to TRACK.** When the sequencer enters TRACK at symbol ``n``, record ``n + 3`` is the first with
``psp_on = 0``, so the fine phases freeze. Every survivor keeps turning by its own ``theta``, and the surviving
paths share the best path's value once they merge. The tracking loop then works on ``C_q`` measured after that
turn, through ``Theta``. No phase moves between ``theta`` and ``Theta``, so no step is left unfolded at the
hand-over. A later flush clears every ``theta``, which turns the records by at most pi/16 once the trellis has
absorbed the multiples of pi/8, and the tracking loop pulls that in.

Loop inputs
~~~~~~~~~~~

ARTM takes its loop inputs one symbol late. At symbol ``n``, with the best state ``E*`` and its winner ``c*``,
the path is followed back to ``S*``, the predecessor of ``E*`` under ``c*``. With ``u' = S* mod 4``, ``c'`` the
decision of ``S*`` at symbol ``n - 1``, ``Th' = phi_S* + 8 t(S*)`` as read by the pass of symbol ``n``, and
``G``, ``y_el``, ``tau`` and ``k`` of symbol ``n - 1``:

* ``C = rot(G[c', u'], 2 Th')``,
* ``e_t = rot_i(y_el, tau + k * (2u' - 3) + 2 Th')``.

With ``artm_acq_enable = 1`` both turn by the full phase of ``S*``, ``Phi* = wrap_16(2^12 * phi_S* + theta(S*))``
as read by the pass of symbol ``n``, with cosine and sine from the NCO sine table as in "Per-survivor phase":
``C`` is ``G[c', u']`` turned by ``Phi*`` and ``e_t`` the real part of ``y_el`` turned by
``wrap_16(2^11 * (tau + k * (2u' - 3)) + Phi*)``, each component formed as in ``rot`` with the table's values in
place of ``cr`` and ``sr``. ``C_q`` then loses the tail of the best state's own symbol as the fine-phase error
does, ``C_q = C_q - Ibias_p'[u', u*]`` with ``u* = E* mod 4`` and ``p'`` the parity of symbol ``n - 1``, so the
lock metric and the tracking loop see the phase error without that self-noise. The loop input also carries ``psp_step(n)`` of "Per-survivor phase".

The first symbol of a trellis gives ``C = 0`` and ``e_t = 0``. The loop input carries the tag of symbol ``n``
and its zero-delay ``E*`` and ``c*``, and its event is still one of symbol ``n + L``, so the ARTM loops see one
symbol more delay than the others. We take the later decision because the zero-delay ``u[n]`` is wrong for about
one symbol in five even without noise. With it the phase error is linear only within about 3 degrees, and the
timing error has a bias near a tenth of ``C_i`` and no zero crossing, while one symbol later both follow the
true path. The trellis tracks the carrier in steps of pi/8, so the phase error that reaches the loop is the
offset from the nearest multiple of pi/8.

A traced state gives ``u = E mod 4``, sent as the bit ``u[1]`` and then the bit ``u[1] xor u[0]`` (Gray mapping),
both with the margin of the symbol.

Ranges
~~~~~~

The rotations are 17 bits and ``G`` 18 bits, and ``sat_18`` acts only when the records come near full scale.
``Ebias`` is at most 20678, so every ``z`` lies between -206038 and 185360 (19 bits). ``C`` fits in 19 bits and
``e_t`` in 17. The phase steps ``4u`` and ``5u'`` of two successive symbols reach all eight phases, so every
state is reached from every other in three symbols, and the spread of the path metrics is at most three times
the range of ``z``, 1174194, which is below ``2^21``.

Note that the energy term is not in the ARTM paper's metric. Without it the model loses about 0.3 dB, and the
paper's mismatched-distance figures for its two dominant error events agree only with the term included.

.. _epochs:

Configuration epochs
--------------------

Software writes the shadow registers and sets APPLY, which takes a snapshot of the shadows. At the next
symbol strobe the interpolator toggles the epoch bit and tags that symbol ``m_e``, and the control unit copies
the snapshot into the pending set. The sample-rate units adopt
the new values at ``A(m_e)`` (the NCO, AGC and DC remover from that sample, the counter from that basepoint),
and every symbol-rate unit adopts them with the record of symbol ``m_e``. After a core reset every
symbol-rate unit takes the pending set with record 0, and records 0 to ``m_e - 1`` run with that set (see
:doc:`interface`, "Configuration epochs"). A change of ``mode``,
``counter_step``, ``counter_reciprocal``, ``tap_count``, ``tap_start``, ``mf_shift``, ``traceback_depth``,
``parity_offset`` or ``artm_acq_enable`` is a flushing change, so symbol ``m_e`` also carries the flush flag, and a
change of mode, rate or ``artm_acq_enable`` restarts the sequencer in FREQ_ACQ. ``artm_acq_enable`` restarts in
every mode, because one field of the restart key serves them all, so a SOQPSK epoch that only toggles it restarts
too. The symbol count at which the last epoch started is readable, so a test can place the epoch in the
model exactly.
