# Activity run of make power, kept out of make test because tracing slows the simulator down

import os
import sys
from pathlib import Path

from cocotb_tools import runner as cocotb_runner
from cocotb_tools.check_results import get_results

REPO_ROOT = Path(__file__).resolve().parents[3]
BUILD_ROOT = Path(os.environ.get("CW_BUILD_ROOT", REPO_ROOT / "build"))
BUILD_DIR = BUILD_ROOT / "top_power"
BUILD_JOBS = int(os.environ.get("CW_BUILD_JOBS", "2"))
TB_DIR = Path(__file__).resolve().parent
MODEL_DIR = REPO_ROOT / "dv" / "model"
SEED = 401

for folder in (MODEL_DIR, TB_DIR):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))


def test_steady_state_activity():
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS
    simulator = cocotb_runner.get_runner("verilator")
    simulator.build(
        hdl_toplevel="cw_demod",
        build_args=[
            "-f", "rtl/cw_demod.f",
            "dv/tb/top/cw_power_trace.sv",
            "--trace-saif",
            "--trace-max-array", "4096",
            "--trace-max-width", "65536",
            "--trace-underscore",
            "--x-assign", "unique",
            "--x-initial", "unique",
        ],
        build_dir=BUILD_DIR / "sim",
        cwd=REPO_ROOT,
        always=False,
        waves=True,
    )
    test_dir = BUILD_DIR / "run"
    test_dir.mkdir(parents=True, exist_ok=True)
    activity = test_dir / "activity.saif"
    activity.unlink(missing_ok=True)
    results = simulator.test(
        hdl_toplevel="cw_demod",
        hdl_toplevel_lang="verilog",
        test_module="top_power_tests",
        testcase="steady_state_activity",
        seed=SEED,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"],
        extra_env={"CW_TEST_SEED": str(SEED)},
        build_dir=BUILD_DIR / "sim",
        test_dir=test_dir,
        waves=False,
    )
    test_count, failure_count = get_results(results)
    assert test_count == 1 and failure_count == 0, f"the activity run failed, see {test_dir}"
    assert activity.stat().st_size > 0, f"no activity in {activity}"
