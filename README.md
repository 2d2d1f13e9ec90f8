# Coldwater-DEMOD

Coldwater-DEMOD is a four-channel trellis demodulator for aeronautical telemetry, written in SystemVerilog for
one 480 MHz clock on ASAP7. Each channel takes 12-bit complex baseband at 4 to 8 samples per symbol on
AXI4-Stream and hands out hard bits with a 4-bit reliability on AXI4-Stream. Registers, coefficient RAMs and
power states are reached over APB4.

```
               +------------------------------- cw_channel (x4) ---------------------------------+
 s_axis ------>| ingress -> AGC -> NCO/derotator -> interpolator -> MF bank -> branch metrics -> ACS |
 (12-bit I/Q)  | (meter)           (FLL)            (Farrow)        |              |             |   |
               |    ^                                               coefficient    loops and  survivor |
               |    +----- loop events at sample indices -----------RAM           sequencer  memory  |
               |                                                                                 |    |
               |                                                 output FIFO <- bit output <-----+    |
 m_axis <------|                                                 (always on)                          |
 (bit, rel.)   +------------------------------------------------------------------------------------+
 APB4 <------> cw_ctrl: registers, shadow copies and epochs, interrupts, power states, counters --> irq
```

## Features

| feature | state |
|---|---|
| SOQPSK-MIL, PAM detector with per-survivor phase, the 2-state trellis run once for each path class (4 states) | built, bit-exact against the model at the top level |
| SOQPSK-TG, same detector with truncated TG pulses | built, bit-exact against the model at the top level |
| PCM/FM, 4-state detector behind the SRC filter and a 7-tap feed-forward filter, tables for any index in registers | built, bit-exact against the model at the top level, keeps up with 20 Msym/s at 4 samples per symbol (loop delay of 12 symbols) |
| ARTM CPM, 32-state detector with p' = 8, common tilt | built, bit-exact against the model at the top level; lock from a random start within 3,000 symbols in about nine starts in ten, short of every start (see the results) |
| Carrier, frequency and timing recovery | FLL, NCO, cubic Farrow interpolator, decision-directed phase and early-late timing loops, frequency aid in phase acquisition, SOQPSK frequency discriminator. The phase loop's proportional step turns the records (PCM/FM: the lane phases) three symbols after its decision through a symbol-domain carrier phase, and only its integrator steps the NCO |
| SOQPSK frequency discriminator | vectoring CORDIC on the interpolants in place of the cross-product FLL and the frequency aid in FREQ_ACQ (FREQ_DISC), running only while the FLL runs and cleared at a restart, built, on in the recommended SOQPSK settings, bit-exact against the model in its unit testbench and in every SOQPSK top-level test |
| Acquisition sequencer | lock detector with hysteresis (in ARTM with a filter twice as long in LOCKED), timing limit (TIMING_LIMIT), slope rule before TRACK (PHASE_SLOPE_LIMIT), Eb/N0 estimate, reacquisition with both loop integrators and the carrier phase cleared, ARTM cells (or the parity retry with ARTM_ACQ.ENABLE at 0) |
| ARTM acquisition (ARTM_ACQ.ENABLE) | built, on in the recommended ARTM settings, bit-exact against the model at the top level: a timing and parity estimate in FREQ_ACQ from the squared phase turn over a symbol at four window phases (on the CORDIC of the frequency discriminator), a slip of whole interpolants onto the chosen phase, up to four cells of timing and parity, and per-survivor phase in the trellis whose best state drives the NCO integrator, with a fine-phase slope rule and gear before TRACK. With ENABLE at 0 the former acquisition (cross-product FLL, phase loop, parity retry) runs as before |
| Output | 128-entry FIFO per channel with drop count and a discontinuity flag on the first bit after a gap |
| Control | shadow registers applied in configuration epochs, W1C status with interrupt, OFF/HOLD/RUN per channel, live mode changes |

The specification is in `doc/`: `interface.rst` (ports and registers), `numerics.rst` (what every unit computes,
bit for bit), `architecture.rst`, `verification.rst`, `design_review.rst` and `known_issues.rst`. Software sees
the registers through `include/cw_demod_regs.h`.

## Building and testing

The test command, which CI runs on a clean clone, is

```
bash .ci/run
```

