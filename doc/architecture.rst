Architecture
============

Coldwater-DEMOD contains ``NUM_CHANNELS`` (default 4) identical channels and one control unit, all on one clock
(``clk``, 480 MHz) with one active-low asynchronous reset (``rst_n``). A channel takes 12-bit complex baseband
at 4 to 8 samples per symbol and hands out hard bits with a 4-bit reliability. The numbers a channel computes
are defined in :doc:`numerics` and what is seen at the ports and registers in :doc:`interface`.

Channel pipeline
----------------

.. code-block:: text

   s_axis --> ingress --> AGC --> NCO/derotator --> interpolator --> MF bank --> branch metrics --> ACS
              (meter,      |        FLL               |    |            |                            |
               DC)         |                          |    |       coefficient RAM              survivor
                ^          |                          |    |       (always on)                   |    |
                |          +----- sample records -----+    |                                     |    v
                +------------ symbol reports --------------+        loops and sequencer <--------+  bit output
                +------------ loop events ------------------------------------+                     |
                                                                                            output FIFO, slice
                                                                                            (always on) --> m_axis

Samples move through the sample-rate units as records (``cw_sample_record_t``) with a valid strobe and no
ready. Only the ingress meter can hold the input, so no unit after it stalls or drops a sample. Between the
symbol-rate units every record moves with a valid and a ready, through a two-entry buffer at the receiving
unit. A unit lowers its ready only while its buffer is full, and that back-pressure ends at the matched-filter
bank, which tells the meter through ``mf_ingress_room``.

The meter is where the loops close. The interpolator reports every symbol strobe with its basepoint, the loops
deliver one event per symbol, and the meter attaches each event to the sample at its application index
(see :doc:`numerics`, "Feedback timing"). Every sample-rate unit acts on the event that rides on the sample,
so nothing downstream compares indices or depends on cycle timing.

The frequency discriminator taps the interpolants on their way into the MF bank and works out one step per
symbol. It keeps the step in a 16-entry table indexed by the low bits of the symbol count, and the loops read
the entry of symbol ``n`` when ``st(n)`` is FREQ_ACQ in an epoch that runs the stage. The step then rides as
``fll_step`` in the event of symbol ``n + L`` and reaches ``F_fll`` through the meter like every other
correction. Sixteen entries are enough because the meter holds the interpolator to at most ``L + 1`` symbols
ahead of the symbol the loops work on (sample ``s(n + L + 2) + 2`` waits for the event computed from ``n``).
The CORDIC is pipelined with one iteration per stage and takes a new vector on every cycle, so the two
interpolants that one sample can give, two cycles apart, pass without a queue.

Units
-----

==================== ===================================================================================
module               job
==================== ===================================================================================
``cw_ingress``       skid buffer, input FIFO, meter with the event queue, DC removal, input saturation count
``cw_agc``           gain, power detector, attack and decay, output saturation count
``cw_freq_acq``      NCO with the sine table, derotator, cross-product FLL
``cw_interp``        modulo-1 decrementing counter, cubic Farrow interpolator, symbol tags, epoch start
``cw_coef_ram``      coefficient RAM (``cw_sram_1p``, 256 x 32) and its APB and cache-load arbiter, always on
``cw_mf_bank``       interpolant ring, pulse and staging caches, four multipliers, one record per symbol
``cw_freq_disc``     frequency discriminator on the interpolant stream: prefilter, vectoring CORDIC
                     (``cw_cordic_vectoring``), turn per interpolant phase, FREQ_DISC gain and a step table
                     that the loops read
``cw_branch_metric`` hypothesis slots and lookup, with its preparation per mode (``_artm``, ``_pcmfm``), four
                     shared multipliers (``_multiply``), four lane rotators (``_lane``) and the loop inputs
                     (``_decision``)
``cw_acs``           radix-4 add-compare-select, path metrics and feedback phases, best state, the
                     SOQPSK class floor
``cw_survivor``      survivor RAM (``cw_sram_1p``, 64 x 256), block and final traceback, a flushed trellis
                     traced out while the new one runs
``cw_sync_loops``    phase and timing PI loops, one event per symbol
``cw_acq_seq``       lock detector, Eb/N0 estimator, state machine, flush requests, locked flag per symbol
``cw_bit_out``       reversal buffer, bit mapping, writes the output FIFO
``cw_out_buffer``    128-entry output FIFO, drop counter, pending discontinuity, output slice, always on
``cw_channel``       one channel, with its clock gate and reset
``cw_ctrl``          APB, registers with shadows and epochs, interrupts, power states, counters
``cw_demod``         the top level
==================== ===================================================================================

