#!/usr/bin/env python3
# =============================================================================
# gen.py
# Vectors of the record writer unit test
# =============================================================================
"""Writes rec_vectors.txt and save_vectors.txt for tb_jk_rec into the folder
given as the argument.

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

save_vectors.txt drives the lanes through the memory interface's write path.
Each case suspends a frame: every lane writes some records, then the save
words of its blocks as the reference model lays out the save area, then
ends. The frame then resumes on a gang that may lie elsewhere, and each lane
seeks to its committed byte count and writes the rest of its records. Windows
end exactly at the last save area of a channel, or one granule short of it on
the channels whose last save refuses its state and line-buffer blocks. One
case in four answers one save line with SLVERR. A word is written unless its
granule lies outside the window or its line is the failing one:

    cases
    16 windows: base limit
    per case:
      channel first resume_first slices bad_line
      per engine 0 .. slices-1:
        offset bytes before saves after fail_suspend fail_resume
        before x (data address)
        saves x (data address written)
        after x (data address)
"""

import random
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))

from dv.model.coder import PARTITIONS  # noqa: E402
from dv.model.frame import MAX_FRAME_WIDTH, region_bytes  # noqa: E402
from dv.model.preempt import BoundaryState, PartitionState, SliceState  # noqa: E402
from dv.model.ring import ENTRY_BYTES, GRANULE, Channel  # noqa: E402
from dv.model.save_area import (SAVE_GRANULES, area_address, default_layout,  # noqa: E402
                                property_bytes, save_blocks)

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


# =============================================================================
# Suspensions and resumes through the write path
# =============================================================================
SAVE_SEED = 0x4A4B5341
SAVE_CASES = 40
SHORT_CHANNELS = (14, 15)
LINE = 64


def random_state(rng, slices, committed, width):
    """A boundary state of random content with the given committed counts."""
    layout = default_layout()
    states = []
    for index in range(slices):
        ended = rng.random() < 0.15
        partitions = []
        if not ended:
            for p in range(PARTITIONS):
                length = rng.choice([0, rng.randrange(1, 1 << 20)])
                estimates = {i: (rng.randrange(1 << 15), rng.randrange(1 << 15))
                             for i in layout[p]}
                if length == 0:
                    partitions.append(PartitionState(length, estimates, 510, 0, 0))
                else:
                    value_range = rng.randrange(256, 511)
                    partitions.append(PartitionState(length, estimates, value_range,
                                                     rng.randrange(value_range),
                                                     rng.randrange(8 * length)))
        states.append(SliceState(index=index, ended=ended, committed_bytes=committed[index],
                                 committed_ctus=rng.randrange(1 << 16), partitions=partitions))
    properties = [rng.randrange(256) for _ in range(property_bytes(width))]
    return BoundaryState(group=rng.randrange(256), slices=states, properties=properties)


def engine_blocks(state, width, slices):
    """Save words of each slice's engine, as [(offset, 64-bit word)] in block order."""
    words = [[] for _ in range(slices)]
    for offset, data in save_blocks(state, width):
        if offset >= 8704:
            owner = 0
        elif offset >= 8192:
            owner = (offset - 8192) // 64
        else:
            owner = offset // 1024
        for k in range(0, len(data), 8):
            words[owner].append((offset + k, int.from_bytes(data[k:k + 8], "little")))
    return words


