#!/usr/bin/env python3
# =============================================================================
# run_tests.py
# Runs the test list in Verilator and the team simulator
# =============================================================================

import argparse
import concurrent.futures
import csv
import dataclasses
import hashlib
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

VERILATOR_BUILD = [
    "verilator", "--binary", "--timing", "--assert",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique",
]

# A model that a mutant's build takes files from compiles every generated C++
# file on its own, and so does that mutant's build, so that the compiler
# cache serves every file the mutant's change leaves alone. With groups, a
# one-line change in jk_sched recompiled a quarter of the model. Every other
# model compiles its files in OUTPUT_GROUPS groups, which loads the
# precompiled header and the run-time headers once a group instead of once a
# file (the one-engine top took 96 s of processor time to compile instead of
# 119 s at -O0).
OUTPUT_GROUPS = 4
MUTANT_TABLE = ROOT / "dv" / "mutants" / "table.csv"
VERILATOR_SEED = 1

# Line and branch coverage of the RTL, with the testbench's own code left out,
# and the test plan's cover points that only the RTL can show
COVERAGE_BUILD = ["--coverage-line", "--coverage-user",
                  str(ROOT / "dv" / "coverage" / "testbench_off.vlt"),
                  str(ROOT / "dv" / "coverage" / "jk_cover_points.sv")]
COVERAGE_ERROR_LIMIT = 10000

# A line that reports an error, after an optional "[time] " stamp
ERROR_LINE = re.compile(r"^\s*(\[[^\]]*\]\s*)?(%Error|%Fatal|Error|ERROR|FATAL|Fatal)\b")
PASS_LINE = "TEST PASSED"

# An error of $error, $fatal or a failed assertion in Verilator, as opposed to
# a crash or a model that did not converge
CHECK_LINE = re.compile(r"^\s*(\[[^\]]*\]\s*)?%(Error|Fatal): .*Assertion failed in ")

DEFAULT_TIMEOUT = int(os.environ.get("JK_TEST_TIMEOUT", "900"))

# C++ optimization of each model's evaluation code and of Verilator's run-time
# library (OPT_FAST and OPT_GLOBAL). A
# model that few runs share is built without optimization, because its build
# at -Os takes several times the processor time of its runs at -O0. A model
# that at least SHARED_RUNS runs share is optimized, because its runs then
# take longer than its build.
OPTIMIZE_SHARED = "-O1"
OPTIMIZE_SINGLE = "-O0"
SHARED_RUNS = 4

# Verilator's run-time library is compiled again for every model with the
# same options, so with ccache on the path every build of the run, the
# mutants' included, shares one cache in the build folder
CCACHE_DIR = Path(os.environ.get("JK_CCACHE_DIR", ROOT / "build" / "ccache"))


def compiler_cache():
    """Make options that put ccache before the compiler, if it is installed."""
    if shutil.which("ccache") is None:
        return []
    CCACHE_DIR.mkdir(parents=True, exist_ok=True)
    os.environ.setdefault("CCACHE_DIR", str(CCACHE_DIR))
    os.environ.setdefault("CCACHE_MAXSIZE", "2G")
    return ["-MAKEFLAGS", "OBJCACHE=ccache"]


# A model's build has its own limit, so that the run that builds a shared
# model has the same time to simulate as the runs that reuse it
BUILD_TIMEOUT = int(os.environ.get("JK_BUILD_TIMEOUT", "3600"))


# -----------------------------------------------------------------------------
# Test list
# -----------------------------------------------------------------------------
@dataclasses.dataclass
class Test:
    name: str
    top: str
    filelist: str
    generator: str = ""
    xfail: str = ""
    options: dict = dataclasses.field(default_factory=dict)
    both: bool = False


# A line may carry the word "both": make ci then runs the test in the team
# simulator as well as in Verilator. Without it make ci runs the test in
# Verilator alone, and make test-all still runs it in both. Every reset test
# belongs to that set, so a reset test without the word is refused.
BOTH_KEYWORD = "both"
BOTH_PREFIXES = ("top_reset",)


# Options a test line may carry as NAME=VALUE. random_init=MODULE, handed to
# the team simulator's runner, starts every instance of MODULE from a random
# two-state value. optimization=LEVEL builds the test's Verilator model, and
# each mutant's model of the test, at that C++ level, for a test whose run
# takes minutes at the level of its sharing.
TEST_OPTIONS = ("random_init", "optimization", "xfail_in", "xfail_checks")
OPTIMIZATION_LEVELS = ("O0", "O1", "O2", "Os")

