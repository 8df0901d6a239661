# =============================================================================
# cover_points.py
# Evidence for each cover point of the test plan
# =============================================================================

import re
from pathlib import Path

# Last line of a top-level run that reached its end
FINISHED = re.compile(r"^\d+ frames checked, \d+ errors, \d+ cycles$", re.M)


def run_log(run_dir, test):
    return Path(run_dir) / test / "verilator" / "sim.log"


def cover_counts(path):
    """Hits of each cover property in one coverage file."""
    counts = {}
    for raw in Path(path).read_text(errors="replace").splitlines():
        match = re.fullmatch(r"C '(.*)' (\d+)", raw)
        if not match:
            continue
        fields = dict(item.partition("\x02")[::2] for item in match.group(1).split("\x01") if item)
        if fields.get("t") == "user":
            name = fields.get("o", "")
            counts[name] = counts.get(name, 0) + int(match.group(2))
    return counts


# -----------------------------------------------------------------------------
# Kinds of evidence
# -----------------------------------------------------------------------------
class Cover:
    """A cover property of jk_cover_points.sv reached in the test's run."""

    def __init__(self, test, *names):
        self.test = test
        self.names = names

    def check(self, run_dir, counts):
        counts = counts.get(self.test)
        if counts is None:
            return False, "no coverage data"
        missing = [n for n in self.names if n not in counts]
        if missing:
            return False, f"no cover property {', '.join(missing)} in the data"
        shown = all(counts[n] > 0 for n in self.names)
        return shown, ", ".join(f"{n} {counts[n]}" for n in self.names)


class Lines:
    """Log lines that match a pattern; with values, group 1 of the matches
    must take every one of them, and with least, at least that many lines
    must match."""

    def __init__(self, test, pattern, least=1, values=None, label=""):
        self.test = test
        self.pattern = re.compile(pattern, re.M)
        self.least = least
        self.values = values
        self.label = label or pattern

    def check(self, run_dir, counts):
        text = run_log(run_dir, self.test).read_text(errors="replace")
        matches = list(self.pattern.finditer(text))
        if self.values is not None:
            seen = {m.group(1) for m in matches}
            missing = sorted(set(self.values) - seen)
            if missing:
                return False, f"{self.label}: {' '.join(missing)} missing"
            return True, f"{self.label}: {' '.join(sorted(seen & set(self.values)))}"
        return len(matches) >= self.least, f"{self.label}: {len(matches)} lines"


class AllEngines:
    """Every engine of the build owned in one cycle, as the testbench saw it."""

    def __init__(self, test):
        self.test = test

    def check(self, run_dir, counts):
        text = run_log(run_dir, self.test).read_text(errors="replace")
        engines = re.search(r"NUM_ENGINES (\d+)$", text, re.M)
        busy = re.search(r"^engines seen busy: [0-9a-f]+, at most (\d+) at once$", text, re.M)
        owned = re.search(r"^admission stopped at cycle \d+ after \d+ gang starts, every engine owned from cycle \d+$",
                          text, re.M)
        if not (engines and busy and owned):
            return False, "engine figures missing"
        shown = busy.group(1) == engines.group(1)
        return shown, f"at most {busy.group(1)} of {engines.group(1)} engines busy at once"


class BackloggedGangs:
    """A gang of every size started before the first channel ran dry, from
    the context-load lines of the load monitor and the fairness span."""

    def __init__(self, test, sizes=(1, 2, 4, 8)):
        self.test = test
        self.sizes = sizes

    def check(self, run_dir, counts):
        text = run_log(run_dir, self.test).read_text(errors="replace")
        span = re.search(r"^FAIRNESS_SPAN backlog_end=(\d+) ", text, re.M)
        if not span:
            return False, "no fairness span"
        end = int(span.group(1))
        starts = {}
        for mask, cycle in re.findall(r"^context load: gang ([01]+) started at cycle (\d+)",
                                      text, re.M):
            if int(cycle) <= end:
                size = mask.count("1")
                starts[size] = starts.get(size, 0) + 1
        shown = all(starts.get(size, 0) > 0 for size in self.sizes)
        counts = ", ".join(f"{starts.get(size, 0)} of {size}" for size in self.sizes)
        return shown, f"gang starts up to cycle {end}, while every channel was backlogged: {counts}"


class LateFaultyStarts:
    """The faulty channel started a gang in the last tenth of the interval of
    every checked channel, so corrupted frames ran until the interval ended."""

    def __init__(self, test, least=2):
        self.test = test
        self.least = least

    def check(self, run_dir, counts):
        text = run_log(run_dir, self.test).read_text(errors="replace")
        lines = re.findall(r"^ISOLATION_FAULTY channel=(\d+) faulty_last_start=(-?\d+) "
                           r"from=(\d+) to=(\d+)$", text, re.M)
        late = [channel for channel, start, first, _ in lines if int(start) >= int(first)]
        shown = len(lines) >= self.least and len(late) == len(lines)
        return shown, (f"faulty gang starts late in {len(late)} of {len(lines)} checked "
                       f"channel intervals")


