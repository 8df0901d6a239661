#!/usr/bin/env python3
# =============================================================================
# gen.py
# Vectors of the record writer unit test
# =============================================================================
"""Writes rec_vectors.txt for tb_jk_rec into the folder given as the argument.

Each frame runs on an aligned gang of S engines and reserves its completion
entry and slice regions at its channel's allocation point, as the interface
specification lays them out. The expected address of every record and of
every completion word comes from the reference model's output ring. The file
holds hexadecimal numbers separated by white space:

    engines frames
    16 ring entries: base size_log2
    per frame:
      channel first_engine slices
      per engine 0 .. engines-1:
        active offset bytes records fail end_late
        records x (data address)
      completion: offset fail, then 8 x (data address)
"""

import random
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))

from dv.model.frame import region_bytes  # noqa: E402
from dv.model.ring import ENTRY_BYTES, Channel  # noqa: E402

SEED = 0x4A4B5245
ENGINES = 8
FRAMES = 60
CHANNELS = 16
INDEX_MASK = (1 << 32) - 1


def make_channels(rng):
    channels = []
    for index in range(CHANNELS):
        out_log2 = rng.choice([12, 12, 13, 14, 16])
        out_base = rng.randrange(0x10_0000, 0xFF_FFFF) << 16
        channels.append(Channel(index=index, window_base=0, window_limit=(1 << 28) - 1,
                                desc_base=0, desc_log2=0, out_base=out_base, out_log2=out_log2))
    return channels


def frame_lines(rng, channels, allocation):
    """Lines of one frame and the channel's next allocation point."""
    channel = rng.choice(channels)
    slices = rng.choice([s for s in (1, 2, 4, 8) if s <= ENGINES])
    first = slices * rng.randrange(ENGINES // slices)
    rows = rng.randint(1, 12)
    budget = rng.choice([8, 64, 120, 256, 400, 1000])
    start = allocation[channel.index]
    lines = [f"{channel.index:x} {first:x} {slices:x}"]

    offset = (start + ENTRY_BYTES) & INDEX_MASK
    for engine in range(ENGINES):
        slice_index = engine - first
        if not 0 <= slice_index < slices:
            lines.append("0 0 0 0 0 0")
            continue
        size = region_bytes(rows, slices, slice_index, budget)
        capacity = size // 8
        shape = rng.random()
        if capacity == 0 or shape < 0.1:
            count = 0
        elif shape < 0.35:
            count = capacity
        else:
            count = rng.randint(0, capacity)
        fail = int(rng.random() < 0.15)
        end_late = rng.randint(0, 1)
        lines.append(f"1 {offset:x} {size:x} {count:x} {fail:x} {end_late:x}")
        for k in range(count):
            data = rng.getrandbits(64)
            address = channel.ring_address((offset + 8 * k) & INDEX_MASK)
            lines.append(f"{data:x} {address:x}")
        offset = (offset + size) & INDEX_MASK

    fail = int(rng.random() < 0.3)
    lines.append(f"{start:x} {fail:x}")
    for word in range(8):
        data = rng.getrandbits(64)
        address = channel.ring_address((start + 8 * word) & INDEX_MASK)
        lines.append(f"{data:x} {address:x}")
    allocation[channel.index] = offset
    return lines


def main():
    if len(sys.argv) != 2:
        raise SystemExit("usage: gen.py OUTDIR")
    out_dir = Path(sys.argv[1])
    out_dir.mkdir(parents=True, exist_ok=True)
    rng = random.Random(SEED)
    channels = make_channels(rng)

    # Allocation points start anywhere, some just below the 32-bit wrap
    allocation = {}
    for channel in channels:
        if rng.random() < 0.3:
            allocation[channel.index] = (1 << 32) - 64 * rng.randint(1, 40)
        else:
            allocation[channel.index] = 64 * rng.randrange(1 << 20)

    lines = [f"{ENGINES:x} {FRAMES:x}"]
    lines += [f"{c.out_base:x} {c.out_log2:x}" for c in channels]
    for _ in range(FRAMES):
        lines += frame_lines(rng, channels, allocation)
    (out_dir / "rec_vectors.txt").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
