#!/usr/bin/env python3
"""Merge the Verilator coverage data of make coverage and report line and branch coverage per RTL file."""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parents[1]
HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' (\d+)$")
LINE_LIST = re.compile(r"^\d+(-\d+)?(,\d+(-\d+)?)*$")
RETURN = re.compile(r"\breturn\b")
FUNCTION = re.compile(r"\bfunction\s+(?:automatic\s+|static\s+)?(?:[\w:]+\s+)*?(?:\[[^\]]*\]\s*)*(\w+)\s*\(")
COVER = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property\b", re.MULTILINE)

# Cover properties of the return-only arms, by source file and function, one label per arm in source order.
# An arm that returns from a function reads zero in line coverage whatever happens (see summarize), so
# whether it runs is read from a cover property of the same condition in a bound cover module instead.
ARM_COVERS = {
    ("rtl/cw_branch_metric.sv", "alpha_index"):
        ("rtl/sva/cw_branch_metric_cover.sv", ["AlphaIndexMinus", "AlphaIndexPlus", "AlphaIndexZero"]),
    ("rtl/cw_branch_metric.sv", "entry_index"):
        ("rtl/sva/cw_branch_metric_cover.sv", ["EntryIndexPcmfm", "EntryIndexArtm", "EntryIndexSoqpsk"]),
    ("rtl/cw_branch_metric_artm.sv", "tilt_index"):
        ("rtl/sva/cw_branch_metric_artm_cover.sv", ["TiltIndex"]),
    ("rtl/cw_branch_metric_artm.sv", "saturate"):
        ("rtl/sva/cw_branch_metric_artm_cover.sv", ["SaturateHigh", "SaturateLow"]),
    ("rtl/cw_branch_metric_pkg.sv", "cw_bm_rotation"):
        ("rtl/sva/cw_branch_metric_artm_cover.sv", [f"Rotation{k}" for k in range(4)]),
    ("rtl/cw_branch_metric_pkg.sv", "cw_bm_artm_weight"):
        ("rtl/sva/cw_branch_metric_artm_cover.sv", [f"ArtmWeight{k}" for k in range(16)]),
    ("rtl/cw_branch_metric_pkg.sv", "cw_bm_artm_energy"):
        ("rtl/sva/cw_branch_metric_artm_cover.sv", [f"ArtmEnergy{k}" for k in range(16)]),
    ("rtl/cw_branch_metric_pkg.sv", "cw_bm_artm_psp_bias"):
        ("rtl/sva/cw_branch_metric_artm_cover.sv", [f"ArtmPspBias{k}" for k in range(16)]),
    ("rtl/cw_branch_metric_decision.sv", "alpha_index"):
        ("rtl/sva/cw_branch_metric_decision_cover.sv", ["AlphaIndexMinus", "AlphaIndexPlus", "AlphaIndexZero"]),
    ("rtl/cw_branch_metric_decision.sv", "rotate_real"):
        ("rtl/sva/cw_branch_metric_decision_cover.sv", [f"RotateReal{k}" for k in range(4)]),
    ("rtl/cw_branch_metric_pcmfm.sv", "saturate_entry"):
        ("rtl/sva/cw_branch_metric_pcmfm_cover.sv", ["SaturateEntryHigh", "SaturateEntryLow"]),
    ("rtl/cw_branch_metric_pcmfm.sv", "saturate_filter"):
        ("rtl/sva/cw_branch_metric_pcmfm_cover.sv", ["SaturateFilterHigh", "SaturateFilterLow"]),
    ("rtl/cw_freq_acq.sv", "saturate_frequency"):
        ("rtl/sva/cw_freq_acq_cover.sv", ["SaturateFrequencyHigh", "SaturateFrequencyLow"]),
    ("rtl/cw_freq_acq.sv", "saturate_sum"):
        ("rtl/sva/cw_freq_acq_cover.sv", ["SaturateSumHigh", "SaturateSumLow"]),
    ("rtl/cw_pkg.sv", "cw_loop_delay"):
        ("rtl/sva/cw_ingress_cover.sv", ["LoopDelaySoqpskTg", "LoopDelayPcmfm", "LoopDelayArtm", "LoopDelayOther"]),
    ("rtl/cw_sync_loops.sv", "saturate"):
        ("rtl/sva/cw_sync_loops_cover.sv", ["SaturateHigh", "SaturateLow"]),
}


class CoverageError(Exception):
    pass


def parse_key(key, origin):
    fields = {}
    for item in key.split("\x01")[1:]:
        name, separator, value = item.partition("\x02")
        if not separator:
            raise CoverageError(f"{origin}: key field without a value: {item!r}")
        fields[name] = value
    for name in ("f", "l", "n", "t", "o"):
        if name not in fields:
            raise CoverageError(f"{origin}: key without the field {name!r}")
    return fields


