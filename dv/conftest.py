# Known failing tests stay in the suite and are reported as expected failures

import os
import re
import sys
from pathlib import Path

import pytest

KNOWN_ISSUES = Path(__file__).resolve().parents[1] / "doc" / "known_issues.rst"
ENTRY = re.compile(r"^\* ``(dv/[^`]+)``: (.+)$")

# Shared bench runner (cw_runner). The cocotb runner passes sys.path to the simulator as PYTHONPATH,
# so the cocotb modules that import it find it too.
TB_DIR = Path(__file__).resolve().parent / "tb"
if str(TB_DIR) not in sys.path:
    sys.path.insert(0, str(TB_DIR))

# Rough minutes per test in a coverage run, by node id pattern, first match wins. Used only to balance the
# shards of make test. A unit bench costs about a minute of build, and the interpolator and MF bank tests
# share one build per file.
SHARD_WEIGHTS = (
    (r"dv/tb/top/test_top\.py::.*\[artm_lock_from_random_start\]", 8.0),
    (r"dv/tb/top/test_top\.py::.*(bit_identical|lock_from_random_start|fast_clock_false_lock)", 2.0),
    (r"dv/tb/top/test_top\.py::", 0.8),
    (r"dv/tb/(interp|mf_bank)/", 0.2),
    (r"dv/tb/top/test_header\.py::", 0.05),
    (r"dv/tb/", 1.0),
    (r"dv/model/", 0.02),
)


def known_failures():
    failures = {}
    for line in KNOWN_ISSUES.read_text().splitlines():
        match = ENTRY.match(line)
        if match:
            failures[match.group(1)] = match.group(2)
    return failures


def shared_build(item):
    """True when the test takes a module or session fixture, which builds one bench for the whole file."""
    fixture_info = getattr(item, "_fixtureinfo", None)
    if fixture_info is None:
        return False
    return any(definitions[-1].scope in ("module", "package", "session")
               for definitions in fixture_info.name2fixturedefs.values() if definitions)


def shard_weight(nodeid):
    for pattern, weight in SHARD_WEIGHTS:
        if re.match(pattern, nodeid):
            return weight
    return 1.0


def select_shard(config, items, setting):
    match = re.fullmatch(r"(\d+)/(\d+)", setting)
    if not match or not 1 <= int(match.group(1)) <= int(match.group(2)):
        raise pytest.UsageError(f"CW_TEST_SHARD={setting!r}, expected i/n with 1 <= i <= n")
    index, count = int(match.group(1)) - 1, int(match.group(2))

    # Tests of a file with one shared bench build stay together, every other test is placed on its own
    groups = {}
    for item in items:
        key = item.nodeid.split("::")[0] if shared_build(item) else item.nodeid
        groups.setdefault(key, []).append(item)

    # Heaviest group first onto the lightest shard. Every shard collects the same items, so every shard
    # computes the same placement.
    loads = [0.0] * count
    chosen = set()
    order = sorted(groups, key=lambda key: -sum(shard_weight(item.nodeid) for item in groups[key]))
    for key in order:
        shard = loads.index(min(loads))
        loads[shard] += sum(shard_weight(item.nodeid) for item in groups[key])
        if shard == index:
            chosen.update(id(item) for item in groups[key])

    kept = [item for item in items if id(item) in chosen]
    dropped = [item for item in items if id(item) not in chosen]
    if dropped:
        config.hook.pytest_deselected(items=dropped)
    items[:] = kept


# Runs after -k and -m have deselected, so the shards split what is left
@pytest.hookimpl(trylast=True)
def pytest_collection_modifyitems(config, items):
    failures = known_failures()
    for item in items:
        reason = failures.get(item.nodeid)
        if reason is not None:
            item.add_marker(pytest.mark.xfail(reason=reason, strict=False))

    setting = os.environ.get("CW_TEST_SHARD")
    if setting:
        select_shard(config, items, setting)
