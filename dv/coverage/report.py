#!/usr/bin/env python3
# =============================================================================
# report.py
# Line, branch and cover point figures of a run
# =============================================================================

import argparse
import csv
import dataclasses
import json
import os
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402
import cover_points  # noqa: E402

RTL = ROOT / "rtl"
GOAL_PCT = 90.0
WORST_FILES = 8

# Arms an exclusion may name; "line" is the source line in the line figure
ARMS = ("line", "block", "case", "if", "elsif", "else", "cond_then", "cond_else", "all",
        "function")


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------
@dataclasses.dataclass
class Point:
    file: str        # path from the repository root
    line: int        # first line of the statement
    column: int
    kind: str        # line or branch
    arm: str         # block, case, if, elsif, else, cond_then, cond_else
    lines: tuple     # source lines the point stands for
    count: int = 0
    excluded: str = ""

    @property
    def is_branch(self):
        # Verilator files case and else-if arms as line points; they are
        # branches here
        return self.kind == "branch" or self.arm in ("case", "elsif")


def parse_lines(text):
    """Source lines of an S field such as 74,83-84."""
    lines = []
    for part in text.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return tuple(lines)


def read_data(path):
    """Points of a coverage file as (fields, count)."""
    records = []
    for number, raw in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if not raw or raw.startswith("#"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", raw)
        if not match:
            raise SystemExit(f"{path}:{number}: unparsed coverage line")
        fields = {}
        for item in match.group(1).split("\x01"):
            if item:
                key, _, value = item.partition("\x02")
                fields[key] = value
        records.append((fields, int(match.group(2))))
    return records


def rtl_points(records):
    """RTL points summed over instances and parameter sets, keyed by place."""
    points = {}
    for fields, count in records:
        try:
            source = Path(fields["f"]).resolve().relative_to(RTL)
        except (KeyError, ValueError):
            continue
        kind = fields.get("t", "")
        if kind not in ("line", "branch"):
            raise SystemExit(f"unexpected coverage point type '{kind}' in {fields['f']}")
        name = str(Path("rtl") / source)
        key = (name, int(fields["l"]), int(fields.get("n", 0)), kind, fields.get("o", ""))
        if key not in points:
            points[key] = Point(name, key[1], key[2], kind, key[4],
                                parse_lines(fields.get("S", "")))
        points[key].count += count
    return points


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
@dataclasses.dataclass
class Exclusion:
    where: str
    file: str
    arm: str
    text: str
    reason: str
    line: int = 0
    last: int = 0
    used: bool = False

    def covers(self, line):
        return self.line <= line <= self.last


def read_exclusions(path):
    exclusions = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in raw.split("|")]
        where = f"{path.name}:{number}"
        if len(fields) != 4 or not all(fields):
            raise SystemExit(f"{where}: expected 'file | arm | source text | reason'")
        name, arm, text, reason = fields
        if arm not in ARMS:
            raise SystemExit(f"{where}: arm '{arm}' is none of {', '.join(ARMS)}")
        source = ROOT / name
        if not source.is_file():
            raise SystemExit(f"{where}: {name} does not exist")
        found = [k + 1 for k, line in enumerate(source.read_text().splitlines())
                 if line.strip() == text]
        if len(found) != 1:
            raise SystemExit(f"{where}: the text is on {len(found)} lines of {name}, not one")
        last = found[0]
        if arm == "function":
            # The whole function, up to its endfunction
            lines = source.read_text().splitlines()
            ends = [k + 1 for k in range(found[0], len(lines)) if lines[k].strip() == "endfunction"]
            if not text.startswith("function") or not ends:
                raise SystemExit(f"{where}: the text does not open a function")
            last = ends[0]
        exclusions.append(Exclusion(where, name, arm, text, reason, found[0], last))
    return exclusions


