Interface
=========

``cw_demod`` has one clock, one reset, an APB4 completer for the registers and coefficient RAMs, one
AXI4-Stream input and one AXI4-Stream output per channel, and one interrupt line. Every port is synchronous
to ``clk``. The per-channel ports are packed arrays indexed by channel, so ``s_axis_tdata[2]`` is the input
word of channel 2. What the channels compute is defined in :doc:`numerics`, and how they are built in
:doc:`architecture`.

Ports
-----

``NUM_CHANNELS`` is a parameter of ``cw_demod`` (default 4, at most 15 because each channel takes one 4 KiB
window of the 16-bit APB address space).

.. list-table::
   :header-rows: 1
   :widths: 24 8 26 42

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - 480 MHz clock
   * - ``rst_n``
     - in
     - 1
     - block reset, active low, asserted asynchronously
   * - ``apb_psel``
     - in
     - 1
     - APB select
   * - ``apb_penable``
     - in
     - 1
     - APB enable (access phase)
   * - ``apb_pwrite``
     - in
     - 1
     - 1 for a write
   * - ``apb_paddr``
     - in
     - 16
     - byte address
   * - ``apb_pwdata``
     - in
     - 32
     - write data
   * - ``apb_pstrb``
     - in
     - 4
     - write byte strobes
   * - ``apb_pprot``
     - in
     - 3
     - protection type, ignored
   * - ``apb_prdata``
     - out
     - 32
     - read data
   * - ``apb_pready``
     - out
     - 1
     - transfer complete
   * - ``apb_pslverr``
     - out
     - 1
     - transfer failed, valid while ``apb_pready`` is high
   * - ``s_axis_tvalid``
     - in
     - ``[NUM_CHANNELS-1:0]``
     - input sample valid
   * - ``s_axis_tdata``
     - in
     - ``[NUM_CHANNELS-1:0][31:0]``
     - input sample
   * - ``s_axis_tready``
     - out
     - ``[NUM_CHANNELS-1:0]``
     - input sample taken
   * - ``m_axis_tvalid``
     - out
     - ``[NUM_CHANNELS-1:0]``
     - output bit valid
   * - ``m_axis_tdata``
     - out
     - ``[NUM_CHANNELS-1:0][7:0]``
     - output bit and reliability
   * - ``m_axis_tuser``
     - out
     - ``[NUM_CHANNELS-1:0][1:0]``
     - ``{locked, discontinuity}``
   * - ``m_axis_tready``
     - in
     - ``[NUM_CHANNELS-1:0]``
     - output bit taken
   * - ``irq``
     - out
     - 1
     - interrupt, level, active high

Streams
-------

Both streams follow AXI4-Stream with TVALID and TREADY only. A transfer happens at a rising edge of ``clk``
at which TVALID and TREADY are both high. Once the block raises ``m_axis_tvalid`` it keeps it high and keeps
``m_axis_tdata`` and ``m_axis_tuser`` stable until the beat is taken, in every power state and across a
channel reset. The source on ``s_axis`` must do the same, and the block may lower ``s_axis_tready`` at any
time.

Input beat:

======== =========== ==================================================
bits     field       meaning
======== =========== ==================================================
11:0     I           in-phase sample, two's complement
15:12    reserved    ignored
27:16    Q           quadrature sample, two's complement
31:28    reserved    ignored
======== =========== ==================================================

The source can run at up to 80 Msample/s per channel (one beat in 6 cycles) on average, and beats closer
together are taken while the input FIFO has room. Nothing is dropped on the input side. When a channel cannot
keep up, ``s_axis_tready`` stays low. INPUT_STALL is set when a beat waits while the meter holds a sample back
for a reason other than its 5-cycle spacing (see the STATUS bits).

Output beat:

=================== ============= =========================================================================
signal, bits        field         meaning
=================== ============= =========================================================================
``tdata[0]``        bit           hard bit, in transmission order
``tdata[3:1]``      reserved      0
``tdata[7:4]``      reliability   ACS margin of the bit's symbol, 0 (least reliable) to 15
``tuser[0]``        discontinuity first bit of a new trellis, or first bit after bits were dropped
``tuser[1]``        locked        the sequencer was in LOCKED at the bit's symbol
=================== ============= =========================================================================

An ARTM symbol gives two beats with the same reliability and locked flag, the first bit of the symbol first.
After one or more bits were dropped at a full output FIFO or discarded by a channel reset, the next bit
written to the FIFO carries the discontinuity flag, even if the sink is stalled at that time.
The first bit of every trellis (after a channel reset, a flushing epoch, a reacquisition or a parity flip)
carries it too.

APB
---

