#!/usr/bin/env python3
# =============================================================================
# gen.py
# Reset values, map ends, preemption enable cases and SUSPENDS counts
# =============================================================================

import csv
import random
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))

from dv.model.register_rules import SAVE_GRANULES, RegisterModel  # noqa: E402

TABLE = ROOT / "doc" / "registers.csv"
DEFINES = ROOT / "rtl" / "include" / "jk_defs.vh"

# Build of the testbench
NUM_ENGINES = 8
NUM_CHANNELS = 16
MAX_WIDTH = 8192
PAGE_BASE = 0x100
PAGE_BYTES = 0x80
REGISTER_SPACE = 0x1000
SUSPENDS_OFFSET = 0x6C

# Address space and window granules
ADDRESS_BITS = 40
GRANULE_BYTES = 4096
GRANULE_MAX = (1 << (ADDRESS_BITS - 12)) - 1

# Channel STATUS and CONTROL bits
ENABLED = 1 << 0
IDLE = 1 << 2
REFUSED = 1 << 9
CONTROL_ENABLE = 1 << 0
CONTROL_PREEMPT = 1 << 1

# Rings of every case: 16 descriptors at the window base, a 4 KB output ring
# one granule above it
DESC_SIZE = 4
OUT_SIZE = 12
OUT_SIZE_BAD = 11

RANDOM_CASES = 120
SEED = 1


def build_value(name):
    """Reset values that the table leaves to the build."""
    if name == "PARAMS":
        return NUM_ENGINES | (NUM_CHANNELS << 8) | (MAX_WIDTH << 16)
    raise SystemExit(f"no build value for {name}")


def read_define(name):
    match = re.search(rf"^`define\s+{name}\s+(\d+)\s*$", DEFINES.read_text(), re.MULTILINE)
    if not match:
        raise SystemExit(f"{DEFINES}: no decimal define {name}")
    return int(match.group(1))


def read_table():
    with open(TABLE, newline="") as handle:
        rows = list(csv.DictReader(handle))
    if not rows:
        raise SystemExit("no registers in the table")
    return rows


def write_resets(rows, out):
    lines = []
    for row in rows:
        offset = int(row["offset"], 16)
        value = build_value(row["name"]) if row["reset"] == "-" else int(row["reset"], 16)
        pages = [0] if row["page"] == "global" else [PAGE_BASE + PAGE_BYTES * c for c in range(NUM_CHANNELS)]
        for base in pages:
            lines.append(f"{base + offset:03x} {value:08x}")
    (out / "resets.txt").write_text("\n".join(lines) + "\n")
    return len(lines)


def write_map(rows, out):
    """Every word of the register space, with 1 where the table maps it."""
    mapped = set()
    for row in rows:
        offset = int(row["offset"], 16)
        if row["page"] == "global":
            mapped.add(offset)
        else:
            mapped.update(PAGE_BASE + PAGE_BYTES * c + offset for c in range(NUM_CHANNELS))
    lines = [f"{address:03x} {int(address in mapped)}" for address in range(0, REGISTER_SPACE, 4)]
    (out / "map.txt").write_text("\n".join(lines) + "\n")
    return len(mapped), len(lines) - len(mapped)


# -----------------------------------------------------------------------------
# Enable and PREEMPT rules
# -----------------------------------------------------------------------------
def outcome(case):
    """ENABLE, PREEMPT and REFUSED after the written CONTROL value, from the
    reference model's register rules."""
    model = RegisterModel(NUM_CHANNELS, NUM_ENGINES, MAX_WIDTH)
    registers = model.channels[case["channel"]]
    registers.values.update(
        WINDOW_BASE=case["window_base"],
        WINDOW_LIMIT=case["window_limit"],
        DESC_BASE_LO=case["desc_base"] & 0xFFFF_FFFF,
        DESC_BASE_HI=case["desc_base"] >> 32,
        DESC_SIZE=case["desc_size"],
        OUT_BASE_LO=case["out_base"] & 0xFFFF_FFFF,
        OUT_BASE_HI=case["out_base"] >> 32,
        OUT_SIZE=case["out_size"],
        SAVE_BASE=case["save_base"],
        CONTROL=((CONTROL_ENABLE if case["start_enabled"] else 0)
                 | (CONTROL_PREEMPT if case["start_preempt"] else 0)))
    model.control_write(case["channel"], case["control"])
    control = registers.values["CONTROL"]
    return bool(control & CONTROL_ENABLE), bool(control & CONTROL_PREEMPT), registers.refused