def read_points(path):
    """Every point of one data file as (fields, count). A line that is not a point stops the report."""
    lines = path.read_text().splitlines()
    if not lines or lines[0] != HEADER:
        raise CoverageError(f"{path}: not a Verilator coverage file")
    points = []
    for number, line in enumerate(lines[1:], start=2):
        match = POINT.match(line)
        if not match:
            raise CoverageError(f"{path}:{number}: cannot parse {line[:80]!r}")
        points.append((parse_key(match.group(1), f"{path}:{number}"), int(match.group(2))))
    if not points:
        raise CoverageError(f"{path}: no coverage points")
    return points


def repo_path(name):
    path = Path(name)
    if path.is_absolute():
        try:
            path = path.resolve().relative_to(REPO_ROOT)
        except ValueError:
            return name
    return path.as_posix()


def source_lines(text, origin):
    if not LINE_LIST.match(text):
        raise CoverageError(f"{origin}: cannot read the line list {text!r}")
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def normalize(data_files, folder):
    """Copies of the data files with repository-relative source paths, so that benches that name a
    source by its absolute path merge with the rest."""
    folder.mkdir(parents=True, exist_ok=True)
    for old in folder.glob("*.dat"):
        old.unlink()
    copies = []
    for index, data_file in enumerate(data_files):
        out = [HEADER]
        for fields, count in read_points(data_file):
            fields["f"] = repo_path(fields["f"])
            key = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
            out.append(f"C '{key}' {count}")
        copy = folder / f"{index:03d}_{data_file.stem}.dat"
        copy.write_text("\n".join(out) + "\n")
        copies.append(copy)
    return copies


def returns_only(name, lines, sources):
    """True when the only statement of an arm is a return."""
    if name not in sources:
        path = REPO_ROOT / name
        sources[name] = path.read_text().splitlines() if path.is_file() else []
    text = sources[name]
    if max(lines) > len(text):
        return False
    code = [text[line - 1].split("//")[0] for line in sorted(lines)]
    return RETURN.search(code[-1]) is not None and not any(";" in line for line in code[:-1])


def summarize(points):
    """Per source file: hits per line and per branch, with instances, parameter sets and benches added up."""
    totals = defaultdict(int)
    for fields, count in points:
        kind = fields["t"]
        if kind not in ("line", "branch", "user"):
            raise CoverageError(f"{fields['f']}:{fields['l']}: unknown point type {kind!r}")
        key = (fields["f"], kind, int(fields["l"]), int(fields["n"]), fields["o"], fields.get("S"))
        totals[key] += count

    files = defaultdict(lambda: {"lines": defaultdict(int), "branches": defaultdict(int), "user": defaultdict(int),
                                 "excluded": set(), "excluded_lines": set(), "arms": defaultdict(set)})
    sources = {}
    for (name, kind, line, column, comment, spans), count in totals.items():
        entry = files[name]
        if kind == "user":
            entry["user"][(line, comment)] += count
            continue
        lines = source_lines(spans, f"{name}:{line}") if spans else ({line} if kind == "line" else set())

        # Verilator 5.052 counts an arm after its statements, so an arm that returns from a function
        # always reads zero. Such arms are left out and listed.
        if (not count and lines and comment not in ("cond_then", "cond_else")
                and returns_only(name, lines, sources)):
            entry["excluded"].add((kind, line, column, comment))
            entry["excluded_lines"].update(lines)
            entry["arms"][max(lines)].update(lines)
            continue

        if kind == "branch":
            entry["branches"][(line, column, comment)] += count
        for number in lines:
            entry["lines"][number] += count

    for entry in files.values():
        entry["excluded_lines"] -= set(entry["lines"])
    return files


def function_of(name, line, sources):
    """Name of the function that holds a source line, from the nearest function header above it."""
    text = sources.get(name) or (REPO_ROOT / name).read_text().splitlines()
    sources[name] = text
    for number in range(line - 1, -1, -1):
        if re.search(r"\bfunction\b", text[number].split("//")[0]):
            match = FUNCTION.search(" ".join(part.split("//")[0] for part in text[number:number + 3]))
            if match:
                return match.group(1)
            break
    raise CoverageError(f"{name}:{line}: no function header found above a return-only arm")


