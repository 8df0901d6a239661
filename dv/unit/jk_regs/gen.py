#!/usr/bin/env python3
# =============================================================================
# gen.py
# Expected reset values of every register, from the register table
# =============================================================================

import csv
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
TABLE = ROOT / "doc" / "registers.csv"

# Build of the testbench
NUM_ENGINES = 8
NUM_CHANNELS = 16
MAX_WIDTH = 8192
PAGE_BASE = 0x100
PAGE_BYTES = 0x80


def build_value(name):
    """Reset values that the table leaves to the build."""
    if name == "PARAMS":
        return NUM_ENGINES | (NUM_CHANNELS << 8) | (MAX_WIDTH << 16)
    raise SystemExit(f"no build value for {name}")


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    lines = []
    with open(TABLE, newline="") as handle:
        for row in csv.DictReader(handle):
            offset = int(row["offset"], 16)
            value = build_value(row["name"]) if row["reset"] == "-" else int(row["reset"], 16)
            pages = [0] if row["page"] == "global" else [PAGE_BASE + PAGE_BYTES * c for c in range(NUM_CHANNELS)]
            for base in pages:
                lines.append(f"{base + offset:03x} {value:08x}")
    if not lines:
        raise SystemExit("no registers in the table")
    (out / "resets.txt").write_text("\n".join(lines) + "\n")
    print(f"{len(lines)} reset values")


if __name__ == "__main__":
    main()
