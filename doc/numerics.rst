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

SOQPSK-MIL and SOQPSK-TG are specified completely. PCM/FM and ARTM CPM are given as far as they are decided,
and each such section says what is still open.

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
The loop correction computed from the decision of symbol ``n`` is an event of symbol ``n + L`` with the loop
delay ``L = CW_LOOP_DELAY = 8``. Events of different symbols never share an application index, because
``s(m)`` grows by at least two samples per symbol.

The ingress meter makes these rules hold in hardware by holding a sample back until everything it depends on
exists. It releases sample ``j`` only when all of the following hold:

* at least ``CW_SAMPLE_SPACING = 5`` cycles have passed since the previous release,
* the interpolator input has taken sample ``j - CW_INFLIGHT_MAX`` (at most three samples in flight), so the
  interpolator has decided every basepoint up to ``j - 5`` and the NCO knows every ``A(m) <= j``,
* every event whose application index is at most ``j`` has been computed,
* the symbol stages have room for a symbol that the samples in flight might complete.

The last rule is a cycle-level credit whose exact form is free, because it changes timing only. An input that
stalls because of it sets the sticky input-stall status bit.

Note that a release spacing of 5 cycles is below the 6 cycles of an 80 Msample/s source. We chose it so that a
backlog built up during a hold (a flush, a cache load, a short symbol) drains again at the full input rate.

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

``phi_(j+1) = wrap_32(phi_j + F_j + K_j)``, ``F_j = sat_32(F_fll(j) + I_phase(j))``

where ``F_fll(j)`` is the FLL register in effect for sample ``j``, ``I_phase(j)`` the phase-loop integrator
in effect (the value carried by the latest event with ``A <= j``), and ``K_j`` the phase step of the event
applied at exactly ``A = j`` (otherwise 0).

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
because the sequencer starts in FREQ_ACQ.

Interpolator
------------

The interpolator counter ``eta`` is unsigned with 31 fraction bits (one sample is ``2^31``) and starts at 0.
Basepoint ``b`` is decided when sample ``b + 2`` arrives at the interpolator input, because the cubic needs
``x(b-1)`` to ``x(b+2)``, and samples before 0 are zero. The step of basepoint ``b`` is

``W_b = clamp(counter_step + I_timing(b) + K_b, 2^29, 3 * 2^30)``

where ``counter_step`` is the register (software writes ``4 * symbol rate / sample rate`` in Q1.31),
``I_timing(b)`` the timing-loop integrator in effect at basepoint ``b``, and ``K_b`` the timing step of the
event applied at exactly ``A = b``. With ``d = eta_b - W_b``:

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
* ``parity = (m + parity_offset) mod 2``,
* ``epoch``, the configuration epoch bit (see :ref:`epochs`),
* ``flush``, set on the first symbol of a fresh trellis: symbol 0, the first symbol of a flushing epoch, and
  the first symbol emitted at a basepoint at or after ``A(n)`` of a reacquisition event of symbol ``n``.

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
``tap_start[0..3]`` the interpolant at which each window starts (0 to 15), with ``tap_start + tap_count``
at most 36. The 40-entry ring then always has room for the two interpolants one basepoint can deliver. In
ARTM both parity sets share the 128-tap cache, so each ARTM pulse has at most 16 taps. A pulse marked none, or with a tap count of 0, gives 0. ARTM picks the even or odd set by the
symbol's parity bit, so the two indexes 4/16 and 5/16 each get their own pulses. For symbol ``m``, with ``x``
the interpolant stream and ``c`` the taps of the pulse,

``y = sat_16(rsh(sum_(i=0)^(taps-1) x(4*m + start + i) * c[i], mf_shift))``

