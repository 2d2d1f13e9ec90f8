# Known failing tests stay in the suite and are reported as expected failures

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


def known_failures():
    failures = {}
    for line in KNOWN_ISSUES.read_text().splitlines():
        match = ENTRY.match(line)
        if match:
            failures[match.group(1)] = match.group(2)
    return failures


def pytest_collection_modifyitems(config, items):
    failures = known_failures()
    for item in items:
        reason = failures.get(item.nodeid)
        if reason is not None:
            item.add_marker(pytest.mark.xfail(reason=reason, strict=False))