def save_cases(channels):
    rng = random.Random(SAVE_SEED)
    allocation = {c.index: 64 * rng.randrange(1 << 20) for c in channels}
    zone = {c.index: (c.out_base + (1 << c.out_log2)) // GRANULE + rng.randint(0, 3)
            for c in channels}
    used = {c.index: 0 for c in channels}
    cases = []
    for number in range(SAVE_CASES):
        # Every short channel has at least one case, near the end
        if number >= SAVE_CASES - len(SHORT_CHANNELS):
            channel = channels[SHORT_CHANNELS[number - SAVE_CASES + len(SHORT_CHANNELS)]]
        else:
            channel = rng.choice(channels)
        slices = rng.choice([1, 2, 4, 8])
        first = slices * rng.randrange(ENGINES // slices)
        resume_first = slices * rng.randrange(ENGINES // slices)
        # The reservation fits the ring, so no word of a case is written twice
        while True:
            rows = rng.randint(slices, 24)
            budget = rng.choice([64, 120, 256, 400, 1000])
            total = ENTRY_BYTES + sum(region_bytes(rows, slices, index, budget)
                                      for index in range(slices))
            if total <= 1 << channel.out_log2:
                break
        width = rng.choice([8, 64, 100, 512, 1000, rng.randint(8, MAX_FRAME_WIDTH)])
        save_base = zone[channel.index] + SAVE_GRANULES * used[channel.index]
        used[channel.index] += 1

        offset = (allocation[channel.index] + ENTRY_BYTES) & INDEX_MASK
        lanes = []
        for index in range(slices):
            size = region_bytes(rows, slices, index, budget)
            capacity = size // 8
            before = rng.randint(0, capacity)
            after = rng.randint(0, capacity - before)
            lanes.append({"offset": offset, "bytes": size, "before": before, "after": after})
            offset = (offset + size) & INDEX_MASK
        allocation[channel.index] = offset

        state = random_state(rng, slices, [8 * lane["before"] for lane in lanes], width)
        area = area_address(save_base)
        for index, words in enumerate(engine_blocks(state, width, slices)):
            lanes[index]["saves"] = [(area + offset, word) for offset, word in words]
        bad_line = None
        if rng.random() < 0.25:
            lane = rng.choice([lane for lane in lanes if lane["saves"]])
            bad_line = rng.choice(lane["saves"])[0] // LINE * LINE
        cases.append({"channel": channel, "first": first, "resume_first": resume_first,
                      "slices": slices, "save_base": save_base, "bad_line": bad_line,
                      "lanes": lanes})

    # Windows from below each ring to the last save area, one granule short
    # of it on the short channels
    windows = []
    for channel in channels:
        base = channel.out_base // GRANULE - rng.randint(0, 2)
        last = zone[channel.index] + SAVE_GRANULES * max(used[channel.index], 1) - 1
        if channel.index in SHORT_CHANNELS:
            limit = last - 1
        else:
            limit = last + rng.choice([0, 0, 1])
        windows.append((base, limit))

    lines = [f"{SAVE_CASES:x}"]
    lines += [f"{base:x} {limit:x}" for base, limit in windows]
    for case in cases:
        channel = case["channel"]
        base, limit = windows[channel.index]
        bad_line = case["bad_line"]
        lines.append(f"{channel.index:x} {case['first']:x} {case['resume_first']:x} "
                     f"{case['slices']:x} {(bad_line if bad_line is not None else 0):x}")
        for lane in case["lanes"]:
            saves = []
            fail_suspend = 0
            for address, word in lane["saves"]:
                inside = base <= address // GRANULE <= limit
                written = inside and address // LINE * LINE != bad_line
                fail_suspend |= not written
                saves.append(f"{word:x} {address:x} {int(written):x}")
            before = [(lane["offset"] + 8 * k) & INDEX_MASK for k in range(lane["before"])]
            after = [(lane["offset"] + 8 * (lane["before"] + k)) & INDEX_MASK
                     for k in range(lane["after"])]
            lines.append(f"{lane['offset']:x} {lane['bytes']:x} {lane['before']:x} "
                         f"{len(saves):x} {lane['after']:x} {fail_suspend:x} 0")
            for index in before:
                lines.append(f"{rng.getrandbits(64):x} {channel.ring_address(index):x}")
            lines += saves
            for index in after:
                lines.append(f"{rng.getrandbits(64):x} {channel.ring_address(index):x}")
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
    (out_dir / "save_vectors.txt").write_text("\n".join(save_cases(channels)) + "\n")


if __name__ == "__main__":
    main()