which is the sampled correlation ``y_k(n)`` of the thesis (equation 3.11) over a window of the pulse. Full
SOQPSK-MIL pulses start at 0. A truncated pulse starts where its window does, for example the 12-tap SOQPSK-TG
windows start at interpolant 12 for ``g0`` and the early-late pulse and 10 for ``g1``, so ``y`` of symbol
``m`` needs interpolants up to ``4*m + 23``. The taps in use are those of the configuration epoch of symbol ``m``, as the cache held them when
that epoch started. Every epoch reloads the cache, so a RAM write during an epoch reaches the filters at the
next epoch.

Branch metrics and trellis, SOQPSK
----------------------------------

The 2-state detector of the thesis (sections 3.3 and 3.4) runs on the sign state ``S`` of the differential
precoder. Every state keeps a 24-bit path metric ``lambda`` and a 16-bit feedback phase ``theta`` in units of
2^-16 turn. A fresh trellis starts with ``lambda = 0`` and ``theta = 0`` in both states.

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

Ending state ``E`` has two candidates:

* candidate 0: predecessor ``S = E``, ``alpha = +1`` for ``E = 0`` and -1 for ``E = 1`` (data bit 1),
* candidate 1: predecessor ``S = 1 - E``, ``alpha = 0`` (data bit 0).

For each candidate ``c``, ``z_c = Re[exp(-j*theta(S_c)) * H(alpha_c)]`` and
``m_c = wrap_24(lambda(S_c) + z_c)``. Metrics are compared modulo 2^24: ``a`` beats ``b`` when
``wrap_24(a - b)`` read as signed is positive, so a tie keeps the lower candidate. The winner ``c*`` gives

* ``lambda'(E) = m_c*`` and ``theta'(E) = wrap_16(theta(S_c*) + alpha_c* * 2^14)`` (equation 3.12),
* the decision ``c*`` and the margin ``min(15, d >> margin_shift)``, where ``d = wrap_24(m_c* - m_other)``
  is the non-negative difference to the other candidate. With four candidates (radix 4) ``m_other`` is the
  best of the losing candidates.

The spread of the path metrics is below ``2^21`` in every mode, so the modular compare is exact. The best state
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
positive when the received carrier leads the NCO.

Synchronization loops
---------------------

Both loops are proportional-integral with gains given as an 8-bit mantissa and a 5-bit shift:

``g(e, mant, shift) = sat_32(((e * mant) << 16) >>> shift)``

For symbol ``n`` with sequencer state ``st(n)`` (the state before symbol ``n`` is counted, see below):

* the phase loop runs in PHASE_ACQ (acquisition gains), TRACK and LOCKED (tracking gains). With ``e = C_q``,
  its phase step is ``g(e, kp)`` and ``I_phase = sat_32(I_phase + g(e, ki))``. It does nothing in FREQ_ACQ,
  and ``I_phase`` is set to 0 whenever the sequencer enters FREQ_ACQ.
* the timing loop runs in every state, with acquisition gains in FREQ_ACQ and PHASE_ACQ and tracking gains in
  TRACK and LOCKED. With ``e = e_t``, its step is ``g(e, kp)`` and ``I_timing = sat_32(I_timing + g(e, ki))``.

Both results are an event of symbol ``n + 8``. The phase step and ``I_phase`` go to the NCO (``K_j`` and
``I_phase(j)``), the timing step and ``I_timing`` to the interpolator counter (``K_b`` and ``I_timing(b)``).

The loops are ordinary second-order loops in which the proportional path is a one-time step of the phase (NCO
phase or counter value) and the integrator steps the frequency. With a delay of ``D`` samples between the
detector and the correction, and a loop gain ``Kp`` per sample of proportional step, the phase margin is
about ``90 degrees - Kp * D * 57.3 degrees`` for a small integrator gain. With ``L = 8`` symbols plus the
matched-filter and trellis latency (about 3 symbols at the highest rate), the proportional gain must stay below
about 0.05 per symbol for 45 degrees of margin. The gain registers reset to 0 (loops open), and software
writes gains that keep ``Kp`` near 0.02 per symbol in acquisition and 0.005 in tracking.

Acquisition sequencer
---------------------

The sequencer is updated once per symbol after the loops, in this order:

1. Lock filters: ``L_i = L_i + ((|C_i| - L_i) >>> lock_shift)``, the same for ``L_q`` with ``|C_q|``, both
   21-bit signed. ``M = L_i - L_q``.
2. Transition, with ``t`` the count of symbols already spent in the state:

   ============== ==================================================== ====================
   state          condition                                            next state
   ============== ==================================================== ====================
   FREQ_ACQ       ``t + 1 >= freq_dwell``                              PHASE_ACQ
   PHASE_ACQ      ``M > lock_on_threshold``                            TRACK
   PHASE_ACQ      otherwise, ``t + 1 >= phase_dwell``                  FREQ_ACQ (reacquire)
   TRACK          ``M < lock_off_threshold``                           FREQ_ACQ (loss)
   TRACK          otherwise, ``t + 1 >= track_dwell``                  LOCKED
   LOCKED         ``M < lock_off_threshold``                           FREQ_ACQ (loss)
   ============== ==================================================== ====================

   ``t`` is 0 after a transition and counts up otherwise (saturating at 2^16 - 1). The state before symbol 0
   is FREQ_ACQ.
3. A reacquisition or a loss of lock counts in the lock-loss counter (loss only) or the reacquisition counter,
   clears ``L_i`` and ``L_q``, and flushes the trellis as an event of symbol ``n + 8``.

When symbol ``n`` enters FREQ_ACQ, its own event already carries ``I_phase = 0``, while the phase step
computed from ``n`` is kept. The thresholds are unsigned 20-bit values compared with the signed 21-bit ``M``.

A flushing epoch that changes ``mode``, ``counter_step`` or ``counter_reciprocal`` restarts the sequencer
before the first symbol of the epoch: that symbol runs in FREQ_ACQ with ``t = 0``, the lock filters and
``I_phase`` are cleared, and ``I_timing`` is kept. A restart counts in no counter and adds no flush beyond the
epoch's own.

``st(n)`` is the state before symbol ``n`` is counted. The state change made at symbol ``n`` is an event of
symbol ``n + 8`` for the sample-rate units (FLL run or freeze, AGC subsampling), and takes effect in the loops
and the locked flag from symbol ``n + 1``.

The Eb/N0 estimator sums ``|C_i|`` and ``C_i^2`` over windows of ``2^ebn0_window_log2`` symbols. At a window
end, with ``mu = S1 >> k`` and ``v = (S2 >> k) - mu^2`` (0 if negative), it reports
``ebn0_log2 = lg(mu^2) - lg(v)``, where ``lg(x)`` is ``8 * floor(log2 x)`` plus the three bits below the
leading one (zero bits below bit 0 for ``x < 8``, and 0 for ``x = 0``), a signed value in eighths of an octave.
The windows restart at the channel start and at every epoch. It is a status value and feeds nothing.

Survivor memory and traceback
-----------------------------

Symbols are counted from the start of the trellis, ``r = m - m0`` with ``m0`` the symbol carrying the flush
flag. The traceback depth ``D = traceback_depth`` is one of 16, 24, 32, 40, 48. At every block end
(``r mod 8 = 7`` and ``r >= D + 7``) the path is traced from the best state of symbol ``m`` back through the
stored decisions, and symbols ``r - D - 7`` to ``r - D`` are handed out, oldest first. The predecessor of
state ``E`` under decision ``c`` is the candidate's ``S_c`` from the trellis section.

A traced symbol carries the state on the path (the ending state at that symbol, whose decision is read),
its decision and margin, and the locked flag of that symbol (1 when ``st`` of that symbol was LOCKED). The
final traceback of a trellis hands out its symbols as one block of up to ``D + 7`` symbols.

``traceback_depth`` takes only the values above. The register refuses any other value.

When a flush starts a new trellis at symbol ``m1``, the old trellis ends with a final traceback from the best
state of symbol ``m1 - 1``, handing out every symbol of the old trellis not yet handed out, oldest first,
before any symbol of the new trellis.