# A known failure names the simulators it fails in (xfail_in=verilator,team,
# every simulator when left out) and the checks that fail (xfail_checks=
# fairness,jk_regs_checker). A check is the word before the first colon of an
# error message, spaces written as underscores, or the file stem of a checker
# that reports an assertion. An entry CHECK/TEXT takes only the messages of
# that check whose text after the check's colon starts with TEXT, spaces
# again written as underscores (fairness/channel_0_above_its_share). The run
# counts as the known failure only if it reached the testbench's closing line
# and every error line belongs to a listed entry, so a watchdog, a crash or a
# record mismatch still fails. In a simulator it is not listed for, the test
# must pass, and a listed run that passes fails make test until its item and
# its xfail are taken out. The closing line of the top-level testbench counts
# frames, and that of a case-driven unit testbench counts its cases.
XFAIL_SIMULATORS = ("verilator", "team")
EXPECTED_VERDICTS = ("PASS", "XFAIL")
CLOSING_LINE = re.compile(r"^\s*(\d+ frames checked, \d+ errors, \d+ cycles|\d+ cases run)\s*$")
COUNT_LINE = re.compile(r"\bcounted \d+ errors\b")
LOCATION = re.compile(r"^(?P<path>[^\s:]+):\d+:\s*")
ASSERTION = re.compile(r"^Assertion failed in \S+?(:\s*|$)")
CHECK_NAME = re.compile(r"^(?P<name>[A-Za-z][A-Za-z0-9_ ]*?):\s")


def read_test_list(path):
    tests = []
    names = set()
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        xfail = ""
        if "xfail:" in line:
            line, xfail = line.split("xfail:", 1)
            xfail = xfail.strip() or "no reason given"
        options = {}
        words = []
        both = False
        for word in line.split():
            key, equals, value = word.partition("=")
            if word == BOTH_KEYWORD and len(words) >= 3 and not both:
                both = True
            elif not equals:
                words.append(word)
            elif (key in TEST_OPTIONS and value and key not in options
                  and (key != "optimization" or value in OPTIMIZATION_LEVELS)):
                options[key] = value
            else:
                raise SystemExit(f"{path}:{number}: unknown or repeated option {word}")
        if len(words) not in (3, 4):
            raise SystemExit(f"{path}:{number}: expected 'name top filelist [gen] [NAME=VALUE..]"
                             " [both] [xfail:reason]'")
        if words[0] in names:
            raise SystemExit(f"{path}:{number}: test {words[0]} is listed twice")
        if xfail and "xfail_checks" not in options:
            raise SystemExit(f"{path}:{number}: a known failure must name its checks (xfail_checks=)")
        if not xfail and ("xfail_in" in options or "xfail_checks" in options):
            raise SystemExit(f"{path}:{number}: xfail_in and xfail_checks need xfail:reason")
        if "xfail_checks" in options and any(
                not check for check, _, _ in xfail_entries(options["xfail_checks"])):
            raise SystemExit(f"{path}:{number}: xfail_checks takes CHECK or CHECK/TEXT entries")
        if any(name not in XFAIL_SIMULATORS for name in options.get("xfail_in", "").split(",") if name):
            raise SystemExit(f"{path}:{number}: xfail_in takes {', '.join(XFAIL_SIMULATORS)}")
        names.add(words[0])
        if len(words) == 3:
            words.append("")
        tests.append(Test(*words, xfail=xfail, options=options, both=both))
    return tests


# -----------------------------------------------------------------------------
# File lists
# -----------------------------------------------------------------------------
def absolute(path, remap, base=ROOT):
    """Path from the repository root, with a remapped RTL folder for mutants."""
    resolved = (base / path).resolve()
    for source, target in remap:
        if resolved == source or source in resolved.parents:
            return str(target / resolved.relative_to(source))
    return str(resolved)


def filelist_words(filelist, remap, base=ROOT, depth=0):
    """Words of a file list with absolute paths; nested -f and -F lists are inlined.

    Paths in a list count from the repository root, or under -F from the
    folder of the list.
    """
    if depth > 8:
        raise OSError(f"file lists nest too deep at {filelist}")
    path = (base / filelist).resolve()
    text = "\n".join(line.split("//", 1)[0] for line in path.read_text().splitlines())
    words = shlex.split(text, comments=True)
    out = []
    index = 0
    while index < len(words):
        word = words[index]
        index += 1
        if word in ("-f", "-F") and index < len(words):
            nested = Path(absolute(words[index], [], base))
            out += filelist_words(nested, remap, nested.parent if word == "-F" else ROOT, depth + 1)
            index += 1
        elif word in ("-v", "-y", "-I") and index < len(words):
            out += [word, absolute(words[index], remap, base)]
            index += 1
        elif word.startswith("-I"):
            out.append("-I" + absolute(word[2:], remap, base))
        elif word.startswith("+incdir+"):
            folders = [absolute(folder, remap, base)
                       for folder in word[len("+incdir+"):].split("+") if folder]
            out.append("+incdir+" + "+".join(folders))
        elif word.startswith(("-", "+")):
            out.append(word)
        else:
            out.append(absolute(word, remap, base))
    return out


# Every build may include the reference logic that a checker shares with the
# proofs, whether or not its list names the checker folder
CHECKER_INCLUDE = "+incdir+" + str(ROOT / "dv" / "checkers")