The completer takes one transfer at a time. Register accesses have exactly one wait state, so the access
phase lasts two cycles and PREADY is high in its second cycle. A register write takes effect at the rising
edge that ends the first cycle of the access phase (a clear of DROP_COUNT one edge later, see "Requests that
meet"), and a register read returns the value held just before that edge. Coefficient accesses wait for the
channel's coefficient RAM. Their access phase lasts five cycles when no pulse-cache load is running and at most
72 cycles in every case.

Every register is 32 bits wide and ``apb_paddr[1:0]`` must be 0. A write must have ``apb_pstrb`` equal to
``4'b1111``. A transfer returns PSLVERR, with ``apb_prdata`` at 0 and nothing changed in the block, when any
of these hold:

* the address is not in the register map below (including a channel window above ``NUM_CHANNELS``, the gaps
  in a window, and an address with ``apb_paddr[1:0]`` not 0),
* a write has a byte strobe low,
* a write goes to a read-only register,
* a write carries a reserved code (MODE above 3, TRACEBACK_DEPTH other than 16, 24, 32, 40 or 48, a
  TAP_COUNT field above 32, a POWER field of 3 for an existing channel),
* a write of 1 to APPLY.BUSY while BUSY is 1,
* a write of 1 to APPLY.BUSY while ``tap_start + tap_count`` of one of the four pulses in the shadows exceeds
  34 (``CW_TAP_WINDOW_MAX``), whether the mode uses that pulse or not.

Reserved bits of a register read as 0 and ignore writes, and a read ignores ``apb_pstrb``.

Register map
------------

The global window is at 0x0000, and channel ``c`` has its own window at ``0x1000 * (c + 1)``. Offsets in the
channel tables are relative to the channel window. Access types:

====== ============================================================================================
type   meaning
====== ============================================================================================
RO     read only
RW     read and write
W1C    read, and a write of 1 clears the bit
W1S    a write of 1 starts an action, a write of 0 does nothing, read as described
WC     read, and any write clears the counter
====== ============================================================================================

Global window
~~~~~~~~~~~~~

====== ===================== ====== ============ ===============================================================
offset register              type   reset        fields
====== ===================== ====== ============ ===============================================================
0x000  ID                    RO     0x4357444D   31:0 identification, ASCII "CWDM"
0x004  VERSION               RO     0x00000102   15:8 MAJOR (1), 7:0 MINOR (2)
0x008  CHAN_COUNT            RO     NUM_CHANNELS 3:0 number of channels
0x010  POWER                 RW     0x00000000   ``2c+1:2c`` power state of channel ``c`` (0 OFF, 1 HOLD, 2 RUN)
0x014  SOFT_RESET            W1S    0x0000000F   bit ``c``: write 1 to reset the core of channel ``c``, reads 1
                                                 while that core is held in reset for any reason
0x018  IRQ_SUMMARY           RO     0x00000000   bit ``c``: channel ``c`` has a STATUS bit set whose IRQ_ENABLE bit
                                                 is set
0x01C  IRQ_SUMMARY_ENABLE    RW     0x0000000F   bit ``c``: channel ``c`` may drive ``irq``
====== ===================== ====== ============ ===============================================================

The reset values of SOFT_RESET and IRQ_SUMMARY_ENABLE have one bit per channel (0xF for four channels).
SOFT_RESET reads all ones after ``rst_n`` because every channel starts in OFF.

``irq`` is registered. It is high in the cycle after any bit of ``IRQ_SUMMARY & IRQ_SUMMARY_ENABLE`` is set,
and low in the cycle after none is. IRQ_SUMMARY has no register of its own. It follows STATUS and IRQ_ENABLE
in the same cycle, so a write that sets or clears an enable or a STATUS bit at one clock edge moves ``irq``
at the next.

Channel configuration
~~~~~~~~~~~~~~~~~~~~~

These are the shadow registers, one per field of the channel configuration. A write changes only the shadow.
The channel uses the shadows after the next APPLY (see below). The names of the fields are those of
:doc:`numerics`.

====== ======================= ==== =========== ==============================================================
offset register                type reset       fields
====== ======================= ==== =========== ==============================================================
0x000  MODE                    RW   0x00000000  2:0 VALUE ``mode`` (0 SOQPSK-MIL, 1 SOQPSK-TG, 2 PCM/FM, 3 ARTM)
0x004  INGRESS                 RW   0x00000000  3:0 DC_SHIFT ``dc_shift``, 8 AGC_ENABLE ``agc_enable``
0x008  AGC_GAIN_INIT           RW   0x00001000  15:0 VALUE ``agc_gain_init`` (Q4.12, 0x1000 is unity)
0x00C  AGC_GAIN_LIMIT          RW   0xFFFF0000  15:0 MIN ``agc_gain_min``, 31:16 MAX ``agc_gain_max``
0x010  AGC_REFERENCE           RW   0x00000000  23:0 VALUE ``agc_reference``
0x014  AGC_CTRL                RW   0x00000000  3:0 WINDOW_LOG2 ``agc_window_log2``, 12:8 ATTACK
                                                ``agc_attack_shift``, 20:16 DECAY ``agc_decay_shift``, 26:24
                                                SUBSAMPLE_LOG2 ``agc_track_subsample_log2``
0x018  NCO_FREQUENCY_INIT      RW   0x00000000  31:0 VALUE ``nco_frequency_init`` (signed)
0x01C  FLL_SHIFT               RW   0x00000000  4:0 VALUE ``fll_shift``
0x020  COUNTER_STEP            RW   0x80000000  31:0 VALUE ``counter_step`` (Q1.31, reset is 4 samples per
                                                symbol)
0x024  COUNTER_RECIPROCAL      RW   0x00004000  15:0 VALUE ``counter_reciprocal`` (Q2.14)
0x028  PARITY_OFFSET           RW   0x00000000  0 VALUE ``parity_offset``
0x02C  TAP_COUNT               RW   0x00000000  5:0 Y0, 13:8 Y1, 21:16 Y2, 29:24 EL (``tap_count[0]`` to
                                                ``tap_count[3]``)
0x030  MF_SHIFT                RW   0x00000000  3:0 VALUE ``mf_shift``
0x034  TRACEBACK_DEPTH         RW   0x00000010  5:0 VALUE ``traceback_depth``
0x038  MARGIN_SHIFT            RW   0x00000000  3:0 VALUE ``margin_shift``
0x03C  TAP_START               RW   0x00000000  3:0 Y0, 11:8 Y1, 19:16 Y2, 27:24 EL (``tap_start[0]`` to
                                                ``tap_start[3]``)
0x040  PHASE_KP_ACQ            RW   0x00000000  7:0 MANT, 12:8 SHIFT
0x044  PHASE_KI_ACQ            RW   0x00000000  7:0 MANT, 12:8 SHIFT
0x048  PHASE_KP_TRK            RW   0x00000000  7:0 MANT, 12:8 SHIFT
0x04C  PHASE_KI_TRK            RW   0x00000000  7:0 MANT, 12:8 SHIFT
0x050  TIMING_KP_ACQ           RW   0x00000000  7:0 MANT, 12:8 SHIFT
0x054  TIMING_KI_ACQ           RW   0x00000000  7:0 MANT, 12:8 SHIFT
0x058  TIMING_KP_TRK           RW   0x00000000  7:0 MANT, 12:8 SHIFT
0x05C  TIMING_KI_TRK           RW   0x00000000  7:0 MANT, 12:8 SHIFT
0x060  FREQ_DWELL              RW   0x00000000  15:0 VALUE ``freq_dwell``
0x064  PHASE_DWELL             RW   0x00000000  15:0 VALUE ``phase_dwell``
0x068  TRACK_DWELL             RW   0x00000000  15:0 VALUE ``track_dwell``
0x06C  LOCK_CTRL               RW   0x00000000  3:0 LOCK_SHIFT ``lock_shift``, 11:8 EBN0_WINDOW_LOG2
                                                ``ebn0_window_log2``
0x070  LOCK_ON_THRESHOLD       RW   0x00000000  19:0 VALUE ``lock_on_threshold``
0x074  LOCK_OFF_THRESHOLD      RW   0x00000000  19:0 VALUE ``lock_off_threshold``
0x078  PHASE_KF_ACQ            RW   0x00000000  7:0 MANT, 12:8 SHIFT
0x07C  FREQ_AID_DWELL          RW   0x00000000  15:0 VALUE ``freq_aid_dwell``
0x080  ARTM_ENERGY_GAIN        RW   0x00000000  15:0 VALUE ``artm_energy_gain`` (Q12.4)
0x084  PCMFM_PHASE_STEP        RW   0x00000000  15:0 VALUE ``pcmfm_phase_step``
0x088  TIMING_LIMIT            RW   0x00000000  30:0 VALUE ``timing_limit`` (unsigned, units of ``I_timing``)
0x08C  FREQ_DISC               RW   0x00000000  7:0 MANT ``freq_disc_mant``, 12:8 SHIFT ``freq_disc_shift``, 16
                                                ENABLE ``freq_disc_enable``
0x090  PHASE_SLOPE_LIMIT       RW   0x00000000  31:0 VALUE ``phase_slope_limit`` (unsigned, 2^-32 turn per 64
                                                symbols, in the ARTM acquisition 2^-16 turn per 256 symbols)
0x094  ARTM_ACQ                RW   0x00000000  0 ENABLE ``artm_acq_enable``, 4:1 EST_LENGTH_LOG2
                                                ``artm_est_length_log2``, 12:8 PSP_SHIFT ``psp_shift``, 19:16
                                                PSP_GEAR_SHIFT ``psp_gear_shift``
0x098  ARTM_CELL               RW   0x00000000  15:0 CELL_DWELL ``cell_dwell``, 31:16 PSP_GEAR_TIME
                                                ``psp_gear_time``
0x09C  ARTM_CELL_THRESHOLD     RW   0x00000000  19:0 VALUE ``cell_threshold``
0x0A0  PCMFM_FEED_FORWARD[0]   RW   0x00000000  15:0 VALUE ``pcmfm_feed_forward[k]`` (signed), entry ``k`` at
       to [6]                                   ``0x0A0 + 4 * k``
0x0C0  PCMFM_EXPECTED[0] to    RW   0x00000000  15:0 I, 31:16 Q of ``pcmfm_expected[k]`` (signed), entry ``k``
       [7]                                      at ``0x0C0 + 4 * k``
0x0E0  PCMFM_ENERGY[0] to [7]  RW   0x00000000  15:0 VALUE ``pcmfm_energy[k]``, entry ``k`` at ``0x0E0 + 4 * k``
====== ======================= ==== =========== ==============================================================

The nine loop gain registers map to ``phase_kp_acq_mant`` and ``phase_kp_acq_shift`` and so on (PHASE_KF_ACQ
is the frequency aid gain ``phase_kf_acq``). They reset to 0, which leaves both loops open and the aid off
until software writes them. TIMING_LIMIT, FREQ_DISC and PHASE_SLOPE_LIMIT are taken at APPLY like the loop
gains. PHASE_SLOPE_LIMIT holds PHASE_ACQ until the proportional phase steps of a 64-symbol window add up to
no more than its value (the slope rule of :doc:`numerics`, "Acquisition sequencer"), and 0 turns the rule
off. With a nonzero limit, PHASE_DWELL must be at least FREQ_AID_DWELL + ``L`` + 64, or PHASE_ACQ never reaches
TRACK. A change of them, of ARTM_ENERGY_GAIN or of the PCM/FM tables does not make an APPLY a flushing one.
APPLY checks the end of every window (see "APB" and :doc:`numerics`, "Matched-filter bank"). An ARTM pulse uses
at most 16 taps, and a larger TAP_COUNT gives the first 16. Software must keep SUBSAMPLE_LOG2 at most
WINDOW_LOG2, which the block does not check.

ARTM_ACQ.ENABLE turns on the ARTM acquisition in an epoch whose MODE is ARTM (:doc:`numerics`, "ARTM timing
and parity estimate" and "ARTM cells"): FREQ_ACQ ends with an estimate of the timing phase and the index parity
over its last ``2^EST_LENGTH_LOG2`` symbols, and PHASE_ACQ tries up to four cells of that estimate while the
trellis tracks the carrier phase per survivor.
ENABLE has no effect in the other modes, but a change of it always makes an APPLY a flushing one and restarts
the sequencer, like a change of MODE. The other fields of the three registers do not flush. With ENABLE set in
ARTM, two registers change their meaning and one is not used:

* PHASE_KF_ACQ is the gain of the fine-phase step of the best survivor into the NCO integrator in PHASE_ACQ,
  where the proportional phase step is 0, and its shift grows by PSP_GEAR_SHIFT once the fine phases have
  geared down,
* PHASE_SLOPE_LIMIT limits the sum of the fine-phase steps over a window of 256 symbols, in 2^-16 turn. The rule
  is always on there, so 0 passes only a window whose steps sum to exactly 0,
* FREQ_AID_DWELL is not used, and neither is the ARTM parity retry.

CELL_THRESHOLD is compared with the lock metric ``M`` exactly as LOCK_ON_THRESHOLD is, and a cell passes as
soon as ``M`` is above it and fails after CELL_DWELL symbols without that. PSP_GEAR_TIME is the
settling time of a passed cell before its first slope window, and PSP_SHIFT and PSP_GEAR_SHIFT set the rate of
the fine phases before and after a window has passed. CELL_DWELL must be at least 1 and PHASE_DWELL larger than
CELL_DWELL, with room for two windows after PSP_GEAR_TIME, which the block does not check. The reset values keep
the ARTM acquisition off.

Recommended acquisition settings
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table gives the acquisition and loop registers that we recommend for SOQPSK with the standard taps, for PCM/FM
at h = 0.7 and for ARTM with the ARTM acquisition on, all with the AGC reference of 2^19, as MANT, SHIFT for the
gain registers. ``cwmodel.fixed_settings.soqpsk_config``, ``pcmfm_config`` and ``artm_config`` produce exactly
these values, and the top-level tests of each mode use them. The PCM/FM columns assume the short windows at 4
samples per symbol and the full 32-tap windows at 8. The gains are the loop targets of :doc:`numerics`
("Synchronization loops"), so the integrator shifts grow by one at 8 samples per symbol, because the integrator is
added once per sample. FREQ_DISC is given as MANT, SHIFT, ENABLE and sets a frequency discriminator gain of 0.015
per symbol, so its shift also grows by one at 8 samples per symbol. ARTM does not use FREQ_DISC. In SOQPSK the
discriminator replaces the cross-product FLL and the frequency aid in FREQ_ACQ, so there FLL_SHIFT (one more at 8
samples per symbol, which keeps the FLL time constant at 256 symbols) only matters with FREQ_DISC.ENABLE clear.
The thresholds are fractions of the decided correlation of each mode (0.55 and 0.5 of 11,586 for SOQPSK-MIL, 0.6
and 0.5 of 22,241 for SOQPSK-TG, 0.5 and 0.4 of 7,527 and 7,428 for PCM/FM with the short and the full windows).
TIMING_LIMIT is 700 ppm of COUNTER_STEP for SOQPSK-MIL and 300 ppm for SOQPSK-TG. The reasons for the dwells,
thresholds and the limit are in :doc:`numerics` ("Acquisition pull-in"). We recommend no TIMING_LIMIT for PCM/FM
and ARTM yet (leave it at 0), because their timing jitter in a held lock has not been measured.

The acquisition phase gains give ``Kp`` = 0.2 per symbol in SOQPSK and 0.15 in PCM/FM, with the integrator
at ``Kp / 25`` in SOQPSK-MIL and ``Kp / 50`` in SOQPSK-TG and PCM/FM (:doc:`numerics`, "Symbol-domain carrier
phase"). PHASE_SLOPE_LIMIT is 0.1 % of the symbol rate over the 64-symbol window (``0.001 * 64 * 2^32``), so
TRACK waits until the proportional path carries less than that, and 0.05 % in SOQPSK-TG. The tracking phase
gain is ``Kp`` = 0.02 with the integrator at ``Kp^2 / 2`` (a damping of 1/sqrt(2)), except in SOQPSK-TG, which
tracks at 0.01 with less loop noise in its bit errors and therefore needs the quieter acquisition integrator
and the lower slope limit (:doc:`numerics`, "Acquisition pull-in", "Tracking gain").

The ARTM columns also set ARTM_ACQ to ENABLE 1, EST_LENGTH_LOG2 9 (sums over the last 512 symbols of FREQ_ACQ),
PSP_SHIFT 2 (a fine-phase gain of about 0.38) and PSP_GEAR_SHIFT 2, ARTM_CELL to CELL_DWELL 600 and
PSP_GEAR_TIME 0, and ARTM_CELL_THRESHOLD to 11002 (0.686 of the decided correlation). PHASE_KF_ACQ gives an
integrator gain of 1/32 of the fine-phase change, PHASE_SLOPE_LIMIT is 0.03 % of the symbol rate over 256
symbols, and the thresholds are 0.72 and 0.45 of the decided correlation. ARTM tracks at ``Kp`` = 0.02 with the
integrator at ``Kp^2 / 4``, because a slip of the acquisition loop can start TRACK with the NCO up to about
0.1 % off (:doc:`numerics`, "ARTM phase loop"), and in LOCKED the ARTM lock filters run one shift slower on
their own. The lock figures of these values are in :doc:`verification` ("Acquisition in the model") and the
known-issues list.

The former ARTM acquisition (ARTM_ACQ.ENABLE at 0) keeps FLL_SHIFT, FREQ_DWELL, LOCK_SHIFT, the timing gains and
the tracking gains of the ARTM columns. Its phase loop acquires at ``Kp`` = 0.06 with the integrator at
``Kp / 50`` (PHASE_KP_ACQ 160, 12 and PHASE_KI_ACQ 205, 21 at 8 samples per symbol, 205, 20 at 4, PHASE_KF_ACQ
0, 0), and PHASE_SLOPE_LIMIT stays 0. The ARTM phase detector is noisy even on a clean signal, and with a limit
of 0.06 % or 0.016 % of the symbol rate the rule kept a lock on the right parity in PHASE_ACQ until the parity
retry ran out of dwell. A limit, if used, must not exceed 85,899,346 (half the ARTM tracking lock-in of about
``Kp / 32``, see :doc:`numerics`, "Acquisition pull-in"). Its thresholds are 0.5 and 0.38 of the decided
correlation (LOCK_ON_THRESHOLD 8019, LOCK_OFF_THRESHOLD 6094), with PHASE_DWELL 300 and TRACK_DWELL 128.
``artm_config`` gives this set with ``artm_acq_enable = 0``.

===================== ============= ============= ============= ============= ============= ============= ============= =============
register              MIL, 4 sps    MIL, 8 sps    TG, 4 sps     TG, 8 sps     PCM/FM, 4 sps PCM/FM, 8 sps ARTM, 4 sps   ARTM, 8 sps
===================== ============= ============= ============= ============= ============= ============= ============= =============
FLL_SHIFT             16            17            16            17            16            16            18            18
FREQ_DWELL            500           500           500           500           300           300           600           600
FREQ_AID_DWELL        0             0             0             0             250           250           0             0
PHASE_DWELL           500           500           500           500           650           650           2000          2000
TRACK_DWELL           128           128           128           128           128           128           64            64
PHASE_KP_ACQ          184, 10       184, 10       192, 11       192, 11       213, 10       216, 10       0, 0          0, 0
PHASE_KI_ACQ          236, 17       236, 18       246, 19       246, 20       136, 17       138, 18       0, 0          0, 0
PHASE_KF_ACQ          0, 0          0, 0          0, 0          0, 0          185, 14       190, 15       128, 14       128, 15
PHASE_KP_TRK          148, 13       148, 13       154, 15       154, 15       227, 13       230, 13       213, 14       213, 14
PHASE_KI_TRK          189, 22       189, 23       197, 25       197, 26       145, 21       147, 22       136, 23       136, 24
TIMING_KP_ACQ         147, 8        147, 8        228, 9        228, 9        231, 10       221, 10       143, 8        143, 8
TIMING_KI_ACQ         0, 0          0, 0          0, 0          0, 0          0, 0          0, 0          0, 0          0, 0
TIMING_KP_TRK         147, 10       147, 10       228, 11       228, 11       231, 12       221, 12       143, 11       143, 11
TIMING_KI_TRK         188, 21       188, 22       146, 21       146, 22       148, 22       141, 23       183, 22       183, 23
LOCK_CTRL.LOCK_SHIFT  7             7             7             7             8             8             7             7
LOCK_ON_THRESHOLD     6372          6372          13345         13345         3764          3714          11547         11547
LOCK_OFF_THRESHOLD    5793          5793          11121         11121         3011          2971          7217          7217
FREQ_DISC             246, 18, 1    246, 19, 1    246, 18, 1    246, 19, 1    0, 0, 0       0, 0, 0       246, 18, 1    246, 19, 1
TIMING_LIMIT          1503239       751619        644245        322123        0             0             0             0
PHASE_SLOPE_LIMIT     274877907     274877907     137438953     137438953     274877907     274877907     5033          5033
===================== ============= ============= ============= ============= ============= ============= ============= =============

Channel control and status
~~~~~~~~~~~~~~~~~~~~~~~~~~

====== ===================== ==== =========== ================================================================
offset register              type reset       fields
====== ===================== ==== =========== ================================================================
0x100  APPLY                 W1S  0x00000000  0 BUSY (write 1 to apply the shadows), 1 PENDING (RO), 2 FLUSHING
                                              (RO)
0x104  STATUS                W1C  0x00000000  sticky event bits, see below
0x108  IRQ_ENABLE            RW   0x00000000  one enable per STATUS bit, same positions
0x10C  STATE                 RO   0x00000001  2:0 SEQ sequencer state, 4 LOCKED, 5 PARITY, 8
                                              CORE_CLOCK
0x110  AGC_GAIN              RO   0x00000000  15:0 VALUE, the gain in use (Q4.12)
0x114  FLL_FREQUENCY         RO   0x00000000  31:0 VALUE, ``F_fll`` as used for the latest NCO sample (signed)
0x118  EBN0                  RO   0x00000000  31:0 VALUE, ``ebn0_log2`` of the last window (signed, eighths of
                                              an octave, sign-extended)
0x11C  EPOCH_SYMBOL          RO   0x00000000  15:0 VALUE, symbol count ``m_e`` at which the last epoch started
0x120  INPUT_SAT_COUNT       WC   0x00000000  31:0 VALUE, input samples with a component at -2048 or 2047
0x124  AGC_SAT_COUNT         WC   0x00000000  31:0 VALUE, AGC output samples with a component at -2048 or
                                              2047
0x128  DROP_COUNT            WC   0x00000000  31:0 VALUE, bits dropped at a full output FIFO or discarded by
                                              a channel reset
0x12C  LOCK_LOSS_COUNT       WC   0x00000000  31:0 VALUE, transitions from TRACK or LOCKED to FREQ_ACQ
0x130  REACQ_COUNT           WC   0x00000000  31:0 VALUE, transitions from PHASE_ACQ to FREQ_ACQ
0x134  ARTM_EST_RESULT       RO   0x00000000  1:0 SLIP, 2 FLIP, 5:4 RUNNER_UP_SLIP, 6 RUNNER_UP_FLIP, 9:8 CELL,
                                              13:12 THIRD_SLIP, 14 THIRD_FLIP
0x800  COEF[0] to COEF[255]  RW   undefined   15:0 TAP_EVEN, 31:16 TAP_ODD (signed taps)
====== ===================== ==== =========== ================================================================

STATE.SEQ uses the codes IDLE 0, FREQ_ACQ 1, PHASE_ACQ 2, TRACK 3, LOCKED 4. STATE.LOCKED is the locked flag
of the latest symbol (1 when the sequencer was in LOCKED at that symbol), and CORE_CLOCK is 1 while the
channel core clock runs. STATE.SEQ is the state after the transition of the latest symbol, so it can lead
STATE.LOCKED by one symbol. STATE.PARITY is the active parity offset ``o`` of the latest symbol, which is
PARITY_OFFSET unless an ARTM parity retry has flipped it (:doc:`numerics`, "ARTM parity retry"). It reads 0
until the first symbol. The status values (STATE.SEQ, LOCKED, PARITY, AGC_GAIN, FLL_FREQUENCY, EBN0,
ARTM_EST_RESULT) come from the channel core. They hold their last value in HOLD and read their reset values
(FREQ_ACQ and zeros) while the core is in reset.

EBN0 changes only at the end of an estimator window, and its relation to Eb/N0 depends on the mode
(:doc:`numerics`, "Reading the Eb/N0 estimate").

ARTM_EST_RESULT holds the latest decision of the ARTM timing and parity estimate, taken at the symbol that
leaves FREQ_ACQ. SLIP and FLIP are the slip ``p*`` and the flip ``f*`` of the best window phase, which cell 0
uses, and the RUNNER_UP and THIRD fields those of the runner-up and the third phase (``p2``, ``f2``, ``p3``,
``f3``), from which cells 1 to 3 are formed. A decision stays until the next one. CELL is the cell (0 to 3) of
the latest symbol, and 0 outside PHASE_ACQ of the ARTM acquisition. For example, a read of 0x00001136 shows the
latest symbol in cell 1 of an acquisition whose estimate chose a slip of 2 with the parity flipped, the
runner-up at a slip of 3 and the third phase at a slip of 1, both without a flip.

The counters saturate at 0xFFFFFFFF. A write of any value clears a counter.

Coefficient word ``w`` is at channel offset ``0x800 + 4 * w``, and slot ``k`` holds words ``16 * k`` to
``16 * k + 15`` (the slot layout is in :doc:`numerics`, "Matched-filter bank"). The RAM contents are not
changed by any reset and are undefined after power-up. A coefficient write in progress when ``rst_n`` falls is
either done as issued or not done at all, and it never changes another word.

STATUS bits
~~~~~~~~~~~

=== ================= ============================================================================
bit name              set when
=== ================= ============================================================================
0   OVERFLOW          a bit is dropped because the output FIFO is full
1   INPUT_STALL       a beat waits while the meter holds a sample back for credit, room or a loop event
2   LOCK_LOSS         LOCK_LOSS_COUNT counts (the sequencer leaves TRACK or LOCKED on loss of lock)
3   REACQUIRE         REACQ_COUNT counts (PHASE_ACQ ran out of dwell, in ARTM after its parity retry, or the
                      last cell of the ARTM acquisition failed)
4   LOCK              the locked flag rises
5   EPOCH_DONE        APPLY.BUSY falls after every unit of a running channel switched
6   INPUT_SATURATION  INPUT_SAT_COUNT counts
7   AGC_SATURATION    AGC_SAT_COUNT counts
=== ================= ============================================================================

A status bit records its event whether or not its IRQ_ENABLE bit is set. Bits 31:8 are reserved.

Configuration epochs
--------------------

Software writes the shadows of a channel and then writes 1 to APPLY.BUSY. The write takes a snapshot of the
shadows, and BUSY and PENDING rise. At the next symbol strobe of the channel the snapshot is copied into the
pending set that the units read, the epoch starts with that symbol (``m_e``), EPOCH_SYMBOL takes its count and
PENDING falls. The units switch as the new epoch reaches them. BUSY falls, and EPOCH_DONE is set, when the
survivor memory hands out symbol ``m_e``, which happens only after every unit has switched. That is at most
``D + 7`` symbols after ``m_e``, with ``D`` the traceback depth of the new epoch, and earlier when a
flush (a reacquisition, a loss of lock or an ARTM parity flip) ends the trellis in between.

While PENDING is high, FLUSHING shows whether the change is a flushing one, that is whether the snapshot
differs from the pending set in MODE, COUNTER_STEP, COUNTER_RECIPROCAL, TAP_COUNT, TAP_START, MF_SHIFT,
TRACEBACK_DEPTH, PARITY_OFFSET or ARTM_ACQ.ENABLE. A change of PARITY_OFFSET flushes in every mode, because
the survivor memory needs the parity to alternate inside a trellis, but it does not restart the sequencer.

For example, a live change from SOQPSK-MIL to ARTM writes MODE, COUNTER_STEP, COUNTER_RECIPROCAL, TAP_COUNT,
TAP_START and the gains, writes 1 to APPLY, and polls APPLY until it reads 0. Bits of the old epoch still come
out under the old mode, and the first bit of the new trellis carries the discontinuity flag.

Shadow writes after the APPLY write stay in the shadows for the next APPLY, so software can prepare the next
set while the current one is still pending.

The pulse taps of an epoch are those that the coefficient RAM of the channel holds when the epoch starts, that
is at the edge at which PENDING falls. The epoch in which the core starts has the taps that the RAM holds when
the core leaves reset, at ``E + 1`` after the POWER write that starts it and at ``E + 2`` after a SOFT_RESET
write (``E`` as in "First cycles after a change"). The channel reads them right then, with a pulse-cache load
of up to 64 words, so a coefficient write issued after the start reaches the matched filters only at the next
epoch.

The copy depends on the power state:

* In RUN it waits for the next symbol strobe, as above.
* After the core leaves reset it also waits until symbol 0 has reached the acquisition sequencer, because
  every unit that reads the configuration takes the set the core starts with on symbol 0, and the sequencer is
  the last of them. The APPLY write is accepted as usual, and EPOCH_SYMBOL
  gives the symbol that the epoch starts with.
* In HOLD it waits for the first symbol strobe after the channel is back in RUN.
* While the channel core is in reset (OFF, a soft reset, or ``rst_n``), the shadows are copied straight into
  the pending set by the APPLY write, and BUSY does not rise. The core leaves reset with the pending set.
  EPOCH_DONE is not set.
* If the core enters reset while BUSY is high, a snapshot still pending is copied at once and BUSY falls
  without EPOCH_DONE.

When the input stops, the channel keeps its last two samples until more input arrives, because basepoint ``b``
is decided only when sample ``b + 2`` arrives (:doc:`numerics`, "Interpolator"). Every record, bit and status
value that the earlier samples complete comes out, and the rest follow in order when the input resumes.

Both steps of an epoch are driven by the input. The copy needs a symbol strobe, and the hand-out of ``m_e``
needs about ``D + 7`` more symbols to pass through the matched filters and the trellis. So when the input
stops, for example at the end of a transmission, APPLY stays as it is for as long as no sample arrives:

========= ======= ==================================================================================
BUSY      PENDING meaning
========= ======= ==================================================================================
1         1       the snapshot waits for a symbol strobe
1         0       the epoch started at EPOCH_SYMBOL and waits for that symbol to leave the trellis
0         0       the last APPLY is complete
========= ======= ==================================================================================

Nothing is lost while it waits, and a second APPLY is refused as usual. Software has two ways to go on:

* Resume the input. The epoch completes as it would have without the pause, with EPOCH_DONE, and every bit
  comes out.
* Write 1 to the channel's SOFT_RESET bit (or set OFF and RUN again). BUSY and PENDING read 0 in the
  next access after that write, EPOCH_DONE is not set, and EPOCH_SYMBOL reads 0. A snapshot that was still
  waiting is copied first, so the core starts again with the set of the last APPLY either way. The bits still in the
  detector (up to ``D + 7`` symbols) are lost without being counted, as at every channel reset.

HOLD keeps BUSY and PENDING as they are.

Reset and power states
----------------------

``rst_n`` resets the whole block: every register to the value in the tables, every channel to OFF, every
output FIFO and output slice to empty, and ``irq`` low. Its assertion is asynchronous, and its release is
synchronized by two flops, so the block leaves reset after the second rising edge of ``clk`` at which
``rst_n`` is high. While the block is in reset PREADY, every TREADY and every TVALID are low. An APB transfer
presented during reset waits with PREADY low and completes normally after the release, and the first PREADY
can be high in the cycle after the third rising edge at which ``rst_n`` is high.

Each channel is in one of three power states, set in POWER:

===== ============== ========== ================= =============================================================
state core clock     core reset ``s_axis_tready`` output
===== ============== ========== ================= =============================================================
RUN   running        released   follows the input running
                                FIFO
HOLD  stopped        released   low               the output FIFO keeps draining, the presented beat stays
OFF   stopped        held       low               the FIFO is discarded and counted, the presented beat stays
===== ============== ========== ================= =============================================================

In HOLD the channel keeps its state, and continues from it when RUN returns. If a pulse-cache load is running
when HOLD is written, the core clock runs on until the load has read its last word, so the coefficient RAM is
never left busy. A core that leaves reset in HOLD runs its clock in the same way for the load of its first
epoch. CORE_CLOCK shows when the clock has stopped.

A soft reset (a write of 1 to SOFT_RESET bit ``c``) resets the core of channel ``c`` in its current power
state and releases it again. A soft reset in OFF has no effect. OFF and a soft reset do the same to the
channel:

* the core (everything from the ingress to the bit output) returns to its reset state, which starts a new
  trellis and acquisition from FREQ_ACQ,
* the output FIFO behind the output slice is emptied, its bits are added to DROP_COUNT, and the next bit
  written carries the discontinuity flag (OVERFLOW is not set),
* bits still in the detector are lost without being counted,
* the beat presented on ``m_axis`` stays valid until it is taken,
* the registers of the channel, its status bits, counters and coefficient RAM keep their values, and
  EPOCH_SYMBOL reads 0.

Other channels and APB are not affected. An access to a channel completes in every power state and during a
channel reset, and no access waits for the channel core.

First cycles after a change
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table gives the rising edges at which ``s_axis`` can take a beat, counted from the edge ``E`` at which the
APB write completes (the edge at which PSEL, PENABLE and PREADY are high). The write itself takes effect at
``E - 1``. A beat can be taken at the first edge given if TVALID is high and the input FIFO has room, which it
always has after a reset.

=================================== ================================ ====================================
write                               last edge that can take a beat   first edge that can take a beat again
=================================== ================================ ====================================
POWER from RUN to HOLD              ``E``                            ``E + 1`` after the write back to RUN
POWER from RUN to OFF               ``E - 1``                        ``E + 3`` after the write to RUN
SOFT_RESET in RUN                   ``E - 1``                        ``E + 4``
=================================== ================================ ====================================

A beat that the source presents while TREADY is low stays on the port and is taken after the channel is back
in RUN. Note that a beat taken at ``E - 1`` by a channel going to OFF or into a soft reset is lost with the
rest of the core.

``m_axis`` never waits for the channel core. After ``rst_n`` its TVALID is low until the first bit. A channel
reset leaves a presented beat in place, and a beat can be taken at any edge at which TVALID and TREADY are
high.

Requests that meet
------------------

========================================================= =================================================
requests                                                  outcome
========================================================= =================================================
APB access and pulse-cache load on one coefficient RAM    the load goes first and the APB access waits (see
                                                          "APB" for its bound)
status event and W1C clear of the same bit in one cycle   the bit stays set
counter increment and clear in one cycle                  the counter holds the increment (1 for a single
                                                          event)
counter increment at 0xFFFFFFFF                           the counter stays at 0xFFFFFFFF
coefficient write in progress when an epoch starts or     the write may or may not reach that epoch, and it
the core leaves reset                                     reaches the next one
APPLY write while BUSY is 1                               PSLVERR, nothing changes
shadow write while PENDING is 1                           stays in the shadow for the next APPLY
POWER or SOFT_RESET write while a beat is on ``s_axis``   the beat stays on the port until TREADY returns
POWER or SOFT_RESET write while a beat is on ``m_axis``   the beat stays valid until taken
APB access to a channel in OFF, HOLD or in reset          completes, a coefficient access waiting only for
                                                          a load still running in HOLD
========================================================= =================================================

A counter clear meets an increment when both take effect at the same rising edge. With ``E`` the edge at which
the APB write completes (as in "First cycles after a change"), a write clears STATUS bits and the counters of
the register bank at ``E - 1``. DROP_COUNT is held in the output buffer of the channel and is cleared one edge
later, at ``E``, because the clear is registered on its way there. A bit dropped at ``E - 1`` is therefore
cleared with the rest of the count, and a bit dropped at ``E`` is kept. A read that follows the write always
sees the cleared counter.

DROP_COUNT can grow by more than 1 in one cycle when a channel reset discards the FIFO. If a clear meets that
increment, the counter holds the number of bits discarded in that cycle.
