# Top-level tests of cw_demod against the bit-exact channel model

import os
import sys
from pathlib import Path

import pytest
from cocotb_tools import runner as cocotb_runner
from cocotb_tools.check_results import get_results

REPO_ROOT = Path(__file__).resolve().parents[3]
BUILD_ROOT = Path(os.environ.get("CW_BUILD_ROOT", REPO_ROOT / "build"))
BUILD_DIR = BUILD_ROOT / "top"
BUILD_JOBS = int(os.environ.get("CW_BUILD_JOBS", "2"))
TB_DIR = Path(__file__).resolve().parent
MODEL_DIR = REPO_ROOT / "dv" / "model"

# The runner hands sys.path to the simulator as PYTHONPATH
for folder in (MODEL_DIR, TB_DIR):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

# Test module, test and seed
TESTS = [
    ("top_tests", "bit_identical_4000_symbols", 101),
    ("top_tests", "lock_from_random_start", 102),
    ("top_tests", "output_overflow", 103),
    ("top_tests", "block_reset_in_traffic", 104),
    ("top_tests", "channel_reset_and_off", 105),
    ("top_tests", "coefficient_access_by_power_state", 106),
    ("top_tests", "input_pause_and_burst", 107),
    ("top_tests", "phase_step_in_tracking", 108),
    ("top_tests", "apply_without_flush", 109),
    ("top_soqpsk_tests", "tg_bit_identical_4000_symbols", 201),
    ("top_soqpsk_tests", "tg_lock_from_random_start", 202),
    ("top_soqpsk_tests", "two_underflows_at_20_msym", 203),
    ("top_soqpsk_tests", "symbol_without_strobe_at_50_ksym", 204),
    ("top_soqpsk_tests", "tg_phase_step_in_tracking", 205),
    ("top_multi_tests", "four_channels_with_apb_traffic", 301),
]

_built = []


def build():
    if _built:
        return
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS
    simulator = cocotb_runner.get_runner("verilator")
    simulator.build(
        hdl_toplevel="cw_demod",
        build_args=[
            "-f", "rtl/cw_demod.f",
            "-f", "rtl/cw_demod_sva.f",
            "--assert",
            "--x-assign", "unique",
            "--x-initial", "unique",
        ],
        build_dir=BUILD_DIR / "sim",
        cwd=REPO_ROOT,
        always=False,
    )
    _built.append(simulator)


# Known failures, see doc/known_issues.rst
EXPECTED_FAILURES = {
    "lock_from_random_start": "seed 103 (-2 %, -100 ppm) does not lock within 3,200 symbols with the recommended "
    "settings",
}


def _cases():
    for module, name, seed in TESTS:
        marks = ()
        if name in EXPECTED_FAILURES:
            marks = pytest.mark.xfail(strict=False, reason=EXPECTED_FAILURES[name])
        yield pytest.param(module, name, seed, id=name, marks=marks)


@pytest.mark.parametrize(("module", "testcase", "seed"), list(_cases()))
def test_cw_demod(module, testcase, seed):
    build()
    simulator = _built[0]
    test_dir = BUILD_DIR / testcase
    test_dir.mkdir(parents=True, exist_ok=True)
    results = simulator.test(
        hdl_toplevel="cw_demod",
        hdl_toplevel_lang="verilog",
        test_module=module,
        testcase=testcase,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        extra_env={"CW_TEST_SEED": str(seed), "CW_CASES_FILE": str(BUILD_DIR / "cases.md")},
        build_dir=BUILD_DIR / "sim",
        test_dir=test_dir,
    )
    test_count, failure_count = get_results(results)
    assert test_count >= 1, f"{testcase} did not run"
    assert failure_count == 0, f"{testcase} failed, see {test_dir}"


if __name__ == "__main__":
    sys.exit(pytest.main([__file__, *sys.argv[1:]]))
