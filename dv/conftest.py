# Shards of make test

import hashlib
import os
import re
import sys
import time
from pathlib import Path

import pytest

# Shared bench runner (cw_runner). The cocotb runner passes sys.path to the simulator as PYTHONPATH,
# so the cocotb modules that import it find it too.
TB_DIR = Path(__file__).resolve().parent / "tb"
if str(TB_DIR) not in sys.path:
    sys.path.insert(0, str(TB_DIR))

# Seconds per test in a coverage run, used only to order the tests of make test and the mutant rows longest
# first. make test and make coverage write the times of their run to <build root>/test_times.tsv.
TEST_TIMES = Path(__file__).resolve().parent / "test_times.tsv"

# Tests not in the times file, by node id pattern, first match wins
DEFAULT_SECONDS = (
    (r"dv/tb/", 120.0),
    (r"", 5.0),
)

PLAN = pytest.StashKey[list]()
SHARD = pytest.StashKey[tuple]()

# Seconds of each test this process ran, setup and teardown included
_run_times = {}


def measured_times():
    times = {}
    if TEST_TIMES.is_file():
        for line in TEST_TIMES.read_text().splitlines():
            fields = line.split("\t")
            if len(fields) == 2 and not line.startswith("#"):
                times[fields[0]] = float(fields[1])
    return times


def shared_build(item):
    """True when the test takes a module or session fixture, which builds one bench for the whole file."""
    fixture_info = getattr(item, "_fixtureinfo", None)
    if fixture_info is None:
        return False
    return any(definitions[-1].scope in ("module", "package", "session")
               for definitions in fixture_info.name2fixturedefs.values() if definitions)


def test_seconds(nodeid, times):
    if nodeid in times:
        return times[nodeid]
    for pattern, seconds in DEFAULT_SECONDS:
        if re.match(pattern, nodeid):
            return seconds
    return 0.0


def shard_plan(items):
    """Groups of tests, longest first. Tests of a file with a module or session fixture form one group,
    every other test is a group of its own."""
    groups = {}
    for item in items:
        key = item.nodeid.split("::")[0] if shared_build(item) else item.nodeid
        groups.setdefault(key, []).append(item)
    times = measured_times()
    weight = {key: sum(test_seconds(item.nodeid, times) for item in group) for key, group in groups.items()}
    return [(key, groups[key]) for key in sorted(groups, key=lambda key: (-weight[key], key))]


def claim(shard_dir, key, group):
    """Takes a group for this process. The claim file is created exclusively, so exactly one shard
    runs each group."""
    name = hashlib.sha1(key.encode()).hexdigest()[:16]
    try:
        descriptor = os.open(shard_dir / f"{name}.claim", os.O_CREAT | os.O_EXCL | os.O_WRONLY)
    except FileExistsError:
        return False
    with os.fdopen(descriptor, "w") as claim_file:
        claim_file.write("".join(f"{item.nodeid}\n" for item in group))
    return True


# Runs after -k and -m have deselected, so the shards split what is left
@pytest.hookimpl(trylast=True)
def pytest_collection_modifyitems(config, items):
    setting = os.environ.get("CW_TEST_SHARD")
    if not setting:
        return
    match = re.fullmatch(r"(\d+)/(\d+)", setting)
    if not match or not 1 <= int(match.group(1)) <= int(match.group(2)):
        raise pytest.UsageError(f"CW_TEST_SHARD={setting!r}, expected i/n with 1 <= i <= n")
    shard_dir = os.environ.get("CW_SHARD_DIR")
    if not shard_dir or not Path(shard_dir).is_dir():
        raise pytest.UsageError(f"CW_TEST_SHARD needs CW_SHARD_DIR, an existing folder (given {shard_dir!r})")

    # Every shard collects the same tests and writes them, so make can check that each ran exactly once
    index = int(match.group(1))
    shard_dir = Path(shard_dir)
    (shard_dir / f"collected_{index}.txt").write_text("".join(f"{item.nodeid}\n" for item in items))
    config.stash[SHARD] = (index, int(match.group(2)), shard_dir)
    config.stash[PLAN] = shard_plan(items)


# Each shard takes the next unclaimed group, longest first, until none is left
@pytest.hookimpl(tryfirst=True)
def pytest_runtestloop(session):
    plan = session.config.stash.get(PLAN, None)
    if plan is None:
        return None
    if session.testsfailed and not session.config.option.continue_on_collection_errors:
        raise session.Interrupted(f"{session.testsfailed} errors during collection")
    if session.config.option.collectonly:
        return True

    shard_dir = session.config.stash[SHARD][2]
    for key, group in plan:
        if not claim(shard_dir, key, group):
            continue
        for position, item in enumerate(group):
            following = group[position + 1] if position + 1 < len(group) else None
            item.config.hook.pytest_runtest_protocol(item=item, nextitem=following)
            if session.shouldfail:
                raise session.Failed(session.shouldfail)
            if session.shouldstop:
                raise session.Interrupted(session.shouldstop)
    return True


def pytest_runtest_logreport(report):
    _run_times[report.nodeid] = _run_times.get(report.nodeid, 0.0) + report.duration


def pytest_collection_finish(session):
    # make test builds the shared benches before the shards start (CW_PREBUILD=1 with --collect-only).
    # A test module names its shared build with a module-level prebuild function.
    if os.environ.get("CW_PREBUILD") != "1":
        return
    modules = []
    for item in session.items:
        module = getattr(item, "module", None)
        if module is not None and callable(getattr(module, "prebuild", None)) and module not in modules:
            modules.append(module)
    for module in modules:
        start = time.monotonic()
        module.prebuild()
        print(f"prebuild: {module.__name__} in {time.monotonic() - start:.0f} s")


def pytest_terminal_summary(terminalreporter, config):
    shard = config.stash.get(SHARD, None)
    if shard is None:
        return
    index, count, shard_dir = shard
    (shard_dir / f"times_{index}.tsv").write_text(
        "".join(f"{nodeid}\t{seconds:.1f}\n" for nodeid, seconds in sorted(_run_times.items())))
    collected = sum(len(group) for _, group in config.stash[PLAN])
    terminalreporter.write_line(f"shard {index}/{count}: ran {len(_run_times)} of the {collected} collected tests")
