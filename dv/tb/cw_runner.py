# Verilator build and cocotb run shared by the testbenches

import fcntl
import hashlib
import json
import os
import re
from pathlib import Path

from cocotb_tools import runner as cocotb_runner
from cocotb_tools.check_results import get_results

REPO_ROOT = Path(__file__).resolve().parents[2]
BUILD_ROOT = Path(os.environ.get("CW_BUILD_ROOT", REPO_ROOT / "build"))
BUILD_JOBS = int(os.environ.get("CW_BUILD_JOBS", "2"))

# Verilator fills every variable with random values, so nothing starts from zero
VERILATOR_OPTIONS = ["--assert", "--x-assign", "unique", "--x-initial", "unique"]

# Coverage builds (make coverage). Every run writes its own data file and lists it in the manifest, so the
# report can tell a run that wrote nothing from one that was never started.
COVERAGE = os.environ.get("CW_COVERAGE", "0") == "1"
COVERAGE_MANIFEST = BUILD_ROOT / "coverage_runs.txt"

# Make variables of the Verilator build, given to it in MAKEFLAGS
MAKE_VARIABLES = []

# Coverage builds compile the model at -O1 (OPT_FAST) and leave the code that runs once at start-up (OPT_SLOW,
# where the coverage points are registered) at gcc's default -O0. At -Os gcc takes over 15 minutes on each of
# the larger channel files of the top level, against about 1.5 minutes at -O1, and at -O1 it takes over 6
# minutes on the largest start-up file of the top level, against 10 s at -O0.
#
# Plain builds compile the model at -O2 instead of Verilator's -Os. The top-level model then took 11 s more
# to compile and its bench ran about a tenth faster.
if COVERAGE:
    VERILATOR_OPTIONS += ["--coverage-line", "--coverage-user"]
    MAKE_VARIABLES += ["OPT_FAST=-O1"]
else:
    MAKE_VARIABLES += ["OPT_FAST=-O2"]


def coverage_file(test_dir, testcase, seed):
    if testcase is None:
        label = "all"
    elif isinstance(testcase, str):
        label = testcase
    else:
        label = f"{testcase[0]}_and_{len(testcase) - 1}_more"
    return test_dir / f"coverage_{label}_{seed}.dat"


# Built simulators of this process, by build key
_builds = {}


def build_key(top, file_lists=(), sources=(), parameters=None):
    """Names a build by everything that goes into it, so benches with the same inputs share one."""
    inputs = [top, [str(file_list) for file_list in file_lists], [str(source) for source in sources],
              sorted((str(name), str(value)) for name, value in (parameters or {}).items()), VERILATOR_OPTIONS,
              MAKE_VARIABLES]
    return f"{top}_{hashlib.sha1(json.dumps(inputs).encode()).hexdigest()[:10]}"


def build(top, build_dir, file_lists=(), sources=(), parameters=None, always=True):
    """Builds top from the file lists and then the sources, paths taken from the repository root.

    Every bench with the same inputs shares one build in BUILD_ROOT/benches, which the first caller
    compiles under a lock while the others wait. Verilator and make then find it up to date, so each
    pytest process and each parametrization reuses it. build_dir stays the caller's own folder, where
    run() puts the test results when no test_dir is given."""
    key = build_key(top, file_lists, sources, parameters)
    if key in _builds:
        return _builds[key]

    shared_dir = BUILD_ROOT / "benches" / key
    shared_dir.mkdir(parents=True, exist_ok=True)
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS
    simulator = cocotb_runner.get_runner("verilator")
    list_args = [arg for file_list in file_lists for arg in ("-f", str(file_list))]
    outer_flags = os.environ.get("MAKEFLAGS")
    with open(shared_dir.parent / f"{key}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        try:
            if MAKE_VARIABLES:
                os.environ["MAKEFLAGS"] = " ".join([outer_flags or "", *MAKE_VARIABLES]).strip()
            simulator.build(
                hdl_toplevel=top,
                sources=[REPO_ROOT / source for source in sources],
                build_args=list_args + VERILATOR_OPTIONS,
                parameters=parameters or {},
                build_dir=shared_dir,
                cwd=REPO_ROOT,
                always=always,
            )
        finally:
            if outer_flags is None:
                os.environ.pop("MAKEFLAGS", None)
            else:
                os.environ["MAKEFLAGS"] = outer_flags
    _builds[key] = simulator
    return simulator


def build_netlist(top, build_dir, sources, always=False):
    """Builds a gate-level netlist and its cell models in Icarus, where every flop starts at X."""
    simulator = cocotb_runner.get_runner("icarus")
    simulator.build(
        hdl_toplevel=top,
        sources=[Path(source) for source in sources],
        timescale=("1ns", "1ps"),
        build_dir=build_dir,
        cwd=REPO_ROOT,
        always=always,
    )
    return simulator


def run(simulator, top, module, testcase, seed, build_dir, test_dir=None, settings=None,
        results_xml=None, expected_count=None, plusargs=()):
    """Runs one cocotb test, a list of them, or every test of the module (testcase None). The results go
    to test_dir, or else to build_dir. plusargs are added to the simulator's own."""
    test_dir = Path(build_dir if test_dir is None else test_dir)
    test_dir.mkdir(parents=True, exist_ok=True)

    # Exact names, because cocotb matches a bare name as a suffix of every test name
    names = None
    if testcase is not None:
        names = [name.strip() for name in testcase.split(",")] if isinstance(testcase, str) else list(testcase)
        if expected_count is None:
            expected_count = len(names)
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}", *plusargs]

    if COVERAGE:
        data_file = coverage_file(test_dir, testcase, seed)
        data_file.unlink(missing_ok=True)
        with COVERAGE_MANIFEST.open("a") as manifest:
            manifest.write(f"{data_file}\n")
        plusargs.append(f"+verilator+coverage+file+{data_file}")

    results = simulator.test(
        hdl_toplevel=top,
        hdl_toplevel_lang="verilog",
        test_module=module,
        test_filter=None if names is None else r"\.(" + "|".join(re.escape(name) for name in names) + ")$",
        seed=seed,
        plusargs=plusargs,
        extra_env={name: str(value) for name, value in (settings or {}).items()},
        build_dir=simulator.build_dir,
        test_dir=test_dir,
        results_xml=None if results_xml is None else str(results_xml),
    )
    if COVERAGE:
        assert data_file.is_file(), f"no coverage data from {testcase}, see {test_dir}"

    test_count, failure_count = get_results(results)
    if expected_count is None:
        assert test_count >= 1, f"{testcase} did not run"
    else:
        assert test_count == expected_count, f"{test_count} of {expected_count} tests ran"
    assert failure_count == 0, f"{failure_count} of {test_count} tests failed, see {test_dir}"


def build_and_run(top, build_dir, module, testcase, seed, file_lists=(), sources=(),
                  parameters=None, settings=None, expected_count=None):
    """Builds a bench afresh and runs it, for benches built once per test."""
    simulator = build(top, build_dir, file_lists, sources, parameters)
    run(simulator, top, module, testcase, seed, build_dir, settings=settings,
        expected_count=expected_count)
