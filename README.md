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
| SOQPSK-MIL, 2-state PAM detector with per-survivor phase | built, bit-exact against the model at the top level |
| SOQPSK-TG, same detector with truncated TG pulses | built, bit-exact against the model at the top level |
| PCM/FM, 4-state detector behind the SRC filter | specified bit for bit and modelled, detector arithmetic not yet in the RTL |
| ARTM CPM, 32-state detector with p' = 8 | specified bit for bit and modelled, detector arithmetic not yet in the RTL; MF bank, ACS and survivor memory already sized for it |
| Carrier, frequency and timing recovery | FLL, NCO, cubic Farrow interpolator, decision-directed phase and early-late timing loops, frequency aid in phase acquisition |
| Acquisition sequencer | lock detector with hysteresis, Eb/N0 estimate, reacquisition |
| Output | 128-entry FIFO per channel with drop count and a discontinuity flag on the first bit after a gap |
| Control | shadow registers applied in configuration epochs, W1C status with interrupt, OFF/HOLD/RUN per channel |

The specification is in `doc/`: `interface.rst` (ports and registers), `numerics.rst` (what every unit computes,
bit for bit), `architecture.rst`, `verification.rst`, `design_review.rst` and `known_issues.rst`. Software sees
the registers through `include/cw_demod_regs.h`.

## Building and testing

The test command, which CI runs on a clean clone, is

```
bash .ci/run
```

It installs what it needs (Debian packages and a Python venv in `build/venv`) and runs `make lint`,
`make elab`, `make test`, `make formal` and `make mutants-ci`, about 30 minutes in all on 8 cores. Verilator 5,
slang, Verible, Yosys with `read_slang` and SymbiYosys must be on PATH.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation and ASAP7 views |
| `make elab` | Yosys reads the design and fails on latches, loops, undriven or multiply driven nets |
| `make test` | unit, top-level and model tests, fixed seeds, assertions on |
| `make formal` | SymbiYosys proofs in `dv/formal` |
| `make ber` | BER of the bit-exact models against the float detectors (outside CI) |
| `make acquisition` | lock times of the bit-exact model over 200 random starts per mode (outside CI) |
| `make mutants` | the mutant table in `dv/mutants/mutants.tsv` against its tests |
| `make synth`, `make pnr UNIT=cw_xxx` | ASAP7 synthesis of the whole design, layout of one unit (outside CI) |

## Measured results

Every figure names the make target that measured it. Targets are the customer's, and a missed one is also in
`doc/known_issues.rst`.

| figure | target | measured | by |
|---|---|---|---|
| RTL against the bit-exact model, SOQPSK-MIL, loops closed, random input gaps and output stalls | bit-identical over 4,000 symbols | 3,968 of 3,968 bits identical, with reliability and both flags | `make test` (`test_cw_demod[bit_identical_4000_symbols]`) |
| The same for SOQPSK-TG | bit-identical over 4,000 symbols | 3,977 bits identical, with reliability and both flags | `make test` (`test_cw_demod[tg_bit_identical_4000_symbols]`) |
| Lock at 12 dB, random phase and timing, 2 % carrier offset, 100 ppm | within 3,000 symbols | SOQPSK-MIL 1,033 and 679 symbols on two of the test's three seeds, no lock within 3,200 on the third (expected failure), SOQPSK-TG passes on its three seeds | `make test` (`test_cw_demod[lock_from_random_start]`, `[tg_lock_from_random_start]`) |
| The same over 200 random starts per mode in the model, at 4 and 8 samples per symbol | within 3,000 symbols | true locks with the recommended settings: SOQPSK-MIL 187 of 200, SOQPSK-TG 162 of 200 | `make acquisition` |
| Fixed point against floating point at BER 1e-4, SOQPSK-MIL | within 0.25 dB | +0.05 dB (9.03 and 9.08 dB, about 1.0e6 bits a point) | `make ber` |
| Fixed point against floating point at BER 1e-4, SOQPSK-TG | within 0.25 dB | +0.03 dB (9.36 and 9.39 dB) | `make ber` |
| Fixed point against floating point at BER 1e-4, PCM/FM h = 0.7 and ARTM CPM (detector models, no RTL yet) | within 0.25 dB | -0.003 dB and -0.001 dB (4.0e6 and 3.0e6 bits a point) | `make ber` (its detector-level PCM/FM and ARTM runs) |
| Mutants | every row killed, at most two waived | 30 of 30 killed | `make mutants` |
| Formal proofs | complete | 4 of 4 proved by k-induction | `make formal` |
| Full design, ASAP7 slow corner, 480 MHz | no negative slack | 573,751 cells, 72,912 flops, 83,159 um2 with 8 RAM macros, worst slack +180 ps before placement | `make synth`, then OpenSTA on its netlist |
| Power of a disabled and an SOQPSK channel against an ARTM channel | under 3 % and 40 % | not measured | |
| Line and branch coverage | 90 % | not measured | |

Known issues, missed targets and features not yet built are listed in `doc/known_issues.rst`.