def arm_covers(files):
    """Every return-only arm with the cover property that tells whether it ran, as rows of (file, return
    line, function, arm text, cover file, label, hits). An arm without a cover, or a cover that the data does
    not hold, stops the report."""
    sources = {}
    grouped = defaultdict(list)
    for name, entry in files.items():
        for line in entry["arms"]:
            grouped[(name, function_of(name, line, sources))].append(line)

    rows = []
    problems = []
    for (name, function), lines in sorted(grouped.items()):
        if (name, function) not in ARM_COVERS:
            problems.append(f"{name}: no cover property for the return-only arms of {function} "
                            f"(lines {ranges(lines)})")
            continue
        cover_file, labels = ARM_COVERS[(name, function)]
        if len(labels) != len(lines):
            problems.append(f"{name}: {function} has {len(lines)} return-only arms (lines {ranges(lines)}), "
                            f"ARM_COVERS lists {len(labels)}")
            continue
        user = files.get(cover_file, {}).get("user", {})
        for line, label in zip(sorted(lines), labels):
            hits = [count for (_, comment), count in user.items() if comment == label]
            if not hits:
                problems.append(f"{cover_file}: no cover property {label} in the data, for {name}:{line}")
                continue
            arm = " ".join(sources[name][line - 1].split("//")[0].split())
            rows.append((name, line, function, arm, cover_file, label, sum(hits)))
    if problems:
        raise CoverageError("return-only arms without a cover property:\n  " + "\n  ".join(problems))
    return rows


def declared_covers():
    """Every labelled cover property of the bound checker and cover modules, as (file, label)."""
    covers = []
    for path in sorted((REPO_ROOT / "rtl" / "sva").glob("*.sv")):
        text = "\n".join(line.split("//")[0] for line in path.read_text().splitlines())
        name = path.relative_to(REPO_ROOT).as_posix()
        covers += [(name, label) for label in COVER.findall(text)]
    return covers


def missing_covers(files):
    """The cover properties of rtl/sva that the data does not hold. A module that lost its bind, or a list that
    lost its file, leaves its covers out of every run."""
    missing = []
    for name, label in declared_covers():
        comments = {comment for _, comment in files.get(name, {}).get("user", {})}
        if label not in comments:
            missing.append(f"{name}: {label}")
    return missing


def ranges(numbers):
    numbers = sorted(numbers)
    parts = []
    start = previous = None
    for number in numbers:
        if previous is not None and number == previous + 1:
            previous = number
            continue
        if start is not None:
            parts.append(f"{start}" if start == previous else f"{start}-{previous}")
        start = previous = number
    if start is not None:
        parts.append(f"{start}" if start == previous else f"{start}-{previous}")
    return ",".join(parts)


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f} %" if total else "    -  "