def write_filelist(filelist, destination, remap=()):
    """Rewrites a file list with absolute paths, as the simulators run elsewhere."""
    words = [CHECKER_INCLUDE] + filelist_words(filelist, remap)
    destination.write_text("\n".join(words) + "\n")
    return destination


# -----------------------------------------------------------------------------
# Running
# -----------------------------------------------------------------------------
@dataclasses.dataclass
class Outcome:
    status: str          # passed, failed, build_error, timeout, no_vectors
    detail: str = ""
    log: str = ""
    checked: bool = False  # a check or watchdog of the testbench failed
    seconds: float = 0.0
    model: str = ""        # Verilator model folder the run used
    cpu: float = 0.0       # processor seconds of the simulation, without the build
    verdict: str = ""      # PASS, XFAIL, XPASS or FAIL against the test's line
    reason: str = ""       # why a listed known failure did not count as one


def keep_niceness(command):
    """Carries a raised niceness into the command's own session.

    Where the kernel groups the processes of each session for scheduling, a
    new session starts at the default weight, so the niceness that make ci
    gives the mutants would be lost. The command then sets its group's
    niceness before it starts.
    """
    niceness = os.nice(0)
    if niceness <= 0 or not Path("/proc/self/autogroup").exists():
        return command
    return ["sh", "-c", f'echo {niceness} > /proc/self/autogroup 2> /dev/null; exec "$@"',
            "sh"] + [str(word) for word in command]


def run_command(command, cwd, log_path, timeout, usage=None):
    """Runs a command in its own process group. Returns the exit code or None on time-out.

    With usage, its cpu entry receives the processor seconds of the command
    and of every process under it.
    """
    with open(log_path, "w") as log:
        process = subprocess.Popen(keep_niceness(command), cwd=cwd, stdout=log,
                                   stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   start_new_session=True)
    deadline = time.monotonic() + timeout
    pause = 0.02
    code = None
    while True:
        pid, status, resources = os.wait4(process.pid, os.WNOHANG)
        if pid:
            code = os.waitstatus_to_exitcode(status)
            break
        if time.monotonic() > deadline:
            os.killpg(process.pid, signal.SIGKILL)
            _, status, resources = os.wait4(process.pid, 0)
            break
        time.sleep(pause)
        pause = min(2 * pause, 0.5)
    # Reaped here, so Popen must not wait for it again
    process.returncode = os.waitstatus_to_exitcode(status)
    if usage is not None:
        usage["cpu"] = resources.ru_utime + resources.ru_stime
    return code


def error_checks(line):
    """The check name and the reporting file's stem of one error line, and
    its message after the check name with spaces as underscores."""
    text = ERROR_LINE.sub("", line, count=1).lstrip(": ").strip()
    stem = ""
    location = LOCATION.match(text)
    if location:
        stem = Path(location.group("path")).stem
        text = text[location.end():]
    text = ASSERTION.sub("", text, count=1)
    name = CHECK_NAME.match(text)
    if name:
        text = text[name.end():]
    checks = {name.group("name").replace(" ", "_") if name else "", stem} - {""}
    return checks, text.strip().replace(" ", "_")


def xfail_entries(listing):
    """(check, "/", text) of each entry of an xfail_checks value."""
    return [entry.partition("/") for entry in listing.split(",")]


def listed_failing(test, simulator):
    """Whether the test's line lists it as failing in this simulator."""
    if not test.xfail:
        return False
    simulators = test.options.get("xfail_in", ",".join(XFAIL_SIMULATORS)).split(",")
    return ("verilator" if simulator == "verilator" else "team") in simulators


def known_failure(test, simulator, outcome):
    """Whether a listed known failure failed as its line says, and why not."""
    if not listed_failing(test, simulator):
        return False, "not listed as failing in this simulator"
    if outcome.status == "passed":
        return False, "passed"
    if outcome.status != "failed":
        return False, f"{outcome.status}, not the listed check"
    lines = Path(outcome.log).read_text(errors="replace").splitlines() if outcome.log else []
    if not any(CLOSING_LINE.match(line) for line in lines):
        return False, "ended before the testbench's closing line"
    entries = xfail_entries(test.options["xfail_checks"])
    errors = [line for line in lines if ERROR_LINE.match(line) and not COUNT_LINE.search(line)]
    if not errors:
        return False, "no error line"
    for line in errors:
        checks, message = error_checks(line)
        if not any(check in checks and message.startswith(text) for check, _, text in entries):
            return False, f"unlisted error: {line.strip()}"
    return True, ""


def judge_against_list(test, simulator, outcome):
    """Sets the outcome's verdict against the test's line, once a run."""
    if not listed_failing(test, simulator):
        outcome.verdict = "PASS" if outcome.status == "passed" else "FAIL"
        return outcome
    matched, outcome.reason = known_failure(test, simulator, outcome)
    if matched:
        outcome.verdict = "XFAIL"
    else:
        outcome.verdict = "XPASS" if outcome.status == "passed" else "FAIL"
    return outcome


