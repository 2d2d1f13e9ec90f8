#!/usr/bin/env python3
"""One table row per laid-out unit from the reports of make pnr."""

import argparse
import math
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")
END_OF_FIGURES = "end of figures"

NUMBER = r"(-?[0-9]+(?:\.[0-9]+)?)"
SLACK = r"(-?[0-9]+(?:\.[0-9]+)?|none)"
PATTERNS = {
    "header": re.compile(r"signoff (\S+)$"),
    "routing": re.compile(r"routing nets ([0-9]+) unrouted ([0-9]+)$"),
    "unrouted_net": re.compile(r"unrouted net \S+$"),
    "cells": re.compile(rf"cells ([0-9]+) flops ([0-9]+) macros ([0-9]+) cell_area {NUMBER} macro_area {NUMBER} "
                        rf"core_area {NUMBER}$"),
    "slack": re.compile(rf"timing (\S+) (setup|hold) worst {SLACK} violations ([0-9]+)$"),
    "async": re.compile(rf"timing (\S+) (recovery|removal) worst {SLACK} endpoints ([0-9]+)$"),
    "no_async": re.compile(r"timing (\S+) (recovery|removal) none endpoints 0$"),
}
DRC_LOG_COUNT = re.compile(r"Number of violations = ([0-9]+)")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text(errors="replace")


def parse_signoff(path, unit):
    figures = {"timing": {}}
    lines = read(path).splitlines()
    if END_OF_FIGURES not in lines:
        raise ReportError(f"{path}: no '{END_OF_FIGURES}' line, the report is cut short")
    for number, line in enumerate(lines[:lines.index(END_OF_FIGURES)], start=1):
        for kind, pattern in PATTERNS.items():
            match = pattern.match(line)
            if match:
                break
        else:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        values = match.groups()
        if kind in ("slack", "async", "no_async"):
            if values[0] not in CORNERS:
                raise ReportError(f"{path}:{number}: corner {values[0]} is not one of {' '.join(CORNERS)}")
            if (values[0], values[1]) in figures["timing"]:
                raise ReportError(f"{path}:{number}: second {values[1]} figure at corner {values[0]}")
        elif kind != "unrouted_net" and kind in figures:
            raise ReportError(f"{path}:{number}: second {kind} line")
        if kind == "header":
            if values[0] != unit:
                raise ReportError(f"{path}: report of {values[0]}, not {unit}")
            figures["header"] = values[0]
        elif kind == "routing":
            figures["routing"] = True
            figures["nets"], figures["unrouted"] = int(values[0]), int(values[1])
        elif kind == "cells":
            figures["cells"], figures["flops"], figures["macros"] = (int(v) for v in values[:3])
            figures["cell_area"], figures["macro_area"], figures["core_area"] = (float(v) for v in values[3:])
        elif kind in ("slack", "async"):
            slack = None if values[2] == "none" else float(values[2])
            figures["timing"][(values[0], values[1])] = (slack, int(values[3]))
        elif kind == "no_async":
            figures["timing"][(values[0], values[1])] = (None, 0)

    for key in ("header", "nets", "cells"):
        if key not in figures:
            raise ReportError(f"{path}: no {key} section")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in figures["timing"]:
                raise ReportError(f"{path}: no {check} figure at corner {corner}")
    return figures


def route_violations(reports, logs):
    """Violations of the last detailed routing pass, from its report and its log, which must agree."""
    drc_report = reports / "5_route_drc.rpt"
    in_report = sum(1 for line in read(drc_report).splitlines() if line.startswith("violation type"))
    counts = DRC_LOG_COUNT.findall(read(logs / "5_2_route.log"))
    if not counts:
        raise ReportError(f"{logs / '5_2_route.log'}: no violation count")
    in_log = int(counts[-1])
    if in_log != in_report:
        raise ReportError(f"{drc_report} lists {in_report} violations, the routing log ends with {in_log}")
    return in_report


