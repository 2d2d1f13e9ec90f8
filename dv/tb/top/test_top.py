# Top-level tests of cw_demod against the bit-exact channel model

import os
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

# make gls runs a test on a synthesized netlist (CW_NETLIST) in Icarus, with the cell models of the folder
# CW_CELL_MODELS and RAM models of our own
NETLIST = os.environ.get("CW_NETLIST")
CELL_MODELS = os.environ.get("CW_CELL_MODELS")
RAM_MODELS = TB_DIR.parent / "gls" / "fakeram7_models.v"

BUILD_DIR = cw_runner.BUILD_ROOT / ("gls" if NETLIST else "top")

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
    ("top_soqpsk_tests", "disc_bit_identical_across_freq_acq", 211),
    ("top_soqpsk_tests", "disc_tg_bit_identical_across_freq_acq", 212),
    ("top_soqpsk_tests", "disc_enable_by_apply", 213),
    ("top_false_lock_tests", "tg_fast_clock_false_lock", 206),
    ("top_false_lock_tests", "mil_fast_clock_false_lock", 207),
    ("top_false_lock_tests", "mil_timing_limit_beyond_range", 208),
    ("top_multi_tests", "four_channels_with_apb_traffic", 301),
    ("top_ctrl_tests", "apply_busy_after_input_stops", 110),
    ("top_ctrl_tests", "table_registers", 111),
    ("top_ctrl_tests", "irq_enable_and_summary", 112),
    ("top_ctrl_tests", "apply_waits_through_hold", 113),
    ("top_ctrl_tests", "apply_refuses_long_window", 114),
    ("top_artm_tests", "artm_bit_identical_8_sps", 201),
    ("top_artm_tests", "artm_bit_identical_4_sps", 202),
    ("top_artm_tests", "artm_lock_from_random_start", 203),
    ("top_artm_tests", "artm_parity_retry", 204),
    ("top_artm_tests", "artm_flush_at_depth_48", 215),
    ("top_artm_tests", "artm_metric_spread_strong_input", 206),
    ("top_artm_tests", "artm_throughput_line_rate", 207),
    ("top_artm_tests", "artm_wrong_parity_start", 204),
    ("top_artm_tests", "artm_phase_step_in_tracking", 216),
    ("top_pcmfm_tests", "pcmfm_bit_identical_20_msym", 201),
    ("top_pcmfm_tests", "pcmfm_bit_identical_low_rate", 202),
    ("top_pcmfm_tests", "pcmfm_lock_from_random_start", 203),
    ("top_pcmfm_tests", "pcmfm_index_0_55", 207),
    ("top_pcmfm_tests", "pcmfm_index_0_9", 208),
    ("top_pcmfm_tests", "pcmfm_throughput", 209),
    ("top_pcmfm_tests", "pcmfm_phase_step_in_tracking", 210),
    ("top_power_state_tests", "power_states_beside_running_channels", 401),
    ("top_power_state_tests", "real_time_source_through_holds", 402),
    ("top_power_state_tests", "slow_pulses_stall_input", 403),
    ("top_power_state_tests", "each_reset_in_traffic", 404),
    ("top_power_state_tests", "tg_real_time_source", 405),
    ("top_power_state_tests", "mode_and_depth_changes_live", 406),
    ("top_power_state_tests", "control_flops_reset_in_off", 408),
    ("top_power_state_tests", "artm_real_time_source_holds", 407),
    ("top_flush_tests", "depth_then_mode_change", 501),
    ("top_flush_tests", "depth_then_reacquisition", 502),
    ("top_flush_tests", "depth_then_parity_retry", 503),
    ("top_margin_tests", "margin_soqpsk_mil_4_sps", 511),
    ("top_margin_tests", "margin_soqpsk_mil_8_sps", 512),
    ("top_margin_tests", "margin_soqpsk_tg_4_sps", 513),
    ("top_margin_tests", "margin_pcmfm_4_sps", 514),
    ("top_margin_tests", "margin_pcmfm_8_sps", 515),
    ("top_margin_tests", "margin_artm_8_sps", 516),
    ("top_theta_tests", "mil_pull_in_without_fll", 501),
    ("top_theta_tests", "pcmfm_pull_in_without_fll", 502),
    ("top_theta_tests", "mil_depth_change_at_large_theta", 503),
    ("top_theta_tests", "tg_depth_change_at_large_theta", 504),
    ("top_theta_tests", "pcmfm_depth_change_at_large_theta", 505),
    ("top_theta_tests", "artm_depth_change_at_large_theta", 506),
    ("top_theta_tests", "track_entry_held_by_slope_rule", 507),
    ("top_parity_tests", "artm_parity_offset_apply", 601),
    ("top_parity_tests", "mil_parity_offset_apply", 602),
]

# Tests listed as failing in doc/known_issues.rst, with the reason given there
EXPECTED_FAILURES = {
    "artm_lock_from_random_start": "with the ARTM lock metric on the ACS distance the model locks none of the "
                                   "four starts within 3,000 symbols (seed 204 at symbol 3,129), because the FLL "
                                   "does not settle on ARTM data",
}


def _parameters():
    for module, name, seed in TESTS:
        marks = []
        if name in EXPECTED_FAILURES:
            marks.append(pytest.mark.xfail(strict=False, reason=EXPECTED_FAILURES[name]))
        yield pytest.param(module, name, seed, id=name, marks=marks)


def build():
    if NETLIST:
        return cw_runner.build_netlist("cw_demod", BUILD_DIR / "sim", netlist_sources())
    # Every shard shares this build. make test builds it once before the shards start (prebuild).
    return cw_runner.build("cw_demod", BUILD_DIR / "sim", file_lists=["rtl/cw_demod.f", "rtl/cw_demod_sva.f"])


prebuild = build


def netlist_sources():
    if not Path(NETLIST).is_file():
        raise FileNotFoundError(f"no netlist at {NETLIST}")
    cells = sorted(Path(CELL_MODELS).glob("*RVT*.v")) + [Path(CELL_MODELS) / "empty.v"]
    if len(cells) < 2:
        raise FileNotFoundError(f"no RVT cell models in {CELL_MODELS}")
    return [Path(NETLIST), *cells, RAM_MODELS]


@pytest.mark.parametrize(("module", "testcase", "seed"), list(_parameters()))
def test_cw_demod(module, testcase, seed):
    cw_runner.run(build(), "cw_demod", module, testcase, seed, BUILD_DIR / "sim",
                  test_dir=BUILD_DIR / testcase,
                  settings={"CW_TEST_SEED": seed, "CW_CASES_FILE": BUILD_DIR / "cases.md"})


if __name__ == "__main__":
    sys.exit(pytest.main([__file__, *sys.argv[1:]]))