def judge(exit_code, log_path):
    """Applies the pass rule: exit 0, the pass line, and no error line."""
    lines = Path(log_path).read_text(errors="replace").splitlines()
    errors = [line for line in lines if ERROR_LINE.match(line)]
    passed_line = any(line.strip() == PASS_LINE for line in lines)
    if exit_code == 0 and passed_line and not errors:
        return Outcome("passed", log=str(log_path))
    if errors:
        detail = errors[0].strip()
    elif exit_code != 0:
        detail = f"exit {exit_code}"
    else:
        detail = f"no '{PASS_LINE}' line"
    checked = any(CHECK_LINE.match(line) for line in errors)
    return Outcome("failed", detail, str(log_path), checked=checked)


def run_generator(test, work_dir, timeout):
    if not test.generator:
        return None
    log = work_dir / "gen.log"
    code = run_command([sys.executable, str(ROOT / test.generator), str(work_dir)],
                       ROOT, log, timeout)
    if code != 0:
        reason = "timed out" if code is None else f"exit {code}"
        return Outcome("no_vectors", f"{test.generator} {reason}", str(log))
    return None


def prepare(test, work_dir, timeout, vectors=None):
    """Fresh work folder with the vectors; returns an Outcome if that failed."""
    shutil.rmtree(work_dir, ignore_errors=True)
    work_dir.mkdir(parents=True)
    if vectors is not None:
        for item in vectors.iterdir():
            if item.is_file() and item.name != "gen.log":
                shutil.copy2(item, work_dir / item.name)
        return None
    return run_generator(test, work_dir, timeout)


# Tests with the same top and the same sources share one Verilator model,
# built by the first test that needs it, because the top-level builds take
# minutes each and differ only in the vectors they read
_builds_lock = threading.Lock()
_builds = {}


def rename_sources(obj, rename):
    """Rewrites the source paths that the generated C++ names."""
    for path in obj.iterdir():
        if path.suffix not in (".cpp", ".h"):
            continue
        text = path.read_text(errors="surrogateescape")
        changed = text
        for source, target in rename:
            changed = changed.replace(source, target)
        if changed != text:
            path.write_text(changed, errors="surrogateescape")


def verilate_and_make(command, folder, log_path, timeout, usage, rename):
    """Verilates, renames the source paths in the generated C++, then compiles.

    The C++ of a mutant's model then names the unchanged RTL folder, as the
    test's model does, so that the compiler cache serves every file that the
    mutant leaves alone. The lines of the changed file keep their numbers.
    """
    jobs = command[command.index("--build-jobs") + 1]
    make_flags = [command[index + 1] for index, word in enumerate(command) if word == "-MAKEFLAGS"]
    # --binary without its --build
    verilate = []
    for word in command:
        verilate += ["--main", "--exe"] if word == "--binary" else [word]
    start = time.monotonic()
    verilate_usage = {}
    code = run_command(verilate, folder, log_path, timeout, verilate_usage)
    usage["cpu"] = verilate_usage.get("cpu", 0.0)
    if code != 0:
        return code
    obj = folder / "obj"
    rename_sources(obj, rename)
    make = ["make", "-C", str(obj), "-f", f"V{command[command.index('--top-module') + 1]}.mk",
            "-j", jobs] + make_flags
    make_log = folder / "make.log"
    make_usage = {}
    code = run_command(make, folder, make_log, max(1, timeout - (time.monotonic() - start)),
                       make_usage)
    usage["cpu"] += make_usage.get("cpu", 0.0)
    with open(log_path, "a") as log:
        log.write(make_log.read_text(errors="replace"))
    return code


def shared_build(test, models_dir, filelist, timeout, build_jobs, coverage=False,
                 optimization=OPTIMIZE_SINGLE, rename=(), per_file=False):
    """Builds or reuses the model; returns (exit code or None, model folder, log).

    rename gives pairs of paths: the first, where the generated C++ names it,
    is replaced by the second before the C++ is compiled. With per_file each
    generated C++ file is compiled on its own.
    """
    options = (COVERAGE_BUILD if coverage else []) + [
        "--output-groups", "0" if per_file else str(OUTPUT_GROUPS),
        "-MAKEFLAGS", f"OPT_FAST={optimization}", "-MAKEFLAGS", f"OPT_GLOBAL={optimization}"]
    key = hashlib.sha1(f"{test.top}\n{options}\n{Path(filelist).read_text()}".encode()).hexdigest()[:16]
    with _builds_lock:
        entry = _builds.setdefault(key, {"lock": threading.Lock(), "done": False, "code": None,
                                         "folder": models_dir / key})
    with entry["lock"]:
        if not entry["done"]:
            folder = entry["folder"]
            shutil.rmtree(folder, ignore_errors=True)
            folder.mkdir(parents=True)
            command = VERILATOR_BUILD + options + compiler_cache() + [
                "-f", str(filelist), "--top-module", test.top,
                "--Mdir", str(folder / "obj"), "-o", "simulation",
                "--build-jobs", str(max(build_jobs, 4)),
            ]
            start = time.monotonic()
            if rename:
                entry["code"] = verilate_and_make(command, folder, folder / "build.log", timeout,
                                                  entry, rename)
            else:
                entry["code"] = run_command(command, folder, folder / "build.log", timeout, entry)
            entry["seconds"] = time.monotonic() - start
            entry["label"] = f"{test.top} {Path(test.filelist)} {optimization}"
            entry["done"] = True
            if entry["code"] == 0:
                prune_model(folder / "obj")
    return entry["code"], entry["folder"], entry["folder"] / "build.log"