It installs what it needs (Debian packages and a Python venv in `build/venv`) and runs `make lint`,
`make elab`, `make coverage`, `make formal` and `make mutants-ci`. `make coverage` is the whole of `make test`
on builds instrumented for coverage, followed by the coverage report, which fails when lines or branches fall
below 90 %. CI therefore does not run `make test` on its own. Verilator 5 with `verilator_coverage`, slang,
Verible, Yosys with `read_slang` and SymbiYosys must be on PATH.

`make test` and `make coverage` split the tests over `SHARDS` pytest processes, by default one per core and
at most 6. Each shard writes its own log (`build/test_shard_<i>.log`, or `build/coverage/test_shard_<i>.log`),
and the target prints the logs, the time of each shard and the summed counts once every shard is done. It
fails when a shard fails or collects nothing. A narrowed run such as `make test TESTS=dv/tb/output` uses one
process unless `SHARDS` is given. Every bench is compiled with `JOBS` jobs, so a run can take `SHARDS` times
`JOBS` cores while it builds.

`make test` builds the top-level model once before the shards start, with `PREBUILD_JOBS` jobs (one per core),
and benches with the same build inputs share one build. The shards take the tests longest first from
`dv/test_times.tsv`, and a run also fails when the shards collected different tests or a test ran on no shard.
`make mutants-ci` runs one row per core. On 4 cores or more `.ci/run` runs lint, elab and formal beside
`make coverage`. The measured run times of `.ci/run` are in `doc/verification.rst` ("CI time").

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation and ASAP7 views |
| `make elab` | Yosys reads the design and fails on latches, loops, undriven or multiply driven nets |
| `make test` | unit, top-level and model tests, fixed seeds, assertions on, in `SHARDS` processes |
| `make coverage` | `make test` on instrumented builds, then line and branch coverage of the RTL in `build/coverage/report.txt`, failing below 90 % |
| `make formal` | SymbiYosys proofs in `dv/formal` |
| `make ber` | BER of the bit-exact models against the float detectors (outside CI) |
| `make acquisition` | lock times of the bit-exact model over random starts, 200 per SOQPSK mode, 200 per rate for PCM/FM and 50 each at PCM/FM indexes 0.55 and 0.9 (outside CI) |
| `make ebn0` | EBN0 readings of the bit-exact model in tracking from 6 to 15 dB in every mode (outside CI) |
| `make lock-artm` | ARTM lock time and BER after lock over random starts of the bit-exact model (outside CI) |
| `make mutants` | the mutant table in `dv/mutants/mutants.tsv` against its tests |
| `make synth`, `make pnr UNIT=cw_xxx` | ASAP7 synthesis of the whole design (or of one channel with `TOP=cw_channel`) timed at the slow corner, layout of one unit (outside CI) |
| `make pnr-report` | one row per laid-out unit: nets routed, DRC, setup and hold at both corners, recovery and removal, cells and area (outside CI) |
| `make gls` | the synthesized one-channel netlist from X in Icarus (reset and bring-up, and a short frame), failing on X or Z on a control output, and one top-level test bit for bit in Verilator (outside CI) |
| `make power` | dynamic power of each channel on the netlist of `make synth`, with the activity of a traced top-level run (outside CI) |

## Layout

Each unit is laid out alone by `make pnr UNIT=cw_xxx`, from the one `syn/config.mk` and `syn/constraint.sdc`.
A unit past about 40,000 cells runs at a reduced size, set by a top-level parameter in `LAYOUT_PARAMS_<unit>` of
the `Makefile`, or as its sub-modules, each alone, where no parameter makes it smaller. The sizes are from the
one-channel synthesis of `make gls`.

| unit | cells | laid out at | why |
|---|---|---|---|
| `cw_ctrl` | 16,477 a channel of registers, 63,860 with four (`cw_ctrl` alone on the RTL of commit d26ee24, `doc/verification.rst`, "Synthesis") | `NUM_CHANNELS=1` | past 40,000 cells. One channel keeps every register, the APB path and the interrupt logic |
| `cw_branch_metric` | about 122,000 | as its sub-modules (lane, multiplier, ARTM and PCM/FM preparation, decision unit) | past 40,000 cells, and no parameter makes it smaller, so each sub-module is laid out alone. Its own logic (slot tables, carrier-phase turn, job control) has no layout |
| every other unit of `cw_channel`, and `cw_reset_sync` (the only logic of `cw_demod` of its own) | 39,324 or fewer | full size | |