Shared wrappers: ``cw_sram_1p``, ``cw_clock_gate``, ``cw_reset_sync``. Shared types: ``cw_pkg``.

Internal interfaces
-------------------

Every signal is named source_destination_meaning. Every unit has ``clk`` and ``rst_n`` (the channel core
reset, or ``rst_n`` of the block for the always-on units). Configuration comes from the control unit as the
pending set ``ctrl_chan_pending_cfg`` (``cw_chan_cfg_t``). A sample-rate unit copies the fields it uses into
its own active copy when a sample with ``feedback.epoch_switch`` passes it, and a symbol-rate unit when the
first record of a new epoch reaches it (the ``epoch`` bit of the tag differs from the one it holds). The
pending set stays stable until every unit has switched.

The MF bank reads its pulse taps from the coefficient RAM when the epoch starts rather than when it switches.
In the cycle after ``interp_ctrl_apply_take`` the pending set holds the new set, and the bank reads that set's
slots into a staging cache, one burst of up to 64 words. When the first record of the epoch reaches the head of
its queue, the staging cache is copied into the pulse cache in one cycle, and the record waits there if the
burst is still running. After a core reset the bank loads the pulse cache directly before any record arrives.
The symbol-rate units take the pending set with their first record after a reset, so ``cw_channel`` keeps a
pending APPLY from the interpolator until that record has reached the sequencer (``loops_seq_valid``), the last
of them.

.. list-table::
   :header-rows: 1
   :widths: 34 20 46

   * - signal
     - type
     - meaning
   * - ``ingress_agc_valid/record``
     - ``cw_sample_record_t``
     - released, DC-removed sample with its index and event, at most one per 5 cycles
   * - ``agc_freq_valid/record``
     - ``cw_sample_record_t``
     - gain-scaled sample
   * - ``freq_interp_valid/record``
     - ``cw_sample_record_t``
     - derotated sample
   * - ``interp_ingress_taken``
     - 1
     - the interpolator took a sample, one cycle after its valid
   * - ``interp_ingress_symbol_valid/symbol``
     - ``cw_symbol_report_t``
     - symbol strobe report: count, basepoint, epoch start. It always arrives before the taken pulse of the next sample
   * - ``interp_mf_valid/interpolant``
     - ``cw_interpolant_t``
     - one interpolant with its phase, and the symbol tag on phase 0
   * - ``interp_mf_pending``
     - 4 bits
     - interpolants decided but not yet handed to the MF bank, for its room credit
   * - ``mf_ingress_room``
     - 1
     - the ring can take the interpolants of every sample in flight
   * - ``mf_coef_read_request/address, coef_mf_read_ready/valid/data``
     - 1, 8 / 1, 1, 32
     - cache-load reads of the coefficient RAM, granted by ready
   * - ``mf_ctrl_load_busy``
     - 1
     - a cache load is running or about to start (also in reset, for the start load), so HOLD keeps the
       core clock on
   * - ``mf_bm_valid/ready/record``
     - ``cw_mf_record_t``
     - one record per symbol
   * - ``bm_acs_valid/slot/tag, acs_bm_start``
     - 1, 1, cw_symbol_tag_t / 1
     - a prepared hypothesis table waits for its trellis pass
   * - ``acs_bm_lookup_*, bm_acs_branch``
     - per lane
     - predecessor phase and hypothesis code out, rotated branch metric back ``CW_BRANCH_LATENCY`` (4)
       cycles later
   * - ``acs_bm_decision_*``
     - 
     - best state, its winning candidate, hypothesis code, predecessor, the predecessor's phase and its
       decision in the previous pass, and in ARTM the lock distance ``d*`` of the best state
   * - ``bm_loops_valid/input``
     - ``cw_loop_input_t``
     - zero-delay decision with its correlations and the ARTM lock distance, once per symbol, never stalled
   * - ``acs_surv_start_valid/tag, surv_acs_start_ready``
     - 1, tag / 1
     - a pass starts only when the survivor memory has room for its decisions
   * - ``acs_surv_decision_*, acs_surv_best_*``
     - 
     - decision and margin of every ending state, then the best state
   * - ``loops_seq_* , seq_loops_*``
     - 
     - symbol handed to the sequencer, its timing-limit check, state before and after it, integrator clears
       and flush
   * - ``loops_disc_request/count, disc_loops_step``
     - 1, 16 / 32
     - the loops ask for the discriminator step of their symbol, answered on the next cycle
   * - ``loops_ingress_valid/event``
     - ``cw_loop_correction_t``
     - one event per symbol n, in order, attached by the meter at A(n + L) or dropped
   * - ``seq_surv_valid/locked``
     - 1, 1
     - locked flag of every symbol, in order
   * - ``surv_bitout_valid/ready/symbol, surv_bitout_block_last``
     - ``cw_traced_symbol_t, 1``
     - traced symbols, newest first within a block
   * - ``bitout_outbuf_valid/entry``
     - ``cw_out_entry_t``
     - one bit into the output FIFO, never refused
   * - ``ctrl_coef_*, coef_ctrl_done/read_data``
     - 
     - APB access port of the coefficient RAM
   * - ``ctrl_chan_pending_cfg``
     - ``cw_chan_cfg_t``
     - pending configuration set, stable until every unit has switched
   * - ``ctrl_chan_apply_pending/flushing``
     - 1, 1
     - APPLY waits for a symbol strobe, and whether the change flushes
   * - ``interp_ctrl_apply_take``, ``interp_mf_apply_take``
     - 1, 1
     - the strobe that starts the new epoch, one net to the control unit and the MF bank, which starts its
       staging load in the next cycle
   * - ``chan_ctrl_status``
     - ``cw_chan_status_t``
     - status, events and counters of the channel for its register bank. Its ``epoch_done`` field marks
       that the survivor memory handed out the first symbol of the new epoch
   * - ``ctrl_chan_power, ctrl_chan_core_reset, ctrl_outbuf_drop_clear``
     - 
     - power state, soft reset and drop-counter clear