def make_case(channel, window_base, window_limit, save_base, start_enabled, start_preempt, control,
              rings_ok=True):
    return {
        "channel": channel,
        "window_base": window_base,
        "window_limit": window_limit,
        "desc_base": window_base * GRANULE_BYTES,
        "desc_size": DESC_SIZE,
        "out_base": (window_base + 1) * GRANULE_BYTES,
        "out_size": OUT_SIZE if rings_ok else OUT_SIZE_BAD,
        "save_base": save_base,
        "start_enabled": start_enabled,
        "start_preempt": start_preempt,
        "control": control,
    }


def directed_cases(granules):
    span = granules - 1
    base, limit = 0x100, 0x10F
    top_base = GRANULE_MAX - 0xF
    cases = []
    for start_preempt in (0, 1):
        # Written with ENABLE and PREEMPT to a disabled channel
        cases += [
            make_case(1, base, limit, base + 4, False, start_preempt, 3),
            make_case(2, base, limit, base, False, start_preempt, 3),
            make_case(3, base, limit, limit - span, False, start_preempt, 3),
            make_case(4, base, limit, base - 1, False, start_preempt, 3),
            make_case(5, base, limit, limit - span + 1, False, start_preempt, 3),
            make_case(6, base, limit, 0, False, start_preempt, 3),
            make_case(7, base, limit, 0x8000, False, start_preempt, 3),
            make_case(8, base, limit, limit, False, start_preempt, 3),
            make_case(9, base, base + span, base, False, start_preempt, 3),
            make_case(10, base, limit, base + 4, False, start_preempt, 3, rings_ok=False),
            make_case(11, top_base, GRANULE_MAX, GRANULE_MAX - span, False, start_preempt, 3),
            make_case(12, top_base, GRANULE_MAX, GRANULE_MAX - span + 1, False, start_preempt, 3),
            make_case(13, top_base, GRANULE_MAX, GRANULE_MAX, False, start_preempt, 3),
            # ENABLE alone, or a disable, ignore the save area
            make_case(14, base, limit, base - 1, False, start_preempt, 1),
            make_case(15, base, limit, limit, False, start_preempt, 2),
            make_case(0, base, limit, limit, False, start_preempt, 0),
        ]
    # An enabled channel without PREEMPT
    cases += [
        make_case(1, base, limit, base + 4, True, 0, 3),
        make_case(2, base, limit, limit - span, True, 0, 3),
        make_case(3, base, limit, limit - span + 1, True, 0, 3),
        make_case(4, base, limit, base - 1, True, 0, 3),
        make_case(5, base, limit, base - 1, True, 0, 1),
        make_case(6, base, limit, limit, True, 0, 2),
        make_case(7, base, limit, limit, True, 0, 0),
        make_case(8, top_base, GRANULE_MAX, GRANULE_MAX, True, 0, 3),
    ]
    # An enabled channel with PREEMPT
    cases += [
        make_case(9, base, limit, base + 4, True, 1, 1),
        make_case(10, base, limit, base + 4, True, 1, 3),
        make_case(11, base, limit, base + 4, True, 1, 2),
        make_case(12, base, limit, base + 4, True, 1, 0),
    ]
    return cases


