#!/usr/bin/env python3
# =============================================================================
# elab.py
# Design rule check of each build with gatesyn lint
# =============================================================================

import argparse
import json
import shutil
import subprocess
import sys
from pathlib import Path

# Latches, loops, undriven and multiply driven nets are refused under these
RULES = [
    "--rules", "chip", "--portable",
    "--no-latches", "--no-async", "--rising-only", "--no-three-state",
    "--clock", "clk", "--reset", "rst_n",
]


def read_checks(path):
    checks = []
    for line in Path(path).read_text().splitlines():
        words = line.split()
        if words:
            checks.append((words[0], words[1], words[2:]))
    return checks


def judge(record_path, exit_code):
    """Reads the run record; any record that is missing or unreadable fails."""
    if not record_path.exists():
        return False, "no run record"
    try:
        record = json.loads(record_path.read_text())
    except (OSError, json.JSONDecodeError) as error:
        return False, f"unreadable run record ({error})"
    if record.get("schema") != "run-record/0" or record.get("step") != "lint":
        return False, "run record of another kind"
    if record.get("exit_code") != exit_code:
        return False, f"run record says exit {record.get('exit_code')}, process gave {exit_code}"
    states = {check.get("name"): check.get("state") for check in record.get("checks", [])}
    reasons = "; ".join(f"{reason.get('code')} {reason.get('detail')}" for reason in record.get("reasons", []))
    if record.get("end") != "pass" or states.get("lint_rules") != "pass":
        return False, f"end {record.get('end')}, rules {states.get('lint_rules')}: {reasons}"
    warnings = record.get("counts", {}).get("warnings", 0)
    return True, f"{warnings} warnings"


def main():
    parser = argparse.ArgumentParser(description="gatesyn lint over each build")
    parser.add_argument("--checks", required=True, help="lines 'name top NAME=VALUE..'")
    parser.add_argument("--sources", required=True, help="source list")
    parser.add_argument("--out", required=True)
    parser.add_argument("--blackbox", action="append", default=[], help="clock gate wrapper")
    args = parser.parse_args()

    if shutil.which("gatesyn") is None:
        print("elab: gatesyn is not on PATH")
        return 1
    out_dir = Path(args.out)
    out_dir.mkdir(parents=True, exist_ok=True)
    checks = read_checks(args.checks)
    clean = failed = 0
    for name, top, parameters in checks:
        record = out_dir / f"{name}.run.json"
        log = out_dir / f"{name}.log"
        record.unlink(missing_ok=True)
        command = ["gatesyn", "--run-record", str(record), "lint", "--top", top] + RULES
        for module in args.blackbox:
            command += ["--blackbox", module]
        for parameter in parameters:
            command += ["-G", parameter]
        command += ["-f", args.sources]
        with open(log, "w") as handle:
            exit_code = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT).returncode
        ok, detail = judge(record, exit_code)
        if ok:
            clean += 1
            print(f"elab clean   {name}  ({detail})")
        else:
            failed += 1
            print(log.read_text(errors="replace"), end="")
            print(f"elab FAILED  {name}  {detail} (log in {log})")
    if not checks:
        print("elab: no top or unit to elaborate yet")
    print(f"elab: {clean} clean, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