# -----------------------------------------------------------------------------
# Points
# -----------------------------------------------------------------------------
class Point:
    def __init__(self, name, *evidence):
        self.name = name
        self.evidence = evidence

    def check(self, run_dir, outcomes, counts):
        """Shown when every piece of evidence is, in runs that reached their end.

        counts holds the cover property hits of each test that wrote data.
        """
        shown = True
        lines = []
        for item in self.evidence:
            status = outcomes.get(item.test, "not listed")
            log = run_log(run_dir, item.test)
            if not log.is_file() or not FINISHED.search(log.read_text(errors="replace")):
                shown = False
                lines.append(f"{item.test} ({status}): the run did not reach its end")
                continue
            ok, detail = item.check(run_dir, counts)
            shown = shown and ok
            lines.append(f"{item.test} ({status}): {detail}{'' if ok else '  <- not shown'}")
        return shown, lines


STREAM_STATUSES = ("WINDOW", "READ", "SYNTAX", "OVERRUN", "TERMINATE", "BUDGET", "BINCAP")

POINTS = [
    Point("gangs of 1, 2, 4 and 8 engines running together",
          Cover("top_fairness", "gang_of_1_started", "gang_of_2_started", "gang_of_4_started",
                "gang_of_8_started"),
          BackloggedGangs("top_fairness")),
    Point("every engine owned at once",
          AllEngines("top_throughput")),
    Point("a frame retiring before an older one",
          Lines("top_e8_frames", r"^cycle \d+: gang \d+ finished ahead of gang \d+, which started",
                label="gangs finished ahead of older ones")),
    Point("an 8-slice frame waiting behind running gangs",
          Lines("top_wait_wide", r"^WAIT_WORST slices=8 frames=[1-9]", label="8-slice frames timed"),
          Lines("top_wait_wide", r"^WAIT channel=\d+ .* wait=[1-9]\d* longest_running=[1-9]",
                label="waits behind a running gang")),
    Point("an 8-slice frame failing in its header",
          Cover("top_wide_header_errors", "gang_of_8_started"),
          Lines("top_wide_header_errors", r"^RETIRE channel=0 .*status=HEADER ",
                label="HEADER retires of the 8-slice channel")),
    Point("8-slice streams waiting on the wavefront",
          Cover("top_wide_long_streams", "gang_of_8_started", "wavefront_wait")),
    Point("a descriptor fetch in flight at a disable",
          Cover("top_disable_reserved", "fetch_in_flight_at_disable"),
          Lines("top_disable_reserved", r"^DISABLE phase=0 channel=", label="first disable")),
    Point("a head slot discarded at a disable",
          Cover("top_disable_reserved", "head_discarded_at_disable"),
          Lines("top_disable_reserved", r"^DISABLE_FETCH tag=\S+ returns=([2-9]|\d\d)",
                least=2, label="disabled descriptors fetched again")),
    Point("every stream status and HEADER",
          Lines("top_status_stream", r"^RETIRE .*status=(\w+) ", values=STREAM_STATUSES,
                label="stream statuses"),
          Lines("top_status_header", r"^RETIRE .*status=(\w+) ", values=("HEADER",),
                label="header statuses")),
    Point("WRITE from a record line and a completion line",
          Lines("top_write_error", r"^RETIRE channel=(\d) .*status=WRITE ", values=("0", "1"),
                label="WRITE retires of the record (0) and completion (1) channels")),
    Point("WATCHDOG with a held read",
          Lines("top_watchdog", r"^RETIRE .*status=WATCHDOG ", label="WATCHDOG retires"),
          Lines("top_watchdog", r"^memory: .*, [1-9]\d* held$", label="held reads")),
    Point("an output ring that fills",
          Cover("top_ring_wrap", "output_ring_full"),
          Cover("top_isolation", "output_ring_full")),
    Point("a consumer that stops while others run",
          *[evidence for test in ("top_isolation", "top_isolation_paced") for evidence in (
              Lines(test, r"^consumer of channel \d+ stops at cycle", label="consumer stop"),
              Lines(test,
                    r"^ISOLATION channel=\d+ reference_bins_per_cycle=\S+ "
                    r"bins_per_cycle=(?!0(\.0*)? )\d\S* change_pct=\S+ limit_pct=\S+"
                    r"( checked=[01])? *$",
                    least=2, label="other channels decoding"))]),
    Point("corrupted frames until the interval ends",
          LateFaultyStarts("top_isolation_paced")),
    Point("a reset with a context load, a completion retry and a head-of-line "
          "reservation in progress",
          Lines("top_reset_busy",
                r"^reset at cycle \d+: context load in progress, completion retry in progress, "
                r"head-of-line reservation held for channel \d+ on engines 1{8}$",
                label="resets at the busy point")),
]
