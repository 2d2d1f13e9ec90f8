Verification
============

The block is checked against one transaction-level reference model, written in Python from :doc:`numerics`
and :doc:`interface` without reading the RTL. The model has three parts: floating-point transmitters and a
channel (carrier phase and offset, timing offset, symbol-rate error, AWGN, down-converter and 12-bit ADC), a
floating-point detector per waveform from the reference documents, and a bit-exact fixed-point model of a whole
channel with the loops closed. The testbench is cocotb on Verilator with its own small AXI4-Stream and APB
drivers, and every run has the bound assertion checkers switched on. The one exception is
``SlipNeverOverlaps`` of ``cw_interp_checker``, which ``slips_eight_samples_per_symbol`` of ``test_interp.py``
turns off with ``+cw_slip_overlap`` because it overlaps slips on purpose.

Where the model and the RTL disagree, :doc:`numerics` decides which one is fixed.

Every bench is built and run through ``dv/tb/cw_runner.py``. It builds with ``--assert`` and random initial
values, passes the seed to Verilator's random reset, and fails a test that reports a failure or did not run.
Builds go to ``CW_BUILD_ROOT`` with ``CW_BUILD_JOBS`` compile jobs, which ``make test`` sets from ``BUILD``
and ``JOBS``. A build is named by its inputs (top module, file lists, sources, parameters and build options),
and every test with the same inputs shares it in ``build/benches/<top>_<hash>``. The first caller compiles
it under a file lock, and the others then find Verilator's output and the objects up to date. So the sixteen
``test_loops`` runs share one build, the four ``test_output`` runs another, and every top-level test the
model of ``cw_demod``. A test keeps its own folder for its results and coverage data. Each compile goes
through ccache when it is installed (``build/ccache``).

CI runs ``make lint``, ``make elab``, ``make coverage``, ``make formal`` and ``make mutants-ci`` (``.ci/run``).
``make coverage`` runs exactly the tests of ``make test``, with the same seeds and expected failures, on
instrumented builds, so a test that fails there fails CI, and ``make test`` is not run a second time.

``make test`` first runs pytest with ``--collect-only`` and ``CW_PREBUILD=1``, which calls the ``prebuild``
function of every collected test module that has one. Today that is ``dv/tb/top/test_top.py``, so the
top-level model is compiled once with ``PREBUILD_JOBS`` jobs (one per core by default) before any shard
starts. The tests then run in ``SHARDS`` pytest processes (one per core, at most 6). Each process is given
``CW_TEST_SHARD=i/n`` and a shared folder, and ``dv/conftest.py`` hands out the tests left after ``-k`` and
``-m`` as they are asked for. Every shard takes the next test that no other shard has taken, longest first by
the times in ``dv/test_times.tsv``, and a test missing from that file counts as 2 minutes (a test outside
``dv/tb`` as 5 s). The tests of a file with a module fixture (the interpolator, the MF bank, the frequency
discriminator and some model tests) are taken together, so the fixture is set up once. A test is taken by
creating its claim file exclusively, so exactly one shard runs it.

The run fails when the prebuild fails, when a shard fails or collects nothing, when the shards did not collect
the same tests, and when a collected test was taken by no shard. Every run writes the time of each test to
``<build root>/test_times.tsv``. After a change of the tests, the file of a ``make coverage`` run can be
copied to ``dv/test_times.tsv``. A stale file costs time and nothing else.

Each checker is armed by ``rtl/sva/cw_checker_arm.sv`` at the first rising clock edge after time zero at
which its ``rst_n`` is low, so a reset of one clock edge is enough. Checks of the outputs during reset
start at the next edge. Every later reset disarms the other checks at once. They are armed again after the first
rising edge of the checker's clock inside the reset, or, when the reset ends with no edge inside it, only for
the second edge after it. Checks that take their enable from the arming alone (``AccessEndsInReset``, the
clock checks of ``cw_sram_1p``) therefore run through a reset from its second edge on, and the others, which
also need ``rst_n`` high, resume at its release. The reset of a channel core can start and end while the core clock is stopped, and
because ``disable iff`` is evaluated only at clock edges, a check at the first edge after such a reset would
compare with values from before it (``$past``, ``$stable`` or the antecedent of ``|=>``). A reset with a clock
edge inside it leaves the reset values there, so the checks of that first edge stay on. A reset that is low from time zero has no falling edge in simulation, so a flop on a
gated clock clears only when its gate is open during reset. The output buffer opens its control clock while
``rst_n`` is low, and the register bank opens its gates one edge into a block reset, which the reset
synchronizer holds for at least two edges.

Make targets
------------

.. list-table::
   :header-rows: 1
   :widths: 18 64 18

   * - target
     - what it runs
     - in CI
   * - ``make lint``
     - Verilator ``-Wall`` and slang on the simulation and synthesis builds
     - yes
   * - ``make elab``
     - Yosys reads the design and fails on latches, loops, undriven and multiply driven nets
     - yes
   * - ``make test``
     - every unit, top-level and model test, fixed seeds, assertions on, in ``SHARDS`` pytest processes
     - as part of ``make coverage``
   * - ``make formal``
     - SymbiYosys proofs in ``dv/formal``
     - yes
   * - ``make mutants``
     - the mutant table against the test named in each row
     - rows of the units listed in ``dv/mutants/units_ci.txt``
   * - ``make ber``
     - BER in the model, fixed point against floating point, for every mode on the whole channel model in
       tracking (ARTM at 8 and 4 samples per symbol), for PCM/FM and ARTM also on the detector models, and the
       SOQPSK and PCM/FM channels also from acquisition
     - no
   * - ``make acquisition``
     - lock times of the bit-exact model over random starts, 200 per SOQPSK mode, 200 per rate for PCM/FM
       and 50 each at PCM/FM indexes 0.55 and 0.9
     - no
   * - ``make lock-artm``
     - ARTM lock time and BER after lock over random starts of the bit-exact channel, and the lock metric on
       the right and on false trellises
     - no
   * - ``make synth``, ``make pnr``
     - full-design synthesis timed at the slow corner, layout of one unit
     - no
   * - ``make pnr-report``
     - one row of routing, DRC, timing at both corners, cells and area per laid-out unit
     - no
   * - ``make gls``
     - the one-channel synthesized netlist from X in Icarus (reset, bring-up, a short frame) and bit for bit in
       Verilator
     - no
   * - ``make power``
     - dynamic power of each channel on the synthesized netlist, with the activity of a traced top-level run
     - no
   * - ``make coverage``
     - ``make test`` on builds with Verilator line and branch coverage, merged per RTL file, failing below 90 %
     - yes

CI time
-------

Most of the CI time goes to the top-level tests in ``make coverage`` and to the rows of ``make mutants-ci``.
On a machine with 4 cores or more ``.ci/run`` runs ``make lint``, ``make elab`` and ``make formal`` beside
``make coverage``, because they need one core and nothing from the tests. With fewer cores they run first,
because a proof that shares its core with the shards can reach the 30-minute limit of ``make formal`` (``FORMAL_TIMEOUT``).
``make mutants-ci`` runs last. The figures below were measured
on the development machine, which had 8 cores shared with other jobs at a load average of 5 to 23, so a wall
time there is up to three times that of an idle machine. Each before and after pair ran at the same time
or back to back, from an empty build folder and an empty ccache.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - run
     - before
     - after
   * - instrumented build of ``cw_demod`` alone
     - 9.1 minutes with 2 jobs, every file at ``-O1``
     - 3.3 minutes with 4 jobs, start-up code at ``-O0``
   * - repeated build of a unit bench with the same inputs (``test_loops.py``, ``test_output.py``)
     - about 4 s each with ccache, 8 of them
     - none
   * - ``make coverage`` of 14 tests (``test_loops.py``, ``test_output.py`` and four short top-level tests),
       ``SHARDS=2 JOBS=2``, and ``PREBUILD_JOBS=4`` after
     - 13.3 minutes, 12.5 minutes of CPU
     - 7.0 minutes, 6.8 minutes of CPU
   * - mutant rows of ``cw_ctrl``, ``cw_out_buffer`` and ``cw_bit_out`` (7 rows, 5 of them top-level),
       ``scripts/run_mutants.sh -j 1``
     - 27.5 minutes, 7.4 minutes of CPU
     - 22.4 minutes, 7.2 minutes of CPU, all 7 killed

In the 14-test run the top-level tests came first on both shards, so before the change the second shard
waited for the whole top-level build. In the whole suite the shards reached the top level after their unit
tests, so less was lost there.

The whole of ``make coverage`` was run once after the changes, with ``SHARDS=3 JOBS=2 PREBUILD_JOBS=4``. It
took 64.7 minutes and 50.2 minutes of CPU: 4.9 minutes of prebuild, then three shards that ended within 4 s of
each other after 59.8 minutes. 268 tests passed and the 4 expected failures failed, over 85 coverage runs with
3,304 of 3,307 lines and 1,128 of 1,130 branches covered. The tests add up to 178.9 minutes there, and those
times are now ``dv/test_times.tsv``. ``artm_lock_from_random_start`` is the longest at 24.7 minutes, which
took about 8 minutes in CI before, so times on an idle machine are about 0.3 of these.

Scaled by 0.3 and split longest first, the tests give about 9 minutes of shards on 6 cores and 27 minutes on
2, so we expect ``make coverage`` to take about 12 minutes on 8 cores and 30 minutes on 2, prebuild and
report included. ``make mutants-ci`` now runs one row per core, so on 8 cores it should take about a
quarter of its former 15 minutes plus its longest row, and on 2 cores about as long as before. That puts
``.ci/run`` near 20 minutes on 8 cores and 50 to 55 minutes on 2. These were estimates.

``bash .ci/run`` on a clean clone of a candidate before commit 649d73a, with 8 cores and a full-design synthesis
beside it, took 955 s (about 16 minutes): ``make coverage`` 637 s for 318 tests over 6 shards, then lint, elab
and formal beside it, and ``make mutants-ci`` for the rest. One top-level test failed in that run
(``[depth_then_mode_change]``, whose second APPLY came too late for its aimed symbol) and was fixed in the test
by that commit. A second clean-clone run after that fix passed every target in 905 s (``make coverage`` 575 s,
316 tests passed and 2 expected failures, ``make mutants-ci`` 52 rows killed and 2 waived).

The same release (commit 71c5d09) was then run on a clean clone restricted to two cores with
``taskset -c 0,1 bash .ci/run``, while a full-design synthesis, layouts and model runs kept the other six
cores and most of the memory busy. Every target passed in 57.5 minutes. With fewer than 4 cores lint, elab and
formal run first (7.9 minutes with the set-up), then ``make coverage`` took 34.4 minutes on two shards (4.0
minutes of prebuild) and ``make mutants-ci`` 15.2 minutes.

The next release candidate (commit 1cd3137, 323 tests) took 29.3 minutes on a clean clone with 8 cores and
nothing else running: ``make coverage`` 21.6 minutes, 321 tests passed and 2 expected failures, and ``make
mutants-ci`` about 4 minutes with 52 rows killed and 2 waived. The tests had grown slower, because a new
assertion of ``cw_acs_checker`` (``ArtmMetricShape``) compared all 992 pairs of ARTM states at every change of
the written bank in every channel, whatever its mode. With that loop run only at the ARTM pass end that the
assertion samples, ``test_cw_demod[bit_identical_4000_symbols]`` took 58 s against 103 s before, on the same
idle machine. Commit aed7b25, with that change, was run on a clean clone restricted to two cores with ``taskset -c 0,1 bash
.ci/run``, while a full-design synthesis, five layouts and the simulations and proofs of other work kept the
other six cores at a load average of 15 to 19. Every target passed in 77.2 minutes: 13.9 minutes of set-up,
lint, elab and formal, then ``make coverage`` 44.5 minutes (two shards of 41.6 minutes, 321 tests passed and 2
expected failures), and ``make mutants-ci`` 18.7 minutes, of which 7.6 went to the 18 baseline runs of the
named tests. The same run of commit 71c5d09 took 57.5 minutes under a lighter load. How much of the
difference comes from the load was not measured, because no idle 2-core run was made. The survivor hand-out proof (``cw_survivor.sby``) and the three ARTM tasks of ``cw_acs_spread.sby`` were
added after that run. In a ``make formal`` on six shared cores, which took 28 minutes in all, the survivor file
took 9.1 minutes and the spread file with its new tasks 11.1, and the new tasks take about 40 minutes of CPU. On two cores that is about 20 more
minutes, so a 2-core run of commit bcf27d2 was estimated near 95 minutes under the same load. It was not run.

``.ci/run`` on a clean clone of commit bcf27d2, the release candidate with those proofs and 327 tests, with 8
cores while six layouts and a full-design synthesis kept the machine at a load average of 18 to 20, passed
every target in 35.2 minutes: ``make coverage`` 25.5 minutes (6 shards, 325 tests passed and 2 expected
failures, lines 97.8 % and branches 99.5 %) with lint, elab and formal beside it (10 of 10 proof files), and
``make mutants-ci`` 8.8 minutes (52 rows killed, 2 waived). The 8-core time on an idle machine was not
measured for this commit.

Commit 8b1c08f, with the survivor and spread proofs and before the new ARTM tests, was measured item by item
rather than in a whole ``.ci/run``, because the development machine was busy with layouts, syntheses and the
simulations of other work at a load average of 14 to 16 on 8 cores. A wall time there says little, so every
figure below is CPU time (user plus system from ``/usr/bin/time``) of a run pinned with ``taskset`` to one or
two cores that it shared with other runs. Builds ran with one compile job (``CW_BUILD_JOBS=1``) and without
ccache, which that machine does not have and ``.ci/run`` installs. Two runs of the same test at different times
took 53 and 77 s of CPU, so a single figure is good to about a third. Every before and after pair of a change
therefore ran at the same time on the same cores.

.. list-table:: CPU time of single items, commit 8b1c08f
   :header-rows: 1
   :widths: 52 48

   * - item and command
     - CPU
   * - top-level model, plain build: ``test_top.build()`` in Python, ``CW_COVERAGE=0``
     - 170 s at Verilator's ``-Os``, 181 s at ``-O2``
   * - top-level model, coverage build: the same with ``CW_COVERAGE=1`` (``-O1``)
     - 266 s
   * - ``test_cw_demod[bit_identical_4000_symbols]`` on the coverage build, ``python -m pytest``
       with ``CW_COVERAGE=1``
     - 58.3 s (49.0 s after the port read below)
   * - ``test_cw_demod[artm_bit_identical_8_sps]``, the same way
     - 100.5 s (85.7 s after)
   * - ``test_cw_demod[tg_lock_from_random_start]``, the same way, after the port read
     - 57.6 s
   * - ``cw_survivor.sby``, 45 tasks on yices: ``make formal FORMAL_SBY=dv/formal/cw_survivor.sby`` on one
       core, stopped by ``FORMAL_TIMEOUT`` after 37 tasks, the other 8 run with ``sby -j 1 ... <tasks>``
     - 694 s for the 37 tasks and 494 s for the other 8
   * - ``cw_survivor.sby``, the same 45 tasks on bitwuzla, ``sby -j 1``
     - 387 s, all 45 passed
   * - the same after the change, ``make formal FORMAL_SBY=dv/formal/cw_survivor.sby`` on two shared cores
     - 356 s in 8.1 minutes, all 45 passed
   * - ``cw_acs_spread.sby`` tasks one by one, ``sby -j 1 -f dv/formal/cw_acs_spread.sby <task>``
     - soqpsk 229 s, artm 185 s, artm_select 13 s, artm_pair 225 s, pcmfm 37 s
   * - ``make lint`` and ``make elab``, each command of the two recipes run on its own
     - 35 s for all six
   * - mutant row m033 (``test_acs``) with its baseline run, ``scripts/run_mutants.sh -j 1 m033``
     - 96.8 s (92.8 s after the stop at the first failure below)

The Python model behind a top-level test is a small share of it. The expected values of the 4,000-symbol
SOQPSK run took 0.8 s and those of the ARTM runs 6.4 s (4 samples per symbol) and 6.8 s (8), each computed
once per test. So no model results are cached. The profile of ``bit_identical_4000_symbols`` (cocotb's
``COCOTB_ENABLE_PROFILING``) showed most of the bench's Python time in reading the eight output ports at each
cycle, where cocotb built one ``Logic`` object per bit to find out that the value held no X or Z.

.. list-table:: Changes, each measured before and after in a paired run
   :header-rows: 1
   :widths: 36 34 30

   * - change
     - before and after
     - projected saving in ``.ci/run``
   * - ``dv/tb/top/bench.py`` reads a port value of only 0s and 1s from its string and leaves any other
       value to the old check, so the same values are accepted and the same X and Z are refused
     - 58.3 to 49.0 s and 100.5 to 85.7 s for the two tests above, 15 to 16 %. The read itself went
       from 102 to 15 µs a cycle in a loop of the two functions alone.
     - about 12 minutes of CPU: 15 % of the top-level tests, which are 81 % of the test time of ``make
       coverage`` (50.2 minutes of CPU in the last whole run that was timed), of the new ARTM tests and of
       the top-level mutant rows
   * - ``cw_survivor.sby`` runs on bitwuzla instead of yices, same tasks, properties and depth
     - 1,188 s to 387 s
     - about 13 minutes of CPU
   * - plain builds (``make test``, ``make mutants``) compile at ``-O2`` (``cw_runner.py``), coverage builds
       stay at ``-O1``
     - ``bit_identical_4000_symbols`` 44.3 to 40.1 s, the build 170 to 181 s
     - about 2 minutes of CPU in ``make mutants-ci``
   * - a mutant row's bench stops at the first failing cocotb test (``COCOTB_MAX_FAILURES=1``), which
       already kills the row. The baseline runs keep every test.
     - m033: 96.8 to 92.8 s, two of the four tests of ``test_acs`` left out
     - not projected, because the benches with the most tests did not run at this commit (below)

The checks are unchanged. Every test runs as before with the same seeds, the 4,000-symbol runs stay at 4,000
symbols, every proof keeps its task, property, engine mode and depth, and every mutant row runs. ``-O2`` and the
solver change the speed only, and bitwuzla passed all 45 survivor tasks. Other solvers were slower on the slowest
tasks. Boolector took 166 s on the survivor task ``window`` against 14 s on bitwuzla, and yices had not finished
the spread tasks ``artm`` and ``artm_pair`` after 190 s and 422 s of CPU, against 185 s and 225 s on bitwuzla, so
the spread file stays on bitwuzla.

The last 2-core run (commit aed7b25) took 77.2 minutes. The proofs of commit 8b1c08f add about 27 minutes of
CPU (the survivor file on yices and the three ARTM tasks of the spread file, as measured above), and the ARTM
top-level tests that followed them about 25 minutes, which would put a 2-core run near 103 minutes under the
same load. The changes take about 27 minutes of CPU off, so we expected a 2-core ``.ci/run`` of that state
near 90 minutes under that load. This is an estimate from single items. No 2-core ``.ci/run`` was made for it, and the
figures of a loaded machine spread by a third, so the estimate is good to about 10 minutes either way. The
ARTM acquisition came after it with its own RTL, top-level and model tests and mutant rows.

Two clean-clone runs of this release were timed. Commit d26ee24 (an earlier RTL of this release) on all 8
cores, while the layouts, the sign-off synthesis and the model BER runs kept the machine at a load average of
about 17, passed every target in 91.1 minutes: ``make coverage`` about 70 minutes on 6 shards (373 tests passed
and 2 expected failures), with lint, elab and formal beside it, then ``make mutants-ci`` (59 killed, 2 waived).
Commit 0e5d14a (the same RTL with the new checks and tests) restricted to two cores with ``taskset -c 0,1 bash
.ci/run``, while every other process was held on the other six cores at a load average of 9 to 18, passed
every target in 89.8 minutes: 20 minutes of set-up, lint, elab and formal (11 of 11 proof files), ``make
coverage`` 48 minutes (3 of prebuild and two shards of 45.2 minutes, 376 tests passed and 2 expected
failures), and ``make mutants-ci`` 22 minutes (59 killed, 2 waived). The customer's bound of well under 90
minutes on two cores is missed. An idle 2-core machine was not available, so how much of the 89.8 minutes
came from the load (memory bandwidth and caches shared with the other six cores) was not measured.

Two items need no change. ccache could not be measured here, but mutant m028 (``cw_ctrl.sv``) changes one of the
49 files that Verilator writes for the top level, and a copy of the repository at another path gives the same 49
files. So in CI a mutant row of the top level recompiles one file and links, and a build shared between rows
would gain little more. The shard split needs no change, because the longest test
(``artm_lock_from_random_start``) was 14 % of the test time and both shards of the 2-core run of commit aed7b25
took 41.6 minutes.

Verilator's ``--public-flat-rw``, which the cocotb runner always passes, keeps every signal of the model visible
and keeps Verilator from optimizing it away. A coverage build with only the signals of ``cw_demod`` itself public
(a configuration file with ``public_flat_rw -module "cw_demod" -var "*"``) ran ``bit_identical_4000_symbols`` in
28.6 s of CPU against 49.0 s, and the test passed. It is not taken, for three reasons. The top-level tests read
internal signals of the meter, the survivor memory, the interpolator, the clock gates and the branch-metric
flops, which would each have to be listed. The random initial values then go to other variables, so the random
start of every test changes. And that run wrote 2,718 coverage points against 2,751, so the coverage figure would
change too. It is the largest saving left.

At commit 8b1c08f ``make lint`` (an unused part of ``chan_cfg`` in ``cw_restart_key``) and ``make elab`` (12
undriven nets, ``chan_ctrl_status`` and ``bm_loops_input`` among them) fail, the benches of
``test_detector.py``, ``test_branch_metric.py`` and ``test_loops.py`` do not build (their theta record lacks
the new ``psp_`` fields), and ``test_front.py`` fails. So ``test_detector`` (7 mutant rows) and
``test_front`` (6 rows) could not be timed, and the stop at the first failure was measured on ``test_acs``
only.

``.ci/run`` on a clean clone of commit 2e6bda0, the RTL of the current release with its tests, with 8 cores beside
one layout running with 8 threads, passed every target in 47 minutes: ``make coverage`` took 34 minutes, 32 of them
in its six shards (393 tests passed and 2 expected failures), with lint, elab and formal beside them (11 of 11 proof
files), and ``make mutants-ci`` ran all 61 rows (59 killed, 2 waived).

Commit d111cff, with the rewritten checkers of the epoch mends and six more top-level tests, was run on a clean
clone restricted to two cores (``env -i`` with an empty HOME, ``taskset -c 0,1 bash .ci/run``) while a layout
ran with 6 threads on the other six cores. It passed every target in 96.8 minutes: lint, elab and formal first
(11 of 11 proof files), then ``make coverage`` with 4 minutes of prebuild and two shards of 48.2 minutes (399
tests passed and 2 expected failures), then ``make mutants-ci`` (59 killed, 2 waived). It is 7 minutes longer
than the run of commit 0e5d14a, so the customer's bound of well under 90 minutes on two cores is still missed,
and the 120-minute limit of a CI run keeps 23 minutes. Commit a09f966, which moves one rule of the checkers into
a package, passed every target on a clean clone with all 8 cores and no other load in 30.8 minutes, with the
same test counts, coverage, proofs and mutant results.

Test plan
---------

