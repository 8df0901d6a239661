#!/usr/bin/env python3
# =============================================================================
# check_layout.py
# Verdict on the figures of one routed layout
# =============================================================================
"""Reads the layout summary of the final-report hook and the final SDC.

Fails when a figure is missing or unparsed, when a net is unrouted, when the
design rule check reports a violation, when setup or hold slack is negative
at a corner, or when a port lacks a minimum or maximum delay.
"""

import re
import sys

CORNERS = ("WC", "BC")
CLOCK_PORT = "clk"


def read_summary(path):
    figures = {"macros": {}, "ports": [], "slack": {}}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            key = words[0]
            if key == "cells" and len(words) == 2:
                figures["cells"] = int(words[1])
            elif key == "area" and len(words) == 2:
                figures["area"] = float(words[1])
            elif key == "macro" and len(words) == 3:
                figures["macros"][words[1]] = int(words[2])
            elif key == "die" and len(words) == 3:
                figures["die"] = (float(words[1]), float(words[2]))
            elif key in ("setup", "hold") and len(words) == 3:
                figures["slack"][(key, words[1])] = float(words[2])
            elif key == "nets" and len(words) == 4 and words[2] == "routed":
                figures["nets"] = (int(words[1]), int(words[3]))
            elif key == "drc_report" and len(words) == 2:
                figures["drc_report"] = words[1]
            elif key == "port" and len(words) == 4:
                figures["ports"].append((words[1], words[2], words[3]))
            else:
                raise ValueError(f"unparsed line in {path}: {line.rstrip()}")
    return figures


def count_violations(path):
    with open(path) as handle:
        return sum(1 for line in handle if re.match(r"\s*violation type", line))


def port_delays(path):
    """Kinds of delay per port name: input/output with min/max."""
    delays = {}
    pattern = re.compile(r"^set_(input|output)_delay\s+(.*)$")
    with open(path) as handle:
        for line in handle:
            match = pattern.match(line.strip())
            if not match:
                continue
            direction, rest = match.groups()
            ports = (re.search(r"\[get_ports\s+\{([^}]*)\}\]", rest)
                     or re.search(r"\[get_ports\s+([^\s{}\[\]]+)\]", rest))
            if not ports:
                raise ValueError(f"unparsed delay in {path}: {line.rstrip()}")
            kinds = [kind for kind in ("min", "max") if f"-{kind}" in rest.split()]
            if not kinds:
                kinds = ["min", "max"]
            for port in ports.group(1).split():
                for kind in kinds:
                    delays.setdefault(port, set()).add(f"{direction} {kind}")
    return delays


def has_delay(delays, port, wanted):
    base = re.sub(r"\[\d+\]$", "", port)
    for name in (port, base, f"{base}[*]"):
        if wanted in delays.get(name, set()):
            return True
    return False


def main():
    if len(sys.argv) != 3:
        print("usage: check_layout.py SUMMARY FINAL_SDC", file=sys.stderr)
        return 2
    summary_path, sdc_path = sys.argv[1:]
    problems = []
    try:
        figures = read_summary(summary_path)
        delays = port_delays(sdc_path)
    except (OSError, ValueError) as error:
        print(f"layout FAILED: {error}")
        return 1

    for key in ("cells", "area", "nets", "drc_report"):
        if key not in figures:
            problems.append(f"no {key} figure in the summary")
    if not figures["ports"]:
        problems.append("no ports in the summary")

    if "cells" in figures and "area" in figures:
        print(f"cells {figures['cells']} area {figures['area']:.1f} um2")
    for name, count in sorted(figures["macros"].items()):
        print(f"macro {name} {count}")

    for corner in CORNERS:
        for check in ("setup", "hold"):
            slack = figures["slack"].get((check, corner))
            if slack is None:
                problems.append(f"no {check} slack at {corner}")
                continue
            print(f"{check} {corner} {slack:+.1f} ps")
            if slack < 0:
                problems.append(f"{check} slack {slack:+.1f} ps at {corner}")

    if "nets" in figures:
        total, routed = figures["nets"]
        print(f"nets {routed} of {total} routed")
        if total == 0 or routed != total:
            problems.append(f"{total - routed} of {total} nets unrouted")

    if "drc_report" in figures:
        try:
            violations = count_violations(figures["drc_report"])
            print(f"drc {violations}")
            if violations:
                problems.append(f"{violations} design rule violations")
        except OSError as error:
            problems.append(f"no design rule report: {error}")

    undelayed = []
    for name, direction, kind in figures["ports"]:
        if name == CLOCK_PORT:
            continue
        for bound in ("min", "max"):
            if not has_delay(delays, name, f"{direction} {bound}"):
                undelayed.append(f"{name} ({direction} {bound})")
    if undelayed:
        problems.append(f"{len(undelayed)} port delays missing, first {undelayed[0]}")
    elif figures["ports"]:
        print(f"ports {len(figures['ports'])}, each with a minimum and a maximum delay")

    for problem in problems:
        print(f"unmet: {problem}")
    print("layout " + ("FAILED" if problems else "passed"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