def prune_model(obj):
    """Keeps only the executable of a built model; its objects and sources
    take hundreds of megabytes for the top level."""
    for item in obj.iterdir():
        if item.name == "simulation":
            continue
        if item.is_dir():
            shutil.rmtree(item, ignore_errors=True)
        else:
            item.unlink(missing_ok=True)


def prune_work(work_dir):
    """Deletes a finished run's inputs and outputs but its logs."""
    if not work_dir.is_dir():
        return
    for item in work_dir.iterdir():
        if item.is_dir():
            shutil.rmtree(item, ignore_errors=True)
        elif item.suffix != ".log" and item.name != "status.txt":
            item.unlink(missing_ok=True)


def listed_level(test, default):
    """The C++ level of a test's model: its line's optimization option, or the default."""
    if "optimization" in test.options:
        return "-" + test.options["optimization"]
    return default


def mutant_tests(tests, levels, table=MUTANT_TABLE):
    """Names of the tests whose model a joined mutant's build takes files from.

    A mutant is built at its test's listed level, or without optimization,
    and it shares the test's generated files only where that is the level of
    the test's model.
    """
    if not Path(table).is_file():
        return set()
    lines = [line for line in Path(table).read_text().splitlines() if not line.startswith("#")]
    listed = {test.name: test for test in tests}
    names = set()
    for row in csv.DictReader(lines):
        test = listed.get((row.get("test") or "").strip())
        joined = (row.get("status") or "").strip().lower().startswith("joined")
        if joined and test and listed_level(test, OPTIMIZE_SINGLE) == levels.get(test.name):
            names.add(test.name)
    return names


def group_models(tests):
    """Tests by the model they share: one top and one file list."""
    models = {}
    for test in tests:
        try:
            words = filelist_words(test.filelist, [])
        except OSError:
            continue  # run_one reports the missing list
        model = models.setdefault((test.top, tuple(words)), {
            "sources": sum(1 for word in words if not word.startswith(("-", "+"))),
            "tests": [],
        })
        model["tests"].append(test)
    return models


def model_levels(models, tests, optimization="auto"):
    """The C++ level of each test's model, by test name."""
    levels = {test.name: OPTIMIZE_SINGLE for test in tests}
    for model in models.values():
        if optimization != "auto":
            level = "-" + optimization
        elif len(model["tests"]) >= SHARED_RUNS:
            level = OPTIMIZE_SHARED
        else:
            level = listed_level(model["tests"][0], OPTIMIZE_SINGLE)
        for test in model["tests"]:
            levels[test.name] = level
    return levels


def run_verilator(test, work_dir, filelist, timeout, build_jobs, coverage_dir=None,
                  build_timeout=BUILD_TIMEOUT, optimization=OPTIMIZE_SINGLE, to_end=False,
                  coverage_build=False, rename=(), per_file=False):
    """Builds or reuses the model and runs the test.

    With coverage_build the model carries the coverage options even where no
    data is kept, and with per_file it compiles each generated file on its
    own, so that its build matches the test run's in the compiler cache.
    """
    start = time.monotonic()
    code, model, build_log = shared_build(test, work_dir.parent.parent / "_models", filelist,
                                          build_timeout, build_jobs,
                                          coverage_build or coverage_dir is not None,
                                          optimization, rename, per_file)
    if code is None:
        return Outcome("timeout", "build timed out", str(build_log), seconds=time.monotonic() - start,
                       model=str(model))
    if code != 0:
        return Outcome("build_error", f"build exit {code}", str(build_log),
                       seconds=time.monotonic() - start, model=str(model))
    run_log = work_dir / "sim.log"
    command = [str(model / "obj" / "simulation"),
               f"+verilator+seed+{VERILATOR_SEED}", "+verilator+rand+reset+2"]
    if coverage_dir is not None:
        # Kept outside the work folder, which is pruned once the run is judged
        data = coverage_dir / f"{test.name}.dat"
        data.unlink(missing_ok=True)
        command += [f"+verilator+coverage+file+{data}"]
    elif coverage_build:
        command += [f"+verilator+coverage+file+{work_dir / 'coverage.dat'}"]
    if coverage_dir is not None or to_end:
        # A failed check would stop the model at its first error, before it
        # writes its coverage data or reaches the closing line by which a
        # known failure is told from a new one, so the run goes on to its
        # end, as in the team simulator; the error lines still fail it.
        # Mutant runs stop at their first error.
        command += [f"+verilator+error+limit+{COVERAGE_ERROR_LIMIT}"]
    usage = {}
    code = run_command(command, work_dir, run_log, timeout, usage)
    if code is None:
        outcome = Outcome("timeout", "run timed out", str(run_log))
    else:
        outcome = judge(code, run_log)
    outcome.seconds = time.monotonic() - start
    outcome.cpu = usage["cpu"]
    outcome.model = str(model)
    return outcome