Bit output
----------

The 2-state trellis runs on the differential precoder of the thesis (section 2.2.1), whose input is the data
bit itself, so precoder inversion and differential decoding reduce to ``a = |alpha|``: candidate 0 gives bit 1
and candidate 1 gives bit 0. Every bit carries the margin of its symbol as the reliability and the symbol's
locked flag.

The discontinuity flag is set on the first bit of every trellis and on the first bit written after one or
more bits were dropped at a full FIFO or discarded by a channel reset.

PCM/FM (floating-point definition)
----------------------------------

The fixed-point widths and rounding of this mode are not yet specified. What follows is the floating-point
definition that the fixed-point rules will quantize, and the model implements it (``cwmodel.pcmfm``).

The detector is the 4-state reduced-state detector of the thesis (chapter 5). The SRC receive filter gives one
record per symbol, a 7-tap feed-forward filter turns the records into a short response, and the trellis runs on
the last two data bits with the reference phasor ``b[n-3]`` fed back per survivor. The SRC filter does not
depend on the index ``h``. Everything that does is written by software: the feed-forward taps, the
expected-signal table and the phase step.

Slot 6 holds the square-root raised-cosine filter (roll-off 0.2, 32 taps, tap ``i`` at ``t = (i - 16) T/4``)
and slot 7 its early-minus-late pulse ``(T/2) dh/dt``, both with ``tap_start = 2``, so record ``y(m)`` is
centred where the main PAM pulse of ``b[m + 3]`` peaks. The feed-forward output is
``v(m) = sum_(k=0)^6 f[k] y(m - k)``, and record ``m`` drives the trellis step of data symbol ``n = m - 2``. Its
delay line is cleared only when the channel starts, because a flush does not change the record stream.

With ``a`` the data bit (1 is sent as +1), the state after symbol ``n`` is ``E = 2 a[n] + a[n-1]``. Ending
state ``E`` has two candidates ``c`` (the bit ``a[n-2]`` leaving the state) with predecessor
``S = 2 (E mod 2) + c`` and table entry ``e = 2 E + c``. Every state keeps its path metric and the phase ``psi``
of its ``b[n-3]`` (16 bits, 2^-16 turn). The branch metric is ``z = Re[v(m) exp(-j*psi(S)) conj(Z[e])] - W[e]``,
and the winner gives ``psi'(E) = wrap_16(psi(S) + (2 c* - 1) P)``. A traced state gives the bit ``E >> 1``.

======== ========= =============================================================================================
table    entries   content
======== ========= =============================================================================================
``f``    7 real    feed-forward taps
``Z``    8 complex ``Z[e] = sum_(l=0)^3 r[l] exp(j*pi*h*s_l)`` with ``A = 2a - 1``, ``s_0 = A[n-2] + A[n-1] + A[n]``,
                   ``s_1 = A[n-2] + A[n-1]``, ``s_2 = A[n-2]``, ``s_3 = 0``
``W``    8 real    ``|Z[e]|^2 / 2``
``P``    1         ``round(h * 2^15)``, the step pi h (22938 for h = 0.7)
======== ========= =============================================================================================

Software computes ``f`` and the response ``r`` for its ``h`` as a minimum-mean-square-error decision-feedback
design from the second moments of the CPM signal at Eb/N0 = 9 dB, and folds the record gain into ``f``. The
decided correlation is ``C = v(m) exp(-j*psi(S*)) conj(Z[e*])`` and the timing error
``e_t = Re[y_el(m - 5) exp(-j*psi(S*)) exp(-j*pi*h*s_0(e*))]``.

ARTM CPM (floating-point definition)
------------------------------------

The fixed-point widths and rounding of this mode are not yet specified. What follows is the floating-point
definition that the fixed-point rules will quantize, and the model implements it (``cwmodel.artm``).