The port delays of a unit are measured from a leaf of its own clock tree, as its neighbours see it in the
chip. Every input and output has a minimum delay of 0, so that a path between two units meets hold when each
unit meets it alone and their leaves are less than the 50 ps clock uncertainty apart. The units laid out so
far, their figures and the units not laid out with the reason are in `doc/verification.rst` ("Layout").

## Measured results

Every figure names the make target that measured it. Targets are the customer's, and a missed one is also in
`doc/known_issues.rst`.

| figure | target | measured | by |
|---|---|---|---|
| RTL against the bit-exact model, SOQPSK-MIL, loops closed, random input gaps and output stalls | bit-identical over 4,000 symbols | every bit identical, with reliability and both flags | `make test` (`test_cw_demod[bit_identical_4000_symbols]`) |
| The same for SOQPSK-TG | bit-identical over 4,000 symbols | every bit identical, with reliability and both flags | `make test` (`test_cw_demod[tg_bit_identical_4000_symbols]`) |
| The same for ARTM CPM at 10 Msym/s, 8 and 4 samples per symbol | bit-identical over 4,000 symbols | every bit identical at each rate, with reliability and both flags | `make test` (`test_cw_demod[artm_bit_identical_8_sps]`, `[artm_bit_identical_4_sps]`) |
| The same for PCM/FM h = 0.7 at 20 Msym/s (short windows) and at 8 samples per symbol | bit-identical over 4,000 symbols | every bit identical at each rate, with reliability and both flags | `make test` (`test_cw_demod[pcmfm_bit_identical_20_msym]`, `[pcmfm_bit_identical_low_rate]`) |
| EBN0 register against the model, one test per mode | identical | identical in SOQPSK-MIL, SOQPSK-TG, ARTM (8 and 4 samples per symbol) and PCM/FM (both rates) | `make test` (the six bit-identical tests above) |
| Four channels at once, one per mode, with APB traffic | every channel bit-identical | every channel bit-identical | `make test` (`test_cw_demod[four_channels_with_apb_traffic]`) |
| Cycles per symbol at 80 Msample/s (a sample every 6 cycles) | 48 for ARTM at 8 samples per symbol, 24 for SOQPSK and PCM/FM at 4 | ARTM 48.0 with no INPUT_STALL (39.9 with back-to-back samples); PCM/FM 24.00 at the input and 23.87 at the output with no INPUT_STALL; SOQPSK-TG at 20 Msym/s takes every one of 4,038 samples of a real-time source; ARTM from the same source discards none of 11,632 samples through a parity retry, two flushing depth changes, a cache load and a gain epoch; a flushing depth change one or two symbols before a reacquisition (SOQPSK-MIL) or the ARTM parity retry, where the survivor memory holds the ACS for 42 and 35 cycles, a depth change followed 60 symbols later by a change of mode, and an ARTM trellis at depth 48 closed right after a block end by a change to SOQPSK-MIL, whose new trellis comes within one symbol of the survivor memory's limit of 64, discard no sample | `make test` (`[artm_throughput_line_rate]`, `[pcmfm_throughput]`, `[tg_real_time_source]`, `[artm_real_time_source_holds]`, `[depth_then_reacquisition]`, `[depth_then_parity_retry]`, `[depth_then_mode_change]`, `[artm_block_end_then_mil]`) |
| Loop-delay margin at 80 Msample/s: the loop event in the meter's queue 12 cycles before its sample can go | 99 % of the symbols in every mode | met by SOQPSK-MIL and PCM/FM at 4 and 8 samples per symbol, ARTM at 8, and SOQPSK-TG at 4 with the short windows now that its loop delay is 10 symbols (100 % of 798 events, least 26 cycles) | `make test` (the six `margin_` tests, e.g. `test_cw_demod[margin_soqpsk_tg_4_sps]`) |
| Path-metric spread, ARTM with records at full scale | below 2^21 | 179,191 in the model (8.5 % of 2^21), the RTL's assertion quiet | `make test` (`[artm_metric_spread_strong_input]`) |
| Lock at 12 dB, random phase and timing, 4 samples per symbol, bits against the model, four starts per mode in SOQPSK-MIL and SOQPSK-TG: +2 % carrier offset with +100 ppm, -2 % with -100 ppm, +2 % with -100 ppm and -2 % with +100 ppm | within 3,000 symbols | all eight within 3,000 symbols, every bit identical to the model (SOQPSK-MIL locks at symbols 773, 757, 700 and 764 in that order) | `make test` (`test_cw_demod[lock_from_random_start]`, `[tg_lock_from_random_start]`) |
| The same over 200 random starts per mode in the model, at 4 and 8 samples per symbol | within 3,000 symbols in every start | true locks with the recommended settings (symbol-domain carrier phase, slope rule, frequency discriminator, four-state trellis, timing limit): SOQPSK-MIL 200 of 200 (median 764, worst 1,700 symbols), SOQPSK-TG 200 of 200 (median 830, worst 1,830) with its tracking phase gain of 0.01, the acquisition integrator at `Kp / 50` and the slope limit of 0.05 % (the SOQPSK-TG part run alone, `python -m cwmodel.acquisition --mode soqpsk_tg --processes 3`) | `make acquisition` |
| Phase-loop pull-in with the FLL and the discriminator off, SOQPSK-MIL and PCM/FM from +2 % and -2 % at 12 dB, bits against the model | lock within 3,000 symbols | all four runs lock | `make test` (`test_cw_demod[mil_pull_in_without_fll]`, `[pcmfm_pull_in_without_fll]`) |
| SOQPSK lock held at the Eb/N0 of BER 1e-4 (9.0 dB SOQPSK-MIL, 9.4 dB SOQPSK-TG), recommended settings, model | acquire and hold, no lock loss over 100,000 symbols | locked at 4 and 8 samples per symbol in both modes, 0 lock losses in each run (first locks at symbols 700 and 783 for SOQPSK-MIL, 1,865 and 1,150 for SOQPSK-TG, least lock metric 0.63 and 0.60, and 0.60 and 0.60, against a lock-off threshold of 0.5, largest timing integrator 251 and 221 ppm), on the model of commit d7be0e2 with the final sequencer rule, the discriminator gating and the SOQPSK-TG delay of 10, and for SOQPSK-TG again with its tracking gain of 0.01 (`python -m cwmodel.acquisition --mode soqpsk_tg --hold 100000 --processes 2`) | `make acquisition ACQUISITION_FLAGS="--hold 100000"` |
| PCM/FM and ARTM lock held at the Eb/N0 of BER 1e-4 (7.5 dB PCM/FM, 10.0 dB ARTM), recommended settings, model | acquire and hold, no lock loss over 100,000 symbols | PCM/FM acquired and held at 4 and 8 samples per symbol, 0 lock losses (least lock metric 0.57 against 0.4). ARTM with the new acquisition, from a random start at +2 % at 10 dB: held for 100,000 symbols with 0 lock losses at 8 and 4 samples per symbol (least lock metric 0.76 and 0.75 against 0.45, BER after lock 6.4e-5 and 6.3e-5), first locked only at symbols 5,485 (after a reacquisition) and 4,479, since acquisition at 10 dB takes longer than at 12 dB (`python -m cwmodel.lock_sweep --hold 100000 --first-seed 1000`). ARTM with the former acquisition, started on the right parity and timing with the FLL frozen and a carrier offset of 0.1 % that the phase loop pulls in, held its lock at 4 and 8 samples per symbol in three draws of data and noise, and also without an offset and at 0.2 %, 0 lock losses in 10 runs (least lock metric 0.44 against a lock-off threshold of 0.38), with the ARTM tracking gain of 0.02 at a damping of 1 and the ARTM lock filter twice as long in LOCKED (model at 7015224). The former settings lost the lock on dips of the lock metric in two of three draws without an offset | `python -m cwmodel.acquisition --mode pcm_fm --hold 100000`, `python -m cwmodel.lock_sweep --hold 100000 --first-seed 1000` (new ARTM acquisition), the former one with `--former` (also with `--first-seed 1001`, `--first-seed 1002`, `--offset 0`, `--offset 0.2 --first-seed 1001`) |
| ARTM CPM lock at 12 dB, random phase and timing, carrier offset drawn over +-2 %, +-100 ppm, BER after lock below 1 %, bit-exact model with the ARTM acquisition (timing and parity estimate, cells, per-survivor phase) and its recommended settings, 200 random starts per rate | within 3,000 symbols in every start | missed: 185 of 200 at 8 samples per symbol (worst 2,986 symbols), 183 of 200 at 4; no false lock; three TRACK entries with the NCO more than 0.03 % off at 8 (largest 0.044 %), one at 4 (0.040 %) (the former acquisition: 6 of 50 and 2 of 20) | `make lock-artm` |
| The same at the top level, bits against the model: four starts at 8 samples per symbol (+-2 %, +-100 ppm), two at 4 (0.45 symbol late at +2 % through a slip of 2, 0.25 symbol late at -2 %) | within 3,000 symbols, no bit error around TRACK entry | all six lock within 3,000 symbols with no bit error in the 100 symbols either side of TRACK entry, every bit identical to the model | `make test` (`[artm_lock_from_random_start]`, `[artm_late_starts_4_sps]`) |
| ARTM acquisition corner cases at the top level, bits against the model: an estimate forced wrong so that cell 0 lands on the wrong parity, live depth and mode changes in FREQ_ACQ and in a cell, cell flushes from a real-time source at 80 Msample/s | bit-identical, every bit once, no sample discarded, the forced start locked within 3,000 symbols | bit-identical in all three, no sample discarded; the forced start's wrong cell 0 clears the cell threshold, so it stays there until its dwell and does not lock by symbol 3,000 in the model (expected failure, `doc/known_issues.rst`) | `make test` (`[artm_wrong_estimate_later_cell]`, `[artm_acq_epochs_live]`, `[artm_cell_flushes_real_time]`) |
| EBN0 reading against the true Eb/N0 from 6 to 15 dB, loops in tracking, bit-exact model, 256-symbol windows | none set | a table per mode in `doc/numerics.rst`, or one offset of 4.3 dB (SOQPSK-MIL), 4.7 dB (SOQPSK-TG), 2.5 dB (PCM/FM) and 1.9 dB (ARTM). Worst single window through the table 1.2, 1.8, 1.5 and 3.6 dB, seed means within 0.6 dB (ARTM 0.9 dB). ARTM readings move by only 0.2 to 0.4 dB per dB above 11 dB, and its runs lost lock 7 times, so only 113 of its 300 windows count. Model of commit d7be0e2 with the carrier phase | `make ebn0` |
| Fixed point against floating point at BER 1e-4, SOQPSK-MIL | within 0.25 dB | +0.17 dB (9.03 and 9.20 dB, 1.0e6 bits a point) with the symbol-domain carrier phase, again on the model of commit d7be0e2 (+0.18 dB before the carrier phase) | `make ber` (its SOQPSK tracking run, `python -m cwmodel.ber_fixed --bits 1000000 --mode soqpsk_mil soqpsk_tg`) |
| Fixed point against floating point at BER 1e-4, SOQPSK-TG | within 0.25 dB | +0.08 dB (9.36 and 9.44 dB, 1.0e6 bits a point) with the SOQPSK-TG tracking phase gain of 0.01. With the former gain of 0.02 it was +0.15 dB on the model of commit d7be0e2 (+0.16 dB with a loop delay of 9, and before the carrier phase) | the same run (`--mode soqpsk_tg` alone gives the same frames, `python -m cwmodel.ber_fixed --bits 1000000 --processes 2 --mode soqpsk_tg`) |
| The same for SOQPSK-MIL and SOQPSK-TG with the loops closed from acquisition (recommended settings, counted from symbol 5,000 of 10,000) | within 0.25 dB | SOQPSK-TG +0.14 dB (9.47 and 9.61 dB, 1.0e6 bits a point) with its tracking phase gain of 0.01, where the gain of 0.02 had given +0.32 dB on 5.0e5 bits a point, a loss of the tracking loops and not of acquisition (`doc/verification.rst`). SOQPSK-MIL +0.11 dB (8.90 and 9.01 dB, 1.0e6 bits a point) | `make ber` (its `--acquire` SOQPSK step), run one mode at a time: `python -m cwmodel.ber_fixed --bits 1000000 --processes 3 --frame-symbols 10000 --settle 5000 --mode soqpsk_tg --acquire`, and the same with `--mode soqpsk_mil` |
| Fixed point against floating point at BER 1e-4, PCM/FM h = 0.7 and ARTM CPM (detector models) | within 0.25 dB | -0.003 dB and -0.001 dB (4.0e6 and 3.0e6 bits a point) | `make ber` (its detector-level PCM/FM and ARTM runs) |
| Fixed point against floating point at BER 1e-4, ARTM CPM at 10 Msym/s, whole bit-exact channel, recommended ARTM settings (ARTM acquisition on), loops in tracking | within 0.25 dB | +0.10 dB at 8 samples per symbol (9.81 and 9.90 dB) and +0.22 dB at 4 (9.75 and 9.97 dB), 1.0e6 bits a point, model of commit 1831e8b. The channel takes the right cell in place of the estimate and is in LOCKED from about symbol 515, so the counted symbols run with the fine phases frozen, the NCO sine table in the rotations and C_q without its tail term. No frame left LOCKED or had M below 0.45 in its counted symbols. At 4 samples per symbol the fixed channel made 48 errors at 10.5 dB against 8 of the float detector (not traced). With the former acquisition the same run gave +0.00 dB at 8 (model of d7be0e2, now `--artm-former`) | `make ber` (its ARTM steps in tracking), `python -m cwmodel.ber_fixed --bits 1000000 --mode artm --sps 8` and the same with `--sps 4` |
| The same from acquisition (recommended ARTM settings unchanged, counted from symbol 6,000 of 12,000) | within 0.25 dB, 1e6 bits a point | missed in part. 8 samples per symbol: +0.04 dB (10.06 and 10.10 dB, 1.0e6 bits a point), but at 9.5 dB one frame of 85 reacquired and entered TRACK at symbol 6,168 with the NCO 0.41 % off, a false lock that it held with 811 bit errors (fixed BER 1.08e-3 against 1.51e-4). 4 samples per symbol, reduced run of 6.0e5 bits a point: +0.22 dB (10.06 and 10.28 dB), a crossing moved by one frame at 10.0 dB that held its lock only from symbol 7,675 after two reacquisitions (210 errors). Without it +0.02 dB. Every other frame locked before symbol 6,000. Model of commit 1831e8b (`doc/verification.rst`, "Acquisition in the model") | `make ber` (its ARTM `--acquire` steps), `python -m cwmodel.ber_fixed --bits 1000000 --frame-symbols 12000 --settle 6000 --mode artm --sps 8 --acquire` (run in parts with `--first-frame`), the 4 samples per symbol run with `--bits 600000 --sps 4` |
| Branch-metric unit alone, records back to back, testbench as ACS | 48 cycles per ARTM symbol, 24 per SOQPSK and PCM/FM symbol | ARTM 37 cycles per record (preparation 32 to 33 with the carrier-phase turn), SOQPSK 12 (preparation 11), PCM/FM 21 (preparation 18 to 20) | `make test` (`test_branch_metric.py`, `preparation_cycles`) |
| Fixed point against floating point at BER 1e-4, PCM/FM h = 0.7, whole bit-exact channel (short 20 Msym/s windows), loops in tracking from the first symbol and closed from acquisition | within 0.25 dB | from acquisition (recommended settings, counted from symbol 5,000 of 10,000, 1.0e6 bits a point, model of commit 02e6720): -0.01 dB (7.51 and 7.50 dB), no frame reacquired or lost its lock. In tracking, with the symbol-domain carrier phase (model of commit d7be0e2): -0.06 dB (7.61 and 7.54 dB, reduced run of 2.0e5 bits a point). The run of 1.0e6 bits a point in tracking was last made with the phase step in the NCO and the former tracking phase gain of 0.01 (-0.14 dB) | `make ber` (its PCM/FM channel runs, the one from acquisition `python -m cwmodel.ber_fixed --bits 1000000 --frame-symbols 10000 --settle 5000 --mode pcm_fm --acquire --processes 2 --float-ebn0 8.5`), the reduced one in tracking with `BER_FLAGS="--bits 200000"` |
| PCM/FM lock at 12 dB, random phase and timing, +-2 % carrier offset, +-100 ppm, true locks as for SOQPSK, bit-exact model: h = 0.7 over 200 random starts at each of 4 and 8 samples per symbol, h = 0.55 and 0.9 (tables of their own index) over 50 each | within 3,000 symbols in every start | h = 0.7: 400 of 400 (200 of 200 at each rate, median 754, worst 829 symbols). h = 0.55: 50 of 50 (median 754, worst 1,704, on a second attempt). h = 0.9: 50 of 50 (median 754, worst 831). The twelve fixed starts with the timing half a symbol off lock at 754 | `make acquisition` (its PCM/FM steps) |
| Mutants | every row killed, at most two waived | 61 rows (m001 to m068 without m002, m013, m015, m024, m042, m057 and m065, which left the table because their lines went or they did not build). `make mutants-ci` in `.ci/run` on a clean clone of commit d111cff (the RTL of this release with the checkers and tests of this release) ran every row: 59 killed, none survived, and m035 and m053 waived as equivalent, each proved by k-induction in `make formal` (`dv/formal/cw_branch_metric_decision.sby` and `dv/formal/cw_branch_metric_m053.sby`, `dv/mutants/waivers.tsv`). The rows are described in `doc/verification.rst` ("Mutants") | `make mutants-ci`, `scripts/run_mutants.sh` |
| Formal proofs | complete | 11 of 11 proof files pass in `make formal` of `.ci/run` on a clean clone of commit d111cff (the RTL of this release). The proofs cover: output FIFO, RAM wrapper, control registers, a branch-metric property and the equivalence of mutant m053, block reversal of the bit output and the index parity of the interpolator tags by k-induction, the survivor hand-out by k-induction in the 4-state modes at traceback depth 16, the SOQPSK and ARTM path-metric spread at the full widths (ARTM in three parts, a k-induction and two stateless lemmas), the PCM/FM spread by k-induction at 7-bit metrics, the survivor-to-port path of the three units together bounded to 18 cycles | `make formal` |
| Full design, ASAP7 slow corner, 480 MHz | no negative slack | met on the RTL of this release (commit 7660337): 1,368,850 cells, 150,283 flops, 183,513 um2 with 8 RAM macros, worst setup slack +217.9 ps on data pins before placement, no failing path (2 hours 17 minutes on 2 cores, 4.9 GB) | `make synth NUM_CORES=2` |
| One channel, ASAP7 slow corner, 480 MHz | no negative slack | met on the RTL of commit 7660337, before placement, no failing path: `cw_demod` with `NUM_CHANNELS=1` (one channel and its registers) 342,205 cells, 37,630 flops, 45,797 um2 with 2 RAM macros, worst setup slack +209 ps (31 minutes on 2 cores), and `cw_channel` alone 324,122 cells, 33,969 flops, 43,109 um2 with 2 RAM macros, +103 ps (28 minutes), its worst path running from a configuration input port, with its input delay of 30 % of the period, into the MF bank | `make synth TOP=cw_demod PARAMS="NUM_CHANNELS 1" NUM_CORES=2` (the netlist of `make gls`), `make synth TOP=cw_channel NUM_CORES=2` |
| Units alone, ASAP7 slow corner, 480 MHz | no negative slack | met on the RTL of commit d26ee24, worst setup slack before placement, no failing path. The units that the ARTM acquisition changed: `cw_branch_metric` +68 ps (110,529 cells, 8,506 flops), `cw_ctrl` +655 ps (63,860, 14,398, four channels of registers), `cw_acs` +591 ps (34,087, 4,162), `cw_freq_disc` +315 ps (20,193, 2,624), `cw_acq_seq` +152 ps (18,215, 1,683), `cw_sync_loops` +350 ps (15,469, 1,343), `cw_interp` +583 ps (14,779, 1,193). The units that import its new package fields: `cw_mf_bank` +198 ps (32,132, 4,423), `cw_ingress` +522 ps (18,056, 3,247), `cw_freq_acq` +657 ps (14,030, 1,202), `cw_agc` +581 ps (9,346, 979), `cw_survivor` +160 ps (6,713 and one RAM macro, 891). Each took 1 to 4 minutes on 2 cores, `cw_branch_metric` 13. `cw_out_buffer`, `cw_bit_out`, `cw_coef_ram` and `cw_reset_sync` were not run again (`doc/verification.rst`, "Synthesis"). `cw_ctrl`, `cw_mf_bank`, `cw_interp`, `cw_ingress` and `cw_survivor` (through `cw_sram_1p`) changed in this release and were not synthesized alone again, but each layout below synthesizes its unit first | `make synth TOP=cw_branch_metric NUM_CORES=2` (and the others) |
| Layout of each unit alone, ASAP7, 480 MHz, slow (WC) and fast (BC) corners, every port with minimum and maximum delays from a leaf of the unit's clock tree, reset recovery and removal timed | every net routed, no DRC violation, no negative setup or hold slack | missed. On the constraints of this release, whose minimum port delays of 0 make hold add up between units, met for `cw_reset_sync`, `cw_coef_ram`, `cw_bit_out`, `cw_out_buffer`, `cw_agc`, `cw_freq_acq`, `cw_sync_loops`, `cw_acq_seq`, `cw_freq_disc`, `cw_interp`, `cw_survivor`, `cw_ingress`, `cw_acs`, `cw_ctrl` with one channel of registers, the lane, multiplier, PCM/FM preparation and decision unit of `cw_branch_metric`, and `cw_mf_bank` (at its third layout), worst setup +35.2 ps at WC in `cw_survivor`, worst hold +0.1 ps at BC in the decision unit. The ARTM preparation of `cw_branch_metric` misses setup at WC by 221.7 ps on its port-to-port paths from the multiplier result to the table write, which have 40 % of the period between the budgets of a unit. In the synthesized `cw_branch_metric` the same paths run between flops with +363.9 ps. The own logic of `cw_branch_metric` and of `cw_channel` has no layout (`doc/verification.rst`, "Layout") | `make pnr UNIT=cw_xxx`, then `make pnr-report` |
| Gate-level tests of the one-channel netlist (`NUM_CHANNELS=1`): from X in Icarus, and `test_cw_demod[bit_identical_4000_symbols]` | every control output known after reset, bits identical to the model | met on the one-channel netlist of the RTL of commit 7660337 (342,205 cells, 37,630 flops, 2 RAM macros): from X in Icarus every control output is known through reset and bring-up (`bring_up_from_x`), and `bit_identical_4000_symbols` passes in Verilator (1,305 s of test). `make gls` passed in 24 minutes after the synthesis. In a short frame from X, Icarus loses `s_axis_tready` at edge 2,106 (expected failure, `doc/known_issues.rst`), a loss that was traced on an earlier netlist to X pessimism of Icarus | `make gls` |
| Power of a disabled and an SOQPSK channel against an ARTM channel (dynamic, typical corner, before placement) | under 3 % and 40 % | met on the one-channel netlist of the RTL of commit 7660337, with the ARTM channel on its recommended settings (`ARTM_ACQ.ENABLE` = 1) and traced while it puts out locked bits: ARTM at 10 Msym/s 43.8 mW, SOQPSK-MIL at 20 Mb/s 13.7 mW (31.3 %), OFF 0.175 mW (0.40 %), HOLD 0.130 mW (0.30 %). The branch metrics take 32.3 mW of the ARTM channel and 2.3 mW of the SOQPSK channel, and the MF bank (4.6 mW) and interpolator (4.0 mW) most of the SOQPSK channel. In the traced window the fine phases, the estimate sums and the CORDIC hold still, but the estimate's parity flop in `cw_acq_seq` takes the tag of every symbol (known issue). Leakage (0.3 mW a channel, mostly the RAM macros) is not counted. `make power` took 7 minutes | `make synth TOP=cw_channel NUM_CORES=2`, then `make power TOP=cw_channel` |
| Line and branch coverage of the RTL over the whole of `make test`, counted from the end of the first reset | 90 % of lines and of branches | lines 97.9 % (3,947 of 4,031), branches 99.6 % (1,415 of 1,421), in `.ci/run` on a clean clone of commit d111cff (the RTL of this release, 399 tests passed and 2 expected failures), with 90 lines and 9 branches of return-only function arms left out that Verilator cannot count. Their cover properties, each qualified by the job that reads its table, show 82 of the 82 arms reached, and every labelled cover of the checkers and cover modules is in the data | `make coverage` (in `.ci/run` on a clean clone) |

Known issues, missed targets and features not yet built are listed in `doc/known_issues.rst`.