def report(files, data_count):
    rtl_files = sorted(path.relative_to(REPO_ROOT).as_posix() for path in (REPO_ROOT / "rtl").glob("*.sv"))
    rows = []
    misses = []
    excluded = []
    line_hit = line_total = branch_hit = branch_total = 0
    excluded_line_total = excluded_branch_total = 0
    for name in rtl_files:
        entry = files.get(name)
        if entry is None or not (entry["lines"] or entry["branches"]):
            rows.append(f"{Path(name).stem:30s} {'no coverage points':>40s}")
            continue
        lines = entry["lines"]
        branches = entry["branches"]
        hit_lines = sum(1 for count in lines.values() if count)
        hit_branches = sum(1 for count in branches.values() if count)
        line_hit += hit_lines
        line_total += len(lines)
        branch_hit += hit_branches
        branch_total += len(branches)
        rows.append(f"{Path(name).stem:30s} {hit_lines:6d} / {len(lines):<6d} {percent(hit_lines, len(lines))}"
                    f"   {hit_branches:6d} / {len(branches):<6d} {percent(hit_branches, len(branches))}")
        missed_lines = [line for line, count in lines.items() if not count]
        missed_branches = sorted({line for (line, _, _), count in branches.items() if not count})
        if missed_lines or missed_branches:
            misses.append(f"{name}")
            misses.append(f"  lines:    {ranges(missed_lines) or '-'}")
            misses.append(f"  branches: {ranges(missed_branches) or '-'}")
        if entry["excluded"]:
            excluded_branches = sum(1 for point in entry["excluded"] if point[0] == "branch")
            excluded_line_total += len(entry["excluded_lines"])
            excluded_branch_total += excluded_branches
            excluded.append(f"{name}: {len(entry['excluded_lines'])} lines, {excluded_branches} branches, "
                            f"at lines {ranges({point[1] for point in entry['excluded']})}")

    # Return-only arms by their cover properties
    arms = arm_covers(files)
    arm_rows = [f"{hits:10d}  {'reached' if hits else 'NOT REACHED':11s}  {name}:{line} {function}: {arm}  "
                f"({Path(cover_file).stem} {label})" for name, line, function, arm, cover_file, label, hits in arms]
    reached = sum(1 for row in arms if row[-1])

    # Cover properties of the checkers, every one of rtl/sva among them
    missing = missing_covers(files)
    if missing:
        raise CoverageError("cover properties of rtl/sva not in the data (module not bound or not in a file "
                            "list):\n  " + "\n  ".join(missing))
    covers = []
    for name in sorted(files):
        for (line, label), count in sorted(files[name]["user"].items()):
            covers.append(f"{count:10d}  {name}:{line}  {label}")

    total = line_total + branch_total
    hit = line_hit + branch_hit
    header = f"{'module':30s} {'lines hit / total':>23s}   {'branches hit / total':>23s}"
    text = [f"Verilator line and branch coverage of rtl/*.sv from {data_count} runs "
            "(rtl/sva and the benches are left out)", "", header, "-" * len(header), *rows, "-" * len(header),
            f"{'all':30s} {line_hit:6d} / {line_total:<6d} {percent(line_hit, line_total)}"
            f"   {branch_hit:6d} / {branch_total:<6d} {percent(branch_hit, branch_total)}",
            f"{'lines and branches':30s} {hit:6d} / {total:<6d} {percent(hit, total)}",
            "", f"Arms that only return from a function, left out because Verilator never counts them "
            f"({excluded_line_total} lines, {excluded_branch_total} branches).",
            "Counted as misses, the figures would be",
            f"{'all, with these arms':30s} {line_hit:6d} / {line_total + excluded_line_total:<6d} "
            f"{percent(line_hit, line_total + excluded_line_total)}"
            f"   {branch_hit:6d} / {branch_total + excluded_branch_total:<6d} "
            f"{percent(branch_hit, branch_total + excluded_branch_total)}",
            *excluded,
            "", f"Return-only arms by the cover property of the same condition at their call sites, "
            f"{reached} of {len(arms)} reached (hits, file:line function: arm, cover module and label).",
            "A cover counts the clock edges at which the arm's condition holds where the function is called.",
            *arm_rows,
            "", "Missed lines and branches (line numbers)", *misses,
            "", "Cover properties (hits, file:line, label)", *covers]
    return "\n".join(text) + "\n", (line_hit, line_total, branch_hit, branch_total)


def below_minimum(figures, minimum):
    """The figures that fall short of minimum percent, as text. No points at all counts as short."""
    line_hit, line_total, branch_hit, branch_total = figures
    short = []
    for name, hit, total in (("lines", line_hit, line_total), ("branches", branch_hit, branch_total)):
        if not total or 100.0 * hit / total < minimum:
            short.append(f"{name} {hit} of {total} ({percent(hit, total).strip()})")
    return short


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=Path, help="coverage build root with coverage_runs.txt")
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    parser.add_argument("--minimum", type=float, default=None,
                        help="fail when lines or branches fall below this percentage")
    args = parser.parse_args()

    try:
        manifest = args.folder / "coverage_runs.txt"
        if not manifest.is_file():
            raise CoverageError(f"{manifest} is missing, no simulation ran with CW_COVERAGE=1")
        # A test that was run again lists the same file twice
        data_files = list(dict.fromkeys(Path(line) for line in manifest.read_text().splitlines() if line.strip()))
        missing = [str(path) for path in data_files if not path.is_file()]
        if not data_files or missing:
            raise CoverageError("runs without coverage data:\n  " + "\n  ".join(missing or [str(manifest)]))

        copies = normalize(data_files, args.folder / "normalized")
        merged = args.folder / "merged.dat"
        annotated = args.folder / "annotated"
        subprocess.run([args.verilator_coverage, "--write", str(merged), *map(str, copies)],
                       cwd=REPO_ROOT, check=True)
        subprocess.run([args.verilator_coverage, "--annotate", str(annotated), "--annotate-min", "1", "--annotate-all",
                        str(merged)], cwd=REPO_ROOT, check=True, stdout=subprocess.DEVNULL)

        text, figures = report(summarize(read_points(merged)), len(data_files))
    except (CoverageError, subprocess.CalledProcessError) as error:
        print(f"coverage: {error}", file=sys.stderr)
        return 1

    (args.folder / "report.txt").write_text(text)
    print(text, end="")
    print(f"Report in {args.folder / 'report.txt'}, annotated sources in {annotated}")

    if args.minimum is not None:
        short = below_minimum(figures, args.minimum)
        if short:
            print(f"coverage: below {args.minimum:g} %: {', '.join(short)}", file=sys.stderr)
            return 1
        print(f"coverage: lines and branches at or above {args.minimum:g} %")
    return 0


if __name__ == "__main__":
    sys.exit(main())