The loop events enter the meter in symbol order. The meter keeps the loop delay ``L`` of the current epoch
(from the pending mode at the report that starts the epoch) and the symbol of the next event in its queue.
For the report of symbol ``m`` it attaches the head event if that was computed from ``m - L``, releases the
sample with no event if ``m - L`` lies before the head (the first ``L`` symbols, and a grown ``L``), and
pops events without a release while the head lies before ``m - L`` (a shrunk ``L``). It keeps whether the
epoch of ``m`` is ARTM in the same way, and clears the slip of an event that it attaches outside ARTM. The
interpolator sets ``epoch_start`` in the report of the strobe that took an APPLY, and the meter then also sets
``epoch_switch`` on the sample at ``A`` of that symbol.

Memories
--------

============== ============= ========================= ==================================================
memory         macro         organisation              use
============== ============= ========================= ==================================================
coefficients   256 x 32      two taps per word         16 slots of 32 taps, read to load the pulse cache
                                                       and by APB, a cache load first
survivor       64 x 256      one word per write        decisions and margins, 8 symbols per word for 4
                                                       states and 1 for 32, a write before a traceback read
============== ============= ========================= ==================================================

Each macro clock is gated by the wrapper and toggles only on access cycles.

The survivor RAM is a ring of words, and a trellis starts at the word after the last one of the trellis
before it. At a flush we close the old trellis as soon as its last pass has written its decisions, copy its
counters aside and trace it out from there (a due block, then the final traceback), while the passes of the
new trellis already fill the words behind it. A partly filled last word is written to the RAM when the trellis
closes, because the new trellis takes over the staging register. A pass of the new trellis waits only if its
word would reach the oldest word the closed trellis still reads, or if its symbol count is 64 or more past the
oldest symbol still to be handed out, whose locked flag would otherwise be overwritten. A second flush waits
until the closed trellis is traced out.

For example, an ARTM trellis at ``D = 48`` (one symbol per word) holds 48 to 64 words when it closes, and its
due block and its final traceback take about 2 cycles per step, some 110 cycles each. The new trellis fills the
free words meanwhile, so the ACS waits only when the old trellis closed nearly full and the new one runs its
passes back to back to work off a backlog.

Power
-----

Every datapath register group is enabled by its sample or symbol strobe. A channel in OFF or HOLD has its core
clock stopped by a ``cw_clock_gate`` in ``cw_channel``. The always-on part (coefficient RAM with its port, output
FIFO, slice and drop accounting) is clocked only when it has work. Before HOLD stops the core clock, the
channel waits until a running cache load has captured its last word, because the load holds the coefficient
RAM and a frozen load would block every APB access to it.
