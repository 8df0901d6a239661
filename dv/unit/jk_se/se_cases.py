# =============================================================================
# se_cases.py
# Slice-engine test cases from the reference model
# =============================================================================
"""Cases of the slice-engine testbench and the files it reads.

Every case is one slice of one frame run on one jk_se. The reference model
encodes the frame, applies a corruption where the case asks for one, and
decodes it; its result gives the expected status, location, counts and
records. write_cases() writes the following files, read by tb_jk_se.

==================  ===========================================================
File                Content
==================  ===========================================================
cases.txt           one line per case: its name, then the fields of FIELDS in
                    hexadecimal
memory_N.hex        260-bit {poison[3:0], data[255:0]} beats of memory from the
                    case's memory base; poison is 0, 3 (WINDOW) or 4 (READ)
records_N.hex       64-bit committed records of the slice, in order
neighbor_in_N.hex   72-bit {row_end, column[6:0], data[63:0]}: the previous
                    engine's properties, sent in this order
neighbor_out_N.hex  72-bit, the same for the properties this engine must send
save_N.hex          101-bit {word address[36:0], data[63:0]}: the save words of a
                    suspension case, in lane order, for every row group that
                    can be a boundary in turn (save_words of them each)
==================  ===========================================================

A suspension case requests a suspension once the slice has committed
suspend_at CTUs. The engine answers with its target group, so the expected
save words are given for every boundary, from the model's state there. An
engine other than the first takes the group from the testbench instead,
which sends suspend_group - 1 as the scheduler would (suspend_group 0 asks
the engine).
"""

import os
import random
import struct
import sys
from dataclasses import dataclass, field, replace

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
if ROOT not in sys.path:
    sys.path.insert(0, ROOT)

from dv.model import corrupt  # noqa: E402
from dv.model.coder import (CTX_CHROMA_MODE, CTX_GREATER0, CTX_GREATER1,  # noqa: E402
                            CTX_MERGE_IDX, CtuEncoder, PartitionEncoder)
from dv.model.errors import (BINCAP, BUDGET, HEADER, LOCATION_SLICE, OK, READ,  # noqa: E402
                             SYNTAX, WINDOW, STATUS_NAMES)
from dv.model.frame import build_frame, encode_frame, encode_picture, region_bytes  # noqa: E402
from dv.model.frame import open_frame  # noqa: E402
from dv.model.generate import generate_picture, with_parameters  # noqa: E402
from dv.model.preempt import boundaries, capture_state, row_groups  # noqa: E402
from dv.model.save_area import (CONTEXT_BYTES, LINE_OFFSET, STATE_BYTES,  # noqa: E402
                                save_words)
from dv.model.syntax import INTER, INTRA, SKIP, PropertyMap, ctu_columns  # noqa: E402

BEAT_BYTES = 32
WINDOW_BASE = 0x20_0000_0000
WINDOW_LIMIT = 0x20_0100_0000
CONTEXT_ADDRESS = WINDOW_BASE + 0x1000
FRAME_ADDRESS = WINDOW_BASE + 0x2000
MEMORY_BASE = CONTEXT_ADDRESS
NO_BIN_CAP = 0xF_FFFF
NO_REGION = 0x7FFF_FFC0
MAX_BEATS = 1 << 16
SAVE_ADDRESS = WINDOW_BASE + 0x10_0000

# Expected-error modes
EXPECT_NONE = 0
EXPECT_HEADER = 1
EXPECT_OWN = 2
EXPECT_OTHER = 3
EXPECT_WATCHDOG = 4
EXPECT_ABORT = 5
EXPECT_RESTORE = 6
EXPECT_GANG_HEADER = 7

# Faults of a suspension case
FAULT_NONE = 0
FAULT_ABORT_IN_SAVE = 1
FAULT_SAVE_POISONED = 2

# Lane modes
LANE_READY = 0
LANE_RANDOM = 1
LANE_STALLS = 2

# Neighbor modes
NEIGHBOR_LOOP = 0
NEIGHBOR_FIFO = 1
NEIGHBOR_LINE = 2

# Check flags
CHECK_RUN_AHEAD = 1
REPORT_RATE = 2
REPORT_BUDGET = 4
REPORT_TREE = 8
GANG_WAIT = 16
GANG_STALL = 32