def random_cases(generator):
    cases = []
    while len(cases) < RANDOM_CASES:
        if generator.random() < 0.2:
            window_base = generator.randint(GRANULE_MAX - 64, GRANULE_MAX - 1)
        else:
            window_base = generator.randint(1, 0x400)
        window_limit = min(window_base + generator.randint(1, 24), GRANULE_MAX)
        if generator.random() < 0.1:
            save_base = generator.randint(0, GRANULE_MAX)
        else:
            save_base = min(window_base + generator.randint(-3, window_limit - window_base + 1),
                            GRANULE_MAX)
        case = make_case(generator.randrange(NUM_CHANNELS), window_base, window_limit, save_base,
                         generator.random() < 0.5, generator.randint(0, 1),
                         generator.choice((0, 1, 2, 3, 3, 3)), generator.random() < 0.9)
        # An enabled start must pass its own enable
        if case["start_enabled"]:
            start = dict(case, start_enabled=False, start_preempt=0,
                         control=CONTROL_ENABLE | (CONTROL_PREEMPT if case["start_preempt"] else 0))
            if not outcome(start)[0]:
                continue
        cases.append(case)
    return cases


def write_cases(cases, out):
    lines = []
    for case in cases:
        enable, preempt, refused = outcome(case)
        control = (CONTROL_ENABLE if enable else 0) | (CONTROL_PREEMPT if preempt else 0)
        status = (ENABLED if enable else IDLE) | (REFUSED if refused else 0)
        start_control = ((CONTROL_ENABLE if case["start_enabled"] else 0)
                         | (CONTROL_PREEMPT if case["start_preempt"] else 0))
        lines.append(" ".join([
            f"{case['channel']:x}", f"{case['window_base']:07x}", f"{case['window_limit']:07x}",
            f"{case['desc_base']:010x}", f"{case['desc_size']:x}", f"{case['out_base']:010x}",
            f"{case['out_size']:02x}", f"{case['save_base']:07x}", f"{start_control:x}",
            f"{case['control']:x}", f"{control:x}", f"{status:08x}"]))
    (out / "preempt.txt").write_text("\n".join(lines) + "\n")
    return len(lines)


# -----------------------------------------------------------------------------
# SUSPENDS counts
# -----------------------------------------------------------------------------
# Each case loads a channel's count with a start value, as if that many
# suspensions had completed, then gives further completions, some in
# consecutive cycles. Start values near 2^32 cross the wrap.
SUSPEND_CASES = (
    (0, 0, 1, 0),
    (1, 0, 5, 1),
    (15, 7, 3, 0),
    (6, 0xFFFF_FFFE, 4, 1),
    (9, 0xFFFF_FFFF, 1, 0),
    (12, 0x7FFF_FFFF, 2, 1),
)


def write_suspends(out):
    """channel, start, completions, spacing and the SUSPENDS value the
    register model reads after them."""
    model = RegisterModel(num_channels=NUM_CHANNELS, num_engines=NUM_ENGINES, max_width=MAX_WIDTH)
    lines = []
    for channel, start, completions, spacing in SUSPEND_CASES:
        model.reset()
        model.suspensions_completed(channel, start)
        expected = model.suspensions_completed(channel, completions)
        lines.append(f"{channel:x} {start:08x} {completions:x} {spacing:x} {expected:08x}")
    (out / "suspends.txt").write_text("\n".join(lines) + "\n")

    # Every channel together, three times, from reset
    model.reset()
    for _ in range(3):
        for channel in range(NUM_CHANNELS):
            model.suspensions_completed(channel)
    together = [model.read(PAGE_BASE + PAGE_BYTES * channel + SUSPENDS_OFFSET)[0]
                for channel in range(NUM_CHANNELS)]
    (out / "suspends_all.txt").write_text("".join(f"{value:08x}\n" for value in together))
    return len(SUSPEND_CASES)


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rows = read_table()
    granules = read_define("JK_SAVE_GRANULES")
    if granules != SAVE_GRANULES:
        raise SystemExit(f"JK_SAVE_GRANULES is {granules}, the register model's "
                         f"{SAVE_GRANULES}")
    resets = write_resets(rows, out)
    mapped, unmapped = write_map(rows, out)
    cases = directed_cases(granules) + random_cases(random.Random(SEED))
    count = write_cases(cases, out)
    suspends = write_suspends(out)
    taken = sum(1 for case in cases if outcome(case)[1] and case["control"] & 2)
    print(f"{resets} reset values, {mapped} mapped and {unmapped} unmapped words, "
          f"{count} preemption cases ({taken} take PREEMPT), {suspends} SUSPENDS cases")


if __name__ == "__main__":
    main()