The detector follows the ARTM CPM paper, section IV.B: three averaged PAM pulses per index and a 32-state
trellis on the tilted phase, reduced to p' = 8 with one phase bit fed back per survivor. The parity ``p`` of
symbol ``n`` selects the index (4/16 for p = 0, 5/16 for p = 1), the pulse set and the tables. We write
``k = 4 + p``, ``k' = 5 - p`` (the index of the symbol before) and ``u = (alpha + 3) / 2``.

Every pulse starts at its symbol (``tap_start = 0``). Slots 8 to 11 hold the even set and 12 to 15 the odd set
(``y0`` of 4T, ``y1`` of 3T, ``y2`` of 2T, and the early-late pulse of ``y0``), generated by
``cwmodel.artm.coefficient_images``.

The common tilt ``tau`` (5 bits, pi/16) is 0 at every flush. The records of symbol ``n`` are rotated by
``exp(-j*pi*tau/16)`` with ``tau`` taken before that symbol's step, and after symbol ``n``
``tau = wrap_5(tau - 3k)``, which is -12 after an even symbol and -15 after an odd one.

With ``yt`` the rotated records, the hypothesis table holds, for ``c`` and ``u`` in 0 to 3,
``G[c,u] = yt0 exp(-j*pi*k*(2u - 3)/16) + yt1 conj(W1[u]) + yt2 conj(W2_p[c,u])``, with
``W1[u] = exp(j*pi*k*g0/16) + exp(j*pi*k*g1/8)`` and ``(g0, g1)`` = (-1,-1), (1,-1), (-1,1), (1,1) for ``u`` =
0 to 3. The weights ``W2_p`` and the energy table ``dE_p`` are fixed constants, generated by
``cwmodel.artm.hypothesis_weights`` and ``cwmodel.artm.energy_table``.

The state after symbol ``n`` is ``E = 4 phi + u``, with ``phi`` the tilted phase modulo 8 (units of pi/8) and
``u = u[n]``. Every state keeps its path metric and one bit ``t``, so that its full tilted phase is
``phi + 8t``. Ending state ``E`` has four candidates ``c = u[n-1]`` with

* predecessor ``S = 4 ((phi - k' c) mod 8) + c``,
* full phase ``Th = (phi_S + 8 t(S) + k' c) mod 16``,
* branch metric ``z = (-1)^(Th >> 3) Re[exp(-j*pi*phi/8) G[c,u]] - G_e dE_p[c,u]``, where ``G_e`` is half the
  record gain, a software register.

The winner sets ``t'(E) = Th >> 3``. A fresh trellis starts with every metric and ``t`` at 0. A traced state
gives ``u = E mod 4``, sent as the bit ``u[1]`` and then the bit ``u[1] xor u[0]`` (Gray mapping). The decided
correlation is ``C = s exp(-j*pi*phi/8) G[c*,u]`` and the timing error
``e_t = Re[s exp(-j*pi*phi/8) yt_el exp(-j*pi*k*(2u - 3)/16)]`` with ``s = (-1)^(Th >> 3)``.

Note that the energy term is not in the ARTM paper's metric. Without it the model loses about 0.3 dB, and the
paper's mismatched-distance figures for its two dominant error events agree only with the term included.

.. _epochs:

Configuration epochs
--------------------

Software writes the shadow registers and sets APPLY, which takes a snapshot of the shadows. At the next
symbol strobe the interpolator toggles the epoch bit and tags that symbol ``m_e``, and the control unit copies
the snapshot into the pending set. The sample-rate units adopt
the new values at ``A(m_e)`` (the NCO, AGC and DC remover from that sample, the counter from that basepoint),
and every symbol-rate unit adopts them with the record of symbol ``m_e``. A change of ``mode``,
``counter_step``, ``counter_reciprocal``, ``tap_count``, ``tap_start``, ``mf_shift`` or ``traceback_depth`` is a flushing
change, so symbol ``m_e`` also carries the flush flag, and a change of mode or rate restarts the sequencer in
FREQ_ACQ. The symbol count at which the last epoch started is readable, so a test can place the epoch in the
model exactly.