# Delay of the frame stop after this engine's header check when another
# engine's check fails
GANG_HEADER_DELAY = 300

FIELDS = ("memory_beats", "window_base", "window_limit", "frame_address", "frame_length",
          "slices_log2", "slice_index", "rows", "bin_cap", "region_bytes", "image_address",
          "watchdog_limit", "latency_fixed", "dead_after", "lane_mode", "neighbor_mode",
          "stop_valid", "stop_row", "stop_column", "stop_rank", "expect", "status", "row",
          "column", "rank", "bytes", "ctus", "neighbor_in", "neighbor_out", "flags",
          "memory_base", "stop_delay", "neighbor_all", "abort_at", "save_address",
          "suspend_at", "groups", "save_words", "suspend_group", "suspend_fault")


@dataclass
class SliceCase:
    """One slice of a model frame case, with the testbench's settings."""

    name: str
    frame: object                  # corrupt.FrameCase
    slice_index: int = 0
    latency_fixed: int = 0
    lane_mode: int = LANE_RANDOM
    neighbor_mode: int = NEIGHBOR_LOOP
    watchdog_limit: int = 0x1_0000
    dead_after: int = 0
    flags: int = 0
    expect_watchdog: bool = False
    other_header: bool = False
    stop_delay: int = 0
    abort_at: int = 0
    suspend_at: int = 0
    suspend_group: int = 0
    suspend_fault: int = FAULT_NONE
    fields: dict = field(default_factory=dict)
    saves: list = field(default_factory=list)
    records: list = field(default_factory=list)
    neighbor_in: list = field(default_factory=list)
    neighbor_out: list = field(default_factory=list)


# =============================================================================
# Frames
# =============================================================================
def frame_case(width, height, slices, seed, params, name, empty_partitions="zero",
               **options):
    picture = generate_picture(width, height, slices, seed=seed, params=params)
    encoded = encode_frame(picture, CONTEXT_ADDRESS, empty_partitions=empty_partitions)
    return corrupt.make_case(encoded, name, frame_address=FRAME_ADDRESS,
                             window=(WINDOW_BASE, WINDOW_LIMIT), **options)


def mvd_prefix_16_shared(picture, nth, name):
    """A one-CTU frame whose partition 1 codes an Exp-Golomb prefix of 16 ones
    in the motion vector difference of its nth inter CU, and whose partitions
    2 to 4 all point at one 2-byte terminate-only substream."""
    if len(picture.ctus) != 1:
        raise SystemExit(f"{name}: the picture has {len(picture.ctus)} CTUs")
    encoded = encode_frame(picture, CONTEXT_ADDRESS)
    words = picture.context_words

    # Partition 1 up to the broken difference
    prediction = PartitionEncoder(1, words)
    coder = CtuEncoder(picture.width, picture.height, None)
    seen = 0
    for cu in picture.ctus[(0, 0)].coding_units():
        if cu.mode == INTER:
            seen += 1
            if seen == nth:
                corrupt.long_mvd_prefix(prediction, 16)
                break
        coder._prediction(prediction, cu)
    if seen != nth:
        raise SystemExit(f"{name}: no inter CU number {nth}")
    prediction.terminate()

    # One terminate-only substream placed once for partitions 2 to 4
    empty = PartitionEncoder(2, words)
    empty.terminate()
    shared = empty.arith.finish()
    substreams = [[encoded.substreams[0][0], prediction.arith.finish(), shared, shared,
                   shared]]
    data, table = build_frame(picture.width, picture.height, 1, substreams, CONTEXT_ADDRESS,
                              overlap=True)
    if len({table[0][p] for p in (2, 3, 4)}) != 1 or table[0][4][1] != 2:
        raise SystemExit(f"{name}: partitions 2 to 4 do not share one substream")
    encoded = replace(encoded, data=data, substreams=substreams, table=table)
    return corrupt.make_case(encoded, name, frame_address=FRAME_ADDRESS,
                             window=(WINDOW_BASE, WINDOW_LIMIT))


