# Top-level tests of cw_demod against the bit-exact channel model

import os
import re
import subprocess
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

# make gls runs tests on a synthesized netlist (CW_NETLIST) in Icarus, from X, with the cell models of the folder
# CW_CELL_MODELS, or in Verilator, from random values, as CW_NETLIST_SIMULATOR says. Both take RAM models of our
# own.
NETLIST = os.environ.get("CW_NETLIST")
NETLIST_SIMULATOR = os.environ.get("CW_NETLIST_SIMULATOR", "icarus")
CELL_MODELS = os.environ.get("CW_CELL_MODELS")
LIBERTY = os.environ.get("CW_LIBERTY")
GLS_DIR = TB_DIR.parent / "gls"
RAM_MODELS = GLS_DIR / "fakeram7_models.v"

# Verilator cannot read the UDPs of the sequential cell models, and it had not finished the netlist of
# 283,000 cell instances after 51 minutes. It takes the netlist flattened by Yosys instead, with every
# combinational cell from its Liberty function and our own models of the sequential cells, under a wrapper whose
# ports alone are public (netlist.vlt).
SEQUENTIAL_MODELS = GLS_DIR / "asap7_seq_models.v"
NETLIST_CONTROL = GLS_DIR / "netlist.vlt"
PORT = re.compile(r"^\s*(input|output)\s*(\[[^]]+\])?\s*(\w+);")

if NETLIST and NETLIST_SIMULATOR not in ("icarus", "verilator"):
    raise ValueError(f"CW_NETLIST_SIMULATOR={NETLIST_SIMULATOR}, expected icarus or verilator")
if NETLIST and str(GLS_DIR) not in sys.path:
    sys.path.insert(0, str(GLS_DIR))

BUILD_DIR = cw_runner.BUILD_ROOT / (f"gls_{NETLIST_SIMULATOR}" if NETLIST else "top")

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
    ("top_ctrl_tests", "apply_at_last_core_edge", 115),
    ("top_ctrl_tests", "pcmfm_tables_apply_without_flush", 116),
    ("top_ctrl_tests", "artm_acq_apply_flushing", 117),
    ("top_ctrl_tests", "count_clear_beside_other_counts", 118),
    ("top_ctrl_tests", "count_clears_of_every_counter", 123),
    ("top_apply_tests", "long_window_refused", 121),
    ("top_apply_tests", "coefficient_write_after_epoch_start", 119),
    ("top_apply_tests", "early_epoch_after_start", 120),
    ("top_apply_tests", "slip_into_window_at_limit", 122),
    ("top_apply_tests", "window_at_limit_steady_source", 124),
    ("top_apply_tests", "live_change_into_window_at_limit", 125),
    ("top_apply_tests", "tg_coefficient_write_after_epoch_start", 126),
    ("top_apply_tests", "early_artm_epoch_after_start", 127),
    ("top_apply_tests", "early_epoch_slow_source", 128),
    ("top_artm_tests", "artm_bit_identical_8_sps", 201),
    ("top_artm_tests", "artm_bit_identical_4_sps", 202),
    ("top_artm_tests", "artm_lock_from_random_start", 203),
    ("top_artm_tests", "artm_parity_retry", 204),
    ("top_artm_tests", "artm_flush_at_depth_48", 215),
    ("top_artm_tests", "artm_metric_spread_strong_input", 206),
    ("top_artm_tests", "artm_throughput_line_rate", 207),
    ("top_artm_tests", "artm_wrong_parity_start", 204),
    ("top_artm_tests", "artm_phase_step_in_tracking", 216),
    ("top_artm_acq_tests", "artm_late_starts_4_sps", 222),
    ("top_artm_acq_tests", "artm_wrong_estimate_later_cell", 315),
    ("top_artm_acq_tests", "artm_acq_epochs_live", 221),
    ("top_artm_acq_tests", "artm_cell_flushes_real_time", 222),
    ("top_artm_acq_tests", "artm_acq_restarts_in_cell", 223),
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
    ("top_power_state_tests", "core_resets_with_clock_stopped", 409),
    ("top_power_state_tests", "late_core_clear_not_counted", 410),
    ("top_flush_tests", "depth_then_mode_change", 501),
    ("top_flush_tests", "depth_then_reacquisition", 502),
    ("top_flush_tests", "depth_then_parity_retry", 503),
    ("top_flush_tests", "artm_block_end_then_mil", 504),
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
    "artm_wrong_estimate_later_cell": "cell 0 on the wrong parity clears the cell threshold, so the later cells are "
                                      "never tried and the model reacquires at symbol 2,599 without a lock by "
                                      "3,000; the RTL is bit-identical to the model throughout",
}


def _parameters():
    for module, name, seed in TESTS:
        marks = []
        if name in EXPECTED_FAILURES:
            marks.append(pytest.mark.xfail(strict=False, reason=EXPECTED_FAILURES[name]))
        yield pytest.param(module, name, seed, id=name, marks=marks)


def build():
    if NETLIST and NETLIST_SIMULATOR == "verilator":
        return netlist_verilator()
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