def worst(figures, corner, check):
    return figures["timing"][(corner, check)][0]


def negative(slack):
    # A slack just below zero is printed as -0.0, which keeps its sign
    return slack is not None and math.copysign(1.0, slack) < 0


def slack_text(value):
    return "none" if value is None else f"{value:+.1f}"


def unit_row(orfs, unit, variant):
    base = orfs / unit
    reports = base / "reports" / "asap7" / unit / variant
    logs = base / "logs" / "asap7" / unit / variant
    layout = base / "results" / "asap7" / unit / variant / "6_final.odb"
    signoff = reports / "7_signoff.rpt"
    figures = parse_signoff(signoff, unit)
    if not layout.is_file():
        raise ReportError(f"missing layout {layout}")
    if signoff.stat().st_mtime < layout.stat().st_mtime:
        raise ReportError(f"{signoff} is older than {layout}")
    drc = route_violations(reports, logs)

    misses = []
    if figures["unrouted"]:
        misses.append(f"{figures['unrouted']} unrouted nets")
    if drc:
        misses.append(f"{drc} DRC violations")
    for corner in CORNERS:
        for check in CHECKS:
            slack, count = figures["timing"][(corner, check)]
            if negative(slack):
                misses.append(f"{check} {corner} {slack:+.1f} ps")
            elif slack is None and check in ("recovery", "removal") and count:
                misses.append(f"{check} {corner} not timed on {count:,} asynchronous pins")

    def async_worst(check):
        values = [worst(figures, corner, check) for corner in CORNERS]
        values = [v for v in values if v is not None]
        return min(values) if values else None

    size = "full" if variant == "base" else "=".join(variant.rsplit("_", 1))
    row = [
        unit, size, f"{figures['cells']:,}", f"{figures['flops']:,}", str(figures["macros"]),
        f"{figures['cell_area'] + figures['macro_area']:,.0f}",
        f"{figures['nets'] - figures['unrouted']:,} of {figures['nets']:,}", str(drc),
        slack_text(worst(figures, "WC", "setup")), slack_text(worst(figures, "WC", "hold")),
        slack_text(worst(figures, "BC", "setup")), slack_text(worst(figures, "BC", "hold")),
        slack_text(async_worst("recovery")), slack_text(async_worst("removal")),
        "met" if not misses else "missed: " + ", ".join(misses),
    ]
    return row, misses


HEADER = ["unit", "size", "cells", "flops", "macros", "area (um2)", "nets routed", "DRC",
          "WC setup", "WC hold", "BC setup", "BC hold", "recovery", "removal", "result"]


def table(rows):
    widths = [max(len(row[i]) for row in [HEADER] + rows) for i in range(len(HEADER))]
    rule = " ".join("=" * width for width in widths)
    lines = [rule, " ".join(h.ljust(w) for h, w in zip(HEADER, widths)).rstrip(), rule]
    lines += [" ".join(c.ljust(w) for c, w in zip(row, widths)).rstrip() for row in rows]
    lines.append(rule)
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--orfs", type=Path, required=True, help="folder of the flow builds, one per unit")
    parser.add_argument("units", nargs="+", help="unit:variant, variant base for the full size")
    args = parser.parse_args()

    rows = []
    missed = []
    try:
        for item in args.units:
            unit, _, variant = item.partition(":")
            row, misses = unit_row(args.orfs, unit, variant or "base")
            rows.append(row)
            if misses:
                missed.append(unit)
    except ReportError as error:
        print(f"pnr_report: {error}", file=sys.stderr)
        return 1

    print(table(rows))
    print("Slacks in ps, worst over the path groups, recovery and removal worst over both corners.")
    if missed:
        print(f"pnr_report: targets missed by {', '.join(missed)}", file=sys.stderr)
        return 2
    return 0


if __name__ == "__main__":
    sys.exit(main())