def run_team_simulator(runner, test, work_dir, filelist, timeout):
    """The runner in tools/ exits 3 when the sources were refused."""
    start = time.monotonic()
    runner_log = work_dir / "runner.log"
    options = []
    if "random_init" in test.options:
        options += ["--random-init", test.options["random_init"]]
    usage = {}
    code = run_command([str(ROOT / runner)] + options + [test.top, str(filelist), str(work_dir)],
                       work_dir, runner_log, timeout, usage)
    seconds = time.monotonic() - start
    log = work_dir / "sim.log"
    if code is None:
        return Outcome("timeout", "run timed out", str(log), seconds=seconds)
    if code == 3:
        return Outcome("build_error", "sources refused", str(log), seconds=seconds)
    if code not in (0, 1) or not log.exists():
        return Outcome("failed", f"runner exit {code}", str(runner_log), seconds=seconds)
    outcome = judge(code, log)
    outcome.seconds = seconds
    outcome.cpu = usage["cpu"]
    return outcome


def run_pytest(out_dir, timeout):
    model = ROOT / "dv" / "model"
    tests = [p for p in model.rglob("*.py") if p.name.startswith("test_") or p.name.endswith("_test.py")]
    if not tests:
        return {"failed": 1}, "no test of the reference model found", 1
    log = out_dir / "pytest.log"
    code = run_command([sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", "dv/model"],
                       ROOT, log, timeout)
    text = log.read_text(errors="replace")
    counts = {}
    summary = [line for line in text.splitlines() if re.search(r"\d+ (passed|failed|error)", line)]
    if summary:
        for number, word in re.findall(r"(\d+) (passed|failed|errors?|xfailed|xpassed)", summary[-1]):
            counts[word.rstrip("s") if word.startswith("error") else word] = int(number)
    if code is None:
        counts["failed"] = counts.get("failed", 0) + 1
        counts["timeout"] = 1
    elif code != 0 and not counts.get("failed") and not counts.get("error"):
        # Crashed, collected nothing (exit 5) or ended without a summary
        counts["failed"] = counts.get("failed", 0) + 1
    return counts, str(log), code


# -----------------------------------------------------------------------------
# Scheduling
# -----------------------------------------------------------------------------
class Scheduler:
    """Worker threads that take, of the jobs whose inputs are done, the one
    of the lowest rank first."""

    def __init__(self, workers):
        self._changed = threading.Condition()
        self._jobs = []
        self._count = 0
        self._closed = False
        self._threads = [threading.Thread(target=self._work, daemon=True) for _ in range(workers)]
        for thread in self._threads:
            thread.start()

    def submit(self, rank, function, *arguments, needs=()):
        future = concurrent.futures.Future()
        with self._changed:
            self._jobs.append((rank, self._count, function, arguments, tuple(needs), future))
            self._count += 1
            self._changed.notify_all()
        for need in needs:
            need.add_done_callback(self._wake)
        return future

    def close(self):
        with self._changed:
            self._closed = True
            self._changed.notify_all()
        for thread in self._threads:
            thread.join()

    def _wake(self, _future=None):
        with self._changed:
            self._changed.notify_all()

    def _next(self):
        with self._changed:
            while True:
                ready = [job for job in self._jobs if all(need.done() for need in job[4])]
                if ready:
                    job = min(ready, key=lambda job: job[:2])
                    self._jobs.remove(job)
                    return job
                if self._closed and not self._jobs:
                    return None
                self._changed.wait()

    def _work(self):
        while True:
            job = self._next()
            if job is None:
                return
            _, _, function, arguments, _, future = job
            if future.set_running_or_notify_cancel():
                try:
                    future.set_result(function(*arguments))
                except BaseException as error:
                    future.set_exception(error)
            self._wake()


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Runs dv/tests.list in every simulator.")
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--only", action="append", default=[], help="test name (repeatable)")
    parser.add_argument("--simulator", action="append", default=[], metavar="NAME=RUNNER",
                        help="the team simulator and its runner script")
    parser.add_argument("--verilator-only", action="store_true")
    parser.add_argument("--team-set", action="store_true",
                        help=f"run in the team simulator only the tests marked {BOTH_KEYWORD};"
                             " every test still runs in Verilator")
    parser.add_argument("--timeout", type=int, default=DEFAULT_TIMEOUT, help="seconds a run")
    parser.add_argument("--build-timeout", type=int, default=BUILD_TIMEOUT,
                        help="seconds a Verilator build")
    parser.add_argument("--keep", action="store_true",
                        help="keep the inputs and models of runs that passed")
    parser.add_argument("--optimization", choices=("auto", "O0", "O1", "O2", "Os"),
                        default="auto",
                        help="C++ optimization of every Verilator model; auto optimizes the"
                             f" models that {SHARED_RUNS} or more runs share")
    parser.add_argument("--coverage", action="store_true",
                        help="build the Verilator models with line and branch coverage and keep"
                             " each run's data as OUT/coverage/NAME.dat")
    args = parser.parse_args()

    tests = read_test_list(ROOT / args.list)
    unmarked = [test.name for test in tests
                if test.name.startswith(BOTH_PREFIXES) and not test.both]
    if args.team_set and unmarked:
        raise SystemExit(f"{args.list}: mark {' '.join(unmarked)} with '{BOTH_KEYWORD}',"
                         " as every reset test runs in both simulators")
    if args.only:
        unknown = set(args.only) - {test.name for test in tests}
        if unknown:
            raise SystemExit(f"not in {args.list}: {' '.join(sorted(unknown))}")
        tests = [test for test in tests if test.name in args.only]

    if shutil.which("verilator") is None:
        raise SystemExit("verilator is not on PATH")
    simulators = [("verilator", None)]
    if not args.verilator_only:
        if not args.simulator:
            raise SystemExit("no team simulator given (--simulator NAME=RUNNER)")
        for item in args.simulator:
            name, _, runner = item.partition("=")
            if not runner or not (ROOT / runner).is_file():
                raise SystemExit(f"runner for {name} not found: {runner}")
            if subprocess.run([str(ROOT / runner), "--check"]).returncode != 0:
                raise SystemExit(f"{name} cannot run")
            simulators.append((name, runner))

    def simulators_of(test):
        if args.team_set and not test.both:
            return simulators[:1]
        return simulators

    out_dir = ROOT / args.out
    out_dir.mkdir(parents=True, exist_ok=True)
    # Results of an earlier run must not stand for this one, whose verdicts
    # the mutants may take as their baselines
    for stale in ("results.csv", "summary.txt"):
        (out_dir / stale).unlink(missing_ok=True)
    coverage_dir = None
    if args.coverage:
        # Data of an earlier run would mix into this run's report
        coverage_dir = out_dir / "coverage"
        shutil.rmtree(coverage_dir, ignore_errors=True)
        coverage_dir.mkdir()
    jobs = max(1, args.jobs)
    build_jobs = max(1, jobs // max(1, min(jobs, len(tests))))

    # The team simulator's runner keeps each compiled design there, so that
    # the runs of one top and file list compile it once
    os.environ.setdefault("JK_SIM_CACHE", str(out_dir / "_models" / "simulator"))

    def run_one(test, simulator, runner, vectors):
        work_dir = out_dir / test.name / simulator
        try:
            failure = prepare(test, work_dir, args.timeout, vectors)
            if failure:
                return failure
            filelist = write_filelist(test.filelist, work_dir / "files.f")
            if runner is None:
                outcome = run_verilator(test, work_dir, filelist, args.timeout, build_jobs,
                                        coverage_dir, args.build_timeout, levels[test.name],
                                        to_end=True, per_file=test.name in per_file)
            else:
                outcome = run_team_simulator(runner, test, work_dir, filelist, args.timeout)
        except OSError as error:
            return Outcome("failed", f"could not run: {error}")
        # Only an unexpected verdict keeps its inputs for a second look
        judge_against_list(test, simulator, outcome)
        if not args.keep and outcome.verdict in EXPECTED_VERDICTS:
            prune_work(work_dir)
        return outcome

    def build_model(test):
        """Builds a model ahead of its runs, while the vectors are generated."""
        lists = out_dir / "_models" / "lists"
        lists.mkdir(parents=True, exist_ok=True)
        filelist = write_filelist(test.filelist, lists / f"{test.name}.f")
        return shared_build(test, out_dir / "_models", filelist, args.build_timeout, build_jobs,
                            coverage_dir is not None, levels[test.name],
                            per_file=test.name in per_file)

    def run_after_vectors(test, simulator, runner, generation):
        failure = generation.result() if generation else None
        outcome = failure or run_one(test, simulator, runner, vectors.get(test.name))
        if not outcome.verdict:
            judge_against_list(test, simulator, outcome)
        return outcome

    # Work goes by the size of the model it serves, largest first, because
    # the top-level builds and runs take the longest: for each size the
    # builds, then the vectors (once a test, copied into each simulator's
    # folder), then the runs, each as soon as its vectors and model are
    # ready. Of models of one size, the one that the most tests share builds
    # first.
    models = group_models(tests)
    levels = model_levels(models, tests, args.optimization)
    per_file = set()
    for model in models.values():
        if mutant_tests(model["tests"], levels):
            per_file.update(test.name for test in model["tests"])

    scheduler = Scheduler(jobs)
    try:
        builds = {}
        for model in models.values():
            future = scheduler.submit((-model["sources"], 0, -len(model["tests"])),
                                      build_model, model["tests"][0])
            for test in model["tests"]:
                builds[test.name] = (model["sources"], future)

        vectors = {}
        generated = {}
        for test in tests:
            sources = builds.get(test.name, (0, None))[0]
            if test.generator:
                vectors[test.name] = out_dir / test.name / "vectors"
                generated[test.name] = scheduler.submit((-sources, 1), prepare, test,
                                                        vectors[test.name], args.timeout)
        largest = max([model["sources"] for model in models.values()] + [0])
        pytest_future = scheduler.submit((-largest, 1), run_pytest, out_dir, args.timeout)

        # Of the runs of one size, the team simulator's go first and the
        # later lines of the list before the earlier ones, because the
        # longest runs are those, and a long run started last would leave
        # the other processors idle at the end
        futures = {}
        for index, test in enumerate(tests):
            sources, build = builds.get(test.name, (0, None))
            generation = generated.get(test.name)
            for simulator, runner in simulators_of(test):
                needs = [future for future in (generation, build if runner is None else None)
                         if future]
                futures[(test.name, simulator)] = scheduler.submit(
                    (-sources, 2, runner is None, -index), run_after_vectors, test, simulator,
                    runner, generation, needs=needs)
    finally:
        scheduler.close()

    passed = failed = known = unexpected = 0
    rows = []
    for test in tests:
        for simulator, _ in simulators_of(test):
            key = (test.name, simulator)
            outcome = futures[key].result()
            label = f"{test.name}/{simulator}"
            took = f"{outcome.seconds:6.1f} s" if outcome.seconds else "       "
            if outcome.verdict == "XFAIL":
                known += 1
                print(f"XFAIL {took}  {label}  {outcome.detail}  [{test.xfail}]")
            elif outcome.verdict == "XPASS":
                unexpected += 1
                failed += 1
                print(f"XPASS {took}  {label}  passed, but is listed as failing (known issue: "
                      f"{test.xfail})")
            elif listed_failing(test, simulator):
                failed += 1
                print(f"FAIL  {took}  {label}  not the known failure, {outcome.reason}  "
                      f"({outcome.log})")
            elif outcome.verdict == "PASS":
                passed += 1
                print(f"PASS  {took}  {label}")
            else:
                failed += 1
                print(f"FAIL  {took}  {label}  {outcome.status}: {outcome.detail}  ({outcome.log})")
            rows.append((test.name, simulator, outcome.status, outcome.detail,
                         f"{outcome.seconds:.1f}", f"{outcome.cpu:.1f}"))

    # Vectors and models of tests that behaved as listed
    if not args.keep:
        kept_models = set()
        for test in tests:
            outcomes = [futures[(test.name, simulator)].result()
                        for simulator, _ in simulators_of(test)]
            if all(outcome.verdict in EXPECTED_VERDICTS for outcome in outcomes):
                prune_work(out_dir / test.name / "vectors")
            else:
                kept_models.update(o.model for o in outcomes if o.model)
        models_dir = out_dir / "_models"
        if models_dir.is_dir():
            for folder in models_dir.iterdir():
                if str(folder) not in kept_models:
                    shutil.rmtree(folder, ignore_errors=True)

    # Build times, for a look at what the run waited on
    for entry in sorted(_builds.values(), key=lambda entry: -entry.get("seconds", 0)):
        if "seconds" in entry:
            print(f"built {entry['seconds']:7.1f} s, {entry['cpu']:7.1f} s of processor time  "
                  f"{entry['label']}{'' if entry['code'] == 0 else '  (failed)'}")

    pytest_result = pytest_future.result()
    if pytest_result is not None:
        counts, log, code = pytest_result
        model_passed = counts.get("passed", 0)
        # An unexpected pass of the model's own tests fails, as in the suite
        model_failed = counts.get("failed", 0) + counts.get("error", 0) + counts.get("xpassed", 0)
        known += counts.get("xfailed", 0)
        unexpected += counts.get("xpassed", 0)
        passed += model_passed
        failed += model_failed
        verdict = "PASS " if model_failed == 0 else "FAIL "
        print(f"{verdict}          model/pytest  {model_passed} passed, {model_failed} failed"
              f"{'' if code == 0 else f' (exit {code}, log in {log})'}")

    with open(out_dir / "results.csv", "w") as table:
        table.write("test,simulator,status,detail,seconds,cpu_seconds\n")
        for row in rows:
            table.write(",".join('"' + str(field).replace('"', '""') + '"' for field in row) + "\n")

    closing = f"{passed} passed, {failed} failed"
    (out_dir / "summary.txt").write_text(closing + "\n")
    print(f"known failures: {known} expected, {unexpected} unexpectedly passed")
    print(closing)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