def flat_netlist():
    """The netlist flattened for Verilator as cw_demod_gates under a cw_demod wrapper, written again when the
    netlist or our cell models are newer."""
    netlist = Path(NETLIST)
    if not netlist.is_file():
        raise FileNotFoundError(f"no netlist at {NETLIST}")
    libraries = sorted(Path(LIBERTY).glob("asap7sc7p5t_*_RVT_TT_nldm_2*.lib*"))
    macros = [Path(LIBERTY) / "fakeram7_256x32.lib", Path(LIBERTY) / "fakeram7_64x256.lib"]
    if len(libraries) < 5 or not all(macro.is_file() for macro in macros):
        raise FileNotFoundError(f"no RVT Liberty files or RAM macros in {LIBERTY}")
    flat = BUILD_DIR / "netlist_flat.v"
    if flat.is_file() and flat.stat().st_mtime > max(netlist.stat().st_mtime, SEQUENTIAL_MODELS.stat().st_mtime):
        return flat
    BUILD_DIR.mkdir(parents=True, exist_ok=True)
    gates = BUILD_DIR / "netlist_gates.v"
    commands = [f"read_liberty -ignore_miss_func {library}" for library in libraries]
    commands += [f"read_verilog -sv -overwrite {SEQUENTIAL_MODELS}"]
    commands += [f"read_liberty -lib {macro}" for macro in macros]
    commands += [f"read_verilog {netlist}", "hierarchy -top cw_demod", "proc", "setattr -mod -unset keep_hierarchy",
                 "flatten", "opt_clean", "rename cw_demod cw_demod_gates", f"write_verilog -noattr {gates}"]
    subprocess.run(["yosys", "-q", "-l", str(BUILD_DIR / "flatten.log"), "-p", "; ".join(commands)], check=True,
                   env={**os.environ, "TMPDIR": "/tmp"})
    write_wrapper(gates, flat)
    return flat


def write_wrapper(gates, flat):
    """Writes the gates and a cw_demod with their ports around them."""
    ports = []
    with open(gates) as text:
        for line in text:
            if line.startswith("module cw_demod_gates"):
                break
        for line in text:
            match = PORT.match(line)
            if match:
                ports.append((match.group(1), match.group(2) or "", match.group(3)))
            elif line.startswith("endmodule"):
                break
    if not ports:
        raise ValueError(f"no ports of cw_demod_gates in {gates}")
    declarations = ",\n".join(f"    {direction} {width} {name}".replace("  ", " ") for direction, width, name in ports)
    connections = ",\n".join(f"      .{name}({name})" for _, _, name in ports)
    wrapper = f"module cw_demod (\n{declarations}\n);\n  cw_demod_gates u_gates (\n{connections}\n  );\nendmodule\n"
    part = Path(f"{flat}.part")
    with open(part, "w") as output, open(gates) as text:
        output.write(wrapper)
        for line in text:
            output.write(line)
    part.replace(flat)


def netlist_verilator():
    from cocotb_tools import runner as cocotb_runner

    class NetlistVerilator(cocotb_runner.Verilator):
        # The runner makes every signal public, which keeps Verilator from optimizing any of the gates away
        def _build_command(self):
            commands = super()._build_command()
            commands[0] = [arg for arg in commands[0] if arg != "--public-flat-rw"]
            return commands

    # The model is compiled at -O0, because gcc at the default -Os took about 2.5 minutes for each of its
    # 73 files of 4 MB on a loaded machine. The bench, not the model, sets the pace of the test.
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = cw_runner.BUILD_JOBS
    simulator = NetlistVerilator()
    outer_flags = os.environ.get("MAKEFLAGS")
    os.environ["MAKEFLAGS"] = " ".join([outer_flags or "", "OPT_FAST=-O0"]).strip()
    try:
        simulator.build(hdl_toplevel="cw_demod", sources=[NETLIST_CONTROL, flat_netlist(), RAM_MODELS],
                        build_args=cw_runner.VERILATOR_OPTIONS, build_dir=BUILD_DIR / "sim",
                        cwd=cw_runner.REPO_ROOT, always=False)
    finally:
        if outer_flags is None:
            os.environ.pop("MAKEFLAGS", None)
        else:
            os.environ["MAKEFLAGS"] = outer_flags
    return simulator


@pytest.mark.parametrize(("module", "testcase", "seed"), list(_parameters()))
def test_cw_demod(module, testcase, seed):
    cw_runner.run(build(), "cw_demod", module, testcase, seed, BUILD_DIR / "sim",
                  test_dir=BUILD_DIR / testcase,
                  settings={"CW_TEST_SEED": seed, "CW_CASES_FILE": BUILD_DIR / "cases.md"})


# Gate-level tests from X, collected only for a netlist run in Icarus, so make test never lists them
GLS_TESTS = [
    ("bring_up_from_x", 101),
    ("short_frame_from_x", 101),
]

# Gate-level tests listed as failing in doc/known_issues.rst, with the reason given there
GLS_EXPECTED_FAILURES = {
    "short_frame_from_x": "s_axis_tready goes X in the first loop corrections, from X pessimism of Icarus in the "
                          "matched-filter accumulator",
}

if NETLIST and NETLIST_SIMULATOR == "icarus":
    @pytest.mark.parametrize(("testcase", "seed"), [
        pytest.param(name, seed, id=name, marks=[pytest.mark.xfail(strict=False, reason=GLS_EXPECTED_FAILURES[name])]
                     if name in GLS_EXPECTED_FAILURES else [])
        for name, seed in GLS_TESTS])
    def test_netlist_from_x(testcase, seed):
        cw_runner.run(build(), "cw_demod", "gls_tests", testcase, seed, BUILD_DIR / "sim",
                      test_dir=BUILD_DIR / testcase,
                      settings={"CW_TEST_SEED": seed, "CW_CASES_FILE": BUILD_DIR / "cases.md"})


if __name__ == "__main__":
    sys.exit(pytest.main([__file__, *sys.argv[1:]]))