def bottom_words(encoded):
    """Bottom-row properties of every CTU, eight 8-bit columns a word."""
    picture = encoded.picture
    properties = PropertyMap(picture.width, picture.height)
    for (row, column), ctu in picture.ctus.items():
        for cu in ctu.coding_units():
            properties.set_cu(64 * column + cu.x, 64 * row + cu.y, cu.size, cu.depth,
                              int(cu.mode == SKIP), int(cu.mode == INTRA))
    words = {}
    for row in range(encoded.rows):
        for column in range(ctu_columns(encoded.width)):
            word = 0
            for j in range(8):
                word |= properties.get(64 * column + 8 * j, 64 * row + 56) << (8 * j)
            words[(row, column)] = word
    return words


def syntax_variant(case, slice_index, partition):
    """An initial offset of 511 on one partition: SYNTAX at the slice's first CTU."""
    offset, length = case.table_entry(slice_index, partition)
    variant = case.copy(f"syntax_init_s{slice_index}_p{partition}")
    frame = bytearray(variant.frame)
    frame[offset] = 0xFF
    frame[offset + 1] |= 0x80
    variant.set_frame(frame, case.descriptor.length)
    return variant


def last_slice_variants(case):
    """HEADER errors in the last slice's table entries alone, with slice 0's
    entries and the frame header valid."""
    slices = case.descriptor.slices
    last = slices - 1
    variants = []
    if slices > case.encoded.rows:
        variant = case.copy("last_idle_length")
        offset, _ = variant.table_entry(last, 4)
        variant.set_table_entry(last, 4, offset, 2)
        variants.append(variant)
    coded = [p for p in range(corrupt.PARTITIONS) if case.table_entry(last, p)[1] > 0]
    if coded:
        variant = case.copy("last_offset_alignment")
        offset, length = variant.table_entry(last, coded[0])
        variant.set_table_entry(last, coded[0], offset + 8, length)
        variants.append(variant)
        variant = case.copy("last_length_past_end")
        offset, _ = variant.table_entry(last, coded[-1])
        variant.set_table_entry(last, coded[-1], offset, case.descriptor.length - offset + 1)
        variants.append(variant)
    first_beat = (corrupt.TABLE_OFFSET + 8 * corrupt.PARTITIONS) // BEAT_BYTES
    last_beat = (corrupt.TABLE_OFFSET + 8 * corrupt.PARTITIONS * last) // BEAT_BYTES
    if last_beat > first_beat:
        variant = case.copy("last_entries_poisoned")
        variant.memory.poison_beat(case.descriptor.address + BEAT_BYTES * last_beat, READ)
        variants.append(variant)
    for variant in variants:
        if variant.run().status != HEADER:
            raise SystemExit(f"{variant.name}: the model gives {variant.result.status}, not HEADER")
    return variants


def search_status(case, status, rng, partitions=(3, 4), tries=60):
    """A single bit flip whose decode ends in the given status, if one is found."""
    for _ in range(tries):
        partition = rng.choice(partitions)
        offset, length = case.table_entry(0, partition)
        if length < 2:
            continue
        bit = rng.randrange(16, 8 * length)
        variant = corrupt.bit_flipped(case, 0, partition, bit)
        if variant.run().status == status:
            return variant
    return None


