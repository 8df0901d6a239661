#!/usr/bin/env python3
# =============================================================================
# run.py
# Applies each mutant to a copy of rtl/ and runs its test
# =============================================================================

import argparse
import concurrent.futures
import csv
import os
import shutil
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

COLUMNS = ["id", "unit", "file", "line", "operator", "old_text", "new_text", "test", "status"]


def read_table(path):
    with open(path, newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    reader = csv.DictReader(lines)
    if reader.fieldnames != COLUMNS:
        raise SystemExit(f"{path}: columns must be {','.join(COLUMNS)}")
    return list(reader)


def apply_mutant(row, source_rtl, copy_rtl):
    """Copies the RTL and changes one line; returns an error text if the line is gone."""
    shutil.rmtree(copy_rtl, ignore_errors=True)
    shutil.copytree(source_rtl, copy_rtl)
    try:
        target = copy_rtl / (ROOT / row["file"]).resolve().relative_to(source_rtl)
    except ValueError:
        return "line gone (file outside the source folder)"
    if not target.is_file():
        return "line gone (file removed)"
    lines = target.read_text().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old_text"].strip():
        return "line gone"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new_text"].strip()
    target.write_text("\n".join(lines))
    return ""


def run_test(test, work_dir, remap, timeout, build_jobs, shared_level):
    """Runs one test in Verilator against the RTL that remap points to.

    The model is built at the test's listed level, or without optimization.
    Where that is the level of the test's model in make test, it also takes
    the coverage options and compiles each generated file on its own, as
    that model does, so that every generated file that the mutant leaves
    unchanged is taken from the compiler cache. The default top's mutants
    keep the lower level, because a one-line change in jk_cabac changed the
    generated C++ of most of the top's units, and the cache missed them.
    """
    level = run_tests.listed_level(test, run_tests.OPTIMIZE_SINGLE)
    try:
        failure = run_tests.prepare(test, work_dir, timeout)
        if failure:
            return failure
        filelist = run_tests.write_filelist(test.filelist, work_dir / "files.f", remap)
        rename = [(str(target) + os.sep, str(source) + os.sep) for source, target in remap]
        return run_tests.run_verilator(test, work_dir, filelist, timeout, build_jobs,
                                       optimization=level, coverage_build=level == shared_level,
                                       rename=rename, per_file=level == shared_level)
    except OSError as error:
        return run_tests.Outcome("failed", f"could not run: {error}")


def run_mutant(row, test, out_dir, source_rtl, copy_rtl, timeout, build_jobs, level):
    """Runs one mutant, records its outcome and deletes its build.

    A top-level model takes hundreds of megabytes, so only the logs and the
    recorded outcome stay once the run has ended.
    """
    # The top-level generator takes its test name from the folder above the run
    work_dir = out_dir / row["id"] / test.name / "run"
    outcome = run_test(test, work_dir, [(source_rtl, copy_rtl.resolve())], timeout, build_jobs,
                       level)
    (out_dir / row["id"] / "outcome.txt").write_text(
        f"{outcome.status} {'checked' if outcome.checked else 'unchecked'}: {outcome.detail}\n")
    if outcome.model:
        shutil.rmtree(outcome.model, ignore_errors=True)
    shutil.rmtree(copy_rtl, ignore_errors=True)
    run_tests.prune_work(work_dir)
    return outcome


def read_baselines(path):
    """Verilator verdicts of a run of the test list, by test name."""
    with open(path, newline="") as handle:
        rows = list(csv.DictReader(handle))
    if rows and not {"test", "simulator", "status", "detail"} <= set(rows[0]):
        raise SystemExit(f"{path}: not a results table of run_tests.py")
    return {row["test"]: run_tests.Outcome(row["status"], row["detail"])
            for row in rows if row["simulator"] == "verilator"}


def verdict(outcome):
    """Only a failed check or watchdog kills a mutant."""
    if outcome.status == "passed":
        return "survived"
    if outcome.status == "failed" and outcome.checked:
        return "killed"
    if outcome.status in ("build_error", "timeout"):
        return f"not killed ({outcome.status.replace('_', ' ')})"
    return f"not killed ({outcome.status}: {outcome.detail})"


def main():
    parser = argparse.ArgumentParser(description="Runs the mutants of dv/mutants/table.csv.")
    parser.add_argument("--table", default="dv/mutants/table.csv")
    parser.add_argument("--tests", default="dv/tests.list")
    parser.add_argument("--rtl", default="rtl", help="source folder that the mutants change")
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--joined", action="store_true", help="only rows whose status is joined")
    parser.add_argument("--id", action="append", default=[], help="one row (repeatable)")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=run_tests.DEFAULT_TIMEOUT)
    parser.add_argument("--baselines", metavar="RESULTS_CSV",
                        help="take each test's run on the unchanged RTL from this results table"
                             " of run_tests.py, of the same sources; a test it lacks runs here")
    args = parser.parse_args()

    rows = read_table(ROOT / args.table)
    listed = run_tests.read_test_list(ROOT / args.tests)
    tests = {test.name: test for test in listed}
    models = run_tests.group_models(listed)
    levels = run_tests.model_levels(models, listed)
    sizes = {test.name: model["sources"] for model in models.values() for test in model["tests"]}
    source_rtl = (ROOT / args.rtl).resolve()
    out_dir = ROOT / args.out

    if args.id:
        rows = [row for row in rows if row["id"] in args.id]
    elif args.joined:
        rows = [row for row in rows if row["status"].strip().lower().startswith("joined")]
    else:
        rows = [row for row in rows if row["test"].strip()]

    problems = []
    for row in rows:
        if not row["test"].strip():
            problems.append(f"{row['id']}: joined without a test")
        elif row["test"] not in tests:
            problems.append(f"{row['id']}: test {row['test']} is not in {args.tests}")
    if problems:
        for problem in problems:
            print(f"mutants: {problem}")
        return 1
    if not rows:
        print(f"mutants: no {'joined ' if args.joined else ''}rows in {args.table}")
        print("mutants: 0 killed, 0 not killed")
        return 0

    out_dir.mkdir(parents=True, exist_ok=True)
    jobs = max(1, args.jobs)
    build_jobs = max(1, jobs // min(jobs, len(rows)))
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        # Each test must pass on the unchanged RTL first, or a kill means nothing
        baselines = {}
        recorded = {}
        if args.baselines and Path(args.baselines).is_file():
            recorded = read_baselines(args.baselines)
        elif args.baselines:
            print(f"mutants: no results at {args.baselines}, every baseline runs here")
        for name in sorted({row["test"] for row in rows}):
            if name in recorded:
                baselines[name] = concurrent.futures.Future()
                baselines[name].set_result(recorded[name])
                print(f"mutants: baseline of {name} from {args.baselines}: {recorded[name].status}")
                continue
            work_dir = out_dir / "baseline" / name / "run"
            baselines[name] = pool.submit(run_test, tests[name], work_dir, [], args.timeout, build_jobs,
                                          levels[name])

        # The mutants of the largest models start first, so that a long
        # top-level run does not end the target alone on one processor
        futures = {}
        for row in sorted(rows, key=lambda row: -sizes.get(row["test"], 0)):
            copy_rtl = out_dir / row["id"] / "rtl"
            gone = apply_mutant(row, source_rtl, copy_rtl)
            if gone:
                results[row["id"]] = gone
                continue
            futures[row["id"]] = pool.submit(run_mutant, row, tests[row["test"]], out_dir, source_rtl,
                                             copy_rtl, args.timeout, build_jobs, levels[row["test"]])

        baseline_failures = {}
        for name, future in baselines.items():
            outcome = future.result()
            if outcome.status != "passed":
                baseline_failures[name] = f"{outcome.status}: {outcome.detail}"
                print(f"mutants: test {name} fails on the unchanged RTL ({baseline_failures[name]})")
            else:
                run_tests.prune_work(out_dir / "baseline" / name)

        for row in rows:
            if row["id"] in futures:
                outcome = futures[row["id"]].result()
                if row["test"] in baseline_failures:
                    results[row["id"]] = "not killed (test fails without the fault)"
                else:
                    results[row["id"]] = verdict(outcome)

    # Baseline models once every mutant has run
    models = out_dir / "_models"
    if models.is_dir():
        shutil.rmtree(models, ignore_errors=True)

    killed = 0
    with open(out_dir / "results.csv", "w", newline="") as handle:
        writer = csv.writer(handle)
        writer.writerow(["id", "unit", "file", "line", "test", "result"])
        for row in rows:
            result = results[row["id"]]
            killed += result == "killed"
            writer.writerow([row["id"], row["unit"], row["file"], row["line"], row["test"], result])
            print(f"{row['id']}  {row['unit']:<12} {row['file']}:{row['line']:<5} "
                  f"{row['operator']:<19} {row['test']:<20} {result}")
    print(f"mutants: {killed} killed, {len(rows) - killed} not killed")
    return 0 if killed == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