def apply_exclusions(points, exclusions):
    """Marks excluded points; returns the excluded source lines per file."""
    excluded_lines = defaultdict(set)
    for exclusion in exclusions:
        if exclusion.arm in ("line", "all"):
            excluded_lines[exclusion.file].add(exclusion.line)
        if exclusion.arm == "function":
            excluded_lines[exclusion.file].update(range(exclusion.line, exclusion.last + 1))
        for point in points.values():
            if point.file != exclusion.file or not exclusion.covers(point.line):
                continue
            if exclusion.arm == "line":
                if exclusion.line in point.lines:
                    exclusion.used = True
            elif exclusion.arm in ("all", "function", point.arm):
                point.excluded = exclusion.reason
                exclusion.used = True
    stale = [e for e in exclusions if not e.used]
    if stale:
        for exclusion in stale:
            print(f"{exclusion.where}: no coverage point of {exclusion.file} line "
                  f"{exclusion.line} matches arm '{exclusion.arm}'")
        raise SystemExit("stale exclusions")
    return excluded_lines


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------
@dataclasses.dataclass
class Figures:
    lines: int = 0
    lines_hit: int = 0
    branches: int = 0
    branches_hit: int = 0
    excluded: int = 0
    missed_lines: list = dataclasses.field(default_factory=list)
    missed_branches: list = dataclasses.field(default_factory=list)

    def add(self, other):
        self.lines += other.lines
        self.lines_hit += other.lines_hit
        self.branches += other.branches
        self.branches_hit += other.branches_hit
        self.excluded += other.excluded


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def file_figures(points, excluded_lines):
    """A source line is covered when a point that stands for it was reached."""
    by_file = defaultdict(Figures)
    line_counts = defaultdict(dict)
    for point in points.values():
        figures = by_file[point.file]
        if point.excluded:
            figures.excluded += 1
            continue
        for line in point.lines:
            seen = line_counts[point.file].get(line, 0)
            line_counts[point.file][line] = max(seen, point.count)
        if point.is_branch:
            figures.branches += 1
            if point.count > 0:
                figures.branches_hit += 1
            else:
                figures.missed_branches.append(point)
    for name, counts in line_counts.items():
        figures = by_file[name]
        for line, count in sorted(counts.items()):
            if line in excluded_lines.get(name, ()):
                figures.excluded += 1
                continue
            figures.lines += 1
            if count > 0:
                figures.lines_hit += 1
            else:
                figures.missed_lines.append(line)
    return by_file


def source_files(filelist):
    words = run_tests.filelist_words(filelist, [])
    return {str(Path(word).relative_to(ROOT)) for word in words if word.endswith((".v", ".sv"))}


# -----------------------------------------------------------------------------
# Runs of the suite
# -----------------------------------------------------------------------------
def read_results(run_dir, tests):
    """Verilator outcome of every listed test; a test with no row fails."""
    path = run_dir / "results.csv"
    if not path.is_file():
        raise SystemExit(f"{path} is missing: the suite did not finish")
    outcomes = {}
    with open(path, newline="") as handle:
        for row in csv.DictReader(handle):
            if row["simulator"] == "verilator":
                outcomes[row["test"]] = row["status"]
    return {test.name: outcomes.get(test.name, "not run") for test in tests}