def bin_caps_on(encoded, partition, count):
    """Bin caps whose first excess, in raster order of the CTUs and then in
    partition order, is in the given partition: count of them, spread over
    the range of such caps."""
    busiest = max(bins for stats in encoded.ctu_stats.values() for bins, _ in stats)
    caps = []
    for cap in range(busiest):
        first = next(p for r in range(encoded.rows) for c in range(ctu_columns(encoded.width))
                     for p, (bins, _) in enumerate(encoded.ctu_stats[(r, c)]) if bins > cap)
        if first == partition:
            caps.append(cap)
    if len(caps) < count:
        raise SystemExit(f"{len(caps)} bin caps fall on partition {partition}, {count} wanted")
    return [caps[(len(caps) - 1) * k // max(1, count - 1)] for k in range(count)]


def partition1_caps(encoded, after, count):
    """Bin caps at which bin cap + 1 of partition 1 in a CTU is the bin after
    a context bin of the given context, with every partition within the cap
    in the CTUs before and partition 0 within it in that CTU: count of them,
    spread over the slice in decode order."""
    trace = encode_picture(encoded.picture, trace=True)[4][0][1]
    ctus = []
    for item in trace:
        if item[0] == "ctu":
            ctus.append(((item[1], item[2]), []))
        else:
            ctus[-1][1].append(item)
    caps = []
    before = 0
    for (row, column), bins in ctus:
        stats = encoded.ctu_stats[(row, column)]
        for cap in range(1, len(bins)):
            if bins[cap - 1][:2] == ("context", after) and cap >= before and cap >= stats[0][0]:
                caps.append(cap)
        before = max(before, max(total for total, _ in stats))
    if len(caps) < count:
        raise SystemExit(f"{len(caps)} bin caps fall after context {after}, {count} wanted")
    return [caps[(len(caps) - 1) * k // max(1, count - 1)] for k in range(count)]


def check_bin_cap(case, partition):
    """The model must end a bin-cap case with BINCAP in the intended partition."""
    fields = case.fields
    if (fields["status"], fields["rank"]) != (BINCAP, partition):
        raise SystemExit(f"{case.name}: the model ends in status {fields['status']} of"
                         f" partition {fields['rank']}, not BINCAP of {partition}")


# =============================================================================
# Expected results
# =============================================================================
def finish(case):
    """Run the model and fill the case's fields, records and neighbor lists."""
    frame = case.frame
    result = frame.run()
    encoded = frame.encoded
    descriptor = frame.descriptor
    slices = descriptor.slices
    s = case.slice_index
    rows = encoded.rows
    columns = ctu_columns(encoded.width)

    stop = None
    if result.status == HEADER:
        expect = EXPECT_GANG_HEADER if case.other_header else EXPECT_HEADER
    elif result.status == OK:
        expect = EXPECT_NONE
    else:
        rank = LOCATION_SLICE if result.status == BUDGET else result.partition
        stop = (result.row, result.column, rank)
        expect = EXPECT_OWN if result.row % slices == s else EXPECT_OTHER
    if case.expect_watchdog:
        expect = EXPECT_WATCHDOG
    if case.abort_at or case.suspend_fault == FAULT_ABORT_IN_SAVE:
        expect = EXPECT_ABORT
    if case.suspend_fault == FAULT_SAVE_POISONED:
        expect = EXPECT_RESTORE

    records = result.records[s] if s < len(result.records) else []
    ctus = result.ctus[s] if s < len(result.ctus) else 0
    case.records = list(records)

    words = bottom_words(encoded)
    own = [(r, c) for r in range(s, rows, slices) for c in range(columns)]
    # Properties this engine may send: every CTU outside the frame's last row,
    # in order; those of the committed CTUs must all be sent
    case.neighbor_out = [(int(c == columns - 1), c, words[(r, c)])
                         for r, c in own if r != rows - 1]
    committed_out = len([1 for r, c in own[:ctus] if r != rows - 1])

    # Properties the previous engine sends: its CTUs before the frame's error
    source = (s - 1) % slices
    feeds = [r - 1 for r in range(s, rows, slices) if r > 0]
    neighbor_in = []
    if case.neighbor_mode != NEIGHBOR_LOOP and result.status != HEADER:
        for r in feeds:
            assert r % slices == source
            for c in range(columns):
                if stop is not None and (r, c) >= stop[:2]:
                    break
                neighbor_in.append((int(c == columns - 1), c, words[(r, c)]))
    case.neighbor_in = neighbor_in

    budget = descriptor.budget
    region = NO_REGION if budget is None else region_bytes(rows, slices, s, budget)
    status = result.status
    external = stop if expect == EXPECT_OTHER else None
    if expect == EXPECT_GANG_HEADER:
        external = (0, 0, 0)
    case.fields = {
        "window_base": frame.memory.window[0],
        "window_limit": frame.memory.window[1],
        "frame_address": descriptor.address,
        "frame_length": descriptor.length,
        "slices_log2": slices.bit_length() - 1,
        "slice_index": s,
        "rows": descriptor.rows,
        "bin_cap": NO_BIN_CAP if frame.bin_cap is None else frame.bin_cap,
        "region_bytes": region,
        "image_address": encoded.context_address,
        "watchdog_limit": case.watchdog_limit,
        "latency_fixed": case.latency_fixed,
        "dead_after": case.dead_after,
        "lane_mode": case.lane_mode,
        "neighbor_mode": case.neighbor_mode,
        "stop_valid": int(external is not None),
        "stop_row": external[0] if external else 0,
        "stop_column": external[1] if external else 0,
        "stop_rank": external[2] if external else 0,
        "expect": expect,
        "status": status,
        "row": stop[0] if stop else 0,
        "column": stop[1] if stop else 0,
        "rank": stop[2] if stop else 0,
        "bytes": 8 * len(records),
        "ctus": ctus,
        "neighbor_in": len(case.neighbor_in),
        "neighbor_out": committed_out,
        "neighbor_all": len(case.neighbor_out),
        "abort_at": case.abort_at,
        "flags": case.flags,
        "memory_base": MEMORY_BASE,
        "stop_delay": case.stop_delay,
    }
    groups = row_groups(rows, slices)
    case.saves = suspension_saves(case) if case.suspend_at else []
    case.fields.update({
        "save_address": SAVE_ADDRESS,
        "suspend_at": case.suspend_at,
        "groups": groups,
        "save_words": len(case.saves) // max(1, groups - 2) if case.saves else 0,
        "suspend_group": case.suspend_group,
        "suspend_fault": case.suspend_fault,
    })
    case.summary = (f"{case.name}: {encoded.width}x{encoded.height} S={slices} slice {s},"
                    f" model {STATUS_NAMES[status]}"
                    + (f" at ({stop[0]}, {stop[1]}) rank {stop[2]}" if stop else "")
                    + f", {len(records)} records, {ctus} CTUs, {encoded.bins} bins")
    return case


# =============================================================================
# Suspension
# =============================================================================
def slice_save_words(state, width, s):
    """The 64-bit save words of slice s at a boundary, in the engine's order.

    The context block comes first, then the state block, then (first engine
    only) the line-buffer block. Each is (word address from the area, data).
    """
    words = save_words(state, width)
    blocks = [(CONTEXT_BYTES * s, CONTEXT_BYTES), (8192 + STATE_BYTES * s, STATE_BYTES)]
    if s == 0:
        blocks.append((LINE_OFFSET, 8 * ((width + 63) // 64)))
    out = []
    for start, size in blocks:
        for offset in range(start, start + size, 8):
            out.append((offset // 8, words[offset] | words[offset + 4] << 32))
    return out


def suspension_saves(case):
    """Save words of the case's slice at every group that the engine can take."""
    frame = case.frame
    s = case.slice_index
    width = frame.encoded.width
    saves = []
    slices = frame.descriptor.slices
    for group in boundaries(frame.encoded.rows, slices):
        if group > row_groups(frame.encoded.rows, slices) - 3:
            break
        decode = open_frame(frame.memory, frame.descriptor, frame.bin_cap, frame.max_width)
        if not decode.decode_rows((group + 1) * slices):
            raise SystemExit(f"{case.name}: frame fails before group {group}")
        state = capture_state(decode, group)
        saves.extend(slice_save_words(state, width, s))
    return saves


# =============================================================================
# Files
# =============================================================================
def memory_beats(frame):
    """Beats of the case's memory from MEMORY_BASE, with beat poison codes."""
    memory = frame.memory
    end = max(page + memory.PAGE for page in memory.pages)
    count = (end - MEMORY_BASE + BEAT_BYTES - 1) // BEAT_BYTES
    if count > MAX_BEATS:
        raise SystemExit(f"memory image of {count} beats is too large")
    data = memory.read_bytes(MEMORY_BASE, count * BEAT_BYTES)
    poison = {}
    for address, status in memory.poison.items():
        beat = (address - MEMORY_BASE) // BEAT_BYTES
        if 0 <= beat < count:
            poison[beat] = status
    lines = []
    for beat in range(count):
        chunk = data[beat * BEAT_BYTES:(beat + 1) * BEAT_BYTES]
        value = int.from_bytes(chunk, "little") | poison.get(beat, 0) << 256
        lines.append(f"{value:065x}")
    return lines


def write_cases(cases, folder):
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "cases.txt"), "w") as listing:
        for number, case in enumerate(cases):
            beats = memory_beats(case.frame)
            case.fields["memory_beats"] = len(beats)
            with open(os.path.join(folder, f"memory_{number}.hex"), "w") as out:
                out.write("\n".join(beats) + "\n")
            with open(os.path.join(folder, f"records_{number}.hex"), "w") as out:
                out.write("".join(f"{r:016x}\n" for r in case.records) or "0\n")
            for kind, items in (("in", case.neighbor_in), ("out", case.neighbor_out)):
                with open(os.path.join(folder, f"neighbor_{kind}_{number}.hex"), "w") as out:
                    out.write("".join(f"{end << 71 | column << 64 | word:018x}\n"
                                      for end, column, word in items) or "0\n")
            area = SAVE_ADDRESS // 8
            with open(os.path.join(folder, f"save_{number}.hex"), "w") as out:
                out.write("".join(f"{area + word:010x}{data:016x}\n"
                                  for word, data in case.saves) or "0\n")
            values = " ".join(f"{case.fields[name]:x}" for name in FIELDS)
            listing.write(f"{case.name} {values}\n")
            print(case.summary)


# =============================================================================
# Case lists
# =============================================================================
def main_cases():
    rng = random.Random(20261220)
    cases = []

    def add(case, **settings):
        for key, value in settings.items():
            setattr(case, key, value)
        cases.append(finish(case))

    # Dense CTUs of 64 8x8 CUs with every TU coded, lane stalled for long stretches
    dense = frame_case(128, 64, 1, 11, "dense", "dense")
    add(SliceCase("dense_lane_stalls", dense), lane_mode=LANE_STALLS)

    # Partition 0 runs four CTUs ahead while the lane holds back the commits
    ahead = frame_case(512, 64, 1, 12, "coarse", "ahead")
    add(SliceCase("run_ahead", ahead), lane_mode=LANE_STALLS, flags=CHECK_RUN_AHEAD)

    # Sizes off the CTU grid, several rows, loopback through the line buffer
    add(SliceCase("odd_200x136", frame_case(200, 136, 1, 13, "typical", "odd")))
    add(SliceCase("odd_72x200", frame_case(72, 200, 1, 14, "fine", "odd")),
        latency_fixed=1)
    add(SliceCase("tiny_8x8", frame_case(8, 8, 1, 15, "typical", "tiny")))

    # All-skip frames: partitions 2 to 4 have zero length
    add(SliceCase("all_skip", frame_case(320, 192, 1, 16, "skip", "skip")))

    # Error statuses
    base = frame_case(256, 128, 1, 17, "typical", "base")
    add(SliceCase("syntax_init", syntax_variant(base, 0, 2)))
    flip = search_status(base, SYNTAX, rng)
    if flip is None:
        raise SystemExit("no bit flip of the base frame gives SYNTAX")
    add(SliceCase("syntax_flip", flip))
    length = base.table_entry(0, 3)[1]
    add(SliceCase("overrun", corrupt.truncated(base, 0, 3, length // 3)))
    add(SliceCase("overrun_zero", corrupt.truncated(base, 0, 4, base.table_entry(0, 4)[1])))
    add(SliceCase("terminate", corrupt.extended(base, 0, 2, 1)))
    add(SliceCase("bincap", corrupt.bin_capped(base)))

    # Bin cap in each partition, in the first CTU and in later ones
    capped = frame_case(256, 128, 1, 22, "fine", "capped")
    later = frame_case(256, 128, 1, 44, "typical", "later")
    for frame, partition, count in ((capped, 0, 2), (capped, 1, 4), (capped, 2, 2),
                                    (capped, 3, 2), (capped, 4, 2), (later, 1, 8)):
        for cap in bin_caps_on(frame.encoded, partition, count):
            add(SliceCase(f"bincap_{frame.name}_p{partition}_{cap}",
                          corrupt.bin_capped(frame, cap)))
            check_bin_cap(cases[-1], partition)

    # Bin cap on partition 1 at the bin after a merge index's first bin, a
    # greater-0 flag, a greater-1 flag and a chroma flag
    for frame in (capped, later):
        for after in (CTX_MERGE_IDX, CTX_GREATER0, CTX_GREATER1, CTX_CHROMA_MODE):
            for cap in partition1_caps(frame.encoded, after, 2):
                add(SliceCase(f"bincap_{frame.name}_after{after}_{cap}",
                              corrupt.bin_capped(frame, cap)))
                check_bin_cap(cases[-1], 1)

    add(SliceCase("budget", corrupt.budget_limited(base, 0, 5)), lane_mode=LANE_STALLS)
    add(SliceCase("read_stream",
                  corrupt.poisoned(base, 0, 4, base.table_entry(0, 4)[1] // 2, READ)))
    add(SliceCase("window_stream",
                  corrupt.poisoned(base, 0, 1, base.table_entry(0, 1)[1] // 2, WINDOW)))
    add(SliceCase("window_image", corrupt.context_image_outside(base)))
    add(SliceCase("read_image", corrupt.context_image_poisoned(base, 100)))
    headers = {variant.name: variant for variant in corrupt.header_variants(base)}
    for name in ("header_magic", "header_rows", "header_length_past_end", "header_poisoned",
                 "header_descriptor_slices"):
        add(SliceCase(name, headers[name]))

    # Partition 1 fails the slice's only CTU around the cycle in which
    # partition 4 requests its terminate bin, which must then finish nothing.
    # Partitions 2 to 4 read one shared terminate-only substream as the
    # residual syntax of dense inter CUs, some of them turned into skip CUs.
    for seed, skips in ((1568, (7,)), (338, (5,)), (441, (2, 7))):
        shared = generate_picture(32, 16, 1, seed=seed, params="dense")
        units = shared.ctus[(0, 0)].coding_units()
        for index in skips:
            units[index].mode, units[index].merge_flag, units[index].merge_idx = SKIP, 1, 0
        name = f"syntax_p1_shared_{seed}"
        add(SliceCase(name, mvd_prefix_16_shared(shared, 1, name)), latency_fixed=1,
            lane_mode=LANE_READY)
    skip_one = frame_case(8, 8, 1, 29, "skip", "skip_one", empty_partitions="terminate")
    add(SliceCase("terminate_p1_skip_one", corrupt.extended(skip_one, 0, 1, 1)))

    # Several slices: this engine fed by a previous engine, or first of the gang
    two = frame_case(192, 256, 2, 18, "typical", "two")
    add(SliceCase("slice1_of_2", two, slice_index=1, neighbor_mode=NEIGHBOR_FIFO))
    four = frame_case(320, 320, 4, 19, "typical", "four")
    add(SliceCase("slice0_of_4", four, slice_index=0, neighbor_mode=NEIGHBOR_LINE))
    add(SliceCase("slice2_of_4_error_above",
                  corrupt.truncated(four, 1, 2, four.table_entry(1, 2)[1] // 2),
                  slice_index=2, neighbor_mode=NEIGHBOR_FIFO, stop_delay=3000))
    add(SliceCase("slice0_of_4_error_below",
                  corrupt.truncated(four, 3, 4, four.table_entry(3, 4)[1] // 2),
                  slice_index=0, neighbor_mode=NEIGHBOR_LINE, stop_delay=3000))
    add(SliceCase("slice0_of_4_error_next_row",
                  corrupt.truncated(four, 1, 0, four.table_entry(1, 0)[1]),
                  slice_index=0, neighbor_mode=NEIGHBOR_LINE))
    idle = frame_case(128, 128, 4, 20, "typical", "idle")
    add(SliceCase("idle_slice", idle, slice_index=3, neighbor_mode=NEIGHBOR_FIFO))

    # The previous engine decodes far longer than the watchdog limit before
    # its first neighbor word, and in the second case then stalls for good
    add(SliceCase("gang_wait", two, slice_index=1, neighbor_mode=NEIGHBOR_FIFO),
        watchdog_limit=3000, flags=GANG_WAIT)
    add(SliceCase("gang_stall", two, slice_index=1, neighbor_mode=NEIGHBOR_FIFO),
        watchdog_limit=3000, flags=GANG_STALL, expect_watchdog=True)

    # Watchdog: the memory stops answering, in the slice and in the image load
    dog = frame_case(256, 128, 1, 21, "typical", "dog")
    add(SliceCase("watchdog", dog), dead_after=23, watchdog_limit=3000, expect_watchdog=True)
    add(SliceCase("watchdog_load", dog), dead_after=10, watchdog_limit=3000,
        expect_watchdog=True)

    # Abort in the middle of a slice: nothing commits after it
    add(SliceCase("abort", frame_case(256, 128, 1, 23, "typical", "abort")), abort_at=1200)

    # Throughput on dense streams at the 200-cycle latency
    rate = frame_case(384, 128, 1, 22, with_parameters("fine", qp=14), "rate")
    add(SliceCase("rate_fine", rate), latency_fixed=1, lane_mode=LANE_READY, flags=REPORT_RATE)
    add(SliceCase("rate_dense", dense), latency_fixed=1, lane_mode=LANE_READY,
        flags=REPORT_RATE | REPORT_BUDGET | REPORT_TREE)

    # A 2160p60 feed at 250 Mb/s carries about 255 bytes per CTU
    broadcast = frame_case(512, 128, 1, 25, "broadcast", "broadcast")
    add(SliceCase("rate_2160p", broadcast), latency_fixed=1, lane_mode=LANE_READY,
        flags=REPORT_RATE | REPORT_BUDGET)

    # Partition 0's share and stalls on streams of realistic statistics
    for seed, preset in ((24, "broadcast"), (25, "typical"), (26, "coarse")):
        stream = frame_case(256, 128, 1, seed, preset, "rate_" + preset)
        add(SliceCase("rate_" + preset, stream), latency_fixed=1, lane_mode=LANE_READY,
            flags=REPORT_RATE)
    return cases


def gang_header_cases():
    """A later slice's table entries fail while the frame header and slice
    0's entries pass: the gang's first engine must end HEADER without reading
    its image or asking for a load turn."""
    cases = []
    four = frame_case(320, 320, 4, 19, "typical", "four")
    idle = frame_case(128, 128, 4, 20, "typical", "idle")
    for label, frame in (("idle", idle), ("four", four)):
        for variant in last_slice_variants(frame):
            cases.append(finish(SliceCase(f"gang_header_{label}_{variant.name}", variant,
                                          other_header=True, stop_delay=GANG_HEADER_DELAY)))
    return cases


def preempt_cases():
    cases = []

    def add(case, **settings):
        for key, value in settings.items():
            setattr(case, key, value)
        cases.append(finish(case))

    # One slice of eight rows, suspended in several groups and resumed
    tall = frame_case(192, 512, 1, 41, "typical", "tall")
    for at in (1, 7, 10, 16):
        add(SliceCase(f"suspend_at_{at}", tall), suspend_at=at)
    add(SliceCase("suspend_stalls", tall), suspend_at=13, lane_mode=LANE_STALLS)

    # A request in the last two groups lapses and the slice runs on
    add(SliceCase("suspend_lapse", tall), suspend_at=20)

    # An abort in the middle of the save ends the slice at the boundary, and a
    # poisoned save area ends the resume with RESTORE
    add(SliceCase("suspend_abort_in_save", tall), suspend_at=7,
        suspend_fault=FAULT_ABORT_IN_SAVE, abort_at=1)
    add(SliceCase("suspend_save_poisoned", tall), suspend_at=7,
        suspend_fault=FAULT_SAVE_POISONED)

    # The second engine of a gang of two, told the group by the scheduler
    pair = frame_case(192, 512, 2, 42, "typical", "pair")
    add(SliceCase("suspend_slice1_of_2", pair, slice_index=1, neighbor_mode=NEIGHBOR_FIFO),
        suspend_at=2, suspend_group=2)
    return cases


def wide_cases():
    cases = []
    wide = frame_case(2000, 200, 1, 31, "coarse", "wide")
    cases.append(finish(SliceCase("wide_2000", wide)))
    wide_two = frame_case(2000, 136, 2, 32, "coarse", "wide2")
    cases.append(finish(SliceCase("wide_2000_slice1_of_2", wide_two, slice_index=1,
                                  neighbor_mode=NEIGHBOR_FIFO)))
    over = frame_case(2048, 64, 1, 33, "coarse", "over", max_width=2000)
    cases.append(finish(SliceCase("header_width_over_max", over)))
    return cases
