# Top-level tests of cw_demod against the bit-exact channel model

import sys
from pathlib import Path

import pytest

import cw_runner

TB_DIR = Path(__file__).resolve().parent
MODEL_DIR = TB_DIR.parents[1] / "model"

# The runner hands sys.path to the simulator as PYTHONPATH
for folder in (MODEL_DIR, TB_DIR):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

BUILD_DIR = cw_runner.BUILD_ROOT / "top"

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
]

_built = []


def build():
    if not _built:
        _built.append(cw_runner.build("cw_demod", BUILD_DIR / "sim",
                                      file_lists=["rtl/cw_demod.f", "rtl/cw_demod_sva.f"],
                                      always=False))
    return _built[0]


@pytest.mark.parametrize(("module", "testcase", "seed"), TESTS, ids=[name for _, name, _ in TESTS])
def test_cw_demod(module, testcase, seed):
    cw_runner.run(build(), "cw_demod", module, testcase, seed, BUILD_DIR / "sim",
                  test_dir=BUILD_DIR / testcase,
                  settings={"CW_TEST_SEED": seed, "CW_CASES_FILE": BUILD_DIR / "cases.md"})


if __name__ == "__main__":
    sys.exit(pytest.main([__file__, *sys.argv[1:]]))