def gather(data_dir, tests):
    """Merged data of the run and the cover property hits of each test.

    The files of the single runs are merged once and then deleted, because
    the top-level ones are large. The merged file and the
    hits of each test stay beside them, so the report can be written again.
    """
    merged = data_dir / "merged.dat"
    hits = data_dir / "cover_hits.json"
    data_files = [data_dir / f"{test.name}.dat" for test in tests
                  if (data_dir / f"{test.name}.dat").is_file()]
    if shutil.which("verilator_coverage") is None:
        raise SystemExit("verilator_coverage is not on PATH")
    if data_files:
        partial = data_dir / "merged.dat.partial"
        subprocess.run(["verilator_coverage", "--write", str(partial)] + [str(d) for d in data_files],
                       check=True, stdout=subprocess.DEVNULL)
        counts = {data.stem: cover_points.cover_counts(data) for data in data_files}
        hits.write_text(json.dumps(counts, indent=1, sort_keys=True) + "\n")
        os.replace(partial, merged)
        for data in data_files:
            data.unlink()
    elif not (merged.is_file() and hits.is_file()):
        raise SystemExit(f"no coverage data in {data_dir}")
    return merged, json.loads(hits.read_text())


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Reports the coverage of a run_tests.py --coverage run.")
    parser.add_argument("--run", default="build/test", help="output folder of the run")
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--uncovered", type=int, default=0, metavar="N",
                        help="list up to N uncovered lines and branches of each file")
    args = parser.parse_args()

    run_dir = ROOT / args.run
    data_dir = run_dir / "coverage"
    tests = run_tests.read_test_list(ROOT / args.list)
    outcomes = read_results(run_dir, tests)
    problems = []

    # Runs and their data
    merged, counts = gather(data_dir, tests)
    for test in tests:
        status = outcomes[test.name]
        listed = run_tests.listed_failing(test, "verilator")
        expected = "failed" if listed else "passed"
        if status == "passed" and listed:
            # The suite's own summary fails an unexpected pass
            print(f"note: {test.name} passed although listed as a known failure in Verilator")
        elif status != "passed" and not (listed and status == "failed"):
            problems.append(f"{test.name}: {status} (expected {expected})")
        if test.name in counts:
            continue
        if status == "passed" or (listed and status == "failed"):
            # A known failure fails on a measured figure and still writes its data
            problems.append(f"{test.name}: {status} but wrote no coverage data")
        else:
            print(f"note: {test.name} ({status}) wrote no coverage data")

    # Annotated sources for a look at the misses
    annotated = run_dir / "annotated"
    shutil.rmtree(annotated, ignore_errors=True)
    subprocess.run(["verilator_coverage", "--annotate", str(annotated), "--annotate-min", "1",
                    str(merged)], check=True, stdout=subprocess.DEVNULL)

    points = rtl_points(read_data(merged))
    exclusions = read_exclusions(ROOT / args.exclusions)
    excluded_lines = apply_exclusions(points, exclusions)
    by_file = file_figures(points, excluded_lines)
    # A shipped file that no test builds fails; one that is built but holds
    # no statement with a point (only wiring) shows as 0/0
    built = set()
    for test in tests:
        built |= source_files(test.filelist)
    for name in sorted(source_files("rtl/jk_cabac.f")):
        if name not in built:
            problems.append(f"{name}: no test builds it")
        by_file.setdefault(name, Figures())

    # Per file
    total = Figures()
    print("Line and branch coverage of rtl/, merged over "
          f"{len(counts)} runs ({len(exclusions)} exclusions)")
    print()
    def row(name, figures):
        lines = f"{figures.lines_hit}/{figures.lines}"
        branches = f"{figures.branches_hit}/{figures.branches}"
        return (f"{name:34} {lines:>11} {percent(figures.lines_hit, figures.lines):6.1f}  "
                f"{branches:>11} {percent(figures.branches_hit, figures.branches):6.1f}  "
                f"{figures.excluded:>8}")

    print(f"{'File':34} {'Lines':>11} {'%':>6}  {'Branches':>11} {'%':>6}  {'Excluded':>8}")
    for name in sorted(by_file):
        total.add(by_file[name])
        print(row(name, by_file[name]))
    print(row("total", total))
    line_pct = percent(total.lines_hit, total.lines)
    branch_pct = percent(total.branches_hit, total.branches)

    # Worst files, by the points they miss
    print()
    print("Most uncovered lines and branches:")
    ranked = sorted(by_file.items(),
                    key=lambda item: -(len(item[1].missed_lines) + len(item[1].missed_branches)))
    ranked = [item for item in ranked if item[1].missed_lines or item[1].missed_branches]
    for name, figures in ranked[:WORST_FILES]:
        print(f"  {name:34} {len(figures.missed_lines):5} lines, "
              f"{len(figures.missed_branches):5} branches")
    if args.uncovered:
        for name, figures in ranked:
            if not figures.missed_lines and not figures.missed_branches:
                continue
            print(f"  {name}")
            lines = figures.missed_lines[:args.uncovered]
            if lines:
                print(f"    lines: {' '.join(str(line) for line in lines)}"
                      f"{' ..' if len(figures.missed_lines) > len(lines) else ''}")
            for point in sorted(figures.missed_branches, key=lambda p: (p.line, p.column))[:args.uncovered]:
                print(f"    branch {point.line}:{point.column} {point.arm}")
    print(f"Annotated sources: {annotated.relative_to(ROOT)} (lines marked %000000)")

    # Cover points of the test plan
    print()
    print("Cover points of the test plan:")
    missed_points = 0
    for point in cover_points.POINTS:
        shown, evidence = point.check(run_dir, outcomes, counts)
        if not shown:
            missed_points += 1
        print(f"  {'hit ' if shown else 'MISS'}  {point.name}")
        for line in evidence:
            print(f"          {line}")

    print()
    for problem in problems:
        print(f"problem: {problem}")
    figures_met = line_pct >= GOAL_PCT and branch_pct >= GOAL_PCT
    passed = figures_met and missed_points == 0 and not problems
    hit = len(cover_points.POINTS) - missed_points
    print(f"coverage: lines {line_pct:.1f} % ({total.lines_hit}/{total.lines}), branches "
          f"{branch_pct:.1f} % ({total.branches_hit}/{total.branches}) against {GOAL_PCT:.0f} %, "
          f"cover points {hit} of {len(cover_points.POINTS)} hit, "
          f"{len(problems)} run problems: {'PASS' if passed else 'FAIL'}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