Unit testbenches exist only for the hardest units: the interpolator, the MF bank, and the detector (branch
metrics, ACS and survivor memory together). The sample-rate front end, the output path and the loops have
small testbenches of their own because the meter, the drop accounting and the loop arithmetic are easiest to
reach there. So does the frequency discriminator, whose history runs across epochs that stop it. Everything
else is tested at the top level.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - test
     - what it checks
     - target measured
   * - ``dv/tb/wrappers/test_wrappers.py``
     - RAM wrapper against a Python dictionary for both macro sizes, accesses made while the reset is low
       complete, reset synchronizer release
     - 
   * - ``dv/tb/coef_ram/test_coef_ram.py``
     - control unit and one coefficient RAM. ``rst_n`` falls at five points of the cycle in which an APB write
       is at the RAM, and once in the cycle before it. The chip enable, write enable, address and write data
       of the RAM hold until the next rising edge, the write is done as issued (or, in the cycle before, not
       issued), and a read-back of all 256 words finds no other word changed
     - 
   * - ``dv/tb/front/test_front.py``
     - ingress, AGC and NCO chained against an independent implementation: DC removal, gain updates and clamps (crossed limits among them, where the maximum wins), subsampling, FLL pull-in, discriminator steps beside the FLL and in saturation, phase steps, meter spacing, in-flight bound, holds for late events and for room, the loop delay of each mode and its changes at epochs, random slips that the meter keeps or clears (ARTM epochs back to back, and epochs of other modes shorter than the ARTM loop delay between ARTM epochs), index wrap
     - 
   * - ``dv/tb/interp/test_interp.py``
     - every interpolant, phase and tag at 4 samples per symbol +100 ppm (two underflows in one sample), 8 samples per symbol -100 ppm (a symbol longer than 8 samples), 5.3 samples per symbol, counter events, epochs, ARTM parity flips against plain flushes and an epoch that changes the parity offset, reset, and interpolant slips of 1 to 3 with and without a flip at 4 and 8 samples per symbol, some events only a few samples apart (``slips_*``). At 8 samples per symbol some slips arrive while drops of the one before are left, which the channel never does, so that case runs without ``SlipNeverOverlaps`` (with it, the case stops at that assertion). At 4 samples per symbol no slip lands on drops left, and the case passes with the assertion on. The bench also places slips on a basepoint with two interpolants or on the one before it, which then drop both, only the first, or both and the next, against the counter and Farrow of ``cwmodel`` (``slip_drops_both_of_pair``)
     - two underflows in one sample, none in a symbol
   * - ``dv/tb/mf_bank/test_mf_bank.py``
     - every mode's pulse set, tap counts 0, 1 and 32, ARTM parity sets, cache reload at every epoch, APB against a cache load, a load frozen by a stopped clock, back-pressure, full-rate budget, and coefficient words rewritten after an epoch start (while its first symbol waits behind a stalled sink) and after the core leaves reset, which reach only the next epoch (``writes_after_epoch_start``)
     - APB wait bound (66 cycles at the RAM), cycles per record
   * - ``dv/tb/branch_metric/test_branch_metric.py``
     - branch-metric unit alone with the testbench as ACS: every branch metric and loop input against ``fixed_artm`` and ``fixed_pcmfm`` over noisy and random records, both ARTM parities, a flush inside a trellis, an energy gain change without a flush, PCM/FM h = 0.7 and random tables, delay lines kept across an SOQPSK epoch, SOQPSK on random quarter turns, and PCM/FM tables at the ends of their 16-bit fields on full-scale records (``pcmfm_entry_saturation``), where the model clamps 533 entry components at the top of 18 bits and 517 at the bottom. Copies of the RTL with the top clamp one lower or the bottom clamp left out fail it at its first symbol. ``artm_fine_phase_records`` runs ARTM with the acquisition on: a random gear sent with every carrier phase, random feedback phases in every state, records and passes back to back, flushes, and epochs in other modes and in ARTM with the acquisition off that drop their gears. It checks every branch metric, every fine-phase step of every lane and every loop input with its step. A copy of the lane that adds the two products of the imaginary part instead of subtracting them fails it at its fourth symbol
     - cycles per ARTM and PCM/FM record
   * - ``dv/tb/detector/test_detector.py``
     - branch metrics, ACS and traceback against an independent Viterbi (four SOQPSK states with the class floor), noise-free SOQPSK-MIL with the first-bit tie of a fresh trellis, depth epochs and flushes, reliabilities, loop inputs, back-pressure, 16-bit count wrap, survivor layouts for 2, 4 and 32 states, and in the survivor bench 14 flushes held back until the cycle in which the last step of a block traceback fires (``survivor_flush_on_last_step``). ``artm_fine_phase`` runs ARTM epochs with the acquisition on and a random gear with every carrier phase among other epochs, every loop input with its fine-phase step and every traced symbol against ``fixed_artm``, and then 200 such records back to back
     - cycles per symbol
   * - ``dv/tb/detector/test_acs.py``
     - ACS, survivor memory, bit output and output FIFO in PCM/FM and ARTM against the bit-exact models, with the testbench as branch-metric unit: every lookup, decision, margin, best state, predecessor and previous decision, traced symbol and output bit, flushes, depth and index epochs, an ARTM parity flip, back-pressure. ``artm_fine_phase`` drives the fine-phase step of every lookup from the model with a random gear and passes back to back, and checks every rotation angle, the feedback phase of every best path and the step of every best state. A copy of the ACS that leaves the step out of the new phase fails it at its second symbol
     - cycles per pass (11 for PCM/FM, 39 for ARTM against 40), metric spread against the window, FIFO peak of an ARTM final traceback at line rate
   * - ``dv/tb/loops/test_loops.py``
     - every loop event, sequencer transition, counter pulse, locked flag, active parity offset and Eb/N0 report against an independent implementation, ARTM parity retries (one seed with ARTM only), resets in traffic, losses on the timing limit alone in TRACK and in LOCKED (counted, at least one in LOCKED per seed) and the timing integrator cleared with them. ``test_loops_slow_lock_filters`` runs an ARTM and then an SOQPSK-MIL epoch with ``lock_shift`` 15 (a shift of 16 for ARTM in LOCKED), each through a lock, 300 noisy symbols in LOCKED and a fade that ends in a loss of lock (after 356 and 115 symbols of fade). On a copy of the RTL whose lock filters shift by bit 3 to 0 of ``filter_shift`` only, it fails at symbol 70, where the copy loses the lock and the model holds it, while ``test_loops[31]`` and ``test_loops_parity_retry`` pass. ``test_loops_cell_judge`` judges each of the four ARTM cells on the last symbol of its ``cell_dwell``, with the lock metric one above the cell threshold (the cell passes, because the pass row comes before the dwell row) and at the threshold (the cell fails, and cell 3 reacquires)
     - 
   * - ``dv/tb/freq_disc/test_freq_disc.py``
     - every step of the frequency discriminator against ``cwmodel.freq_disc``, on random full-scale
       interpolants with runs of zeros and corner values, on quarter-turn symbols at the AGC level with offsets
       up to 1/8 cycle per symbol, and across short epochs in every mode with the enable on and off. The
       interpolants come at the spacings of the interpolator (two in one sample two cycles apart), the pending
       set changes while the last interpolants of the old epoch pass, and steps are read back from the table
       some symbols later. The ARTM timing estimate (``artm_estimate_*``) is checked the same way against
       ``cwmodel.artm_timing_estimate``: every set of four squared turns as it is written and when read back,
       in ARTM epochs with the acquisition enabled among epochs of every other kind, on full-scale random and
       CPM-like interpolants, across restarts and FLL flag changes, and with half-turn steps that saturate
     - 
   * - ``dv/tb/output/test_output.py``
     - bit order, drops, discontinuity, counter clear during drops, saturation, channel reset with a stalled sink, no clock edges while idle
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[bit_identical_4000_symbols]``
     - SOQPSK-MIL on one channel, 4,000 symbols, loops closed, random input gaps and output stalls, every bit, reliability and flag against the model, counters, status and EBN0 against the model, other channels idle
     - bit identity
   * - ``dv/tb/top/test_top.py::test_cw_demod[lock_from_random_start]``
     - Eb/N0 12 dB, random phase and timing, four starts after soft resets (+2 % with +100 ppm, -2 % with
       -100 ppm, +2 % with -100 ppm, -2 % with +100 ppm), bits against the model
     - lock within 3,000 symbols
   * - ``dv/tb/top/test_top.py::test_cw_demod[output_overflow]``
     - output stall past the FIFO depth, exact drop count, discontinuity on the first bit after each gap, counter clear during drops
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[block_reset_in_traffic]``
     - rst_n in mid-traffic, an APB access and an input transfer in the first cycles after it
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[channel_reset_and_off]``
     - soft reset and OFF in mid-traffic with the sink stalled, TREADY high from the first cycle after the
       write until the waiting beat is taken
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[coefficient_access_by_power_state]``
     - coefficient write and read-back in OFF, HOLD and RUN, bits identical to the model across a flushing epoch
     - PREADY wait bound
   * - ``dv/tb/top/test_top.py::test_cw_demod[input_pause_and_burst]``
     - a long input pause, then back-to-back samples, bits identical to the model
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[phase_step_in_tracking]``
     - a 30 degree carrier phase step in tracking, settling identical to the model
     - settling time
   * - ``dv/tb/top/test_top.py::test_cw_demod[apply_without_flush]``
     - a non-flushing APPLY of a new tracking gain in mid-traffic, bits identical to the model
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[tg_bit_identical_4000_symbols]``
     - SOQPSK-TG with the 12-tap windows in slots 3 to 5, otherwise as ``bit_identical_4000_symbols``
     - bit identity
   * - ``dv/tb/top/test_top.py::test_cw_demod[tg_lock_from_random_start]``
     - SOQPSK-TG at Eb/N0 12 dB, random phase and timing, four starts after soft resets (+2 % with +100 ppm,
       -2 % with -100 ppm, +2 % with -100 ppm, -2 % with +100 ppm), bits against the model
     - lock within 3,000 symbols
   * - ``dv/tb/top/test_top.py::test_cw_demod[two_underflows_at_20_msym]``
     - SOQPSK-TG at 20 Msym/s and 4 samples per symbol (one beat every 6 cycles) from a source 100 ppm slow,
       bits against the model, with the basepoints that give two interpolants and the counter steps above one
       sample counted in the model trace
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[symbol_without_strobe_at_50_ksym]``
     - SOQPSK-MIL at 8 samples per symbol and -100 ppm, bits against the model, with the symbol windows that
       hold no strobe counted in the model trace. The source keeps the 50 ksym/s rate (one beat every 1,200
       cycles) for 40 samples on either side of each such window and sends at 80 Msample/s elsewhere.
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[tg_phase_step_in_tracking]``
     - a 30 degree carrier phase step in SOQPSK-TG tracking, no lock loss, settling identical to the model
     - settling time
   * - ``dv/tb/top/test_top.py::test_cw_demod[disc_bit_identical_across_freq_acq]``
     - SOQPSK-MIL at Eb/N0 12 dB, +1.5 %, +100 ppm, timing half a symbol off, with the discriminator
       settings of ``fixed_settings.DISCRIMINATOR_ACQUISITION``, 950 symbols across the end of FREQ_ACQ,
       bits and status against the model
     - bit identity
   * - ``dv/tb/top/test_top.py::test_cw_demod[disc_tg_bit_identical_across_freq_acq]``
     - the same for SOQPSK-TG at -1.5 % and -100 ppm over 1,200 symbols, which reacquire at symbol 999 and end
       in FREQ_ACQ with steps on their way to ``F_fll``
     - bit identity
   * - ``dv/tb/top/test_top.py::test_cw_demod[disc_enable_by_apply]``
     - SOQPSK-MIL in FREQ_ACQ on the cross-product FLL, then three non-flushing APPLYs that switch the
       discriminator on, off and on again, bits and status against the model with the same epochs
     - bit identity
   * - ``dv/tb/top/test_top.py::test_cw_demod[tg_fast_clock_false_lock]``
     - start 172 of the SOQPSK-TG sweep of ``make acquisition`` (sweep seed 1, 4 samples per symbol, +1.04 %,
       -100 ppm), cut to 3,500 symbols, with the recommended settings. The model reaches LOCKED at symbol 1,729
       with the symbol clock up to 389 ppm fast and a third of the bits wrong, loses the lock on TIMING_LIMIT at
       1,757 and locks truly at 2,633. Without the timing clear and limit it never locked again. Every bit,
       LOCK_LOSS_COUNT, REACQ_COUNT and STATE against the model. The channel must end in a true lock, which
       begins by symbol 3,000 and gives a BER below 1 % against the sent data over at least 300 bits from 100
       symbols into it.
     - true lock within 3,000 symbols
   * - ``dv/tb/top/test_top.py::test_cw_demod[mil_fast_clock_false_lock]``
     - the same for start 157 of the SOQPSK-MIL sweep (8 samples per symbol, +0.54 %, +100 ppm). The model holds
       LOCKED from symbol 1,729 to 1,815 with the clock up to 200 ppm fast and a sixth of the bits wrong, and
       locks truly at 2,544. Without the timing clear and limit it held LOCKED to symbol 1,846 and locked again
       only at 3,575.
     - true lock within 3,000 symbols
   * - ``dv/tb/top/test_top.py::test_cw_demod[mil_timing_limit_beyond_range]``
     - SOQPSK-MIL at 20 dB with a symbol rate error ten times the range of the requirements, on two channels at
       once. Channel 1 takes +1,000 ppm with TIMING_LIMIT at 400 ppm of COUNTER_STEP, channel 2 takes -1,000 ppm
       with 50 ppm. Without the limit the model locks on both signals and keeps the lock. With it, channel 1
       loses the lock twice in LOCKED and channel 2 twice in TRACK (a negative ``I_timing``), each time with the
       lock metric at or above the lock-off threshold. Every bit, LOCK_LOSS_COUNT, REACQ_COUNT and STATE of
       both channels against the model.
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[four_channels_with_apb_traffic]``
     - four channels at once, each in its own mode (SOQPSK-MIL at 2 Msym/s, SOQPSK-TG at 20 Msym/s, ARTM at
       10 Msym/s with 8 samples per symbol, PCM/FM at 5 Msym/s with 4), each with its own input gaps and output
       stalls, while APB reads status, clears the counters and STATUS, writes and reads back the unused
       coefficient slots of every channel, and rewrites the slots in use of the SOQPSK-MIL channel before a
       re-APPLY whose cache load meets queued reads. Every channel's bits against its own model. The 2 Msym/s
       channel hands out about 300 bits and does not reach lock within the run.
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[apply_busy_after_input_stops]``
     - APPLY taken and APPLY waiting while the input is stopped for 20,000 cycles, completion when the input resumes, a soft reset that clears BUSY and starts the channel from the copied set (with a new PARITY_OFFSET seen in STATE.PARITY), FLUSHING of the waiting APPLY against the model's rule (set, because PARITY_OFFSET changes), bits identical to the model
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[table_registers]``
     - reset values of the ARTM gain, PCM/FM table, TIMING_LIMIT and FREQ_DISC registers in every channel, every field bit written and read back, no write reaching another channel, errors on the gaps around the tables
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[count_clear_beside_other_counts]``
     - one SOQPSK-MIL channel with the loops open and the AGC held at unity gain takes a single beat with
       I = -2048, so INPUT_SAT_COUNT and AGC_SAT_COUNT read 1 as in the model. A write of 0 to INPUT_SAT_COUNT
       leaves them at 0 and 1, with the clear and hold properties of every counter checked on its own counter.
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[count_clears_of_every_counter]``
     - one SOQPSK-MIL channel whose lock-on threshold is 0 and lock-off threshold the maximum, so that every
       PHASE_ACQ on the signal ends in TRACK and a loss of lock, and zeros after the signal run PHASE_ACQ out of
       dwell. Beats at -2048 before the AGC has settled and after it give INPUT_SAT_COUNT 5, AGC_SAT_COUNT 3,
       LOCK_LOSS_COUNT 13 and REACQ_COUNT 2 in the model. In HOLD the four counters are cleared one at a time
       (AGC_SAT_COUNT, INPUT_SAT_COUNT, LOCK_LOSS_COUNT, REACQ_COUNT, with writes of 0, 0, 0xFFFFFFFF and
       0x5A5A5A5A), and after each clear the others read their counts. With the generate-local clear of the
       counter checker put back in a copy, ``g_count[2].CountClear`` fires at the clear of INPUT_SAT_COUNT
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[irq_enable_and_summary]``
     - two SOQPSK-MIL channels locking with LOCK enabled in IRQ_ENABLE of channel 0 only. The edge at which
       ``irq`` rises is bounded by the STATUS reads around it, because no port shows the cycle of the lock
       event itself. Every write of IRQ_ENABLE, IRQ_SUMMARY_ENABLE and the W1C clear of LOCK moves ``irq`` at
       the rising edge at which the APB write completes, one edge after it takes effect, and IRQ_SUMMARY reads
       the enabled channels, so a masked channel keeps its IRQ_SUMMARY bit and a channel with LOCK set but not
       enabled never shows. A soft reset keeps STATUS, IRQ_ENABLE and ``irq``, and ``rst_n`` drops ``irq``
       before the next rising edge and restores every reset value. Bits of both channels against the model,
       which must lock.
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[apply_waits_through_hold]``
     - APPLY and then HOLD written back to back in traffic, 50 symbols after a start. Attempts are repeated from
       a soft reset until no symbol strobe in RUN comes after the APPLY. Then BUSY and PENDING stay high while
       the clock runs out and for 2,000 cycles after it stopped, EPOCH_DONE stays clear, and back in RUN the
       epoch completes with every bit identical to the model with the epoch at EPOCH_SYMBOL. A cache load no
       longer meets a waiting APPLY (the start load ends before symbol 0 reaches the sequencer, and a staging
       load runs only while BUSY is high), so a strobe in HOLD comes only from the last core edge, which
       ``apply_at_last_core_edge`` covers
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[apply_at_last_core_edge]``
     - SOQPSK-MIL from a source without gaps, no cache load. 24 attempts write APPLY and then HOLD 8 to 19
       cycles after a symbol strobe (the window twice), each with a non-flushing change of a tracking gain. In
       two of them the strobe comes at the last core edge, the completion edge of the HOLD write, with none in
       RUN after the APPLY. In HOLD with the core clock stopped APPLY reads PENDING 0 when a strobe in RUN took
       the snapshot and PENDING 1 otherwise. Back in RUN, EPOCH_SYMBOL is the symbol of that strobe or of the
       first strobe after RUN, counted from the start, and every bit is identical to the model with the 24
       epochs. On a copy of the RTL whose interpolator also sees the pending flag in HOLD, ``TakeOnlyInRun``
       fails in this test, and without the channel checker the test fails on EPOCH_SYMBOL (350, where the
       first strobe after RUN is symbol 351)
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[pcmfm_tables_apply_without_flush]``
     - PCM/FM at 4 samples per symbol. With the input stopped after 900 symbols, every PCM/FM table register
       is rewritten with the tables of h = 0.71 and APPLY reads BUSY 1, PENDING 1 and FLUSHING 0 for 6,000
       cycles. When the input resumes the epoch completes, every bit is identical to the model, and only the
       first bit carries the discontinuity flag
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[apply_refuses_long_window]``
     - an APPLY with the early-late window from interpolant 15 with 32 taps (ending at 47) refused with
       PSLVERR in RUN, APPLY reading 0 after it and every bit identical to the model of the old set. In OFF, a
       window ending at 34 (``CW_TAP_WINDOW_MAX``) taken and one ending at 35 refused for each of the four
       pulses
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[long_window_refused]``
     - SOQPSK-MIL at 8 samples per symbol with the recommended settings. In OFF, an APPLY with the early-late
       window from interpolant 15 with 21 taps (ending at 36, past ``CW_TAP_WINDOW_MAX``) is refused with
       PSLVERR, and the channel then runs 150 symbols with the old set. Then, with 19 taps (ending at 34, the
       limit), the APPLY in OFF is taken, and the channel takes every sample of a 15 dB signal with a carrier offset of
       0.4 % of the symbol rate and 50 ppm. Every bit of both runs against the model
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[coefficient_write_after_epoch_start]``
     - SOQPSK-MIL at 8 samples per symbol with the recommended settings. The first eight words of slot 0 are
       rewritten with every tap at 3/4 just after the write to RUN, before the input starts, and then three
       times after a non-flushing APPLY of PHASE_KP_TRK (one mantissa step), each time once PENDING reads 0,
       alternating between 3/4 and the image. Every bit against the model, in which each epoch, the start epoch
       among them, has the RAM image of its start
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[early_epoch_after_start]``
     - SOQPSK-TG at 4 samples per symbol with the recommended settings applied in OFF and the shadows then
       rewritten without an APPLY, five starts from OFF with the input waiting on ``s_axis``. APPLY is written
       50, 100 and 150 cycles after the write to RUN with the recommended PCM/FM settings in the shadows, and
       60 and 120 cycles after it with only TIMING_KP_ACQ changed (twice the gain). Every bit of each run against
       the model with the epoch at EPOCH_SYMBOL, so the records before it run with the SOQPSK-TG start set
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[early_artm_epoch_after_start]``
     - the same start with the recommended ARTM settings at 4 samples per symbol as the new set, APPLY written
       50 and 150 cycles after the write to RUN from a source without gaps (epoch at symbol 10), and right
       after the write to RUN from a source with a gap of 100 cycles between samples (epoch at symbol 6). Every
       bit against the model
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[early_epoch_slow_source]``
     - the same start with APPLY written right after the write to RUN, for only TIMING_KP_ACQ changed from a
       source without gaps and with gaps of 30 cycles, and for PCM/FM with gaps of 100 cycles. A slow source
       brings symbol 0 to the sequencer after fewer strobes, so these epochs start at symbols 10, 7 and 6, and
       the test fails when none starts before symbol 8. Every bit against the model
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[tg_coefficient_write_after_epoch_start]``
     - SOQPSK-TG at 8 samples per symbol with the recommended settings. The first eight words of slot 3 (its
       ``y0`` pulse) are rewritten with 3/4 of the taps that the RAM holds just after the write to RUN and then
       after each of three non-flushing APPLYs of PHASE_KP_TRK, once PENDING reads 0. Every bit against the
       model, in which each epoch has the RAM image of its start
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[window_at_limit_steady_source]``
     - SOQPSK-MIL with the recommended settings and the early-late window from interpolant 15 with 19 taps
       (ending at ``CW_TAP_WINDOW_MAX``), at 8 and then 4 samples per symbol, from a source that never pauses
       into a sink that never stalls, 300 symbols at 15 dB, 0.4 % of the symbol rate and 50 ppm each. Every
       sample is taken and every bit matches the model
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[live_change_into_window_at_limit]``
     - PCM/FM at 8 samples per symbol with its full windows (from interpolant 2 with 32 taps, ending at 34)
       and a live APPLY into SOQPSK-MIL at 8 samples per symbol with the early-late window ending at 34, so that
       the first events of the SOQPSK-MIL epoch come from PCM/FM records. Source and sink as above. Every
       sample is taken and every bit matches the model with the epoch at EPOCH_SYMBOL
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[artm_bit_identical_8_sps]``, ``[artm_bit_identical_4_sps]``
     - ARTM CPM at 10 Msym/s, 8 and 4 samples per symbol, 4,000 symbols, loops closed with a frozen FLL,
       random input gaps and output stalls, every bit, reliability and flag, counters, status, EBN0 and
       STATE.PARITY against the model, more than 2,500 symbols in tracking (the common tilt in steady state)
     - bit identity
   * - ``dv/tb/top/test_top.py::test_cw_demod[artm_lock_from_random_start]``
     - ARTM at Eb/N0 12 dB with the recommended acquisition, random phase and timing, carrier offsets of +2 %
       and -2 % of the symbol rate with +100 and -100 ppm, four starts, bits against the model, and no start
       locked on a false trellis (model BER after lock of 1 % or more). The hand-over is traced in the model:
       no bit error in the 100 symbols either side of TRACK entry, all of them in the trellis of the locking
       cell, which is how we check that the trellis takes no pi/8 turn there
     - lock within 3,000 symbols
   * - ``dv/tb/top/test_top.py::test_cw_demod[artm_late_starts_4_sps]``
     - ARTM at 4 samples per symbol and 12 dB with the recommended acquisition, one start 0.45 symbol late at
       +2 % and +100 ppm and one 0.25 symbol late at -2 % and -100 ppm. Each must lock on a cell that slipped,
       with a model BER after lock below 1 %, bits and ARTM_EST_RESULT against the model
     - lock within 3,000 symbols
   * - ``dv/tb/top/test_top.py::test_cw_demod[artm_wrong_estimate_later_cell]``
     - ARTM at 4 samples per symbol, 12 dB, +1 % and -100 ppm, with EST_LENGTH_LOG2 = 0, so the estimate
       decides on a single symbol. The test claims that in the model cells 0 to 2 fail and cell 3, the timing
       of cell 0 on the other parity, locks with no reacquisition, so cell 0 stood on the wrong index parity.
       Bits, counters, ARTM_EST_RESULT and the cells read in ARTM_EST_RESULT.CELL during the run against the
       model. With the recommended settings cell 0 clears its threshold on the wrong parity and the model does
       not lock by symbol 3,000, so the test is an expected failure (:doc:`known_issues`).
     - lock within 3,000 symbols
   * - ``dv/tb/top/test_top.py::test_cw_demod[artm_acq_epochs_live]``
     - ARTM at 4 samples per symbol, 12 dB and 0.5 %, with ``freq_dwell`` 300 and sums of 256 symbols. Six
       epochs at symbols placed from the model: depth 48 to 40 and a change to SOQPSK-MIL in FREQ_ACQ, back to
       ARTM, SOQPSK-MIL two symbols after the entry of cell 0 (whose flush lands in the SOQPSK-MIL epoch and
       whose slip is dropped there), back to ARTM, and depth 48 to 40 four symbols after the next entry of cell
       0, with its slip in flight and applied. Every bit, counters and ARTM_EST_RESULT against the model, and a true lock in the model after
       the last epoch
     - bit identity across epochs
   * - ``dv/tb/top/test_top.py::test_cw_demod[artm_acq_restarts_in_cell]``
     - ARTM at 4 samples per symbol, 12 dB and 0.5 %, with the settings of ``artm_acq_epochs_live``. Three
       restarting epochs at symbols placed from the model: ARTM_ACQ.ENABLE 1 to 0 three symbols after the entry
       of cell 0, back to 1, and COUNTER_STEP up by one three symbols after the next entry of cell 0. The first
       three records of the first and the last epoch carry the gear of the cell before (checked in the model's
       gear trace), so the trellis of an epoch without the acquisition gets a gear that it must not use, and a
       freshly flushed trellis of an epoch with it steps its fine phases. Every bit, counters and
       ARTM_EST_RESULT against the model, and a true lock in the model after the last epoch
     - bit identity across epochs
   * - ``dv/tb/top/test_top.py::test_cw_demod[artm_cell_flushes_real_time]``
     - ARTM at 10 Msym/s and 8 samples per symbol from the discarding source at 80 Msample/s, with 64-symbol
       dwells, a one-symbol estimate and a cell threshold never reached, so every cell fails and the channel
       goes through eight cell entries with their slips and two reacquisitions in 700 symbols. A depth change
       comes two symbols before the trellis of cell 1 starts. No sample discarded, every bit once against the
       model, and the survivor memory holding the ACS on a flush
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[artm_phase_step_in_tracking]``
     - ARTM at 8 samples per symbol and 20 dB, a 10 degree carrier phase step at symbol 600 in tracking, no
       lock loss and no bit error in the model, bits, counters, status and EBN0 against the model, the NCO
       taking up the step within 200 symbols in the model
     - settling time
   * - ``dv/tb/top/test_top.py::test_cw_demod[artm_parity_retry]``
     - ARTM with the former acquisition (``artm_acq_enable = 0``) started on the wrong PARITY_OFFSET behind a
       420-symbol fade (noise only), so PHASE_ACQ runs out of dwell and the retry flips the parity, then lock on
       the new parity, bits, flags, counters and STATE.PARITY against the model
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[artm_wrong_parity_start]``
     - ARTM with the former acquisition started on the wrong PARITY_OFFSET with no fade (finding T2 of
       :doc:`design_review`), so only the
       lock metric on the ACS distance keeps PHASE_ACQ from a false lock. One retry, then lock on the right
       parity with a model BER after lock below 1 %, bits, flags, counters and STATE.PARITY against the model
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[artm_flush_at_depth_48]``
     - three flushing APPLYs on a running ARTM channel (depth 48 to 40, 40 to 48, ARTM to SOQPSK-MIL) with the
       source and the sink at line rate, no drop, every bit against the model
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[artm_metric_spread_strong_input]``
     - ARTM with the AGC off at twice the nominal gain and the ADC near full scale, so the records come near
       16 bits, bound checkers quiet, bits against the model, the model's largest path-metric spread logged
     - spread below 2^21
   * - ``dv/tb/top/test_top.py::test_cw_demod[artm_throughput_line_rate]``
     - ARTM at 80 Msample/s (a sample due every 6 cycles, late samples queued) and 8 samples per symbol, no
       INPUT_STALL in 800 symbols after the start-up and 800 after a flushing APPLY, then back-to-back samples,
       bits against the model
     - cycles per ARTM symbol
   * - ``dv/tb/top/test_top.py::test_cw_demod[pcmfm_bit_identical_20_msym]``
     - PCM/FM at h = 0.7, 20 Msym/s with 4 samples per symbol and the short 24- and 20-tap windows, 4,000
       symbols, loops closed, random input gaps and output stalls, every bit, reliability and flag against the
       model, counters, status and EBN0 against the model
     - bit identity
   * - ``dv/tb/top/test_top.py::test_cw_demod[pcmfm_bit_identical_low_rate]``
     - the same at 8 samples per symbol with the full 32-tap windows
     - bit identity
   * - ``dv/tb/top/test_top.py::test_cw_demod[pcmfm_lock_from_random_start]``
     - PCM/FM at Eb/N0 12 dB, random phase and timing, four seeds at +2 % and +100 ppm, -2 % and -100 ppm,
       +2 % and -100 ppm, -2 % and +100 ppm, bits against the model
     - lock within 3,000 symbols
   * - ``dv/tb/top/test_top.py::test_cw_demod[pcmfm_index_0_55]`` and ``[pcmfm_index_0_9]``
     - PCM/FM at h = 0.55 and h = 0.9 with the tables software designs for that index, lock and bits against
       the model
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[pcmfm_phase_step_in_tracking]``
     - PCM/FM at 20 Msym/s and 20 dB, a 30 degree carrier phase step at symbol 1,000 in tracking, no lock loss,
       bits, counters and EBN0 against the model, the NCO taking up the step within 200 symbols in the model
     - settling time
   * - ``dv/tb/top/test_top.py::test_cw_demod[pcmfm_throughput]``
     - PCM/FM at 20 Msym/s from a source that presents a sample every 6 cycles, no INPUT_STALL after lock
       (800 symbols), bits against the model
     - cycles per symbol
   * - ``dv/tb/top/test_top.py::test_cw_demod[power_states_beside_running_channels]``
     - SOQPSK-MIL and SOQPSK-TG running on channels 0 and 1 while channel 3 stays in OFF and channel 2 goes to
       HOLD. HOLD is written during the pulse-cache load of a flushing epoch to depth 48, the core clock runs
       on until the load ends, coefficient reads in HOLD take 5 cycles, s_axis takes nothing, and the first
       beat after RUN comes one edge after the write. The gated clock and 13 core flops of the channels in OFF
       and HOLD are probed and never change. In the two SOQPSK channels the ARTM and PCM/FM preparation flops
       (11 in ``u_branch_metric.u_artm``, 12 in ``u_branch_metric.u_pcmfm``) and the 64 entries of the ACS
       decision bank never change. Every channel's bits against its own model.
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[real_time_source_through_holds]``
     - SOQPSK-MIL at 80 Msample/s from a source that discards a sample arriving while the previous one still
       waits, through 15 reacquisitions (final tracebacks at depth 48), a flushing epoch to depth 48 that
       reloads the cache and a gain epoch that does not flush. No sample is discarded, bits against the model.
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[artm_real_time_source_holds]``
     - ARTM at 10 Msym/s and 8 samples per symbol from the same discarding source, with the former acquisition.
       The channel starts on the wrong parity with only noise over its first PHASE_ACQ, so the sequencer's parity
       retry flushes the trellis
       at depth 48. Then come flushing epochs from depth 48 to 40 and back, new taps written to the RAM in RUN and
       loaded by an epoch that changes no field, and a tracking-gain epoch. No sample may be discarded, and every
       bit against the model. The model run must show each of these holds, and taps 1/16 smaller must change the
       bits or reliabilities after their epoch.
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[slow_pulses_stall_input]``
     - SOQPSK-MIL with 32-tap windows on every pulse from a source that never pauses. The channel takes one
       sample per 16 cycles, sets INPUT_STALL, and every bit matches the model.
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[each_reset_in_traffic]``
     - a soft reset, OFF to RUN and ``rst_n``, each alone in the traffic of channel 1 with channel 0 running
       beside it. After each one s_axis takes nothing until the first edge given in :doc:`interface`
       (``E + 4``, ``E + 3`` after RUN), and register reads answer in two cycles from the first cycle after the
       change. SOFT_RESET reads 1 in OFF and 0 from the sixth edge after a soft reset, and STATE reads its reset
       value in OFF. The read after ``rst_n`` starts in the first cycle out of reset and completes at the fourth
       edge with ``rst_n`` high. Every run is checked against the model of a channel started from reset, and
       channel 0 keeps its trellis through the channel resets.
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[core_resets_with_clock_stopped]``
     - SOQPSK-TG in traffic, three times POWER to HOLD, a soft reset and RUN, then HOLD, OFF, HOLD and RUN, each
       after 150 bits and a few cycles later each time. Every core reset starts and ends with the core clock
       stopped, and no checker may compare across it. Every run against the model of a core started from
       reset, the last one whole.
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[late_core_clear_not_counted]``
     - a soft reset in RUN and then OFF on an idle channel, each with the event flops of the core (input and
       AGC saturation, input stall, lock loss, reacquisition, locked, bit output valid) set again in the cycle
       after the reset request, as a late clear from the reset tree would leave them. STATUS, the four counters
       and DROP_COUNT stay 0 and STATE reads FREQ_ACQ
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[mode_and_depth_changes_live]``
     - one running channel taken by live APPLYs from SOQPSK-MIL at 4 samples per symbol to ARTM at 8, to
       PCM/FM at 4 with the short windows and to SOQPSK-TG at 4 (the input switches waveform at about the same
       time), then from depth 48 to 16 and back. Every bit against the model with each epoch placed at
       EPOCH_SYMBOL, a new trellis at every APPLY. Between the end of one epoch and the next APPLY, no ARTM or
       PCM/FM flop and no entry of the ACS decision bank changes unless its own mode runs (the bank belongs to
       ARTM), and most of the own flops of ARTM and of PCM/FM change while that mode runs.
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[control_flops_reset_in_off]``
     - the control flops of the survivor memory, matched-filter bank, interpolator and ACS that once had no
       reset (closed-trellis bookkeeping, write address and traceback position, active configuration, load
       positions and issue counters, flush and flip requests and the decided basepoints, pass contexts) read 0
       after ``rst_n`` from Verilator's random initial values, at least 10 of them hold a value after traffic
       with a flushing APPLY, and all read 0 again in OFF
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[tg_real_time_source]``
     - SOQPSK-TG at 20 Msym/s and 4 samples per symbol from the discarding source of
       ``[real_time_source_through_holds]``, 1,000 symbols. No sample may be discarded, and every bit against
       the model.
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[depth_then_mode_change]``
     - SOQPSK-MIL at 4 samples per symbol from the discarding 80 Msample/s source, a flushing change from depth
       48 to 16 at symbol 360 and, once its APPLY is done, a change to PCM/FM with the short windows at symbol
       420, where the input switches waveform. Each APPLY is written after the strobe of the symbol before its
       aimed epoch symbol. No sample discarded, no bit dropped, every bit against the model with both epochs.
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[depth_then_reacquisition]``
     - SOQPSK-MIL at 4 samples per symbol from the same source, reacquiring every 128 symbols at depth 48. A
       depth change to 16 starts one symbol before a reacquisition flush and a change back to 48 two symbols
       before the next one, placed from a model run without the epochs. The survivor memory must hold the ACS
       on the second flush of a pair (42 cycles in the run), no sample discarded, every bit against the model.
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[depth_then_parity_retry]``
     - ARTM at 8 samples per symbol from the same source with the former acquisition, started on the wrong
       parity behind a fade, with a depth change from 48 to 40 two symbols before the first symbol of the parity
       retry (408 with seed 503).
       The survivor memory must hold the ACS on the retry flush (35 cycles in the run), no sample discarded,
       every bit against the model.
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[artm_block_end_then_mil]``
     - ARTM at 8 samples per symbol and depth 48 from the same source, changed live to SOQPSK-MIL at 4 samples
       per symbol at the symbol after a block end (104 with seed 504), where the input switches waveform. A
       probe (``SurvivorLead`` in ``dv/tb/top/meter_margin.py``) takes every pass of the new trellis against the
       oldest symbol of the closed one still to be handed out, from ``acs_surv_start_valid/tag``,
       ``surv_acs_start_ready`` and ``surv_bitout_valid/ready/symbol`` of the channel. No pass may start 64 or
       more symbols past it, and the closest must come within one symbol of that limit unless the survivor
       memory held the ACS for room. No sample discarded, every bit against the model. The closest pass came 63
       symbols past, so the hold for room is not reached (:doc:`known_issues`).
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[margin_soqpsk_mil_4_sps]`` and the other five ``margin_`` tests
     - loop-delay margin of each mode at 80 Msample/s, read by a probe of the meter (``dv/tb/top/meter_margin.py``):
       for every loop event, the cycles from its entry into the meter's queue to the release of the sample that
       carries it. At least 99 % of the events must have 12 cycles or more (:doc:`numerics`, "Feedback
       timing"). SOQPSK-MIL and PCM/FM at 4 and 8 samples per symbol, SOQPSK-TG at 4 and ARTM at 8, 800 symbols
       each, every bit against the model.
     - loop-delay margin
   * - ``dv/tb/top/test_top.py::test_cw_demod[mil_pull_in_without_fll]``
     - SOQPSK-MIL at Eb/N0 12 dB from +2 % with +100 ppm and from -2 % with -100 ppm, after a soft reset, with
       ``fll_shift`` 31, the discriminator off and a FREQ_ACQ of 16 symbols, so the phase loop pulls the carrier
       in alone. Bits against the model, the model's phase integrator within 0.1 % of the offset and its FLL
       within 0.02 %
     - lock within 3,000 symbols
   * - ``dv/tb/top/test_top.py::test_cw_demod[pcmfm_pull_in_without_fll]``
     - the same for PCM/FM at 20 Msym/s with the short windows (the frequency aid stays on)
     - lock within 3,000 symbols
   * - ``dv/tb/top/test_top.py::test_cw_demod[mil_depth_change_at_large_theta]``
     - SOQPSK-MIL pulled in from 1.5 % with the FLL off, so ``Theta`` ends above 90 degrees, then a live APPLY
       of TRACEBACK_DEPTH 48 in LOCKED. The seed is the first of eight whose model run holds LOCKED with
       ``|Theta|`` above a quarter turn for 300 symbols. Every bit against the model with the epoch at
       EPOCH_SYMBOL, one new trellis at the epoch, LOCKED and ``|Theta| > 90`` degrees at the epoch in the model,
       no lock loss or reacquisition, every bit after the epoch locked
     - bit identity
   * - ``dv/tb/top/test_top.py::test_cw_demod[tg_depth_change_at_large_theta]``
     - the same for SOQPSK-TG from -1.5 %, depth 32 to 16
     - bit identity
   * - ``dv/tb/top/test_top.py::test_cw_demod[pcmfm_depth_change_at_large_theta]``
     - the same for PCM/FM from 0.8 %, depth 32 to 24
     - bit identity
   * - ``dv/tb/top/test_top.py::test_cw_demod[artm_depth_change_at_large_theta]``
     - the same for ARTM at 8 samples per symbol and 20 dB from 0.6 % with the quick ARTM settings, on the right
       parity, depth 48 to 32
     - bit identity
   * - ``dv/tb/top/test_top.py::test_cw_demod[track_entry_held_by_slope_rule]``
     - SOQPSK-MIL at 15 dB from 1.8 % with the FLL off, near the lock-in edge of the acquisition loop. The
       seed is the first of eight whose model run has ``M`` above the lock-on threshold in PHASE_ACQ while the
       slope rule keeps the sequencer there, and which then enters TRACK after a passed window and locks. Bits,
       locked flags and the first locked bit against the model
     - 
   * - ``dv/tb/top/test_top.py::test_cw_demod[artm_parity_offset_apply]``
     - ARTM at 8 samples per symbol and 20 dB from 0.4 % with the quick ARTM settings, then 150 symbols after
       the model locks a live APPLY that changes only PARITY_OFFSET. The seed is the first of four whose model
       run locks. Every bit against the model with the epoch at EPOCH_SYMBOL. In the model the symbols on either
       side of the epoch carry the same parity and the epoch symbol the flush flag, and the first bit of the
       epoch is the second one with the discontinuity flag. On the wrong parity the model later loses its lock.
       LOCK_LOSS_COUNT, REACQ_COUNT and STATE.PARITY must match the model
     - bit identity
   * - ``dv/tb/top/test_top.py::test_cw_demod[mil_parity_offset_apply]``
     - the same for SOQPSK-MIL at 4 samples per symbol from 0.1 % with the quick-lock settings, where the
       change only flushes
     - bit identity
   * - ``dv/model/tests/test_sequencer.py``, ``test_fixed_channel.py``, ``test_phase_pull_in.py``
     - the slope window (exact sum, limit, clear at PHASE_ACQ entry and parity flip, rule off at 0), ``Theta``
       rebuilt from the trace and its turn three records later, the clear at a restart with the turns in flight
       kept, the sine-table turn by 0, the margins of the recommended gains, and the phase loop alone pulling
       SOQPSK-MIL in from +-2 %
     - phase margin 45 degrees
   * - ``dv/tb/top/test_header.py``
     - the C register header compiles and every macro has a value
     - 
   * - ``dv/model/tests/``
     - the model itself: transmitters, precoders, PAM reconstruction, float detectors, fixed-point models against the float ones, the ARTM channel against the stand-alone ARTM detector, the parity retry and its dwell
     - 
   * - ``make lock-artm``
     - ARTM lock time and BER after lock over random starts of the bit-exact channel at 12 dB, +-2 % and
       +-100 ppm
     - 
   * - ``dv/model/tests/test_fixed_channel_pcmfm.py``
     - the PCM/FM channel model: register fields for h = 0.55, 0.7 and 0.9 at both window lengths, every trellis
       step of the channel against ``cwmodel.fixed_pcmfm``, delay lines kept across a flush, table changes
       without a flush, a mode switch from SOQPSK, the loop delay across two mode changes, lock and bits at
       three indexes, a hold of 16,000 symbols from acquisition at 7.5 dB with no lock loss
     - 
   * - ``make ebn0`` (outside CI)
     - EBN0 readings of the bit-exact channel in tracking from 6 to 15 dB in every mode (:doc:`numerics`,
       "Reading the Eb/N0 estimate")
     - relation to Eb/N0 and its spread
   * - ``python -m cwmodel.lock_fixed`` (outside CI)
     - PCM/FM lock time of the bit-exact channel over random starts at Eb/N0 12 dB, 2 % carrier offset and
       100 ppm
     - lock within 3,000 symbols

Seed sweep of the top-level tests
---------------------------------

Every top-level test runs in ``make test`` with the one seed of its entry in ``dv/tb/top/test_top.py``. To look
for failures that a seed hides, 82 of the 90 entries were run with six other seeds each (7001 to 7006), 492
runs, two at a time, by a driver script outside the repository that calls the bench's own build and run with
another ``CW_TEST_SEED``. The eight left out claim a lock time, which depends on the draw
(``*_lock_from_random_start``, ``artm_late_starts_4_sps``, the two pull-in tests and the expected failure).
482 runs passed. In the 10 that failed, and failed again when repeated, every comparison of the RTL with the
model that ran was bit-identical. Each failure was a claim about the scenario that the draw of the model run did
not meet: the ARTM parity-retry tests (``artm_parity_retry`` at two seeds, ``artm_wrong_parity_start`` at three,
``artm_real_time_source_holds`` at one) found a second parity flip or a reacquisition, ``artm_acq_epochs_live``
at two found no slip in the second cell 0, and the large-theta depth-change tests at one seed each picked a
seed whose plain model run reacquires (:doc:`known_issues`).

Checkers of the epoch mends
---------------------------

The checks of the epoch start, the staging load and HOLD are written from :doc:`numerics` ("Configuration
epochs", "Matched-filter bank") and :doc:`interface`, and read only the records and ports between units, so a
fault in the logic they watch does not also change what they expect.

* ``cw_channel_checker`` follows the records into the branch metrics, the ACS and survivor start, the loops and
  the sequencer. A unit adopts a set with its first record after a core start and with the first record of each
  later epoch, which carries the toggled epoch bit, so the checker counts the sets each unit has adopted. At
  every take each unit must be on the set of the latest epoch (``NoEpochBeforeStartSet`` for the first take
  after a start, ``NoEpochBeforeSwitch`` for later ones), and an epoch bit may change at a unit only after a take
  (``EpochBitAfterTake``).
* The same checker works out the words a cache load owes from the pending set and the slot table, from the
  edge the core leaves reset and from every take, and counts them as the RAM returns them at core edges. In HOLD
  the core clock must run while words are owed (``HoldKeepsLoadRunning``) and stop by the second edge after the
  last one (``HoldStopsAfterLoad``), and every returned word must meet a core edge (``ReturnCaptured``).
* ``cw_mf_bank_checker`` keeps the interpolants, the on-time interpolant and tag of every symbol, and the words
  each load read, by RAM address, for the two sets that can be in use. Every record that leaves is compared with
  the matched-filter sum of the numerics over its own epoch's set and words (``RecordFromEpochTaps``), every word
  it needs must have been read by that load (``RecordTapsLoaded``), and every read must fall in the slots of the
  set (``ReadInSet``). ``LoadSetStable`` compares mode, tap counts, tap starts and shift with the set read at the
  start of the load until the epoch's first record has left the bank. Records are told apart by the epoch bits
  at the output, which works because a take comes only after the epoch before has reached the output
  (``TakeAfterEpochOut``).

Each of these checks fired on a copy of the RTL with a planted fault. The faults are deliberate test bugs, made
in scratch copies and never in the product. The same copies were run with the checkers as they were before this
change ("before").

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - fault in the copy
     - test
     - check that fired (simulated time)
     - before
   * - ``cw_channel``: the APPLY gate opens when record 0 enters the branch metrics, not the sequencer
     - ``test_cw_demod[early_epoch_after_start]``
     - ``NoEpochBeforeStartSet`` (4,526 ns)
     - no check fired, beat 0 differs from the model (19,073 ns)
   * - ``cw_ctrl_regs``: TAP_START of the pending set reaches the channel one cycle after the rest of the copy
     - ``[early_epoch_after_start]``
     - ``LoadSetStable`` (4,610 ns)
     - passes
   * - ``cw_mf_bank``: the load busy flag leaves out the take cycle
     - ``[apply_at_last_core_edge]``
     - ``HoldKeepsLoadRunning`` (25,890 ns)
     - passes
   * - ``cw_mf_bank``: busy also while the staging cache waits for its copy
     - ``[apply_at_last_core_edge]``
     - ``HoldStopsAfterLoad`` (25,918 ns)
     - passes
   * - ``cw_mf_bank``: busy ends at the last read request, not the last returned word
     - ``[apply_at_last_core_edge]``
     - ``ReturnCaptured`` (25,914 ns)
     - BUSY never falls (108,015 ns)
   * - ``cw_mf_bank``: the filter set of a new epoch is taken at the staging start, not when its first symbol
       reaches the head
     - ``test_mf_bank[every_mode]``
     - ``RecordFromEpochTaps`` (29,426 ns)
     - bench scoreboard at the end of the run
   * - ``cw_mf_bank``: the copy may start once the staging load has its first word
     - ``test_mf_bank[tap_count_limits]``
     - ``RecordFromEpochTaps`` (32,096 ns)
     - ``CopyOnlyWhenLoaded`` (29,646 ns)
   * - ``cw_mf_bank``: the first symbol of an epoch does not wait for the copy
     - ``[every_mode]``
     - ``RecordFromEpochTaps`` (69,046 ns)
     - ``NewEpochWaitsForCopy`` (68,806 ns)
   * - ``cw_mf_bank``: every load one word short
     - ``[every_mode]``
     - ``RecordTapsLoaded`` (12,506 ns)
     - bench scoreboard
   * - ``cw_mf_bank``: the SOQPSK-TG early-late pulse read from slot 6
     - ``[every_mode]``
     - ``ReadInSet`` (29,326 ns)
     - bench scoreboard
   * - ``cw_mf_bank``: the ARTM odd set read from the even slots
     - ``[every_mode]``
     - ``RecordTapsLoaded`` (101,086 ns)
     - bench scoreboard

A copy whose APPLY gate opens when record 0 enters the loops, a few cycles before the sequencer, passed
``[early_epoch_after_start]``, because no APPLY of that test falls in so short a window. No fault was planted for
``NoEpochBeforeSwitch``, ``EpochBitAfterTake``, ``TakeAfterEpochOut`` and ``EpochOutAfterTake``. A copy whose
BUSY falls at the take trips the test's own EPOCH_DONE check before a second take can come.

Checker delay lines
~~~~~~~~~~~~~~~~~~~

Every array or shift register of past values in ``rtl/sva`` was checked for a comparison between a value from
before a reset and one after it, with a soft reset while the core clock is stopped in HOLD as the hardest case.
Checks that compare with the edge before (``$past``, ``$stable``, ``|=>``) are covered by the arming above.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - delay line
     - when it is read
     - across a reset
   * - ``cw_acs_checker``: ``angle_line_q`` (7 edges), ``step_line_q`` (2 edges), ``branch_s7`` to ``branch_s9``
     - at ``valid_s9`` of the pass that entered them, whose pipeline valids the reset clears
     - no
   * - ``cw_acs_checker``: ``best_written_q``
     - only on a pass that is not fresh, and the first pass after a reset is fresh
     - no
   * - ``cw_acs_checker``: ``first_metric_q``, ``low_q``, ``high_q``, ``pass_metric_q``, ``start_time_q``
     - rewritten by each pass (state 0 first, or the pass start) before they are read
     - no
   * - ``cw_freq_acq_checker``: pointer, frequency and queue level of the two edges before a pop
     - at a pop, which needs the FLL queue non-empty at both edges, and the reset empties it
     - no
   * - ``cw_freq_disc_checker``: ``written_count_q``
     - under ``written_q``, which the reset clears
     - no
   * - ``cw_freq_disc_checker``: ``estimate_count_q``
     - was read under the RTL's ``estimate_known_q``, now also under ``estimate_written_q`` of the checker
     - no, mended
   * - ``cw_branch_metric_checker``: ``mirror_q``, ``mirror_gear_q``
     - at a pop of the RTL's theta queue, now also checked to find an entry of the mirror (``ThetaPopMirrored``)
     - no, mended
   * - ``cw_sram_1p_checker``: ``array_clk_count_q``
     - only its change over one edge
     - no
   * - ``cw_survivor_checker``: ``follow_field_q``, ``parity_ring_q``
     - for a symbol started after the reset, whose pass or start wrote them
     - no
   * - ``cw_mf_bank_checker``: interpolants, symbols, load images, read addresses and sets
     - under pointers, levels and flags that the reset clears
     - no
   * - ``ReportSoonAfterTake`` (``$past`` over 3 edges), ``LoopStepZeroWithoutPsp`` (7 edges)
     - at every symbol report and loop input
     - in the first edges after a reset, where it can only hide a failure (:doc:`known_issues`)

Formal proofs
-------------

``make formal`` runs every ``dv/formal/*.sby`` with SymbiYosys, each file under ``FORMAL_TIMEOUT`` (1800 s), and
fails unless every task of every file ends in PASS. A harness drives its unit from free inputs under the
assumptions written in it, and every proved property is also a concurrent assertion in a bound checker, so
simulation runs it too, except the few named below that rest on a marker only a proof can set. Proofs are
complete k-induction proofs unless the table says bounded, where the depth is the number of clock cycles
from reset that the solver has searched, and nothing is claimed beyond it.
The times are wall-clock times of the longest task of each file in one ``make formal`` run at commit
``133e6e6`` on the shared 8-core machine at a load average of 15 to 24, which took 22 minutes 32 seconds in
all (14 minutes 29 seconds of CPU). On that machine a wall time is up to three times that of an idle one. The
tasks of one file run side by side. The ARTM row comes from a run of ``cw_acs_spread.sby`` alone
(``make formal FORMAL_SBY=dv/formal/cw_acs_spread.sby``) at commit ``35c1aad`` and a load average of 13 to 18,
in which the whole file passed in 6 minutes 36 seconds (13 minutes 44 seconds of CPU), SOQPSK in 6 minutes 35
seconds and PCM/FM in 1 minute 46 seconds. ``cw_interp_parity.sby`` was run alone again after the interpolant
slip was added, with the slip of every event free (``make formal FORMAL_SBY=dv/formal/cw_interp_parity.sby``),
and passed in 51 seconds of wall time on the shared machine.

.. list-table::
   :header-rows: 1
   :widths: 20 44 18 8 10

   * - file
     - what it proves
     - size and depth
     - engine
     - time
   * - ``cw_out_buffer.sby``
     - output FIFO: order, nothing lost or duplicated, drop accounting, discontinuity, stream stability
       across a channel reset
     - 128 entries, k = 12 cycles
     - yices
     - 1 min 19 s
   * - ``cw_ctrl_regs.sby``, ``cw_ctrl.sby``
     - status and counter rules of the register banks, APB response rules
     - 4 and 15 channels, k = 4 and 8 cycles
     - yices
     - 1 min 7 s
   * - ``cw_sram_1p.sby``
     - gated clock of the RAM wrapper
     - 4 x 4, k = 4 cycles
     - yices
     - 1 s
   * - ``cw_branch_metric_decision.sby``
     - the loop inputs of the branch-metric unit get their two multiplier results four and five cycles after
       the decision, and mutant m035 cannot change them
     - k = 12 cycles
     - yices
     - 52 s
   * - ``cw_branch_metric_m053.sby``
     - after any reset sequence, ``adopt`` of ``cw_branch_metric`` is the same when ``epoch_q`` resets to 1
       (mutant m053), and ``adopt`` is the only reader of ``epoch_q``
     - whole unit, free inputs, k = 2 cycles
     - yices
     - 1 min 3 s (own run of ``make formal FORMAL_SBY=dv/formal/cw_branch_metric_m053.sby``, the proof
       11 s and the cover task 1 min 3 s)
   * - ``cw_bit_out_order.sby``
     - every bit that ``cw_bit_out`` writes into the output FIFO is the next one in time order, with the
       reliability, locked flag and discontinuity of its own symbol, so no bit is lost, repeated or moved
     - full 63-entry stack, blocks of 1 to 63 symbols, every mode, k = 2 cycles
     - yices
     - 2 min 33 s
   * - ``cw_survivor.sby``
     - ``cw_survivor`` alone: blocks come newest first, each ends at the oldest symbol not yet handed out and
       starts at most 62 symbols above it, so nothing is lost or repeated; the followed symbol is handed out
       once, with a decision and margin it was given for that symbol, its own locked flag and trellis start,
       and the traced path steps through the predecessors, through block and final tracebacks, flushes,
       counts that wrap and output stalls
     - traceback depth 16, 4-state modes, k = 1 cycle, 44 tasks
     - bitwuzla
     - 8 min 6 s on 2 cores (see below)
   * - ``cw_output_path.sby``
     - ``cw_survivor``, ``cw_bit_out`` and ``cw_out_buffer`` together: the survivor hands out each symbol once,
       with a decision and margin it was given for that symbol, its own locked flag and trellis start, and
       the traced path steps through the predecessors; the bit in the symbol's place of the output FIFO and
       of the output port is that symbol's
     - traceback depth 16, 4-state modes, bounded, 18 cycles
     - boolector
     - 3 min 55 s
   * - ``cw_interp_parity.sby``
     - the tag of every on-time interpolant carries the parity ``count + o(m)`` (:doc:`numerics`), with the
       epoch's offset and the flip bit at its basepoint, through parity flips, flushes, interpolant slips and
       epochs that change the offset; the first symbol under a new flip bit carries the flush flag; symbols are
       counted in order
     - low 4 bits of counts and indexes, k = 44 cycles
     - yices
     - 3 min 0 s
   * - ``cw_acs_spread.sby`` (``soqpsk``)
     - SOQPSK: after every pass the spread of the path metrics is below 2^19, and between passes the bank to
       be read lies within that bound below the best metric, with the floor ``CW_CLASS_FLOOR`` below it
     - full widths, branch metrics of 18 bits, k = 6 cycles
     - bitwuzla
     - 9 min 2 s (5 min 41 s of CPU)
   * - ``cw_acs_spread.sby`` (``pcmfm``)
     - PCM/FM: after every pass and between passes every path metric lies within two ranges of ``z`` of
       every other, and each pair of states with the same predecessors within one
     - 7-bit metrics, 3-bit branch metrics over their whole range, k = 2 cycles
     - bitwuzla
     - 2 min 55 s (1 min 13 s of CPU)
   * - ``cw_acs_spread.sby`` (``artm``, ``artm_select``, ``artm_pair``)
     - ARTM: after every pass every path metric lies within 3 ranges of ``z`` of every other after parity 0
       and within 4 after parity 1, in three parts. Every survivor is the select of its candidates from the
       bank read, and two lemmas carry the shape of one bank to the next (see below)
     - full widths, branch metrics held to the range of ``z``, k = 2 cycles for ``artm``, one step for the
       lemmas, which hold no state
     - bitwuzla
     - 5 min 37 s (``artm``), 52 s and 6 min 28 s (the lemmas), see below

The output path is checked by following one symbol. The solver picks the symbol number, and the harness
records what belongs to that symbol only: the decisions and margins given for each of its states, its locked
flag and whether it opens a trellis. Because the followed symbol alone is marked locked, a locked flag in
any other place of the survivor hand-out, the FIFO writes or the output port shows a symbol that is
repeated or out of place, and a lost symbol leaves its place to another one. For example, with symbol 3
followed in SOQPSK, the fourth bit written into the FIFO must be locked and carry the margin recorded for the
state the traceback handed out at count 3, and no other bit may be locked.

``cw_bit_out_order.sby`` gets its proof unbounded by modelling the survivor instead. Blocks of any length
from 1 to 63 arrive newest first, contiguous in time, with stalls anywhere, and the harness states where the
followed symbol sits in the stack and which bit the FIFO takes next. Together with ``cw_out_buffer.sby``,
which proves that every bit written is delivered in order or counted as lost, this covers the path from the
survivor hand-out to the port at every depth.

``cw_output_path.sby`` checks the three units together, but only to a bounded depth. The bookkeeping of the
survivor memory (counts relative to the trellis start, the closed trellis, the ring of words and the locked
flags by count) makes the solver time grow steeply once the first symbols can be handed out, at about 13
cycles from reset, with every engine we tried (yices, boolector, bitwuzla, ``abc bmc3``), and 18 cycles is
what fits the time of ``make formal``. A run with ``bmc: depth 20`` outside ``make formal``, on the loaded
machine at commit ``1ace4a9``, passed a bound of 20 cycles after 21 minutes 11 seconds (12 minutes 13 seconds
of CPU), with the checks of cycles 16 to 19 taking 95, 220, 320 and 523 seconds, so the bound in ``make
formal`` stays at 18. At 18 cycles the survivor hands out symbols of trellises of one to three symbols through
the final traceback at a flush, with output stalls, and the followed symbol reaches the FIFO after 14 cycles
and the port after 16 (the cover task lists the cases reached). A block traceback needs 24 decided symbols at
``D = 16`` and is not reached there.

``cw_survivor.sby`` closes that gap for the survivor's own hand-out, in the way ``cw_bit_out_order.sby`` does
for the bit output. Its harness (``cw_survivor_formal.sv``) drives ``cw_survivor`` alone, with the same ACS
model and one-word RAM as the bounded harness, free locked-flag timing and a free ``surv_bitout_ready``.
Its order checks describe exactly the stream that ``cw_bit_out_order.sby`` assumes: blocks of 1 to 63
symbols, newest first, contiguous in time. So the chain from the survivor memory to the port is covered by
three unbounded proofs, each resting on the stream the one before it proves. The followed symbol is the first
one numbered ``chosen`` after reset. Counts are 16 bits wide and wrap in a trellis longer than 65,536
symbols, so the harness stops following the symbol when its number comes round again, by which time it has
long been handed out. The order checks run on through the wrap.

The induction rests on about 60 invariants that the harness states after its checks. They tie the
bookkeeping to the model: the open and closed trellis counts and the base word of the next trellis, the
window of at most 64 symbols from the oldest unreleased symbol to the newest started one, the position of a
running traceback, the word being written, the entries of the output queue in hand-out order, the locked flag
held in each slot, and every copy of the followed symbol's fields (the staging word, the one RAM word, the read
data and the word the traceback holds). Checked all at once, the induction step did not finish in 20
minutes with yices over two cycles nor in 16 minutes over one, and a bitwuzla run stopped after a few minutes
had not finished either. Checked one property or small group at a time it takes seconds to about three
minutes. So every task of the file keeps one group as assertions and turns all the other
assertions into assumptions on the cycle before (``chformal -delay 1``). This is sound by induction over time:
every property holds at reset, and if all of them held up to the cycle before, each task shows that its own
group holds now. sby moves an assumption that only a flop delays back onto the current cycle (``chformal -early``
in its preparation script), which would make the argument circular, so the tasks also add ``chformal -skip 1``,
whose gate on the enable stops that. A small design with a false property, proved "correct" without the skip,
showed the hazard.

All 44 proof tasks and the cover task passed in 8 minutes 18 seconds of wall time (22 minutes 5 seconds of
CPU) with ``TMPDIR=/tmp sby -j 3 -f dv/formal/cw_survivor.sby`` from the repository root at commit
``4f3135e``, on the shared machine at a load average of 13 to 15. An earlier run of the same proof, without
the check that every task names its group (commit ``1b0d250``), took 7 minutes 10 seconds at a load average of
15 to 18. The slowest tasks are the four groups of 16 locked-flag slots, ``other_not_locked``,
``handed_locked`` and the cover task (7 minutes 27 seconds).
The file now runs on bitwuzla, which passed every task in 356 s of CPU against 1,188 s on yices (see "CI
time"). ``make formal`` runs the file with the default job count of sby, one job per core. Two faults planted in a
copy of ``cw_survivor.sv``, a block traceback that hands out 9 symbols and a locked flag looked up by the
offset in the trellis instead of the count, each make a task fail (``queue_next`` and ``queue_locked``), and
only those two tasks were run on them, on yices.

The proof covers the 4-state modes at ``D = 16``, the smallest depth the clamp in ``cw_survivor.sv`` allows.
Mode and depth are held, so depth and mode epochs are not covered, and ARTM, with 32 states and one symbol per
word, is not covered either. In the 4-state modes the open and the closed trellis together hold at most 18 of
the 64 words, so the room check of a new trellis against the words of the closed one never binds, and ``ClosedWordsKept`` is not proved
where it matters (ARTM). Symbol counts start at 0 after reset and go up by one per start, as the interpolator
counts them. The cover task (20 cycles) reaches a hand-out of the followed symbol by the final traceback and one
after an output stall. A hand-out by a block traceback lies beyond the reach of a cover run, about 50 cycles from
reset. ``cw_survivor_checker.sv`` runs the same checks in every detector and top-level test, where block
tracebacks, depth changes and ARTM are exercised.

The harnesses use four abstractions. Clock gates are replaced by an open gate
(``cw_formal_clock_gate.sv``), because every flop behind a gate in these units also tests its own enable, and
the gates are proved on their own in ``cw_sram_1p.sby`` and ``cw_out_buffer.sby``. The survivor RAM keeps one
word, at a free address tied to the write of the followed symbol, and returns free data for every other address
(``cw_formal_sram_1p.sv``). The ACS in front of the survivor is modelled loosely: only the followed symbol
must write the decisions of all four states before its best state, and any other symbol may skip or repeat
states. The fields it leaves behind are free data like any decision, and symbols can then be decided one per
cycle, which brings the first hand-outs within reach of the bounded depth. In the interpolator the counter arithmetic, the interpolant count and the Farrow
datapath are cut to free values, since the tags do not depend on them, and gaps between samples are cut at
16 cycles, by which time the interpolator is idle (``IdleAfterGap`` in ``cw_interp_checker.sv`` checks that
in simulation). The control unit is modelled by its handshake: the pending set changes only in the cycle after
a take, and no new set is applied before the first tag of the last epoch has left the interpolator.

The simulation side of the new proofs is in the bound checkers: ``HandedOnce``, ``HandedOwnField``,
``HandedLocked``, ``HandedTrellisFirst``, ``BlockFollowsPath``, ``CountsDescendInBlock``,
``BlockEndsAtOldest`` and ``BlockStartsNearOldest`` in ``cw_survivor_checker.sv``,
``FollowedBitInPlace`` and ``WritesMatchPushes`` in ``cw_bit_out_checker.sv``, and ``TagBasepointRecent``,
``FlipOpensTrellis`` and ``IdleAfterGap`` beside ``ParityMatchesCount`` and ``TagCountInOrder`` in
``cw_interp_checker.sv``. A free-running LFSR picks the followed symbol there. The proof checks that rest on
the followed symbol being the only locked one (``OtherNotLocked``, ``WriteOtherNotLocked``,
``BeatOtherNotLocked`` and ``WriteLockedInPlace``) have no simulation form, because real locked flags are not markers, so simulation
compares the followed symbol's values in its place instead. ``BlockFollowsPath`` uses the parity of each
symbol from its tag, so it also covers ARTM, but no test changes ``PARITY_OFFSET`` in a non-flushing ARTM
epoch, where the parity stops alternating inside a trellis. The invariants of ``cw_survivor_formal.sv`` and
of ``cw_bit_out_order_formal.sv`` are proof aids on internal state and stay in the harnesses. So does
``HandedMode`` of ``cw_survivor_formal.sv``, which only says that the mode the harness holds reaches the
hand-out. In simulation the mode may change at a flush, and ``ModeLegal`` in ``cw_bit_out_checker.sv`` only
checks that it is a legal code.

The path-metric spread of ``cw_acs`` is checked in ``cw_acs_spread.sby``, one task per mode family and two
lemmas for ARTM, with free branch metrics held to the range of ``z`` of each mode (:doc:`numerics`). Every
task is a complete proof. The harness fixes the mode family, because a change of mode is a flushing change
and a fresh pass reads no metric. The SOQPSK and ARTM tasks run at the full widths
(24-bit metrics). The PCM/FM task reads the package narrowed by
``dv/formal/cw_acs_narrow.sed`` when the proof starts: 7-bit path metrics, 3-bit branch metrics, which may
then take every value of the port (-4 to 3, a range of 7), and a 4-bit lock distance, which keeps the clamp
of the lock distance a valid part-select of the metric. At the full widths the PCM/FM induction step had not
finished after 25 minutes with bitwuzla. At 8-bit metrics it took about 5 minutes of wall time on the loaded
machine with bitwuzla, and yices and boolector had not finished after 3 and 5 minutes, so 7 bits is what fits
the budget of a proof.
The bounds, in ranges of ``z``, are:

.. list-table::
   :header-rows: 1
   :widths: 16 40 44

   * - family
     - bound of the harness
     - value at the full widths
   * - SOQPSK
     - the class floor plus two branch metrics
     - 2^19 - 1 (proved at the full widths)
   * - PCM/FM
     - 2 ranges
     - 872,478
   * - ARTM
     - 3 ranges after a pass of parity 0, 4 after a pass of parity 1
     - 1,174,194 and 1,565,592

Every value at the full widths lies below the 2^21 of the numerics, and with one more range for the
candidates of a state, below the 2^23 that the modular compare needs. The narrowed PCM/FM proof shows the
argument in 7 bits, where 2 ranges plus one is 21, below 2^6. The PCM/FM path of ``cw_acs`` adds and compares
modulo 2^``CW_PM_WIDTH`` and holds no constant that depends on the width, so the induction goes through at any
width where the bound plus one range stays below half the metric range. That step from 7 to 24 bits is this
argument and has not been proved. ARTM is proved at the full widths, and its three tasks also pass with the
narrowed package, where 4 ranges plus one is 35, below 2^6 (``artm_narrow``, ``artm_select_narrow`` and
``artm_pair_narrow``, not run by ``make formal``).

For SOQPSK the argument is one pass long. When a pass reads its predecessors, every metric of the bank it
reads lies within 2^19 below the best metric of the pass before, and the floor sits ``CW_CLASS_FLOOR`` below
that best metric. After the floor every predecessor lies within 2^18 of the floor, so every candidate lies
between 2^17 below the floor and 2^18 + 2^17 - 1 above it, and so does the best metric that the scan finds,
which gives the bank read by the next pass the same shape. The harness states this for every stage of the
pipeline (``SettledBest``, ``SettledFloor``, ``DecisionBest`` and the stage bounds), together with the
pipeline bookkeeping that an arbitrary induction start would otherwise break: the states of a pass follow
each other from 0 to 3 with their own predecessors, the gap count follows the last pass started, and a
non-fresh pass reads only a bank whose pass has finished its scan.

PCM/FM and ARTM have no floor, so the harness ties every value in flight to the bank its pass reads (or to 0
in a fresh trellis). A predecessor metric equals its bank word, and a candidate lies one branch metric above
its predecessor. In PCM/FM every survivor (``SurvivorS9``) lies no lower than the lowest ``z`` below any of its
predecessors and no higher than the highest ``z`` above the best of them. In ARTM the harness carries the
branch metrics of each state from stage 6 to stage 9, so a candidate equals its predecessor plus its own branch
metric exactly, and every survivor is the one that the select of ``cw_acs_formal_pkg.sv`` takes from those
four candidates (``SelectedS9``). The bookkeeping is stronger than
for SOQPSK: two counters in the harness hold the cycles since the last pass start and between the last two
starts, and every state of the last two passes must sit in the stage that its position gives
(``YoungInPlace``, ``OlderInPlace``), with the gap count, the decision, the finished flag and the pass index
of stage 9 following from them. With these, and with the compare results of stage 8 tied to its candidates
(``CompareS8``), the PCM/FM and ARTM inductions close over 2 cycles. The same bookkeeping shows that a pass
reads its bank only after the pass that wrote it has made its decision, and that no other pass writes the
bank while it is read.

In PCM/FM the states 0 and 2, and 1 and 3, share their predecessors, so after every pass each pair lies within
one range of ``z``, and since the larger metrics of the two predecessor pairs then lie within one range of each
other, every state lies within two ranges of every other (``PairsAtDecision``, ``SettledPairs``).

In ARTM the states of one phase (state bits 4:2) share their four predecessors. After a pass of parity 1
(index 4/16) the predecessors of two states of opposite phases pair up by phase. For example, state 0 (phase 0)
takes its predecessors from phases 0 and 4, and state 16 (phase 4) from phases 4 and 0. We call the shape of
parity ``q`` a bound on every pair of states of a bank, in ranges of ``z`` and in both directions: one range
for two states of one phase, two for opposite phases after a pass of parity 1, and otherwise 3 after a pass of
parity 0 (index 5/16) and 4 after a pass of parity 1. ``ArtmMetricShape`` checks the same bound in simulation.

The shape carries over from one bank to the next. States of one phase share their predecessors, so they end
within one range after either parity. A pass of parity 1 reads a bank of the parity-0 shape, where any two
states lie within 3 ranges, so any two survivors lie within 4. Two states of opposite phases take their
predecessors from the same two phases, and predecessors of one phase lie within one range, which gives 2. A
pass of parity 0 reads a bank of the parity-1 shape. The four predecessor phases of index 5/16 together with
their opposites cover all eight phases, so for the predecessor that state ``t`` takes, every other state has a
predecessor in the same or the opposite phase, at most 2 ranges lower, which gives 3.

An induction over both banks and the pass in flight did not finish (below), so the ARTM proof is split into
three tasks whose results chain:

.. list-table::
   :header-rows: 1
   :widths: 16 50 34

   * - task
     - what it proves
     - what it assumes
   * - ``artm``
     - every survivor that ``cw_acs`` writes is the select of its four candidates, each the metric of its
       predecessor in the bank the pass reads (0 in a fresh trellis) plus the branch metric of that state and
       lane, and that bank is complete before the pass reads it and unchanged while it does
     - branch metrics in the range of ``z``, and the parity alternates inside a trellis
   * - ``artm_select``
     - if the four predecessors of a state lie within 4 ranges of each other, the survivor lies no lower than
       any predecessor plus the lowest ``z`` and no higher than the predecessor of the winning lane plus the
       highest ``z``
     - branch metrics in the range of ``z``
   * - ``artm_pair``
     - for any two states and either parity ``q``, two survivors that keep those bounds around predecessors
       with the shape of the other parity keep the shape of parity ``q`` between them
     - nothing beyond its premise

The chain runs over the passes of a trellis. A fresh trellis reads the zero bank, which has every shape.
After that the parity alternates, so every pass reads a bank with the shape of the other parity. Any two
predecessors of one state in that bank lie within 4 ranges, the widest reach of either shape, so ``artm``
and ``artm_select`` give every survivor its bounds, and ``artm_pair`` gives the bank written the shape of its
own parity. The lemmas hold no state, so a check of one step covers every input. ``artm_pair`` takes the two
states as free inputs and covers all 496 pairs in one check, because its premise names only the predecessors
of those two states. All three tasks run with the full package, where 4 ranges are 1,565,592.

Before this split we tried three other forms, on the loaded machine with bitwuzla at 7-bit metrics and 3-bit
branch metrics. A harness that kept the shape of every bank around its best metric at every stage of the
pipeline had not finished its induction over 2 cycles when the 30-minute time-out stopped it, nor at 6-bit
metrics and 2-bit branch metrics after 27 minutes. A model that applies a whole trellis step in one clock,
with the pairwise shape as its invariant, had not finished its one-step induction after 12 minutes. The shape
step as one check over a shared bank, with free survivors held to their bounds, had not finished after 7
minutes for every pair nor after 15 minutes for the 118 pairs that hold a state of phase 0, and 31 pairs of
state 0, each over its own free values, had not finished after 2 minutes. One pair of fixed states took about
one second, and the free pair of ``artm_pair`` takes about 10 seconds at 7 bits.

The bound after a pass of parity 1 is 4 ranges. The numerics give ARTM 3, from every state reaching every
other within three symbols, an argument that looks three passes back, which no bank holds. The 3 ranges of
the numerics rest on that argument, while 4 ranges (1,565,592 at the full widths) are proved and lie below
the ``2^21`` of the numerics.

The ARTM harness assumes that a non-fresh pass has the other parity than the pass before. Three symbols of
parity 1 in a row step by 4 each time and reach from a phase only itself and the opposite one, so without the
alternation the spread has no bound. Every change of ``PARITY_OFFSET`` or of the flip bit flushes, the tags
follow ``count + o(m)`` (``cw_interp_parity.sby``), and ``ArtmParityAlternates`` checks the alternation at
the ACS in simulation.

The end properties and the between-pass bounds are also concurrent assertions in ``cw_acs_checker.sv``:
``SoqpskMetricSpread`` and ``MetricSpread``, ``PcmfmMetricSpread``, ``PcmfmPairsNear``, ``SoqpskIdleSpread``,
``SoqpskIdleBest``, ``SoqpskIdleFloor``, ``PcmfmIdleSpread``, ``PcmfmIdlePairsNear``, and for ARTM
``ArtmMetricShape`` (every pair of the 32 states at the end of each pass, with the ranges of the full widths,
in both directions), ``ArtmSurvivorSelected`` (``SelectedS9``), ``ArtmSurvivorNear`` (the bounds of
``artm_select``) and ``ArtmParityAlternates``. The stage ties and the pipeline bookkeeping of the harness have no simulation
form, because they describe only the states that the design reaches from reset.

The SOQPSK task closes by k-induction over 6 cycles with bitwuzla. With yices the same step had not finished
after 5 minutes. Before the pipeline bounds were written, induction over up to 22 cycles failed on
unreachable starts (a pass left without its last state, a pass started while the one before was in its first
stages), and each of those became one of the bookkeeping assertions. The PCM/FM and ARTM tasks failed in the
same way until the stage positions and the pass index of stage 9 were tied to the two counters.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` was first drawn with 30 one-line faults over every channel unit and
the control unit, 15 in control logic and 15 in the datapath, by ``scripts/draw_mutants.sh``, and later draws
added the rows described below. Every row of the first draw was killed by the test it names. The table was
drawn before any run and first committed after the first run, and in that run five rows were pointed at a
narrower existing test case, one row (m024, which did not build) left the table and m031 was drawn in its
place, and m025 followed its line when the file grew. Rows m038 to m040 were
written by hand for the timing rules of the sequencer (the clear of ``I_timing`` on a loss of lock, the timing
limit in LOCKED and the compare with the negated limit), and ``test_loops[31]`` kills each of them.

Rows m052 to m059 were drawn by ``scripts/draw_mutants.sh`` across the branch-metric, loop, sequencer and
discriminator units after the symbol-domain carrier phase went in, two per unit. In their first run m053 (the
reset value of the branch metrics' ``epoch_q``) and m057 (the reset value of the sequencer's flag for a nonzero
slope limit) survived. m053 is waived as equivalent (``dv/mutants/waivers.tsv``). ``configured_q`` forces the
adoption that writes ``epoch_q`` before ``adopt`` can read it, and ``dv/formal/cw_branch_metric_m053.sby`` proves
this by k-induction (see "Formal proofs"). The reset stays, because ``epoch_q`` is control state. The flag of m057 only repeated ``slope_limit_q != 0``
of the same epoch, so the sequencer now derives it from the limit register and the flop is gone, and with its
line the row left the table. eqy proved 330 of the 331 partitions of ``cw_acq_seq`` equal for m057 and could
not decide the partition of the flag on its own.

The ARTM acquisition moved the lines of 33 rows in nine files, and each of those rows kept its text and took
the new line number. Where the text occurs more than once in its file, we followed the row's own line through
``git diff`` of the RTL since the table last matched it. For three rows that is not the occurrence nearest the
old number: m034 stays on the runner loop of ``cw_acs.sv`` (line 527, the new fine-step loop at 477 is nearer),
m043 on the second write of ``angle_history_q`` in ``cw_freq_disc.sv`` (421, not 419), and m052 on the reset of
the turn jobs in ``cw_branch_metric.sv`` (354, not the carrier-phase queue at 313). Row m042 (the turn of
``cw_freq_disc.sv`` times four) left the table, because the ARTM estimate split that line into ``angle_turn``
and a separate shift.

Rows m060 to m068 were then drawn by ``scripts/draw_mutants.sh`` over the six units of the acquisition, two
each for the sequencer and the loops and one for each of the other four units, half of them in control logic.
The script draws from every line of a unit and cannot be held to the lines that the acquisition added, so of
the rows kept only m060 (``seq_surv_locked``) lies on such a line. m065 swapped the port name ``previous_decision_entry`` of
``cw_branch_metric.sv`` for another name, because the script takes any name containing ``_en`` for an enable.
It did not build, so it left the table and m068 was drawn in its place. The sequencer and loop rows name
``test_loops_artm_acq[72]``, and the freq_disc and interp rows name their whole bench, because the drawn line
could be in any of its cases.

``scripts/draw_mutants.sh --since COMMIT`` holds a draw to the lines that ``git diff -U0 -w COMMIT`` shows as
added or changed in the unit's files, so a draw can be aimed at new logic. A trial draw with ``--since d9bbbbf``
(the commit before the ARTM acquisition) was made in a working copy and run there before any commit, which the
table's own rule does not allow, so none of its rows is in the table. It drew 19 lines over the sequencer,
interpolator, loops, discriminator, branch-metric lanes and ACS. Twelve were killed by the unit test each named
(the estimate rank, the cell judgement and dwell end, the slip count and first active interpolant, the K_f slot,
the estimate wait, the estimate entries of the discriminator, the fine-phase lookup and clamp in the lanes and
the fine step of the ACS). Four did not build, three of them through the script's ``_en`` rule. Three survived:
the reset values of ``timing_hold_q`` and ``psp_q`` in ``cw_sync_loops.sv`` and of ``acq_enable_q`` in
``cw_acs.sv``. Each flop is read only after a flag that the same write sets, so by reading the RTL each fault is
equivalent, but no proof was made, and the two waivers are taken. A draw for the table must be committed before
its first run, with the three proved equivalent or killed, and is left for the next release.

The table now holds 61 rows, m001 to m068 without m002, m013, m015, m024, m042, m057 and m065, every one of a
unit in ``dv/mutants/units_ci.txt``. Rows m002, m013 and m015 left earlier because their lines are gone. The
33 moved rows and the 8 new ones ran with ``scripts/run_mutants.sh`` and their ids, in three runs on four cores (the seven
``test_detector`` rows and m068 on their own): 39 were killed, m035 and m053 survived as waived, and m065 did
not build. Every new row was killed by the test it names. The 20 rows whose lines did not move were not run
in those runs, and the ``make mutants-ci`` of commit 2e6bda0 ("CI time") later ran every row of the table.
Row m035 later moved up one line, when the tail term of the decision unit joined the ARTM decision block, and
both waiver proofs (``cw_branch_metric_decision.sby`` and ``cw_branch_metric_m053.sby``) passed again on that
RTL (commit d26ee24).

.. list-table:: New rows
   :header-rows: 1
   :widths: 10 16 40 14 20

   * - row
     - unit
     - fault
     - kind
     - result
   * - m060
     - ``cw_acq_seq``
     - ``seq_surv_locked`` on ``!=`` instead of ``==`` LOCKED
     - control
     - killed
   * - m061
     - ``cw_acq_seq``
     - ``retry_q`` set on a restart
     - data
     - killed
   * - m062
     - ``cw_sync_loops``
     - ``agc_subsample_q`` on ``!=`` instead of ``==`` TRACK
     - control
     - killed
   * - m063
     - ``cw_sync_loops``
     - ``busy_q`` set at reset
     - data
     - killed
   * - m064
     - ``cw_acs``
     - ``if (valid_s6)`` inverted
     - control
     - killed
   * - m066
     - ``cw_freq_disc``
     - ``valid_t2`` set at reset
     - control
     - killed
   * - m067
     - ``cw_interp``
     - ``value3`` with ``- difference_01``
     - data
     - killed
   * - m068
     - ``cw_branch_metric``
     - ``issuing_q`` cleared instead of set (``cw_branch_metric_artm.sv``)
     - data
     - killed

``scripts/run_mutants.sh`` applies each row to its own copy of the repository in ``build/mutants/<id>`` and runs
there only the test named in the row, so only that test's bench is built. A row counts as killed only when its
test fails on the mutant and passes on an unchanged copy. The unchanged copy is shared by every test of the
table, so each bench is built once there, and the rows start longest test first by ``dv/test_times.tsv``.
``make mutants-ci`` runs one row per core (``MUTANT_JOBS``), each compiled with one job. ccache keeps the
objects of every generated file that the changed line does not reach, so a mutant recompiles only the rest.

Loop-delay margin
-----------------

The loop delay ``L`` of each mode rests on a cycle margin (:doc:`numerics`, "Feedback timing"). The ``margin_``
top-level tests read it with a probe of the meter in ``dv/tb/top/meter_margin.py``. For every loop event the
probe takes the edge at which the event enters the meter's queue and the edge at which the meter releases the
sample that carries it, and their distance is the margin. A release that waited for its event shows a margin
of 1. Events passed over where ``L`` shrinks are not counted. The source sends a sample every 6 cycles and
the sink never stalls.

The figures below are from ``make test TESTS=dv/tb/top/test_top.py PYTEST_FLAGS="-k margin_ -s"``, 800
symbols at Eb/N0 20 dB with 0.1 % carrier offset, all bits identical to the model and no sample discarded.

.. list-table::
   :header-rows: 1
   :widths: 34 14 14 14 12 12

   * - mode, samples per symbol, windows
     - events
     - below 12 cycles
     - least (cycles)
     - median
     - rule met
   * - SOQPSK-MIL, 4
     - 793
     - 0
     - 89
     - 95
     - yes
   * - SOQPSK-MIL, 8
     - 794
     - 0
     - 239
     - 245
     - yes
   * - SOQPSK-TG, 4, short windows
     - 798
     - 0
     - 26
     - 32
     - yes
   * - PCM/FM, 4, short windows
     - 790
     - 0
     - 25
     - 31
     - yes
   * - PCM/FM, 8, full windows
     - 791
     - 0
     - 81
     - 87
     - yes
   * - ARTM, 8
     - 796
     - 0
     - 77
     - 83
     - yes

The margins come in steps of the 6-cycle sample period, because a release waits for its sample. The SOQPSK-TG
row is from the design with the symbol-domain carrier phase and ``L = 10``. With ``L = 9``, before the carrier
phase, 27 of 800 events were below 12 cycles (least 9, median 15), which missed the rule, and the carrier phase
then lengthened the SOQPSK preparation by 7 cycles. The other rows were measured before the carrier phase and
not repeated, except as pass or fail of their tests.

Acquisition in the model
------------------------

The top-level lock tests run only a few starts, so the lock rate is measured in the bit-exact model with
``make acquisition`` (``cwmodel.acquisition``). Each SOQPSK mode gets 200 starts at Eb/N0 = 12 dB, half at 4
and half at 8 samples per symbol, PCM/FM at h = 0.7 gets 400 (200 at each rate) and PCM/FM at h = 0.55 and
h = 0.9 get 50 each, all with random carrier phase and timing, a carrier offset drawn uniformly within +-2 % of
the symbol rate and a rate error of +100 or -100 ppm. The first four starts take +2 % and -2 % at both rates. A
start counts when the sequencer reaches LOCKED within 3,000 symbols and the lock is a true one: the channel
stays in LOCKED for the next 1,000 symbols, and at the end of them the NCO frequency is within 0.1 % of the
symbol rate of the carrier offset and the timing integrator within 300 ppm of the rate error. A declared lock
that fails this check is reported as a false lock. Its lock time is the first symbol in LOCKED. A mode joins
the sweep with one entry in ``cwmodel.acquisition.MODES`` once the channel model runs it. With 2 processes
(``JOBS``) a SOQPSK mode takes 3 to 5 minutes. The target fails when any start, random or fixed, misses.

Every run also reports the carrier error at the end of each FREQ_ACQ, over all starts and at each rate,
read from the NCO frequency at the sample where the last correction of that state reaches it, and four fixed
starts per mode with the timing half a symbol off at +2 % and -2 % at both rates (starts 1000 to 1003). For SOQPSK-TG it repeats the line of
random starts 25 and 52, which traces of the frequency aid followed. ``--settings aid`` runs the former
SOQPSK settings with the cross-product FLL and the frequency aid (``cwmodel.fixed_settings.AID_ACQUISITION``)
in place of the recommended ones.

The figures below are from ``make acquisition``, with times in symbols over the starts that lock in time. The
recommended settings (:doc:`interface`) are those of the top-level tests. The first four rows were measured
before the true-lock check existed and count every declared lock, so they overstate those settings. The rows
marked "rerun" were measured by the same code as ``make acquisition`` (``cwmodel.acquisition``) with the earlier
settings put back into ``cwmodel.fixed_settings``. Their starts see a different noise draw, because the
received signal is now 1,000 symbols longer. The "first aid study" settings differ from the recommended ones
in an aid dwell of 250 symbols, a phase dwell of 650, a lock-off threshold of 0.3 and ``fll_shift`` 16 at 8
samples per symbol.

.. list-table::
   :header-rows: 1
   :widths: 26 16 30 14 14

   * - settings
     - mode
     - locked within 3,000 symbols (4 and 8 samples per symbol)
     - median
     - worst
   * - earlier test settings (no aid), declared locks
     - SOQPSK-MIL
     - 141 of 200 (73 and 68)
     - 1,267
     - 2,916
   * - earlier test settings (no aid), declared locks
     - SOQPSK-TG
     - 143 of 200 (77 and 66)
     - 1,326
     - 2,918
   * - earlier aid settings, declared locks
     - SOQPSK-MIL
     - 197 of 200 (99 and 98)
     - 851
     - 2,947
   * - earlier aid settings, declared locks
     - SOQPSK-TG
     - 174 of 200 (90 and 84)
     - 881
     - 2,901
   * - earlier test settings, rerun, true locks (declared)
     - SOQPSK-MIL
     - 126 of 200 (70 and 56), declared 131
     - 1,238
     - 2,904
   * - earlier test settings, rerun, true locks (declared)
     - SOQPSK-TG
     - 128 of 200 (72 and 56), declared 131
     - 1,358
     - 2,920
   * - first aid study, rerun, true locks (declared)
     - SOQPSK-MIL
     - 187 of 200 (93 and 94), declared 194
     - 774
     - 2,884
   * - first aid study, rerun, true locks (declared)
     - SOQPSK-TG
     - 162 of 200 (83 and 79), declared 166
     - 794
     - 2,820
   * - recommended without the timing clear and limit, true locks (declared)
     - SOQPSK-MIL
     - 194 of 200 (98 and 96), declared 197
     - 737
     - 2,772
   * - recommended without the timing clear and limit, true locks (declared)
     - SOQPSK-TG
     - 160 of 200 (77 and 83), declared 169
     - 1,026
     - 2,862
   * - aid settings (former recommended), true locks (declared)
     - SOQPSK-MIL
     - 194 of 200 (98 and 96), declared 197
     - 737
     - 2,772
   * - aid settings (former recommended), true locks (declared)
     - SOQPSK-TG
     - 160 of 200 (78 and 82), declared 168
     - 1,026
     - 2,862
   * - frequency discriminator, two-state trellis, true locks (declared)
     - SOQPSK-MIL
     - 196 of 200 (99 and 97), declared 200
     - 814
     - 2,870
   * - frequency discriminator, two-state trellis, true locks (declared)
     - SOQPSK-TG
     - 183 of 200 (94 and 89), declared 184
     - 977
     - 2,998
   * - frequency discriminator, four-state trellis, SOQPSK-MIL lock-off 0.4 and limit 300 ppm, true locks
       (declared)
     - SOQPSK-MIL
     - 192 of 200 (97 and 95), declared 200
     - 781
     - 2,845
   * - frequency discriminator, four-state trellis, phase step in the NCO, true locks (declared)
     - SOQPSK-MIL
     - 200 of 200 (100 and 100), declared 200
     - 784
     - 2,845
   * - frequency discriminator, four-state trellis, phase step in the NCO, true locks (declared)
     - SOQPSK-TG
     - 192 of 200 (95 and 97), declared 192
     - 923
     - 2,897
   * - recommended (symbol-domain carrier phase, acquisition ``Kp`` 0.2, slope rule), true locks (declared)
     - SOQPSK-MIL
     - 200 of 200 (100 and 100), declared 200
     - 764
     - 1,700
   * - recommended (symbol-domain carrier phase, acquisition ``Kp`` 0.2, slope rule), true locks (declared)
     - SOQPSK-TG
     - 200 of 200 (100 and 100), declared 200
     - 830
     - 1,830

The last two rows are the design as it stands, measured by ``make acquisition JOBS=2`` (534 s
and 278 s on a loaded machine) with the carrier phase of :doc:`numerics` ("Symbol-domain carrier phase"), the
slope windows that start after the aid and ``L`` and the settings of :doc:`interface`. The SOQPSK-TG row was
measured again with its tracking gain of 0.01, its acquisition integrator at ``Kp / 50`` and its slope limit
of 0.05 % (``python -m cwmodel.acquisition --mode soqpsk_tg --processes 3``, the SOQPSK-TG part of ``make
acquisition``, 144 s), where the 200 starts ran 203 FREQ_ACQ states and the four fixed starts locked at
symbols 702 to 856. With the former tracking gain of 0.02 it gave a median of 769 and a worst of 1,779 symbols, and
the rest of this paragraph describes that run. Every start locks on its
first attempt except one SOQPSK-MIL start and three SOQPSK-TG starts, which lock on their second (worst 1,700
and 1,779 symbols). Before the slope windows waited for ``L`` the same run gave medians of 756 and 770 and a
SOQPSK-MIL worst of 1,692. The carrier error at the end of the first FREQ_ACQ is 0.27 % rms for
SOQPSK-MIL (worst 0.75 %) and 0.58 % rms for SOQPSK-TG (worst 2.06 %), as before, since the discriminator did
not change. The phase loop now pulls in what it leaves. All eight fixed starts lock, at symbols 764 to 846. The
two rows before them are the previous design, with the proportional phase step in the NCO, acquisition ``Kp``
0.04 and no slope rule. Of those rows, the
eight SOQPSK-TG misses all time out, with the carrier still 0.3 % to 1.9 % off at the end of most of their
FREQ_ACQ states. The row before them had eight SOQPSK-MIL misses that reached LOCKED between symbols 629 and
1,629 and left it once within the check. Five were locks declared with the carrier still 0.09 % to 0.42 % off
and ``M`` between 0.43 and 0.55, and three were true locks that entered TRACK with the timing about 0.2 symbol
off and whose ``I_timing`` overshot the 300 ppm limit (traced by a probe script that repeats
``cwmodel.acquisition.run_start`` with the trace kept). The SOQPSK-MIL lock-off threshold of 0.5 and limit of
700 ppm remove both. The carrier error at the end of the first FREQ_ACQ is 0.27 % rms for SOQPSK-MIL (median
0.18 %, 90 % within 0.44 %) and 0.59 % rms for SOQPSK-TG (median 0.39 %, 90 % within 0.96 %), 0.28 % and
0.25 % for SOQPSK-MIL at 4 and 8 samples per symbol. All eight fixed starts with the timing half a symbol off
lock, at symbols 744 to 1,008.

The last two rows have ``I_timing`` cleared on a reacquisition or a loss of lock and ``timing_limit`` at 300
ppm (:doc:`numerics`, "Acquisition pull-in"). The two rows before them were measured on the same code without
either. Without them, two SOQPSK-MIL and five SOQPSK-TG starts ended in the fast-clock false lock (the timing
integrator 374 to 744 ppm off the source at the end of the check). With them, none did. The SOQPSK-MIL misses
are three timeouts and three false locks. One of these has the carrier 0.7 % off, and the other two lost their
lock during the check and were reacquiring at its end. The eight SOQPSK-TG false locks are five with the
carrier 0.9 % to 2.6 % off, all of which lost their lock within the check, and three that lost their lock and
found the carrier and rate again by its end. The SOQPSK-TG rows were measured with its loop delay of 9 symbols
(:doc:`numerics`, "Feedback timing"). With the former delay of 8 symbols it was 168 of 200, of whose misses 27
timed out and 5 were false locks.
The aid rows were measured again with ``make acquisition ACQUISITION_FLAGS="--starts 200 --settings aid"``
after the timing integrator was cleared on reacquisition, with the same figures. With the aid settings the
carrier error at the end of FREQ_ACQ is 0.95 % rms for SOQPSK-MIL and 0.99 % for SOQPSK-TG, and with the
frequency discriminator 0.26 % and 0.58 % (median 0.20 % and 0.40 %, 90 % of the ends within 0.42 % and
0.96 %). All four fixed starts with the timing half a symbol off lock in both modes, at symbols 721 to 1,779
for SOQPSK-MIL and 721 to 1,701 for SOQPSK-TG. The traced SOQPSK-TG starts 25 and 52 lock at 812 and 2,035.
With the discriminator the SOQPSK-MIL misses are four locks lost within the 1,000 symbols of the check, and
of the SOQPSK-TG misses 16 time out and one is a false lock.

Of the SOQPSK-MIL misses with the aid settings, three time out and three are false locks, two of them with the
carrier 1.0 % and 1.4 % off.

We chose the discriminator settings from these variants of the recommended ones, run over the same 200
starts per mode by a probe script that replaces the settings of ``make acquisition --settings aid``, which is
not a make target. The rms column is the carrier error at the end of every FREQ_ACQ.

=============================================== ========================= =========================
variant                                         SOQPSK-MIL, locked (rms)  SOQPSK-TG, locked (rms)
=============================================== ========================= =========================
recommended (gain 0.015, dwells 500 and 500)    196 (0.26 %)              183 (0.58 %)
SOQPSK-TG gain 0.03                             as recommended            154 (0.84 %)
SOQPSK-TG gain 0.0075                           not run                   187 (0.56 %)
dwells 600 and 400                              192 (0.28 %)              177 (0.55 %)
dwells 600 and 400, SOQPSK-TG gain 0.0075       not run                   182 (0.51 %)
=============================================== ========================= =========================

A SOQPSK-TG gain of 0.0075 locked four more random starts, but the fixed start at -2 % and 8 samples per
symbol then timed out and the other three ended their first FREQ_ACQ 0.55 % to 1.14 % off, because the lower
gain leaves part of a 2 % offset. We kept 0.015, which locks all four. The SOQPSK-TG row was measured with its loop delay of 9 symbols (:doc:`numerics`, "Feedback timing"). With the
former delay of 8 symbols it was 168 of 200, of whose misses 27 timed out and 5 were false locks.

We chose the recommended settings by changing the first aid study one step at a time. These figures come from
a probe script that calls ``cwmodel.acquisition.run_start`` with the changed settings on the first 100 starts
(the 200 starts of the kf row), which is not a make target. The first 100 starts lock 95 (SOQPSK-MIL) and 81
(SOQPSK-TG) times with the first aid study.

==================================================================== =============== ===============
change to the first aid study                                        SOQPSK-MIL      SOQPSK-TG
==================================================================== =============== ===============
``kf`` 0.03, 200 starts                                              180 of 200      135 of 200
timing ``Kp`` 0.005 in acquisition                                   86              73
lock-off 0.45                                                        97              81
``fll_shift`` 17 at 8 samples per symbol                             96              82
lock-off 0.45, ``kf`` 0.03                                           90              not run
lock-off 0.45, ``kf`` 0.02, ``fll_shift`` 17 at 8                    91              78
lock-off 0.45, ``fll_shift`` 17 at 8, aid dwell 300, phase dwell 700 100             81
the same with lock-off 0.5 for SOQPSK-TG                             not run         84
==================================================================== =============== ===============

The last row was the recommended SOQPSK-TG setting of this study. For SOQPSK-MIL the study took a lock-off
threshold of 0.4, because 0.45 cost a lock loss in its hold run at 9.0 dB. Over 200 starts ``make acquisition``
locked 195 SOQPSK-MIL starts with 0.45 and 194 with 0.4. The recommended settings of :doc:`interface` now put the
lock-off threshold at 0.5 in both SOQPSK modes, for the reason given in :doc:`numerics` ("Lock-off threshold").

``make acquisition ACQUISITION_FLAGS="--hold 100000"`` runs one start per mode and rate (1.3 % offset,
+100 ppm) for 100,000 symbols at the Eb/N0 of BER 1e-4 (9.0 dB for SOQPSK-MIL and 9.4 dB for SOQPSK-TG) and
reports the first lock, the lock losses, the lock metric in LOCKED, the loop errors at the end and the largest
``|I_timing|`` in LOCKED.

=========== =============== ========= =========== =============== =================== ================== ==============
mode        samples/symbol  Eb/N0     first lock  lock losses     M in LOCKED, mean   frequency and rate largest
                                                                  and least           error at the end   ``|I_timing|``
=========== =============== ========= =========== =============== =================== ================== ==============
SOQPSK-MIL  4               9.0 dB    700         0 in 100,000    0.69, 0.63          +0.004 %, +76 ppm  244 ppm
SOQPSK-MIL  8               9.0 dB    783         0 in 100,000    0.69, 0.60          +0.003 %, +78 ppm  251 ppm
SOQPSK-TG   4               9.4 dB    1,865       0 in 100,000    0.69, 0.60          -0.001 %, -3 ppm   221 ppm
SOQPSK-TG   8               9.4 dB    1,150       0 in 100,000    0.69, 0.60          -0.001 %, -5 ppm   220 ppm
PCM/FM      4               7.5 dB    818         0 in 100,000    0.63, 0.57          +0.001 %, -48 ppm  181 ppm
PCM/FM      8               7.5 dB    818         0 in 100,000    0.63, 0.57          -0.000 %, -59 ppm  181 ppm
=========== =============== ========= =========== =============== =================== ================== ==============

The rows were measured with the symbol-domain carrier phase and the recommended settings of :doc:`interface`
(acquisition ``Kp`` 0.2 and 0.15, the slope rule), by ``make acquisition JOBS=1
ACQUISITION_FLAGS="--hold 100000"`` for SOQPSK (16 minutes on a loaded machine) and ``python -m
cwmodel.acquisition --mode pcm_fm --hold 100000 --processes 2`` for PCM/FM. The SOQPSK rows come from the model
of commit d7be0e2, with the final sequencer rule (slope windows that start after the aid and ``L``, the
extension of a held lock, the derived slope flag), the discriminator gated by the FLL run flag and the
SOQPSK-TG loop delay of 10 symbols. The SOQPSK-TG rows were run again with its tracking gain of 0.01 (``python
-m cwmodel.acquisition --mode soqpsk_tg --hold 100000 --processes 2``), where the start at 4 samples per
symbol locks on its second attempt. With the gain of 0.02 they had locked at 853 and 1,088 with a least ``M``
of 0.63 and 0.65 and ``|I_timing|`` up to 224 and 222 ppm. The PCM/FM rows come from an earlier model, with the slope windows that
start after the aid and ``L``, and were not run again. Before the sequencer rule the SOQPSK
first locks were 692, 794, 1,793 (on a second attempt) and 982, with a least ``M`` of 0.56, 0.61, 0.64 and
0.65, and the PCM/FM first locks 730 and 720 with a least ``M`` of 0.51 and 0.53. With the phase step in the
NCO the first locks were at 632, 782, 1,794, 2,049, 1,037 and 926, the least ``M`` 0.60, 0.57, 0.64, 0.65,
0.54 and 0.53, and none lost its lock either. The errors at the
end are the NCO frequency against the carrier offset, in percent of the symbol rate, and the timing integrator
against the +100 ppm of the source. The largest ``|I_timing|`` is in ppm of ``counter_step``. The former
PCM/FM rows gave the integrator itself in this column (+54 and +42 ppm).

The PCM/FM rows come from ``python -m cwmodel.acquisition --mode pcm_fm --hold 100000``, because
``ACQUISITION_FLAGS`` reaches only the SOQPSK step of ``make acquisition``, and
7.5 dB is the Eb/N0 of BER 1e-4 of the PCM/FM channel in ``make ber``. Before the symbol-domain carrier
phase, another draw of data and noise (``--seed 2``, not run again since) gave the same result, with first locks at symbols 792 and 1,864, no lock loss and a least ``M``
of 0.53 and 0.54 at 4 and 8 samples per symbol. The model test
``test_holds_lock_from_acquisition_at_the_operating_point`` runs 16,000 symbols from the same start at 4 samples
per symbol (a shorter signal, so other data and noise) and fails on a lock loss or a first lock after symbol
3,000. With the former PCM/FM settings it fails, because its first lock comes at symbol 7,494.

PCM/FM runs in the same sweep with its recommended settings (:doc:`interface`), the short windows at 4
samples per symbol and the full ones at 8. At h = 0.55 and h = 0.9 the channel gets the tables that
``cwmodel.pcmfm.design_tables`` gives for the signal's own index (``fixed_settings.pcmfm_config``), since a
PCM/FM index far from 0.7 is a corner case of the requirements. The table gives the PCM/FM steps of ``make
acquisition`` (``python -m cwmodel.acquisition --starts 400 --mode pcm_fm``, then ``--starts 50 --mode
pcm_fm_h0.55 pcm_fm_h0.9``) on the model of commit 02e6720, each on one process of a loaded machine (1,864 s
for h = 0.7, 165 s and 290 s for the others).

======== ================================================== ======= =======
index    locked within 3,000 symbols (4 and 8 samples per   median  worst
         symbol)
======== ================================================== ======= =======
0.7      400 of 400 (200 and 200), declared 400             754     829
0.55     50 of 50 (25 and 25), declared 50                  754     1,704
0.9      50 of 50 (25 and 25), declared 50                  754     831
======== ================================================== ======= =======

Every declared lock is a true one, and all twelve fixed starts (four per index) lock at symbol 754.
Every start locks on its first attempt except start 42 at h = 0.55 (4 samples per symbol, +1.78 %), which
we traced with a probe script that repeats ``cwmodel.acquisition.run_start`` with the trace kept. Its first
FREQ_ACQ ended with the carrier 2.6 % off, and in PHASE_ACQ the phase loop with the frequency aid carried the
NCO further away, to about 5 % off, while ``M`` stayed near 0.15. The phase dwell ran out at symbol 950. The
second FREQ_ACQ ended 1.9 % off, the phase loop pulled that in within 150 symbols, and the start reached
LOCKED at symbol 1,704 and held it, with the carrier within 0.001 % and the timing integrator at -89 ppm
against the -100 ppm of the source at the end of the check. The retry is the sequencer's normal path, so
no setting was changed for it.

The carrier error at the end of the first FREQ_ACQ is 1.5 % rms at h = 0.7 (median 0.94 %, worst 5.65 %),
1.1 % at h = 0.55 and 1.7 % at h = 0.9, far more than in SOQPSK. The cross-product FLL settles on the mean
instantaneous frequency, which in PCM/FM carries the data (+-h/2 cycles per symbol), and the phase loop with
the frequency aid pulls in what it leaves. Before this sweep the PCM/FM lock figure came from ``python -m
cwmodel.lock_fixed --starts 52`` (2 % and 100 ppm in turn with both signs), which locked 52 of 52 starts at
4 samples per symbol (median 754, worst 818) and, before the slope windows waited for the aid and ``L``,
24 of 24 at 8 (worst 808).

ARTM acquisition misses its target (:doc:`known_issues`), so the ARTM hold starts from a channel that finds its
lock with the phase loop alone. ``python -m cwmodel.lock_sweep --hold 100000`` runs the recommended ARTM settings
with the FLL frozen and a FREQ_ACQ of one symbol, on the right parity and timing, with a carrier offset of
0.1 % of the symbol rate that the phase loop pulls in and a source at +100 ppm, for 100,000 symbols at 10.0 dB.
That is the Eb/N0 of BER 1e-4 of the ARTM detector model (9.96 dB in ``python -m cwmodel.fixed_artm --bits
200000 --ebn0 9.5 10 10.5``). ``--first-seed`` draws other data and noise and ``--offset`` sets the carrier
offset in percent. The noise is added at the transmitter's rate, so both rates of one seed see the same data
and noise. The runs below are of the model at commit 7015224, with the tracking gain of 0.02 at a damping of
1 and the slower ARTM lock filter in LOCKED (:doc:`numerics`, "ARTM phase loop" and "ARTM lock metric").

======= ======== =============== =========== ============ ============= ===================
seed    offset   samples/symbol  first lock  lock losses  parity flips  M in LOCKED, mean
                                                                        and least
======= ======== =============== =========== ============ ============= ===================
1000    0.1 %    8               2,741       0            4             0.58, 0.47
1000    0.1 %    4               2,743       0            4             0.58, 0.45
1001    0.1 %    8               280         0            0             0.59, 0.47
1001    0.1 %    4               275         0            0             0.58, 0.47
1002    0.1 %    8               385         0            0             0.58, 0.46
1002    0.1 %    4               385         0            0             0.58, 0.46
1000    0        8               353         0            0             0.58, 0.44
1000    0        4               350         0            0             0.58, 0.44
1001    0.2 %    8               368         0            0             0.58, 0.45
1001    0.2 %    4               394         0            0             0.58, 0.45
======= ======== =============== =========== ============ ============= ===================

The rows without an offset (``--offset 0``) repeat the former hold, in which the former settings lost their
lock at symbol 63,675 (below). The least ``M`` stands against the lock-off threshold of 0.38. Seed 1000 at
0.1 % missed its first lock at the end of the first dwell (``M`` reached 0.47 by symbol 300), and the wrong
parity of the retry then dragged the NCO and the timing away, so it locked on a later attempt
(:doc:`known_issues`).

The former settings (a tracking gain of 0.01 at a damping of 1/sqrt(2) and the 128-symbol filter in LOCKED)
were traced at commit 71c5d09 with ``python -m cwmodel.artm_tracking hold --sps 4 8 --window 500`` and a probe
script over the same records. Without a carrier offset (the former hold) seed 1000 lost its lock at symbol
63,675 at both rates. Neither the carrier nor the timing moved there and no bit was wrong, but ``d*`` averaged
0.70 to 0.88 of its mean over 150 symbols and took ``M`` below 0.38. The channel needed 1,800 and 3,400 symbols
and three and five parity flips to lock again at 4 and 8 samples per symbol, with 654 and 1,406 bit errors.
Seed 1002 lost its lock the same way near symbol 32,690, and seed 1001 held with a least ``M`` of 0.42. With the
lock-off threshold at 0 the least ``M`` of seeds 1000 and 1002 was 0.375 and 0.377, and the 256-symbol filter in
LOCKED takes the same records to 0.44. With a carrier offset the former tracking gain lost locks to slips after
TRACK began. In one of the eight starts that locked at +-0.1 % (10 dB, random carrier phase, the FLL frozen)
the lock slipped three times with 18 bit errors and was lost. A trace of that start on a record of 1,000
symbols (other data and noise) showed the cause: the loop slipped by pi/8 in the 40 symbols before TRACK,
``I_phase`` fell from 0.12 % to 0.001 % with it, and TRACK then held the NCO 0.09 % off the 0.1 % carrier until
the lock was lost. The starts of both gains are compared in :doc:`numerics` ("ARTM phase loop").

The error bursts of ARTM tracking at 12 dB that ``test_parity_retry_flips_once_then_locks`` showed with the
phase step in the NCO (seed 3, 17 bit errors in the 327 symbols after lock) had the same cause. The test puts in
a carrier offset of 0.1 % with the FLL frozen, and PHASE_ACQ after the parity flip left the NCO 0.09 % to 0.10 %
off in LOCKED, so the carrier turned by pi/8 every 60 to 70 symbols while the timing stayed within 0.04 symbol.
With the symbol-domain carrier phase ``python -m cwmodel.artm_tracking retry --seeds 3 204 --sps 8 --offset
0.1`` locks seed 3 at symbol 712 and seed 204 (the top-level test) at 677 with either tracking gain. With the
former gain (``--kp-trk 0.01 --damping-trk 0.7071``) seed 3 has 4 bit errors in the 388 symbols after its lock,
soon after LOCKED begins, with the NCO within 0.02 % and no step of pi/8, and seed 204 none. With the gain of
0.02 neither has a bit error after its lock.

``make ber`` also runs the SOQPSK channel from acquisition (``--acquire``), with the recommended settings, in
frames of 10,000 symbols of which the first 5,000 are not counted, beside the usual run that starts in
LOCKED. The frames have no carrier offset and no rate error. Because the timing loop can settle a few symbols
away during acquisition, each frame is scored at the best offset within +-64 symbols. ``--trace`` adds a line
a frame with the first lock, the attempt whose lock holds to the end, the carrier and ``I_timing`` at the
start of its TRACK, the largest ``|I_timing|`` and the spread of the carrier phase over the counted symbols,
and the bit errors of both detectors. The lock column counts the lock losses and reacquisitions of all frames,
and no frame had ``M`` below the lock-off threshold in its counted symbols.

SOQPSK-TG was run on 1.0e6 bits a point (203 frames) with the SOQPSK-TG tracking gain of 0.01, ``python -m
cwmodel.ber_fixed --bits 1000000 --processes 3 --frame-symbols 10000 --settle 5000 --mode soqpsk_tg
--acquire --trace`` (1,036 s), which gives the same SOQPSK-TG frames as the step of ``make ber``. It passes,
+0.14 dB (9.47 and 9.61 dB). SOQPSK-MIL was run the same way with ``--mode soqpsk_mil`` (701 s) and passes
at +0.11 dB (8.90 and 9.01 dB). The last column is the reduced run of 5.0e5 bits a point (102 frames) on the
model of commit d7be0e2 with the former SOQPSK-TG tracking gain of 0.02, ``python -m cwmodel.ber_fixed --bits
500000 --processes 2 --frame-symbols 10000 --settle 5000 --mode soqpsk_mil soqpsk_tg --acquire``, which gave
SOQPSK-MIL +0.11 dB as well (8.96 and 9.07 dB).

=========== ========= ============= ============= ======== ===================
mode        Eb/N0     float BER     fixed BER     lock     fixed BER, 5.0e5
                                                           bits, TG gain 0.02
=========== ========= ============= ============= ======== ===================
SOQPSK-MIL  8.5 dB    2.14e-4       2.75e-4       14       2.1e-4
SOQPSK-MIL  9.0 dB    8.2e-5        1.02e-4       11       1.23e-4
SOQPSK-MIL  9.5 dB    4.0e-5        3.4e-5        8        2.8e-5
SOQPSK-TG   9.0 dB    1.86e-4       2.02e-4       25       1.91e-4
SOQPSK-TG   9.5 dB    9.6e-5        1.24e-4       14       1.39e-4
SOQPSK-TG   10.0 dB   4.0e-5        4.5e-5        16       7.2e-5
=========== ========= ============= ============= ======== ===================

SOQPSK-TG had missed the 0.25 dB check at the tracking gain of 0.02, +0.32 dB (9.43 and 9.75 dB on 5.0e5 bits a
point), about twice its loss in the run that starts in LOCKED. The traced frames showed that acquisition was not
the cause (:doc:`numerics`, "Tracking gain"). Every frame had locked by symbol 2,785, with the carrier within
0.27 % at the start of the TRACK that held and no quarter turn in the counted symbols, and the same frames taken
straight to LOCKED made the same bit errors in all but three frames a point. On those frames the tracking loops
lost 0.3 dB, where the run of ``make ber`` in tracking, on other frames, measured 0.15 dB at the same gain
(0.08 dB at 0.01). With both loops open the bit-exact channel made exactly the 46 errors of the float detector at
9.5 dB, so the loss was the loop noise, most of it from the phase loop. At a tracking gain of 0.01 the first 102
frames of each point make 94, 54 and 30 errors at 9.0, 9.5 and 10.0 dB, against 96, 70 and 36 before, and the
float detector 84, 46 and 24. In the run of 1.0e6 bits every frame locked by symbol 3,086 and held from symbol
2,958 at the latest, 560 of the 609 frames on the first attempt, with the carrier within 0.18 % at the start of
TRACK and ``|I_timing|`` at most 140 ppm in the counted symbols. The top-level SOQPSK-TG tests take the new
settings through ``stimulus.channel_config``, and all eight passed with them (``make test TESTS=dv/tb/top SHARDS=1
JOBS=1 PREBUILD_JOBS=1 PYTEST_FLAGS="-k tg_"``, 408 s), as did the model tests of the channel, the sequencer, the
discriminator, the phase pull-in and ``ber_fixed``. The four other top-level tests that run a SOQPSK-TG channel
with these settings passed as well (``PYTEST_FLAGS="-k 'two_underflows or four_channels or power_states_beside
or mode_and_depth'"``, ``SHARDS=2``). The power run of ``make power``, which holds a SOQPSK-TG channel, was not
repeated.

The PCM/FM channel runs from acquisition in the same frames, on the bits of ``BER_FLAGS``, and each frame is
scored at the best offset within +-2 symbols as in the run from LOCKED. The table gives the step of ``make
ber`` on 1.0e6 bits a point (203 frames, ``python -m cwmodel.ber_fixed --bits 1000000 --frame-symbols 10000
--settle 5000 --mode pcm_fm --acquire --processes 2 --float-ebn0 8.5``) on the model of commit 02e6720, beside
the former run of 1.0e5 bits a point on the model of commit d7be0e2 and the run with the phase step in the
NCO. The lock column counts the lock losses and reacquisitions of all frames of a point. The step ran in two
parts on a loaded machine, the command above stopped once its 7.0 dB point was done (1,900 s of CPU), and
then the same with ``--ebn0 7.5 8.0 --float-ebn0 8.5 --processes 3`` (3,061 s wall). A frame draws its data
and noise from the seed, the point and the frame number alone, so the two parts give exactly the frames of
the single step, and its check (``cwmodel.ber_fixed.evaluate``) passes on their tallies taken together.

============ ============= ============= ====== ============= ============= =========
Eb/N0        float BER     fixed BER     lock   fixed BER,    fixed BER,    lock,
                                                1.0e5 bits    phase step    phase step
============ ============= ============= ====== ============= ============= =========
7.0 dB       3.03e-4       2.58e-4       0      3.3e-4        1.1e-3        35
7.5 dB       1.02e-4       9.98e-5       0      1.2e-4        9.6e-5        18
8.0 dB       4.09e-5       2.79e-5       0      0             0             15
8.5 dB       1.20e-5       (float only)
============ ============= ============= ====== ============= ============= =========

The fixed channel reaches BER 1e-4 at 7.50 dB and the float detector at 7.51 dB, so the loss from acquisition
is -0.01 dB, within the 0.25 dB target. No frame reacquired, lost its lock, slipped or had ``M`` below the
lock-off threshold in its counted symbols. Both crossings fall next to the 7.5 dB point, where the detectors
count 100 and 102 errors, so each is good to about 0.05 dB. The former run of 1.0e5 bits a point failed
its check, because the fixed channel counted no error at 8.0 dB and its points did not bracket BER 1e-4 on a
log scale. With the phase step in the NCO the same step gave 7.49 dB against 7.42 dB (+0.07 dB), and its
frames needed 18 reacquisitions before the first locks at 7.5 dB (traced by a probe script, the latest first
lock at symbol 4,817).

The run from LOCKED was measured again on the model of commit d7be0e2 with the carrier phase, on a reduced
count, ``make ber BER_FLAGS="--bits 200000"`` (its PCM/FM channel step, ``python -m cwmodel.ber_fixed --bits
200000 --mode pcm_fm --processes 2 --float-ebn0 8.5``, 1,278 s on 2 processes). The fixed model reaches BER
1e-4 at 7.54 dB and the float detector at 7.61 dB (-0.06 dB), the same as the reduced run with the phase step
in the NCO and the recommended tracking phase gain of 0.02. The run of 1.0e6 bits a point, with the phase step
and the former gain of 0.01, gave 7.48 and 7.62 dB (-0.14 dB). The run of 1.0e6 bits a point was not
repeated.

``make ber`` also runs the ARTM channel at 10 Msym/s, at 8 and at 4 samples per symbol, with the recommended
ARTM settings (``artm_acq_enable = 1``), once in tracking and once from acquisition. The float detector is the
32-state detector of ``cwmodel.artm`` on ideal interpolants. ARTM hands out two bits a symbol. The frames have
no carrier offset and no rate error.

The run in tracking uses the frames of the SOQPSK run from LOCKED (symbols 1,024 to 5,935 of 6,000 counted,
noise from symbol 256, 9,824 bits a frame). The FLL is frozen, FREQ_DWELL is 1 and both lock thresholds are 0,
and the channel takes cell 0 with no slip and no flip in place of the estimate, which is the right timing and
parity on these frames. The cell passes on the first positive lock metric, and with PHASE_SLOPE_LIMIT at its
top and CELL_DWELL at its maximum the slope rule passes both of its 256-symbol windows. So per-survivor phase
runs in PHASE_ACQ for about 512 symbols, and the channel is in LOCKED from about symbol 515 on (traced on frame
0 at 10.0 dB). From TRACK on the fine phases are frozen, and the rotations through the NCO sine table and
``C_q`` without its tail term are those of any lock. The out column counts the frames that left TRACK or
LOCKED somewhere in the counted symbols, and the dips column the frames whose lock metric ``M`` fell below the
recommended lock-off threshold of 0.45 there, since a lock-off threshold of 0 loses no lock. The rows come from
the model of commit 1831e8b, by ``python -m cwmodel.ber_fixed --bits 1000000 --mode artm --sps 8`` (2,738 s on 3
processes of a loaded machine, 1,357 to 1,729 s of CPU a point) and the same with ``--sps 4`` (2,158 s, 1,368
to 1,496 s of CPU a point), which are the ARTM steps of ``make ber`` in tracking.

=============== ========= ============= ============= =========== ======== ======== =========
samples/symbol  Eb/N0     float BER     fixed BER     bits        out      dips     lock
=============== ========= ============= ============= =========== ======== ======== =========
8               9.5 dB    2.06e-4       2.48e-4       1,002,048   0        0        0
8               10.0 dB   6.4e-5        8.1e-5        1,002,048   0        0        0
8               10.5 dB   8.0e-6        4.0e-6        1,002,048   0        0        0
4               9.5 dB    1.96e-4       3.58e-4       1,002,048   0        0        0
4               10.0 dB   5.1e-5        9.2e-5        1,002,048   0        0        0
4               10.5 dB   8.0e-6        4.8e-5        1,002,048   0        0        0
=============== ========= ============= ============= =========== ======== ======== =========

At 8 samples per symbol the fixed channel reaches BER 1e-4 at 9.90 dB and the float detector at 9.81 dB
(+0.10 dB). At 4 samples per symbol they reach it at 9.97 dB and 9.75 dB (+0.22 dB). Both are within the 0.25
dB target, the one at 4 samples per symbol only just. The loss at 4 samples per symbol grows with Eb/N0, and at
10.5 dB the fixed channel made 48 errors where the float detector made 8, so the ARTM channel at 4 samples per
symbol has an excess that the 0.25 dB crossing does not show. We did not trace those frames. With the former
acquisition (``artm_acq_enable = 0``, exact rotation tables, ``C_q`` with its tail term) the same frames at 8
samples per symbol gave 2.17e-4, 6.2e-5 and 8.0e-6 (+0.00 dB, model of commit d7be0e2), and a reduced run of
3.0e5 bits a point at 4 gave +0.07 dB. That run is still available with ``--artm-former``. The lock column,
which counts lock losses, reacquisitions and parity flips, is 0 in every row.

The run from acquisition keeps the recommended settings unchanged, so every frame starts in FREQ_ACQ and goes
through the estimate and the cells. Its frames are 12,000 symbols long with symbols 6,000 to 11,935 counted
(11,872 bits a frame, 85 frames for 1.0e6 bits), and each frame is scored at the best offset within +-64
symbols, as in the SOQPSK run from acquisition. We count from symbol 6,000 and not from 5,000 as in SOQPSK and
PCM/FM, because ARTM acquisition near 10 dB is slow. In trial frames of 10,000 symbols counted from symbol
5,000, one frame of six at 9.5 dB and 4 samples per symbol first locked at symbol 8,492, after two
reacquisitions, and the hold at 10 dB first locked at symbols 4,479 and 5,485. No settle length covers every
frame, so the out column counts the frames that were not in TRACK or LOCKED over all of their counted symbols,
and ``--trace`` gives the first lock and the TRACK entry of each frame. The rows come from the model of commit
1831e8b (the ``--first-frame`` option came with commit 776f0cd and changes no frame). The run at 8 samples per symbol was made in three parts on 3 processes of a loaded machine, ``python -m
cwmodel.ber_fixed --bits 600000 --frame-symbols 12000 --settle 6000 --mode artm --sps 8 --acquire --ebn0 9.5
10.0 --trace`` (1,162 s), then the same with ``--bits 1000000 --first-frame 51`` (1,014 s) and with ``--bits
1000000 --ebn0 10.5`` (1,129 s). A frame draws its data and noise from the seed, the point and the frame number
alone, so the parts give exactly the frames of the step of ``make ber``. It took 2,206 to 2,376 s of CPU a
point. The run at 4 samples per symbol is reduced to 6.0e5 bits a point (frames 0 to 50, ``--bits 600000
--sps 4 --ebn0 9.5 10.0 10.5``, 1,380 s, 1,150 to 1,269 s of CPU a point), because its completion with
``--first-frame 51`` was stopped for lack of time.

=============== ========= ============= ============= =========== ======== ======== ========= ============
samples/symbol  Eb/N0     float BER     fixed BER     bits        out      dips     lock      latest lock
=============== ========= ============= ============= =========== ======== ======== ========= ============
8               9.5 dB    1.51e-4       1.08e-3       1,009,120   2        0        3         5,459
8               10.0 dB   1.30e-4       1.49e-4       1,009,120   0        0        2         4,476
8               10.5 dB   1.49e-5       1.88e-5       1,009,120   0        0        0         2,940
4               9.5 dB    2.56e-4       2.43e-4       605,472     0        0        2         4,901
4               10.0 dB   1.16e-4       4.76e-4       605,472     1        1        7         5,767
4               10.5 dB   3.47e-5       2.81e-5       605,472     0        0        1         4,394
=============== ========= ============= ============= =========== ======== ======== ========= ============

The latest lock column gives the latest TRACK entry of a lock that held to the end of its frame, among the
frames that were locked when counting began. The lock column counts the lock losses,
reacquisitions and parity flips of all frames. A frame that locks only after counting begins, or locks
falsely, costs hundreds of bits, and two such frames decide these figures.

* Frame 31 at 9.5 dB and 8 samples per symbol reacquired once and entered TRACK at symbol 6,168 with the NCO
  0.41 % of the symbol rate off, far outside the tracking lock-in. Its lock metric stayed above the lock-off
  threshold, so the channel kept that false lock to the end of the frame, with 811 bit errors in 149 bursts,
  the carrier phase turning through 55 quarter turns and the NCO still 0.095 % off at the end. Frame 80 at the
  same point entered TRACK at symbol 6,220 on the right carrier and made no error.
* Frame 31 at 10.0 dB and 4 samples per symbol reacquired twice and held its lock only from symbol 7,675,
  with 210 bit errors, all before that lock. Its lock was true (NCO 0.002 % off at TRACK).

At 8 samples per symbol the fixed channel reaches BER 1e-4 at 10.10 dB and the float detector at 10.06 dB
(+0.04 dB), on 1.0e6 bits a point. The crossing lies between 10.0 and 10.5 dB, so the false lock at 9.5 dB,
where the fixed BER is 1.08e-3 against 1.51e-4, does not enter it. Without that frame the 9.5 dB point has 279
fixed against 152 float errors. At 4 samples per symbol the check of ``ber_fixed`` passes at +0.22 dB (10.28
and 10.06 dB), but only because the late frame lifts the 10.0 dB point above the 9.5 dB one, so the fixed
crossing falls between 10.0 and 10.5 dB. Without frame 31 the two detectors made 78 and 70 errors at 10.0
dB and the crossings are 10.09 and 10.07 dB (+0.02 dB), a figure we give only to separate the detector from
acquisition. The float crossings of both rates lie about 0.25 dB above those of the run in tracking on other
frames (at 10.0 dB and 8 samples per symbol 131 errors against 64), which we did not trace. So the loops
closed from acquisition stay within the 0.25 dB target in every frame that locked truly before counting began.
What the acquisition adds are the frames that lock falsely or later than symbol 6,000 with bit errors, 1 of 255
at 8 samples per symbol and 1 of 153 at 4, and at 4 samples per symbol the target is shown only on 6.0e5 bits
a point and with the crossing moved by such a frame.

Phase-loop pull-in in the model
-------------------------------

``python -m cwmodel.phase_pull_in`` measures how far the acquisition phase loop pulls the carrier in on its
own, per mode and ``Kp``, and prints the phase margin of the linearized loop of :doc:`numerics`
("Symbol-domain carrier phase") for the grid and for the recommended settings. The rules of the run and the
table of ranges are in :doc:`numerics` ("Acquisition pull-in"). The figures there come from these runs, with
2 processes on a loaded machine:

* ``python -m cwmodel.phase_pull_in --mode soqpsk_mil soqpsk_tg pcm_fm --starts 2``, with ``Ki = Kp / 50``
  and the PCM/FM aid on (391 s),
* ``python -m cwmodel.phase_pull_in --mode pcm_fm --no-aid --starts 2`` (335 s),
* ``python -m cwmodel.phase_pull_in --mode artm --starts 2 --offset 0.0025 0.005 0.0075 0.01 0.015 0.02``
  (513 s),
* ``python -m cwmodel.phase_pull_in --mode soqpsk_mil soqpsk_tg --kp 0.15 0.2 0.25 --ebn0 12 --takeover 25
  --starts 2``, and the same with ``--takeover 100`` (29 s each),
* ``python -m cwmodel.phase_pull_in --mode pcm_fm --kp 0.15 --ebn0 12 --takeover 25 --starts 2`` and
  ``--mode artm --kp 0.1 --ebn0 12 --takeover 25 --starts 3 --offset 0.0025 0.005 0.0075 0.01 0.015``, each
  also with ``--takeover 50``,
* ``python -m cwmodel.phase_pull_in --margin --kp 0.1 0.15 0.2 0.25 --takeover 25``, and the same with
  ``--takeover 50`` (7 s each).

PCM/FM with ``Ki = Kp / 25`` pulled in 3.0 % at 12 dB against 4.0 % with ``Kp / 50``, and ARTM 0 against
0.25 % (three starts a sign). The phase margins of the recommended settings are given in :doc:`numerics`
("Acquisition pull-in"). They are computed with the integrator delays of "Loop delays" there, and
``dv/model/tests/test_phase_pull_in.py`` checks them against 45 degrees. The grid has four starts an offset,
so a range is good to one step of the grid.

Cases still to be written
-------------------------

Every case of the requirements and the design review has a test or a run. The lock target is measured in the
model by ``make acquisition`` and ``make lock-artm``, and ARTM misses it (:doc:`known_issues`).

Synthesis
---------

``make synth TOP=<module>`` synthesizes one module with the flow's Yosys script and ``syn/config.mk``, and
``scripts/synth_timing.tcl`` times the netlist at the slow corner (SS libraries) with the SDC of the layouts.
Before placement the resets are unbuffered, so the script times data pins, outputs and RAM macro inputs only
and leaves out the paths from ``rst_n`` and the reset synchronizers. The ports of a module keep the input and
output delays of 30 % of the period, so a unit alone is timed against the budget of its neighbours.
``cw_demod`` and ``cw_channel`` keep their units as modules, so that ``make power`` can report each unit.

The four-channel and the two one-channel netlists and ``cw_branch_metric`` alone are of the RTL of this release
(commit 7660337, whose logic later commits leave unchanged), and the other units alone of the RTL of commit
d26ee24. Each ran with ``NUM_CORES=2``, on a machine shared with layouts and test runs. No path has negative
slack in any of them. The four-channel run took 4.9 GB at its peak.

.. list-table::
   :header-rows: 1
   :widths: 26 11 9 13 12 11 18

   * - module
     - cells
     - flops
     - area (um2)
     - setup slack
     - run time
     - worst path
   * - ``cw_demod``, four channels
     - 1,368,850
     - 150,283
     - 183,513
     - +217.9 ps
     - 2 h 17 min
     - branch-metric slot into a lane
   * - ``cw_demod``, ``NUM_CHANNELS=1``
     - 342,205
     - 37,630
     - 45,797
     - +209.5 ps
     - 31 min
     - branch-metric slot into a lane
   * - ``cw_channel``
     - 324,122
     - 33,969
     - 43,109
     - +102.8 ps
     - 28 min
     - configuration input into the MF bank
   * - ``cw_branch_metric``
     - 110,529
     - 8,506
     - 13,648
     - +67.7 ps
     - 15 min
     - lookup phase input into the sine and cosine of a lane
   * - ``cw_ctrl`` (four channels)
     - 63,860
     - 14,398
     - 9,773
     - +655.1 ps
     - 4 min
     - APB address into a shadow register
   * - ``cw_acs``
     - 34,087
     - 4,162
     - 4,239
     - +591.1 ps
     - 3 min
     - port to port, ``bm_acs_valid`` to ``acs_bm_start``
   * - ``cw_freq_disc``
     - 20,193
     - 2,624
     - 2,684
     - +315.3 ps
     - 2 min
     - interpolant input into the history
   * - ``cw_acq_seq``
     - 18,215
     - 1,683
     - 2,346
     - +151.9 ps
     - 2 min
     - phase step input into the slope sum
   * - ``cw_sync_loops``
     - 15,469
     - 1,343
     - 1,978
     - +350.0 ps
     - 2 min
     - configuration input into the timing limit
   * - ``cw_interp``
     - 14,779
     - 1,193
     - 1,931
     - +583.3 ps
     - 2 min
     - fraction into the reciprocal product
   * - ``cw_mf_bank``
     - 32,132
     - 4,423
     - 4,192
     - +198.3 ps
     - 2 min
     - configuration input into the active filters
   * - ``cw_ingress``
     - 18,056
     - 3,247
     - 2,502
     - +521.9 ps
     - 1 min
     - configuration input into the meter
   * - ``cw_freq_acq``
     - 14,030
     - 1,202
     - 1,795
     - +657.3 ps
     - 2 min
     - multiplier product
   * - ``cw_agc``
     - 9,346
     - 979
     - 1,225
     - +580.8 ps
     - 1 min
     - sample record input into the adder
   * - ``cw_survivor``
     - 6,713 and one RAM macro
     - 891
     - 2,405
     - +159.9 ps
     - 1 min
     - port to port, start tag to ``surv_acs_start_ready``

The four-channel netlist holds the eight RAM macros of the block and each one-channel netlist the two of a
channel. The netlists of ``cw_demod`` keep every unit as a module, and the MF bank, now with the staging pulse
cache, has 39,324 cells. ``cw_branch_metric`` alone gave the same figures on the RTL of this release as on
that of commit d26ee24. The other units alone were not synthesized again on the RTL of this release, which
changed ``cw_ctrl``, ``cw_mf_bank``, ``cw_interp``, ``cw_ingress`` and ``cw_survivor`` (through
``cw_sram_1p``). Each layout of "Layout" synthesizes its unit first.

Power run
---------

``make power`` runs one top-level test outside CI (``dv/tb/top/top_power_tests.py``, started by
``dv/tb/top/power_run.py``). ``make test`` does not collect it, because its build is traced and slower. Channel
0 runs ARTM CPM at 10 Msym/s and 8 samples per symbol with the recommended settings (``ARTM_ACQ.ENABLE`` = 1, so
the timing and parity estimate, the cells and the per-survivor phase run before TRACK), channel 1 runs
SOQPSK-MIL at 20 Mb/s from an 80 Msample/s input, channel 2 stays OFF, and channel 3 runs SOQPSK-TG at 5 Msym/s
until the other two lock and is then put in HOLD. Every source delivers exactly one sample per sample period (6
cycles for channels 0 and 1) and the sinks never stall. When channels 0 and 1 both put out locked bits, the
test waits 2,000 cycles and then traces 4,000 cycles into a SAIF. A module bound into ``cw_demod`` starts
``$dumpvars`` at that point, so the cycles before it are not counted.

OpenSTA matches SAIF and VCD names to pins only, and the netlist keeps RTL names only on its flops (the register
bit followed by the Yosys cell type, as in ``u_acs/metric_q[3]$_DFF_PN0_``). ``scripts/saif_activity.py``
therefore turns the SAIF into a toggle rate and duty per RTL bit, and ``scripts/power.tcl`` sets them on the
input ports and on the output pin of each flop of the same name. OpenSTA propagates the activity from there
through the logic, the clock gates and the RAM macros. The power is computed at the typical corner (RVT, TT)
with the 480 MHz clock of the SDC, before placement, so it has no wire load and no clock tree. A bit that is
high when the trace starts is counted with one toggle, which adds at most 1/4,000 of a toggle per cycle to a
flop that holds still.

On the one-channel netlist of the RTL of commit 7660337 (``make synth TOP=cw_channel NUM_CORES=2``), ``make
power TOP=cw_channel`` gave the figures below in 7 minutes. The ARTM and SOQPSK channels put out locked bits
through the window. Leakage (about 0.3 mW a channel, mostly the RAM macros) is left out.

.. list-table::
   :header-rows: 1
   :widths: 34 16 14 36

   * - channel
     - dynamic power
     - of ARTM
     - largest units
   * - 0, ARTM CPM, 10 Msym/s
     - 43.8 mW
     - 100 %
     - branch metrics 32.3 mW, MF bank 5.9 mW, interpolator 2.5 mW, ACS 1.3 mW
   * - 1, SOQPSK-MIL, 20 Mb/s
     - 13.7 mW
     - 31.3 %
     - MF bank 4.6 mW, interpolator 4.0 mW, branch metrics 2.3 mW
   * - 2, OFF
     - 0.175 mW
     - 0.40 %
     -
   * - 3, SOQPSK-TG in HOLD
     - 0.130 mW
     - 0.30 %
     -

In the window the fine phases of the ACS and the branch metrics, the eight estimate sums, the step table of
the estimate and the CORDIC of ``cw_freq_disc`` hold still. The estimate's parity flop of ``cw_acq_seq`` does
not, see :doc:`known_issues`. To see what the acquisition costs in TRACK, the run was repeated once on the
netlist of commit d26ee24 with the former ARTM settings (``stimulus.artm_quick_config()``,
``ARTM_ACQ.ENABLE`` = 0), as a diagnostic outside the repository's targets. The ARTM channel then took 37.2 mW,
with 26.1 mW in the branch metrics, against 43.3 mW and 31.7 mW with the acquisition on. Where in the branch
metrics the difference is spent was not traced.

Layout
------

``make pnr UNIT=cw_xxx`` lays out one unit with the stock OpenROAD flow, from ``syn/config.mk`` and
``syn/constraint.sdc`` as ``make synth`` uses them, and then runs ``scripts/pnr_signoff.tcl`` on the finished
layout through the flow's ``run`` target. The script loads the final database with the parasitics that the flow
extracted and writes ``reports/asap7/<unit>/<variant>/7_signoff.rpt`` in the unit's flow folder
(``build/orfs/<unit>``). The report gives the signal nets and how many of them have no wire, the cells, flops and
macros with their area (fill, tap and decap cells left out), and at each corner the worst setup and hold slack
with the number of failing endpoints and the worst recovery and removal slack over the asynchronous set and
reset pins. The worst paths of each check follow the figures.

``make pnr-report`` runs ``scripts/pnr_report.py`` over the units in ``PNR_UNITS``. It reads each unit's
sign-off report, the DRC report of the last detailed-routing pass (``5_route_drc.rpt``) and the routing log, and
prints one row per unit. It fails on a missing report, corner or section, on a line of figures it cannot parse,
and when the DRC report and the last violation count of the routing log disagree. It prints the table and
returns 2 when a unit misses a target.

Timing is signed off at the slow corner (WC, the SS libraries) and the fast corner (BC, the FF libraries) with the
one 480 MHz clock and 50 ps of uncertainty, after clock-tree synthesis and routing. Every input but the clock and
every output has a maximum delay of 30 % of the period and a minimum delay of 0. The SDC has no false or multicycle
path. After clock-tree synthesis the flow buffers the reset nets like any high-fanout net, so the recovery and
removal checks of every asynchronous set and reset pin are timed. In the reports of the units laid out, the worst of
these paths start at ``rst_n``.

The block is never timed whole, so hold between two units rests on the two minimum budgets. With an output
minimum of 0 a sending unit changes its outputs at least one uncertainty (50 ps) after the clock reaches its own
leaf. With an input minimum of 0 a receiving unit meets hold, with one uncertainty to spare, for an input that
changes right at its own leaf. A path from a flop of one unit to a flop of another therefore has twice the
uncertainty less the difference between the two leaves, and as long as the leaves are less than one
uncertainty apart it keeps at least the margin of a path inside one unit. The one balanced clock tree of the
chip must keep the leaves of neighbouring units that close.

The port delays are measured from the clock at a leaf of the unit's own clock tree, with
``-reference_pin`` on the clock pin of one of its flops. In the chip every unit sits on one balanced tree, so
the neighbouring flop that drives an input launches at a leaf of that tree, and the flop that takes an output
captures at one. The SDC picks a flop on the clock net with the most flops, among ``clk`` and the outputs of
the clock gates on ``clk`` (in ``cw_out_buffer`` a FIFO flop behind the write gate, where no flop is clocked
straight from ``clk``). Once the clock is propagated, OpenSTA adds the insertion delay to that pin to every
port delay. The worst input and output paths in a sign-off report show it as a "clock network delay
(propagated)" line before the external delay (44 ps in ``cw_reset_sync`` at the slow corner, where the
input and output paths carry the same figure as the flops). Setup and hold move alike. The insertion delay now
counts against the setup of an input path and no longer against that of an output path, so a path from port
to port keeps the budget it had when the delays were taken from the ``clk`` port.

Up to this release the delays were taken from the ``clk`` port, so the unit's own insertion delay counted
against the hold check of every input. ``cw_out_buffer`` has flops at 107 to 231 ps from ``clk`` at the slow
corner, and its hold repair ran out of buffers on the FIFO write data, each bit going to all 128 entries, and
on ``rst_n``. With the leaf as reference, the placed unit after clock-tree synthesis has no failing hold
endpoint at the slow corner and 5 at the fast corner, all between its own flops.

Hold is repaired with 10 ps to spare (``HOLD_SLACK_MARGIN``) in most units. The margin is kept small because
ASAP7 has no enable flop, so an enabled flop feeds itself through a multiplexer, and that loop sits a few ps
above zero at the fast corner. In the routed ``cw_out_buffer`` 572 FIFO flops were within 2 ps, and with 20 ps
the repair ran out of buffers on them. Two units take more, because the wires that detailed routing lays and
the extraction that follows take more than 10 ps from some of their hold paths. ``cw_coef_ram`` and
``cw_survivor`` take 20 ps for the pins of their RAM macros, whose library hold time is 50 ps (``cw_survivor``
repaired to 5 ps ended at -3.7 ps on a RAM address pin).

With input and output minimums of 0 every port path needs hold buffers, and several units need more of them than
the resizer allows by default (20 % of the instances). ``scripts/pnr_buffer_limit.tcl`` raises the limit in the
steps that repair hold, to 40 % for ``cw_ctrl`` and ``cw_ingress``, 60 % for ``cw_survivor`` and
100 % for ``cw_coef_ram`` (``syn/config.mk``). ``cw_ingress`` took 4,120 buffers, and its first layout on these
constraints stopped in clock-tree synthesis at the default limit. ``cw_coef_ram`` took 432, because its input
ports drive the address and data pins of the RAM macro, so each of them needs a chain of buffers.

A unit places its RAM macros with ``scripts/pnr_macros.tcl``, at the lower left of the core and fixed, which
leaves the macro placer nothing to do (it took ten minutes over the one macro of ``cw_survivor``). Every pin of
the RAM macros is on their left edge, so they are mirrored (``MY``) to turn the pins towards the cells. In the
earlier layout of ``cw_survivor`` that this script placed in ``R0``, the pins faced the core boundary and the
nets to them ran around the macro.

Layouts on the constraints of this release, as ``make pnr-report`` prints them (slacks in ps, worst over the
path groups, recovery and removal worst over both corners). Every one is of the RTL of this release. The
units that this release changed (``cw_interp``, ``cw_survivor`` through ``cw_sram_1p``, ``cw_coef_ram``,
``cw_ingress``, ``cw_mf_bank`` and ``cw_ctrl``) were laid out on its final RTL, and the RTL of the others has not
changed since their layouts. They ran with 3 to 8 threads on a machine shared with test runs and builds. The
sub-modules of ``cw_branch_metric`` ran later on the same RTL, one at a time with 8 threads, in 19 to 50 minutes
each.

========================= ============== ====== ===== ====== ========== ================ === ======== ======= ======== ======= ======== ======= ============================================
unit                      size           cells  flops macros area (um2) nets routed      DRC WC setup WC hold BC setup BC hold recovery removal result
========================= ============== ====== ===== ====== ========== ================ === ======== ======= ======== ======= ======== ======= ============================================
cw_reset_sync             full           18     2     0      2          23 of 23         0   +1257.9  +76.4   +1333.9  +9.8    +1257.9  +10.3   met
cw_coef_ram               full           655    20    1      409        751 of 751       0   +488.0   +99.4   +650.7   +16.2   +1202.7  +22.8   met
cw_bit_out                full           3,828  584   0      497        3,829 of 3,829   0   +757.6   +66.1   +1105.3  +2.7    +1179.8  +12.0   met
cw_out_buffer             full           6,431  961   0      840        6,461 of 6,461   0   +508.3   +54.7   +982.0   +6.1    +1099.1  +6.3    met
cw_agc                    full           11,201 979   0      1,387      11,637 of 11,637 0   +213.2   +71.4   +815.6   +7.8    +960.1   +19.9   met
cw_freq_acq               full           15,880 1,202 0      1,968      16,191 of 16,191 0   +416.0   +65.6   +1007.3  +5.1    +1030.5  +24.0   met
cw_sync_loops             full           18,680 1,343 0      2,253      19,370 of 19,370 0   +179.3   +63.7   +592.1   +6.9    +796.9   +20.9   met
cw_acq_seq                full           20,442 1,683 0      2,556      21,734 of 21,734 0   +38.2    +57.8   +773.8   +2.0    +660.5   +9.7    met
cw_freq_disc              full           21,450 2,624 0      2,851      21,820 of 21,820 0   +175.9   +62.8   +835.0   +3.2    +871.3   +21.8   met
cw_interp                 full           16,172 1,193 0      2,073      16,574 of 16,574 0   +416.4   +65.2   +1148.3  +3.5    +1059.2  +4.7    met
cw_survivor               full           8,562  892   1      2,601      9,043 of 9,043   0   +35.2    +86.0   +440.3   +10.7   +932.2   +23.3   met
cw_ingress                full           21,525 3,250 0      2,848      21,728 of 21,728 0   +120.2   +67.2   +670.4   +1.9    +984.2   +15.2   met
cw_ctrl                   NUM_CHANNELS=1 25,747 3,658 0      3,388      29,384 of 29,384 0   +241.3   +55.6   +809.7   +1.1    +723.2   +4.4    met
cw_acs                    full           34,347 4,162 0      4,382      34,454 of 34,454 0   +374.2   +63.8   +599.9   +5.6    +1099.5  +26.3   met
cw_mf_bank                full           49,877 6,473 0      6,410      49,893 of 49,893 0   +42.6    +59.0   +504.9   +2.7    +1075.1  +5.1    met
cw_branch_metric_multiply full           11,852 492   0      1,455      11,979 of 11,979 0   +389.2   +68.6   +1134.7  +4.4    +1229.0  +17.0   met
cw_branch_metric_lane     full           13,485 535   0      1,624      13,619 of 13,619 0   +45.7    +51.7   +772.1   +7.9    +1191.7  +8.3    met
cw_branch_metric_artm     full           11,544 588   0      1,281      11,807 of 11,807 0   -221.7   +68.1   +297.1   +7.0    +1182.3  +12.9   missed: setup WC -221.7 ps
cw_branch_metric_pcmfm    full           10,919 1,009 0      1,231      12,620 of 12,620 0   +245.8   +68.2   +538.8   +3.7    +942.7   +7.5    met
cw_branch_metric_decision full           9,213  491   0      967        10,546 of 10,546 0   +188.5   +52.9   +834.9   +0.1    +1214.0  +20.1   met
========================= ============== ====== ===== ====== ========== ================ === ======== ======= ======== ======= ======== ======= ============================================

Every unit in the table but ``cw_branch_metric_artm`` meets every target: every net routed, no DRC violation, and no
negative setup, hold, recovery or removal slack at either corner. ``cw_survivor`` and ``cw_ingress`` met at
their second layout on these constraints, and ``cw_mf_bank`` at its third, with the margin and buffer limits
given above. The fixed core of
``cw_reset_sync`` (8.64 um square) gives its two flops room.

``cw_mf_bank``, now with the staging pulse cache (6,473 flops), met at its third layout on these constraints,
with a hold margin of 20 ps and the buffer limit at 60 %. The first, repaired to 10 ps, routed every net with no
DRC violation and met setup, but missed hold at the fast corner by 11.3 ps on 79 endpoints and removal there
by 6.6 ps. Its worst hold path ran from the input ``interp_mf_interpolant`` through its input buffer, which fans
out to the eight entries of the symbol queue, to a queue flop whose clock arrives 18 ps after the leaf of the
port delays. The second, repaired to 30 ps with the limit at 40 %, stopped in clock-tree synthesis at that
limit (15,707 buffers), because at that margin the self-loops of the enabled flops come into reach as well. The
third ran with 6 threads beside a CI run restricted to the other two cores, in 1 hour 39 minutes.

The register banks of ``cw_ctrl`` copy about a thousand bits at a time from one gated clock tree to another
(shadow to staged to pending), and with the 50 ps of clock uncertainty every bit of a copy, a path of one or two
gates, fails hold at the fast corner after clock-tree synthesis. With the raised buffer limit the repair
inserted 7,768 buffers, and ``cw_ctrl`` with one channel of registers is the first layout of that unit to
finish, meeting hold at the fast corner by 1.1 ps.

Units past about 40,000 cells are laid out at a reduced size by a top-level parameter (``LAYOUT_PARAMS_<unit>``
in the ``Makefile``), ``cw_ctrl`` with one channel of registers. ``cw_branch_metric`` (about 122,000 cells in the
one-channel synthesis) has no such parameter, so it is laid out as its sub-modules, each alone from the same
config and SDC: the lane (``cw_branch_metric_lane``, one layout for the lanes, which are identical instances),
the multiplier, the ARTM and PCM/FM preparation and the decision unit. Each sub-module gets the port budgets of
a unit. The PCM/FM preparation and the decision unit have 2,176 and 2,552 ports, more than the edge of a core at
40 % utilization has pin sites for, so their cores are sized for the pins (35 % and 20 %). The PCM/FM
preparation takes its settings from input ports straight into flops, and with an input minimum of 0 it needed
3,405 hold buffers, so it gets the raised buffer limit of 40 %. Its first layout stopped in clock-tree synthesis
at the default limit.

``cw_branch_metric_artm`` meets hold at both corners and setup at the fast corner, but misses setup at the slow
corner by 221.7 ps on 768 endpoints, every one of them an output of the table write (``artm_table_write``)
reached from the multiplier result input (``multiply_result``) through the rotation, the energy sums and the
table entry. Every path into a flop of the sub-module meets setup (+666.5 ps) and every path from a flop to an
output (+331.9 ps). The failing paths cross the sub-module from port to port, and with the budgets of a unit a
path from port to port has 40 % of the period less the uncertainty (783.2 ps), where these take about 1,000 ps.
In ``cw_branch_metric`` the same paths start at the result flops of the multiplier and end at the slot tables,
and in the synthesized ``cw_branch_metric`` (``make synth TOP=cw_branch_metric``, slow corner, before placement)
the worst path from those flops to the slot tables has +363.9 ps, so the miss comes from the budgets of the
sub-module rather than from the logic. Two other syntheses of the sub-module were timed before placement, with
the flow's wrapped arithmetic operators (``SYNTH_WRAPPED_OPERATORS`` and ``SWAP_ARITH_OPERATORS``) and with
Yosys's own ABC pass left on, and both came out worse (-2,172.8 ps and -213.5 ps against -150.1 ps). A second
layout with the wrapped operators, whose repair swaps the architecture of an adder on a failing path, ended
clock-tree synthesis at -380.6 ps and stopped in global routing on congestion. The first layout is the one in
the table, and ``syn/config.mk`` has no setting of its own for this sub-module.

The own logic of ``cw_branch_metric`` (31,866 cells: the slot tables, the carrier-phase turn and the job control)
lies outside every sub-module and has no layout of its own, nor has the logic of ``cw_channel`` (3,617 cells) and
``cw_demod`` outside the units.

Gate-level simulation
---------------------

``make gls`` checks a synthesized netlist the way the customer signs it off: the netlist must pass one top-level
test, and started from X in Icarus it must leave reset with every control output known. The control outputs are
``s_axis_tready``, ``m_axis_tvalid``, ``apb_pready``, ``apb_pslverr`` and ``irq``. The four-channel netlist
(about 1.4 million cells) is too large to simulate in reasonable time, so the target synthesizes ``cw_demod``
with ``NUM_CHANNELS=1`` (``make synth TOP=cw_demod PARAMS="NUM_CHANNELS 1"``) when the netlist is missing, and
the active channel is channel 0. Both simulators take our own models of the two RAM macros
(``dv/tb/gls/fakeram7_models.v``, one model with a wrapper for each macro), whose read word is X after a write.
The target runs every check below and fails if one fails, other than a test listed as an expected failure.

.. list-table::
   :header-rows: 1
   :widths: 24 22 54

   * - test
     - simulator and start
     - what it runs
   * - ``test_netlist_from_x[bring_up_from_x]``
     - Icarus, every flop and RAM word X
     - reset, the coefficient load, the configuration writes, the POWER write to RUN and 500 idle cycles
   * - ``test_netlist_from_x[short_frame_from_x]``
     - Icarus, every flop and RAM word X
     - the same bring-up, then a frame of 300 SOQPSK-MIL symbols, every beat compared with the model
   * - ``test_cw_demod[bit_identical_4000_symbols]`` (``GLS_TEST``)
     - Verilator, every flop at a random value (``+verilator+rand+reset+2``)
     - the top-level test of the RTL, 4,000 symbols bit for bit against the model and the status registers

In the Icarus runs the bench reads the control outputs at every sampled edge from the third edge in reset and
fails on an X or Z in any bit. It also fails on an X or Z in the data of a valid output beat or of an APB
read. Icarus takes the platform's RVT cell models as they are. The two Icarus tests are separate runs, so each
starts from X. Verilator cannot read the UDPs of the platform's sequential cell models, and it had not finished
building an earlier netlist of 283,000 cell instances when we stopped it after 51 minutes. It therefore takes the
netlist flattened by Yosys, with every combinational cell from its Liberty function and our own models of the
flops and the clock gate (``dv/tb/gls/asap7_seq_models.v``).

Results
~~~~~~~

On the netlist of the RTL of commit 7660337 (342,205 cells, 37,630 flops, 2 RAM macros, worst setup slack
+209 ps before placement), ``make gls`` passed, with ``short_frame_from_x`` as an expected failure:

* ``bring_up_from_x`` passes. Every control output is known from the third edge in reset to the end of the run.
* ``short_frame_from_x`` fails, as listed in :doc:`known_issues`. ``s_axis_tready`` goes X at edge 2,106, in
  the first loop corrections, at the same edge as on the netlist of commit d26ee24. On the netlist of commit
  71c5d09 the same loss came at edge 2,094, and the trace below, made on that netlist, shows that the X came
  from pessimism of Icarus and not from an unreset flop. The X of the later netlists was not traced.
* ``bit_identical_4000_symbols`` passes in Verilator: every bit identical to the model and the status
  registers read back as the model's.

The netlist was synthesized first (``make synth TOP=cw_demod PARAMS="NUM_CHANNELS 1" NUM_CORES=2``, 31 minutes),
and ``make gls`` then took 24 minutes beside layouts running with 6 and 8 threads: the two Icarus tests in 144 s
with the build before them, and the Verilator test in 1,305 s after its flattening and build. Verilator needs
about 9.6 GB while it builds the netlist, so a first start beside the detailed routing of ``cw_mf_bank``
(9.7 GB) was stopped to leave the machine's 23 GB to the layout.

Icarus ran the bring-up of this netlist at about 55 cycles a second (2,318 cycles in 42 s), while the channel
is still idle. On the netlist of commit 71c5d09 it ran at about 5 cycles a second once the channel ran without X
(the diagnostic run below, 12,190 cycles in 2,441 s), so the whole 4,000-symbol test (about 102,000 cycles)
would take hours, and it was not run in Icarus.

Tracing an X
~~~~~~~~~~~~

``dv/tb/gls/x_trace.py`` traces an X on any net of the netlist back to its source. It flattens the netlist with
Yosys, runs ``short_frame_from_x`` in Icarus with a VCD of every net from a given time, and follows the X back
from the first edge at which the net is X: through each cell to the inputs that are X, and through each flop to
its D input at the clock edge that loaded the X. A flop that holds an X from the start of the dump ends a
branch. At each such load the script evaluates the whole combinational cone of the D input from the Liberty
functions for every value of the X bits where the cone ends, and a D input that comes out the same for every
value is marked as pessimism.

.. code-block:: text

   python dv/tb/gls/x_trace.py --netlist <netlist> --work <folder> --net s_axis_tready --dump-start 3000
   python dv/tb/gls/x_trace.py --netlist <netlist> --work <folder> --dump-start 3000 \
       --net "g_channel[0].u_channel.mf_bm_record[0]" --at 3789 --limit 150

The first run follows ``s_axis_tready`` back into the loops, where the tree grows wide, and the second starts
at the first matched-filter record and ends at the accumulator flop marked as pessimism. For ``s_axis_tready``
at edge 2,094 the X runs back as follows:

#. In ``cw_mf_bank.sv`` (line 589 at commit 71c5d09, line 646 now) the first beat of each filter adds its product pair to zero instead of to
   ``accumulator_i_a_q``. The netlist computes bit 29 of that sum from the old bit 29 on two paths that cancel
   when the beat is the first. Icarus cannot see that, so the bit keeps its X on the first beat of the first
   symbol (3,766 ns). On the first beat of the next filter (3,774 ns) the old bit 29 is the only X in the cone
   of its D input, and the cone gives 1 for either value of it. From then on every beat that accumulates reads
   the X bit, so the accumulator never leaves X in Icarus. The flop is data and its value is never used on a
   first beat, so the RTL does not depend on its start value, and neither does the netlist in Verilator.
#. The X then takes real data paths: the matched-filter outputs of the symbol (``mf_bm_record``), the branch
   metrics of every lane, the ACS candidates, its decision and phase, the correlation and timing error of the
   first symbol into the loops (``bm_loops_input``, 3,856 ns), the timing step ``timing_step_q`` of
   ``cw_sync_loops.sv`` and so ``counter_kick`` of the first loop event (3,882 ns).
#. The event waits in the ingress event queue and rides on the ingress sample record
   (``ingress_agc_record`` bits 37 to 68, 4,094 ns) through the AGC and the frequency stage into the
   interpolator, where ``kick_q``, ``step_raw_q`` and ``step_q`` take it (4,116 to 4,122 ns), then
   ``interp_mf_pending`` (4,124 ns), ``mf_ingress_room`` and the input FIFO count of ``cw_ingress.sv``, and
   ``s_axis_tready`` at 4,196 ns.

To look past this X, a diagnostic run of the script drove the D input of that accumulator bit to 1 across the
edge at 3,766 ns (``--force``, a run outside the product and its tests). With that one bit known,
``short_frame_from_x`` passes in Icarus from X: every control output known at every edge, 264 bits identical to
the model, 1,211 samples in 12,190 cycles. No other X reached a control output, so no flop needed a reset.

.. code-block:: text

   python dv/tb/gls/x_trace.py --netlist <netlist> --work <folder> --dump-start 100000000 \
       --force "g_channel[0].u_channel.u_mf_bank._00406_=1@3766"

We did not give the accumulator a reset or an initial value to hide the X, because it is data and the RTL is
correct for any start value. The short-frame test therefore stays a known failure in Icarus.

Coverage
--------

``make coverage`` runs the sharded ``make test`` with ``CW_COVERAGE=1`` set. ``cw_runner`` then adds ``--coverage-line`` and
``--coverage-user`` to the Verilator build, builds under ``build/coverage`` so that the normal builds are left
alone, and gives every run its own data file, which it lists in ``build/coverage/coverage_runs.txt``.
``scripts/coverage_report.py`` merges the data files with ``verilator_coverage`` and writes
``build/coverage/report.txt`` and annotated sources in ``build/coverage/annotated``. In the annotated sources a
line whose point was never hit is marked with ``%`` and a line with some of its points hit with ``~``.

Coverage builds compile the model code at ``-O1`` (``OPT_FAST``, given to the Verilator makefile in
``MAKEFLAGS``), because gcc at the default ``-Os`` spends more than 15 minutes on each of the larger channel
files of the instrumented top level. The code that runs once at start-up, where the coverage points are
registered, stays at gcc's default ``-O0`` (``OPT_SLOW``). At ``-O1`` the largest of those files alone took
over 6 minutes, and at ``-O0`` it takes 10 s.

Counting starts at the end of the first reset of each run, so a point that only the random start values
reach does not count. ``rtl/sva/cw_checker_arm.sv``, which every bound checker instantiates, clears all
Verilator counters at the first rising clock edge at which any checker sees its ``rst_n`` high after a reset,
once per simulation, and prints ``coverage: counters cleared at the end of the first reset`` with the time.
At the top level that is the edge at which the block reset leaves the reset synchronizer. A later reset (a
soft reset, OFF, ``rst_n`` in traffic, the next test of the same run) counts like any other code. Builds
without coverage skip the clear. A bench without a bound checker counts from time zero. Of the current benches
only the reset synchronizer runs of ``test_wrappers.py`` are such runs (2 of the 94 runs of commit 62ff8b3
below), and they reach ``cw_reset_sync.sv`` alone.

Verilator places a line point on each block of statements and a branch point on each arm of an ``if`` or
``case``, the implicit ``else`` included, and on each side of a conditional operator. The report counts a
source line as covered when a point that spans it was hit, and a branch as covered when its arm was taken.
Counts are added up over instances, parameter sets and benches, so a line reached in channel 2 of one top-level
test counts for the four channels. The target is met only when lines and branches each reach 90 %.

The following are left out of the figures:

* the bound checkers in ``rtl/sva`` and the bench harnesses in ``dv/tb``, because they are not part of the
  design. The cover properties of the checkers are listed at the end of the report with their hit counts.
* continuous assignments without a conditional operator, because Verilator gives them no point. A file that
  has no point at all (``cw_demod.sv``, ``cw_pkg.sv``) is listed in the report as such.
* the ``CW_ASAP7`` arms of the RAM and clock-gate wrappers, because simulation builds the behavioural view.
* an arm of a function whose only statement is a ``return``. Verilator 5.052 places the counter of an arm after
  its statements, so such an arm reads zero however often it runs. The report lists these arms by file and
  line and also gives the figures with them counted as misses. Whether such an arm ran is read from a cover
  property instead, see below.

Functions in ``cw_trellis_pkg.sv``, ``cw_survivor.sv``, ``cw_acs.sv``, ``cw_freq_disc.sv`` and ``cw_mf_bank.sv``
assign their result in each arm and return once at the end, so line coverage counts their arms. The units
that are not restructured get a bound cover module each (``rtl/sva/cw_<unit>_cover.sv``), with one cover
property per return-only arm on the condition of that arm at the function's call sites, qualified by the
enable under which the call is made. ``cw_ingress_cover`` covers ``cw_loop_delay`` of ``cw_pkg.sv``, whose
only caller is the meter, and ``cw_branch_metric_artm_cover`` the ARTM tables of ``cw_branch_metric_pkg.sv``.
The table ``ARM_COVERS`` in ``scripts/coverage_report.py`` names the cover of each arm by file, function and
the order of the arms in the function. The report lists every return-only arm with the hits of its cover and
says whether it was reached, and it fails when an arm has no cover in the table or its cover is missing from
the data, so a new return-only arm in one of these files needs a cover before ``make coverage`` passes. A
cover counts the clock edges at which the condition holds. A function in a continuous assignment is evaluated
at every edge, so its covers are qualified by the valid of what takes the result: the lookup of the ACS for
``alpha_index`` and ``entry_index`` of ``cw_branch_metric.sv``, a decision of the SOQPSK kind for ``alpha_index``
of ``cw_branch_metric_decision.sv``, and a job of the ARTM preparation at the steps that read each ARTM table
(with the fine phase for the tail table). Without that qualification a table index that rests at one value
between records would count as reached.

The report also fails when any labelled cover property of ``rtl/sva`` is missing from the merged data. A cover
module that has lost its ``bind``, or a file that has left ``rtl/cw_demod_sva.f``, compiles cleanly and
simply records nothing, as ``cw_branch_metric_artm_cover`` once did. A cover that is present but never hit
is listed with a count of 0 and does not fail the target.

Verilator 5.052 also counts the statements of a function that is only called from a continuous assignment
at the first evaluation and not afterwards. With counting from the end of reset such a function reads zero,
and its lines are reported as misses although the function runs. ``rounded_rotation`` of
``cw_branch_metric_artm.sv`` and the bodies of the ARTM table functions of ``cw_branch_metric_pkg.sv`` are
examples, and the cover properties of their arms show that they run.

The target fails when a test fails, when a shard collects nothing, when a run listed in the manifest left no
data file, when a line of a data file cannot be read, and when lines or branches fall below 90 %
(``COVERAGE_MINIMUM``, given to ``scripts/coverage_report.py --minimum``), and on a missing cover as above.
The report is still written when a test failed. The tests listed as expected failures in :doc:`known_issues` run to the end and write
their data, so they count like the others. Toggle coverage is not measured.

The figures below are from ``make coverage SHARDS=3 JOBS=2`` on commit 62ff8b3, with counting from the end of
the first reset (94 runs, 276 tests passed and 5 expected failures, 42 minutes, the shards between 38 and 42
minutes on a machine shared with other jobs). It covered 3,304 of the 3,365 lines and 1,127 of the 1,131
branches (98.2 % and 99.6 %). With the 74 lines and 9 branches of return-only arms counted as misses the
figures would be 96.1 % and 98.9 %. Of the 66 return-only arms 64 were reached. The two that no test reached
were the saturation arms of ``saturate_entry`` in ``cw_branch_metric_pcmfm.sv``, which clamp a PCM/FM table
entry to 18 bits. Every cover property of the checkers is hit. The cell covers ``CellPassesEarly``,
``CellPassesOnLastSymbol``, ``LaterCellPasses`` and ``CellEndsAtDwell``, the hand-over cover
``HandOverFreezesGear`` and the slip covers ``SlipDropsBothOfPair`` and ``SlipDropsFirstOfPair`` came later
and were not part of this run. Instrumented runs of single tests (``CW_COVERAGE=1`` with ``pytest``) hit
each of them: ``CellPassesOnLastSymbol`` in ``test_loops_cell_judge``, the slip covers in
``slip_drops_both_of_pair`` of ``test_interp.py``, and the others in ``[artm_late_starts_4_sps]``,
``[artm_cell_flushes_real_time]`` and ``[artm_acq_restarts_in_cell]``, whose data held every cover property
of ``rtl/sva``.

Since that run, ``pcmfm_entry_saturation`` of ``test_branch_metric.py`` reaches both arms. An instrumented run
of that bench alone (``CW_COVERAGE=1`` with ``pytest dv/tb/branch_metric/test_branch_metric.py``) read 533
hits of ``SaturateEntryHigh`` and 517 of ``SaturateEntryLow``, and the model clamps 533 entry components at
the top and 517 at the bottom in that test.

The CI run of the previous state (``.ci/run``, 8 cores, 6 shards), which counted from time zero and could not
see the return-only arms, covered 3,303 of 3,306 lines and 1,128 of 1,130 branches (99.9 % and 99.8 %). The
difference is mostly code that Verilator 5.052 counts only at its first evaluation, which is no longer counted.
The misses of the run of commit 62ff8b3 fall into four groups:

* combinational code that runs but is counted only at the first evaluation: branch-free ``always_comb`` blocks
  (``cw_agc.sv`` 255 to 262, ``cw_branch_metric.sv`` 217 to 224 and 231 to 237, the SOQPSK hypotheses,
  ``cw_ctrl_regs.sv`` 532 to 541, ``cw_out_buffer.sv`` 89 to 91) and functions called only from continuous
  assignments (``is_full_scale`` of ``cw_agc.sv``, ``rounded_rotation`` of ``cw_branch_metric_artm.sv``,
  ``alpha_index`` of ``cw_branch_metric_decision.sv`` and the bodies of the three ARTM table functions of
  ``cw_branch_metric_pkg.sv``). The SOQPSK hypotheses feed every SOQPSK test, and the cover properties of the
  arms of the other functions are hit, so these are misses of the counting only.
* defaults that were reached only from the start values, because they need a mode above 3, which the
  registers refuse (``cw_branch_metric_decision.sv`` 280 to 282, ``cw_branch_metric_lane.sv`` 147,
  ``cw_mf_bank.sv`` 100), or an engine state outside the enumeration (``cw_mf_bank.sv`` 393).
* the implicit ``else`` of a write under a gated clock that only runs when the write is enabled:
  ``cw_bit_out.sv`` 73, ``cw_out_buffer.sv`` 95 and ``cw_sram_1p.sv`` 66.
* line 79 of ``cw_coef_ram.sv``, the burst counter holding at ``LOAD_WORDS_MAX`` while a load is granted,
  which may not be reachable. It was not proved either way.

The arm of ``cw_survivor.sv`` in which a flush closes the trellis on the cycle in which the last step of a
block traceback fires (``if (step_fire && last_step)`` under ``close``, lines 309 to 311 at commit d26ee24 and
298 to 300 when the gap was found) was not reached in the coverage of an earlier release, after the SOQPSK pass
of the ACS grew from 9 to 11 cycles. The survivor bench now holds a flush back until that cycle
(``test_detector.py::test_survivor``, ``survivor_flush_on_last_step``, 14 flushes, each counted), and in the run
of commit 62ff8b3 ``cw_survivor.sv`` is covered in full, the depth clamps included.

The ``make coverage`` of ``.ci/run`` on a clean clone of commit 1cd3137 covered 3,520 of 3,598 lines and 1,203
of 1,209 branches (97.8 % and 99.5 %), with the same 74 lines and 9 branches of return-only arms left out and
64 of the 66 arms reached, all but the two saturation arms of ``saturate_entry``. The ARTM acquisition then
added RTL and the 16 return-only arms of its tail table (``cw_bm_artm_psp_bias`` of ``cw_branch_metric_pkg.sv``).
The ``make coverage`` of ``.ci/run`` on a clean clone of commit 0e5d14a, before the mends of the current
release, covered 3,886 of 3,972 lines and 1,376 of 1,383 branches (97.8 % and 99.5 %) over 376 passing tests, with 90 lines and 9 branches of return-only arms
left out, and the covers of all 82 arms were hit, with the branch-metric covers qualified as described above.
Every labelled cover of the checkers and cover modules is in its data. The figures of the current release are
in the README.

Cover points
------------

The test plan's cover points and the test that reaches each are listed below. The tests reach them by
construction. The front-end test counts its holds, and the two interpolator tests at the top level count their
cases in the model trace and fail when there are none. The cover properties in the bound checkers are counted
by ``make coverage``.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - cover point
     - reached in
   * - two interpolants in one sample
     - ``test_interp.py`` (4 samples per symbol, +100 ppm), ``test_top.py::test_cw_demod[two_underflows_at_20_msym]``
       (counted)
   * - no symbol strobe in a nominal symbol window
     - ``test_interp.py`` (8 samples per symbol, -100 ppm),
       ``test_top.py::test_cw_demod[symbol_without_strobe_at_50_ksym]`` (counted)
   * - meter hold for a missing loop event, for stage room
     - ``test_front.py`` (counted)
   * - loop delay growing and shrinking at a change of mode (symbols without a correction, dropped corrections)
     - ``test_front.py`` (random modes, skipped events counted), ``test_top.py::test_cw_demod[mode_and_depth_changes_live]``
       (SOQPSK-MIL to ARTM to PCM/FM to SOQPSK-TG, so 8 to 12 and 12 to 10),
       ``test_fixed_channel_pcmfm.py::test_loop_delay_changes_with_the_mode``
   * - slip of a loop event kept across an ARTM epoch, cleared outside ARTM, cleared entering ARTM and cleared
       across a short epoch of another mode between ARTM epochs
     - ``test_front.py`` (``front_random``, counted)
   * - FIFO drop, counter clear meeting an increment
     - ``test_output.py``, ``test_top.py::test_cw_demod[output_overflow]``, ``cw_out_buffer`` proof
   * - every sequencer transition
     - ``test_loops.py``
   * - flush with a final traceback
     - ``test_detector.py``, ``test_acs.py``
   * - flush on the cycle of the last step of a block traceback
     - ``test_detector.py::test_survivor`` (``survivor_flush_on_last_step``, counted, 14 times)
   * - second flush held until the trellis closed by the first is traced out, from an 80 Msample/s source
     - ``test_top.py::test_cw_demod[depth_then_reacquisition]`` and ``[depth_then_parity_retry]`` (the longest
       wait must exceed one cycle)
   * - pass of a new trellis held for room beside a closed trellis
     - ``test_detector.py``. From an 80 Msample/s source not reached: ``test_top.py::test_cw_demod[artm_block_end_then_mil]``
       comes within one symbol of the limit (:doc:`known_issues`)
   * - ARTM final traceback of 55 symbols (110 bits) with the sink at line rate
     - ``test_acs.py::artm_final_traceback_at_line_rate``
   * - APB access waiting on a cache load
     - ``test_mf_bank.py``

ARTM acquisition in the model
-----------------------------

``make lock-artm`` (``python -m cwmodel.lock_sweep --starts 200 --sps 8`` and ``--sps 4``, 4 processes) runs the
recommended ARTM settings with ``artm_acq_enable = 1`` over 200 random starts per rate at Eb/N0 = 12 dB, with
random carrier phase and timing, a carrier offset drawn uniformly over +-2 % of the symbol rate and a rate error
drawn over +-100 ppm. A start counts when it reaches LOCKED within 3,000 symbols with a BER below 1 % after lock.
The run also reports false locks and every start that enters TRACK with the NCO more than 0.03 % off.

======================= ==================== ==================== =================
rate                    true locks in time   false locks          TRACK with NCO off
======================= ==================== ==================== =================
8 samples per symbol    185 of 200           0                    3 (largest 0.044 %)
4 samples per symbol    183 of 200           0                    1 (0.040 %)
======================= ==================== ==================== =================

At 8 samples per symbol the worst lock is at symbol 2,986. The table is of the counter step floor of
``11 * 2^26``. With the earlier floor of ``2^29`` it was 184 of 200 at 8 samples per symbol with 4 TRACK entries
off (median lock 1,701), and the same at 4, because the timing loop of ARTM acquisition at 8 samples per symbol
dips below the new floor in some starts (two of them took another path). The settings came from pilot
runs of 40 starts (``--first-seed 1000 --set ...``): judging a cell once at symbol 350 of the cell against 0.45
locked 17 of 24, a pass as soon as the lock metric clears the cell threshold with cells of 500 symbols at 0.686
and lock thresholds of 0.72 and 0.45 34 of 40, and a PHASE_DWELL of 2,000 38. Over 200 starts an integrator gain
of 1/16 gave 179 and 167 (it rings through the loop delay), and the final 1/32 with cells of 600 symbols and a
TRACK_DWELL of 64 the figures above. A frozen FLL gave 180 at 8 samples per symbol, an FLL_SHIFT of 20 181, and
a cell threshold of 0.74 176 and 169. ``python -m cwmodel.lock_sweep --cells --starts 20`` gives the lock metric
over the decided correlation amplitude at symbol 350 of a cell: 0.85 +- 0.08 on the right timing and parity,
0.59 +- 0.05 on the wrong parity (largest 0.70), 0.58 a quarter symbol off (largest 0.74) and 0.72 +- 0.13 an
eighth off, which sets the cell threshold at 0.686. Each figure over 200 starts carries about 2 % of noise,
because the outcome of a start depends chaotically on its data.

The hold at 10 dB (``python -m cwmodel.lock_sweep --hold 100000 --first-seed 1000``), one start per rate at +2 %
from a random phase and timing, lost no lock over 100,000 symbols at either rate. The lock metric averaged 0.87
and 0.86 of the amplitude with a least value of 0.76 and 0.75 against the lock-off threshold of 0.45, and the BER
after lock was 6.4e-5 and 6.3e-5. The first lock came at symbols 5,485 (after a reacquisition) and 4,479,
because acquisition at 10 dB is slower than at 12 dB.

Before the sequencer we checked the per-survivor phase alone (``python -m cwmodel.psp_study``), on the right
timing and parity with the FLL frozen and the sequencer held in PHASE_ACQ. With the zero-delay phase error of
the candidate's own hypothesis the trellis took the carrier in pi/8 turns and held a BER below 1 % only up to
about 0.1 % of the symbol rate at every gain from 0.096 to 0.77, and the step into the best state was biased by
18 to 70 units per symbol at no offset. The error one symbol late with the tail constant, and the change of the
best state's fine phase as the loop input, pulled in every offset from -2 % to +2 % within 500 to 1,000 symbols
at a gain of 0.38 with an integrator gain of 1/32, with a BER of 0 to 0.003 in every 500-symbol window after.
The specification took that second form. The ARTM BER of the whole channel with it is in "Acquisition in the
model" above.

ARTM timing and parity estimate
-------------------------------

The estimate of :doc:`numerics` ("ARTM timing and parity estimate") was measured in its bit-exact model
(``cwmodel.artm_timing_estimate``) before its RTL was written. ``dv/model/tests/test_artm_timing_estimate.py``
checks directed energies, the decision and its ties, the saturation and the timing of the energies, and six
noise-free and six noisy seeded starts across both timing signs and both parity offsets.
``test_longest_sums_never_saturate`` runs the sums of the channel model's sequencer over the longest window
(EST_LENGTH_LOG2 15, FREQ_DWELL 65535) at the largest energy and finds 2,147,450,880, exact and below the 32-bit
limit.

**Contrast.** The ratio of the sum over the 5/16 windows to that over the 4/16 windows, against the offset of
the window phase from the symbol start, averaged over 200 starts at 12 dB with sums of 1,024 symbols:

============ ====== ====== ====== ====== ====== ====== ====== ====== ======
offset       -1/2   -3/8   -1/4   -1/8   0      +1/8   +1/4   +3/8   +1/2
============ ====== ====== ====== ====== ====== ====== ====== ====== ======
4 sps        1.03   1.11   1.22   1.30   1.31   1.29   1.20   1.12   1.01
8 sps        1.04   1.13   1.21   1.30   1.31   1.29   1.21   1.11   1.04
4 sps, box   0.81   0.84   0.92   1.00   1.10   1.19   1.25   1.28   1.24
============ ====== ====== ====== ====== ====== ====== ====== ====== ======

The peak is flat within 1/8 symbol, so the choice between the nearest phase and its neighbour is decided by
the data more than by the noise. Without noise (``--no-noise``) the timing is within 1/8 on 74 % to 77 % of
the starts at 512 and 1,024 symbols, against 63 % to 69 % at 12 dB.

**Measured choice.** ``python -m cwmodel.artm_timing_estimate --bit-exact`` runs the class of
``cwmodel.artm_timing_estimate`` over 200 starts per rate at Eb/N0 = 12 dB, with a random carrier phase, a
timing offset uniform over -1 to +1 symbol, a carrier offset uniform over +-2 % of the symbol rate and +-100 ppm.
The front end is the bit-exact DC remover, AGC, NCO and interpolator of the channel model with the FLL and the
timing loop held still. The sum ends 64 + 1,024 symbols after the start, and the outcome is judged at its last
symbol, where the slip is applied. "Right" means that the slip leaves the on-time interpolant within 1/8 symbol
of a symbol start and that the 4/16 symbols land on tag parity 0 after the flip.

====== ======= ======== ========= ========= ======== ============ ========= =========
rate   ``2^k`` right    parity    timing    late /   runner-up    within    within
               (1/8)    right     1/8       early    when best    3/16      1/4
                                                     is wrong
====== ======= ======== ========= ========= ======== ============ ========= =========
4 sps  128     0.45     0.975     0.45      0.40 /   0.59         0.60      0.73
                                            0.51
4 sps  256     0.52     0.985     0.52      0.53 /   0.76         0.70      0.84
                                            0.51
4 sps  512     0.665    1.000     0.665     0.66 /   0.90         0.83      0.945
                                            0.68
4 sps  1024    0.69     1.000     0.69      0.68 /   0.95         0.885     0.98
                                            0.70
8 sps  128     0.415    0.97      0.415     0.43 /   0.53         0.585     0.745
                                            0.41
8 sps  256     0.50     0.995     0.50      0.46 /   0.73         0.71      0.87
                                            0.54
8 sps  512     0.625    1.000     0.625     0.64 /   0.88         0.84      0.96
                                            0.61
8 sps  1024    0.685    1.000     0.685     0.64 /   0.92         0.875     0.98
                                            0.73
====== ======= ======== ========= ========= ======== ============ ========= =========

"Late / early" splits the starts by the sign of the timing offset (late is a delayed signal). The last two
columns count the starts whose slip lands within 3/16 and 1/4 symbol with the right parity. The floating-point
study (the same command without ``--bit-exact``) gives the same rates within one start in 200. With the NCO
moving towards the carrier at a time constant of 256 symbols during the sum (``--fll-time-constant 256``) the
rates change by at most one start in 200, so the FLL may run during FREQ_ACQ. The boxcar angle
(``source boxcar`` in the same output) puts the right parity on only 67 % to 87 % of the starts and the timing
within 1/8 on at most 11 %.

The symbol-rate error moves the timing by 0.05 symbol over half of a 1,024-symbol sum at 100 ppm, and the
estimate stands for the middle of the sum. With ``--ppm 0`` the rate within 1/8 at 1,024 symbols rises to
0.76 at 4 sps and 0.82 at 8 sps, and it stays at 0.65 to 0.68 at 512 symbols. So at 100 ppm the longer sum
buys little.

We chose sums of 512 symbols (``artm_est_length_log2 = 9``) with ``freq_dwell = 600``, so the sum takes the
last 512 symbols of FREQ_ACQ. Both rates named the parity on all 200 starts, and the slip landed within 1/4
symbol on 95 % to 96 % of them. A sum of 1,024 symbols gains 3 to 6 points of timing within 1/8 and needs a
``freq_dwell`` of about 1,100, which the 3,000-symbol lock target can hardly spare. At 256 symbols the parity is
wrong on 1 to 3 starts in 200.

Superseded ARTM frequency and parity estimator
----------------------------------------------

An earlier specification planned a frequency and parity estimator for ARTM FREQ_ACQ from the fourth power of
``y0(n) conj(y0(n - 1))``. On a symbol of index 4/16 the principal pseudo-symbol steps by an odd multiple of
pi/4, so that fourth power would be ``-exp(j*8*pi*f)`` whatever the data, and its sum over the even and over the
odd symbols would name the parity and the carrier. It was measured in its bit-exact model
(``cwmodel.artm_estimator``) before anything was built, found to have no usable line, and dropped. The
measurements below are the reason, and "ARTM timing and parity estimate" of :doc:`numerics` took its place.

``dv/model/tests/test_artm_estimator.py`` checks the model on records made of the
principal pseudo-symbols alone, where it finds the parity and a carrier of 0.1 % to 1.9 % of the symbol rate
within 0.002 %, and the step register of 4 and 8 samples per symbol.

**Self-noise.** ``python -m cwmodel.artm_estimator --self-noise`` runs the open-loop front end of the channel
model (AGC, NCO and interpolator with the FLL and the timing loop still) on 4,000 symbols and gives the
coherence ``|sum Q| / sum |Q|`` of the fourth power per interpolant phase and tag parity, with the 4/16 symbols
on the even tags at the on-time phase. For the timing offsets 0, 1/8, 1/4 and 3/8 symbol, at 4 and at 8 samples
per symbol, it lies between 0.002 and 0.083 at every phase and parity, without noise and at 12 dB alike. At
the phases nearest the symbol start the 4/16 parity reads 0.002 to 0.046 and the 5/16 parity 0.021 to 0.068
beside it. A sum of random phasors over 2,000 symbols reads about 0.03, so no phase shows a line. The same run in floating point
gives the correlation of ``y0(n)`` with ``b0(n - 1)``, ``b0(n)`` and ``b0(n + 1)`` as 0.23, 0.76 and 0.24 of its
rms, and the coherence after a zero-forcing filter of the ``g0`` autocorrelation as 0.140 (4/16) and 0.052
(5/16) with 3 taps and 0.162 and 0.100 with 5 taps.

**Random starts.** ``python -m cwmodel.artm_estimator --starts 50 --processes 2`` runs 50 starts at 4 and 50 at
8 samples per symbol at Eb/N0 = 12 dB, with random carrier phase, timing over a whole symbol, a carrier offset
within +-2 % and +-100 ppm, on the same open-loop front end. The sum covers the last ``N`` of 64 + ``N``
symbols. "cycled" is the schedule of :doc:`numerics`, the other rows filter the on-time phase alone, phases
0 to 2 throughout, or all four phases (more than the bank can afford). The residual is the carrier offset less
the estimate in percent of the symbol rate, the parity is right when it names the tags of the 4/16 symbols at
the chosen phase, and the timing error is the distance of the chosen phase from the nearest symbol start.

=== ====== =============== ============== ============== ============== ================ ===============
sps ``N``  phases          rms residual   within 0.3 %   right parity   rms timing error timing within
                                                                                         1/8 symbol
=== ====== =============== ============== ============== ============== ================ ===============
4   256    cycled          6.8 %          1 of 50        19 of 50       0.27 symbol      11 of 50
4   512    cycled          6.0 %          1 of 50        23 of 50       0.25 symbol      13 of 50
4   1024   cycled          6.0 %          2 of 50        21 of 50       0.26 symbol      12 of 50
4   1024   on-time only    5.1 %          3 of 50        20 of 50       0.27 symbol      16 of 50
4   1024   all four        5.7 %          3 of 50        21 of 50       0.28 symbol      13 of 50
8   256    cycled          6.7 %          2 of 50        25 of 50       0.29 symbol      10 of 50
8   512    cycled          6.7 %          1 of 50        19 of 50       0.29 symbol      12 of 50
8   1024   cycled          6.8 %          2 of 50        24 of 50       0.27 symbol      13 of 50
8   1024   on-time only    6.7 %          0 of 50        21 of 50       0.27 symbol      15 of 50
8   1024   all four        6.1 %          2 of 50        22 of 50       0.26 symbol      18 of 50
=== ====== =============== ============== ============== ============== ================ ===============

A guess would do as well. An angle drawn at random gives an rms residual of 7.2 %, against 1.15 % for no
estimate at all, the parity is right half the time, and a phase drawn at random lies within 1/8 symbol of the
nearest symbol start on a quarter of the starts. The longer sums do not help, because the line is not there to
be found. The estimator therefore misses the 0.3 % lock-in of the phase loop by a factor of twenty. The run
takes about 35 s.

**Fallback, a serial search over carrier bins.** ``python -m cwmodel.artm_search`` measures the search on the
bit-exact channel with the recommended settings at 12 dB. ``--starts 10`` freezes a carrier residual in the
NCO (FLL off, FREQ_ACQ of one symbol, PHASE_ACQ of 300 symbols with the parity retry) and counts the true
locks (BER below 1 % after the lock) within 1,000 symbols over 10 starts with random phase, timing and parity
and +-100 ppm:

=========== ====================== ======================
residual    8 samples per symbol   4 samples per symbol
=========== ====================== ======================
0           3, and 4 false locks   6
0.1 %       4, and 1 false lock    4, and 1 false lock
0.2 %       3, and 1 false lock    3, and 2 false locks
0.3 %       1, and 2 false locks   0, and 2 false locks
0.4 %       0, and 2 false locks   1
0.6 %       0                      0
=========== ====================== ======================

So the present loop pulls in about 0.2 %, and even on the right bin only a third to a half of the attempts
lock. ``--metric --starts 8 --residuals 0 0.2 0.4 0.8 --sps 8`` holds the sequencer in PHASE_ACQ, with the
timing within a quarter symbol of the symbol start. Over symbols 200 to 300 ``M`` averages 0.50, 0.44, 0.36 and
0.29 on the right parity at residuals of 0, 0.2 %, 0.4 % and 0.8 %, and 0.27 to 0.29 on the wrong parity, with
single starts 0.1 to 0.2 either side. One short attempt per bin therefore ranks the bins only within about
0.4 % and cannot tell a bin from its neighbour.

``--search 0.4 --starts 16`` steps the NCO through bins 0.4 % apart (0, +0.4 %, -0.4 %, +0.8 % and so on to
+-2 %) and gives each bin one acquisition of 601 symbols on the part of the signal the search has reached,
until a bin reaches LOCKED. Each attempt starts the channel model from reset, so the AGC and the timing start
afresh, where a sequencer would carry them over.

=============================== ======================== =================== ===========
run                             true locks               median true lock    false locks
=============================== ======================== =================== ===========
8 samples per symbol, by 3,000  4 of 16                  1,834               0
8 samples per symbol, by 8,000  7 of 16                  2,824               1
4 samples per symbol, by 8,000  8 of 16                  2,814               1
=============================== ======================== =================== ===========

The second and third rows come from ``--budget 8000 --sps 8 4``, whose signals are longer and so draw other
data and noise. A pass over all 11 bins takes 6,611 symbols, more than twice the target, and the attempts on
the right bin lock only part of the time. A phase loop with a lock-in range of 0.3 % would allow bins 0.6 %
apart, but seven of them still take 4,207 symbols for one pass with the retry, so the serial search misses the
3,000-symbol target as well. The pull-in table took 286 s on one process, and the other runs 18 s, 61 s and
268 s on two.
