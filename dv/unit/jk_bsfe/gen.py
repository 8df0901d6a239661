#!/usr/bin/env python3
# =============================================================================
# gen.py
# Memory image and cases of the bitstream front end test
# =============================================================================
"""Writes memory.hex, poison.txt and cases.txt for tb_jk_bsfe into the folder
given as the argument.

memory.hex is a $readmemh image of 32-byte beats, byte 0 of a beat in its
low bits; the test memory repeats every 2 MB. poison.txt lists poisoned beats as "beat kind" in hexadecimal, kind
1 for a window refusal and 2 for SLVERR or DECERR. cases.txt holds
hexadecimal words separated by white space:

    cases
    per case:
      frame_address frame_length slice_index slices_log2 rows first
      header_error width height image_address mode abort_after
      five pairs (offset, length) of the slice's table entries
      resume restore_delay and five bit counts C

first is 1 for the gang's first slice, which reads the whole length table
and fails on any slice's entry, so its header_error is the model's result for
the whole frame. A slice with first 0 expects only its own checks.

mode 0 runs random latency and backpressure, mode 1 a fixed 200-cycle
latency with every read taken at once and every valid bit consumed, which is
the throughput measurement. A nonzero abort_after aborts the slice that many
cycles after header_done. A resumed slice restores its streams
restore_delay cycles after header_done, each at its bit count C, and is then
checked from bit C on exactly as a slice started at bit 0.
"""

import random
import struct
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))

from dv.model.frame import (HEADER_BYTES, TABLE_OFFSET, Descriptor,  # noqa: E402
                            encode_frame, header_errors, parse_header, table_end)
from dv.model.generate import generate_picture  # noqa: E402

SEED = 0x42534645
MAX_WIDTH = 1920
MEMORY_BYTES = 2 << 20
LOW_LIMIT = 0x40000
HIGH_FRAME = 0xAB_C03F_FFC0
BEAT = 32
PARTITIONS = 5
CONTEXT_ADDRESS = 0x12_3456_7880

POISON_WINDOW = 1
POISON_READ = 2

MODE_RANDOM = 0
MODE_THROUGHPUT = 1

# Bits the testbench consumes past 8 x L
TAIL_BITS = 64

# Words of a case: first, header_error and resume
FIRST_WORD = 5
ERROR_WORD = 6
RESUME_WORD = 22


class Image:
    """Memory of the test with frames placed one after another."""

    def __init__(self):
        self.data = bytearray(MEMORY_BYTES)
        self.next = LOW_LIMIT
        self.poison = {}

    def place(self, frame):
        address = self.next
        self.data[address:address + len(frame)] = frame
        self.next = (address + len(frame) + 0x40 + 0xFFF) & ~0xFFF
        if self.next > MEMORY_BYTES:
            raise ValueError("memory image too small")
        return address

    def place_wrapped(self, address, frame):
        """A frame at a high address; the test memory repeats every MEMORY_BYTES."""
        for i, value in enumerate(frame):
            self.data[(address + i) % MEMORY_BYTES] = value

    def poison_beat(self, address, kind):
        self.poison[(address % MEMORY_BYTES) // BEAT] = kind

    def poisoned(self, beat):
        return (beat % (MEMORY_BYTES // BEAT)) in self.poison


def slice_problems(frame, length, slice_index, slices_log2, rows):
    """The model's header checks with only this slice's table entries."""
    fields = parse_header(frame[:64], frame[64:table_end(8)])
    slices = 1 << slices_log2
    fields["table"] = [entries if s == slice_index else [(0, 0)] * PARTITIONS
                       for s, entries in enumerate(fields["table"])]
    descriptor = Descriptor(0, length, slices, rows)
    return header_errors(fields, descriptor, MAX_WIDTH)


def frame_problems(image, frame_address, frame, length, slices_log2, rows):
    """The model's checks of the whole frame's header and table, and the
    poison of the reads that fetch them."""
    fields = parse_header(frame[:HEADER_BYTES])
    end = table_end(fields["slices"])
    problems = []
    if length < end:
        problems.append("frame length below the table end")
    read = range(frame_address // BEAT, (frame_address + end + BEAT - 1) // BEAT)
    if any(image.poisoned(b) for b in read):
        problems.append("header or table read poisoned")
    fields = parse_header(frame[:HEADER_BYTES], frame[TABLE_OFFSET:end])
    descriptor = Descriptor(frame_address, length, 1 << slices_log2, rows)
    return problems + header_errors(fields, descriptor, MAX_WIDTH)


def make_case(image, frame_address, frame, slice_index, slices_log2, rows, length=None,
              mode=MODE_RANDOM, abort_after=0, restore=None, first=0):
    length = len(frame) if length is None else length
    if first:
        problems = frame_problems(image, frame_address, frame, length, slices_log2, rows)
        poisoned = False
    else:
        problems = slice_problems(frame, length, slice_index, slices_log2, rows)
        beats = [frame_address // BEAT, frame_address // BEAT + 1]
        table_beat = (64 + 40 * slice_index) // BEAT
        beats += [frame_address // BEAT + table_beat, frame_address // BEAT + table_beat + 1]
        poisoned = any(image.poisoned(b) for b in beats)
    fields = parse_header(frame[:64])
    entries = [struct.unpack_from("<II", frame, 64 + 8 * (5 * slice_index + p))
               for p in range(PARTITIONS)]
    words = [frame_address, length, slice_index, slices_log2, rows, first,
             int(bool(problems) or poisoned), fields["width"], fields["height"],
             fields["context_address"], mode, abort_after]
    for offset, size in entries:
        words += [offset, size]
    if restore is None:
        words += [0, 0] + [0] * PARTITIONS
    else:
        delay, counts = restore
        words += [1, delay] + [count if size else 0
                               for count, (_, size) in zip(counts, entries)]
    return words


def restore_counts(rng, lengths, kinds):
    """Bit counts C of a resume, one of the given kinds per partition."""
    counts = []
    for length, kind in zip(lengths, kinds):
        limit = 8 * length
        if length == 0:
            counts.append(0)
        elif kind == "zero":
            counts.append(0)
        elif kind == "seven":
            counts.append(8 * rng.randrange(length) + 7)
        elif kind == "line":
            counts.append(512 * rng.randrange((limit + 511) // 512))
        elif kind == "half" and limit >= 256:
            counts.append(256 + 512 * rng.randrange((limit + 256) // 512))
        elif kind == "length":
            counts.append(limit)
        elif kind == "past":
            counts.append(limit + rng.randint(1, TAIL_BITS - 1))
        elif kind == "last_word":
            counts.append(max(0, limit - rng.randint(1, 40)))
        else:
            counts.append(rng.randrange(limit + 1))
    return counts


def picture_frame(width, height, slices, seed, params="typical", **layout):
    picture = generate_picture(width, height, slices, seed=seed, params=params)
    encoded = encode_frame(picture, CONTEXT_ADDRESS, **layout)
    return encoded


def edit(frame, offset, fmt, value):
    data = bytearray(frame)
    struct.pack_into(fmt, data, offset, value)
    return bytes(data)


def set_entry(frame, slice_index, partition, offset, length):
    data = bytearray(frame)
    struct.pack_into("<II", data, TABLE_OFFSET + 8 * (5 * slice_index + partition), offset,
                     length)
    return bytes(data)


def table_beats(slices):
    """Beats 0 to the one holding the table's last byte, read by a first slice."""
    return (table_end(slices) + BEAT - 1) // BEAT


def own_beats(slice_index):
    """The header line and the two beats holding the slice's own entries."""
    table_beat = (TABLE_OFFSET + 40 * slice_index) // BEAT
    return {0, 1, table_beat, table_beat + 1}


def later_slice_faults(image, cases, slices):
    """Table faults in every later slice of an S-slice frame, seen by slice 0
    as the first slice (a HEADER error of the frame) and with first 0 (no error
    of its own), and by the faulty slice itself."""
    log_slices = slices.bit_length() - 1
    full = picture_frame(64, 64 * slices, slices, 60 + slices, "typical")
    short = picture_frame(64, 64, slices, 70 + slices, "typical")
    length = len(full.data)
    placed = min(offset for entries in full.table for offset, size in entries if size)
    short_placed = min(offset for entries in short.table for offset, size in entries if size)
    below = (table_end(slices) - 1) // 64 * 64

    def add_views(frame, rows, faulty=None, expect_first=True):
        address = image.place(frame)
        first_case = make_case(image, address, frame, 0, log_slices, rows, first=1)
        own_case = make_case(image, address, frame, 0, log_slices, rows)
        if first_case[ERROR_WORD] != int(expect_first) or own_case[ERROR_WORD] != 0:
            raise ValueError(f"{slices}-slice frame: the model does not see the intended fault")
        cases.extend([first_case, own_case])
        if faulty is not None:
            cases.append(make_case(image, address, frame, faulty, log_slices, rows))
        return address

    # A one-slice frame's own faults fail with first set or not
    if slices == 1:
        for offset, size in ((placed + 8, 16), (below, 16), (placed, length - placed + 1)):
            frame = set_entry(full.data, 0, 2, offset, size)
            address = image.place(frame)
            for first in (1, 0):
                cases.append(make_case(image, address, frame, 0, 0, full.rows, first=first))
                if not cases[-1][ERROR_WORD]:
                    raise ValueError("one-slice frame: the model does not see the fault")

    # The clean frame, and the longest substream that still ends in the frame
    add_views(full.data, full.rows, expect_first=False)
    add_views(set_entry(full.data, slices - 1, 4, placed, length - placed), full.rows,
              slices - 1, expect_first=False)
    for k in range(1, slices):
        kinds = [
            (placed + (32 if k % 2 else 8), 16),                        # offset % 64
            (below, 16),                                                # offset in the table
            (placed, length - placed + 1),                              # one byte past the end
        ]
        for kind, (offset, size) in enumerate(kinds):
            add_views(set_entry(full.data, k, (k + kind) % PARTITIONS, offset, size), full.rows,
                      k)
        # L > 0 in a slice that owns no row
        add_views(set_entry(short.data, k, (k + 3) % PARTITIONS, short_placed, 16), short.rows,
                  k)

    # Poisoned beats that hold only later slices' entries, both kinds, and a
    # poisoned beat past the table that no header read reaches
    for beat in range(max(own_beats(0)) + 1, table_beats(slices)):
        kinds = (POISON_READ, POISON_WINDOW) if beat == table_beats(slices) - 1 else (
            (POISON_WINDOW if beat % 2 else POISON_READ),)
        for kind in kinds:
            address = image.place(full.data)
            image.poison_beat(address + BEAT * beat, kind)
            cases.append(make_case(image, address, full.data, 0, log_slices, full.rows,
                                   first=1))
            cases.append(make_case(image, address, full.data, 0, log_slices, full.rows))
            if not cases[-2][ERROR_WORD] or cases[-1][ERROR_WORD]:
                raise ValueError(f"{slices}-slice frame: beat {beat} poison not seen")
    beyond = table_beats(slices)
    if BEAT * beyond < placed:
        address = image.place(full.data)
        image.poison_beat(address + BEAT * beyond, POISON_READ)
        case = make_case(image, address, full.data, 0, log_slices, full.rows, first=1)
        if case[ERROR_WORD]:
            raise ValueError(f"{slices}-slice frame: beat {beyond} is read")
        cases.append(case)


def main():
    rng = random.Random(SEED)
    out_dir = Path(sys.argv[1])
    image = Image()
    cases = []

    def add(frame, slice_index, slices_log2, rows, **options):
        address = image.place(frame)
        cases.append(make_case(image, address, frame, slice_index, slices_log2, rows,
                               **options))
        return address

    # Frames of every slice count, every slice of each
    layouts = [
        (256, 192, 2, 21, "typical", {}),
        (320, 128, 4, 22, "fine", {"gap_lines": 1}),
        (128, 64, 8, 23, "typical", {}),
        (200, 136, 1, 24, "stress", {"order": [(0, p) for p in (4, 2, 0, 3, 1)]}),
        (128, 128, 2, 25, "skip", {}),
    ]
    for width, height, slices, seed, params, layout in layouts:
        encoded = picture_frame(width, height, slices, seed, params, **layout)
        log_slices = slices.bit_length() - 1
        address = add(encoded.data, 0, log_slices, encoded.rows, first=1)
        for s in range(slices):
            cases.append(make_case(image, address, encoded.data, s, log_slices, encoded.rows))

    # Poisoned substream beats, both kinds
    encoded = picture_frame(256, 128, 1, 26, "fine")
    address = image.place(encoded.data)
    for partition, kind, beat in ((2, POISON_WINDOW, 1), (3, POISON_READ, 0), (4, POISON_READ, 2)):
        offset, size = encoded.table[0][partition]
        if size > BEAT * beat:
            image.poison_beat(address + offset + BEAT * beat, kind)
    cases.append(make_case(image, address, encoded.data, 0, 0, encoded.rows))

    # Aborts while streaming; the next case must see none of their data
    encoded = picture_frame(256, 192, 1, 27, "fine")
    for abort_after in (1, 2, 3, 4, 6, 9, 14, 22, 35, 57, 150, 400):
        add(encoded.data, 0, 0, encoded.rows, abort_after=abort_after)
    add(encoded.data, 0, 0, encoded.rows)

    # Throughput at a fixed latency
    encoded = picture_frame(256, 128, 1, 28, "dense")
    add(encoded.data, 0, 0, encoded.rows, mode=MODE_THROUGHPUT)

    # A frame at a high address whose substreams cross a 4 MB boundary; its
    # copy in the test memory wraps into the unused bytes below LOW_LIMIT
    encoded = picture_frame(256, 192, 1, 31, "fine")
    if (HIGH_FRAME % MEMORY_BYTES) + len(encoded.data) > MEMORY_BYTES + LOW_LIMIT:
        raise ValueError("high frame overlaps the placed frames")
    image.place_wrapped(HIGH_FRAME, encoded.data)
    cases.append(make_case(image, HIGH_FRAME, encoded.data, 0, 0, encoded.rows))
    cases.append(make_case(image, HIGH_FRAME, encoded.data, 0, 0, encoded.rows, first=1))

    # Resumed slices: every stream restarts at its own bit count, of every
    # kind, and is checked from there as a continuous stream
    kinds = ["zero", "seven", "line", "half", "length", "past", "last_word", "any"]
    for index, (width, height, slices, seed) in enumerate((
            (256, 192, 1, 41), (320, 128, 2, 42), (128, 64, 4, 43), (256, 128, 1, 44),
            (200, 136, 1, 45), (256, 192, 2, 46), (128, 128, 1, 47), (256, 128, 4, 48))):
        encoded = picture_frame(width, height, slices, seed, "fine")
        address = image.place(encoded.data)
        log_slices = slices.bit_length() - 1
        for s in range(slices):
            lengths = [size for _, size in encoded.table[s]]
            for round_index in range(3):
                chosen = [kinds[(index + round_index * 3 + p) % len(kinds)]
                          for p in range(PARTITIONS)]
                counts = restore_counts(rng, lengths, chosen)
                delay = rng.choice([1, 2, 5, 40])
                cases.append(make_case(image, address, encoded.data, s, log_slices,
                                       encoded.rows, restore=(delay, counts),
                                       first=int(s == 0 and round_index == 1)))
    # Poisoned beats seen from a restart, and a resume aborted before its restore
    encoded = picture_frame(256, 128, 1, 49, "fine")
    address = image.place(encoded.data)
    for partition in range(PARTITIONS):
        offset, size = encoded.table[0][partition]
        if size > 3 * BEAT:
            image.poison_beat(address + offset + BEAT * 2, POISON_WINDOW if partition % 2
                              else POISON_READ)
    lengths = [size for _, size in encoded.table[0]]
    for round_index in range(4):
        counts = [rng.randrange(8 * 3 * BEAT) if size > 3 * BEAT else 0 for size in lengths]
        cases.append(make_case(image, address, encoded.data, 0, 0, encoded.rows,
                               restore=(rng.choice([1, 3]), counts)))
    counts = restore_counts(rng, lengths, ["any"] * PARTITIONS)
    cases.append(make_case(image, address, encoded.data, 0, 0, encoded.rows, abort_after=3,
                           restore=(20, counts)))
    cases.append(make_case(image, address, encoded.data, 0, 0, encoded.rows))

    # Header checks, each violated once on a clean two-slice frame
    base = picture_frame(128, 128, 2, 29, "typical")
    clean = base.data
    format_word = struct.unpack_from("<I", clean, 4)[0]
    size_word = struct.unpack_from("<I", clean, 8)[0]
    rows = base.rows
    entry = lambda s, p: 64 + 8 * (5 * s + p)  # noqa: E731
    offset, size = base.table[1][2]
    edits = [
        edit(clean, 0, "<I", 0x4243_4B4B),                              # magic
        edit(clean, 4, "<I", (format_word & ~0xFF) | 2),                # version
        edit(clean, 4, "<I", format_word | 1 << 10),                    # reserved 15:10
        edit(clean, 4, "<I", format_word | 1 << 15),
        edit(clean, 4, "<I", format_word | 1 << 23),                    # reserved 31:23
        edit(clean, 4, "<I", format_word | 1 << 31),
        edit(clean, 8, "<I", (size_word & 0xFFFF0000) | 132),           # width % 8
        edit(clean, 8, "<I", (size_word & 0xFFFF0000) | 0),             # width 0
        edit(clean, 8, "<I", (size_word & 0xFFFF0000) | 8200),          # width over 8192
        edit(clean, 8, "<I", (size_word & 0xFFFF0000) | 1928),          # width over MAX_WIDTH
        edit(clean, 8, "<I", (size_word & 0xFFFF) | 124 << 16),         # height % 8
        edit(clean, 8, "<I", (size_word & 0xFFFF) | 0 << 16),           # height 0
        edit(clean, 12, "<I", CONTEXT_ADDRESS & 0xFFFF_FFFF | 0x20),    # image alignment
        edit(clean, 16, "<I", (CONTEXT_ADDRESS >> 32) | 0x100),         # image reserved
        edit(clean, 21, "<B", 0x40),                                    # reserved byte 21
        edit(clean, 63, "<B", 0x01),                                    # reserved byte 63
        edit(clean, entry(1, 2), "<I", offset + 8),                     # offset % 64
        edit(clean, entry(1, 2), "<I", 128),                            # offset in the table
        edit(clean, entry(1, 2) + 4, "<I", len(clean) - offset + 1),    # past the frame
        edit(edit(clean, entry(1, 2), "<I", 0xFFFF_FFC0), entry(1, 2) + 4, "<I", 0x100),
        edit(edit(clean, entry(1, 2), "<I", 0xFFC0), entry(1, 2) + 4, "<I", 0x50),
    ]
    for frame in edits:
        address = add(frame, 1, 1, rows)
        cases.append(make_case(image, address, frame, 0, 1, rows, first=1))
    # The same edits seen from slice 0 are no error of its own when they are in slice 1
    for frame in edits[-5:]:
        add(frame, 0, 1, rows)
    # A zero-length entry may hold any offset
    add(edit(clean, entry(1, 2) + 4, "<I", 0) if size == 0 else
        edit(edit(clean, entry(0, 4), "<I", 3), entry(0, 4) + 4, "<I", 0), 0, 1, rows)
    # Descriptor disagreements
    add(clean, 0, 0, rows)                                              # slice count
    add(clean, 0, 1, rows + 1)                                          # row count
    # Height beyond its limit with matching rows
    tall = edit(edit(clean, 8, "<I", (size_word & 0xFFFF) | 4328 << 16), 4, "<I",
                (format_word & ~(0x7F << 16)) | 68 << 16)
    add(tall, 0, 1, 68)
    # Rows that disagree with the height, in header and descriptor alike
    wrong = edit(clean, 4, "<I", (format_word & ~(0x7F << 16)) | (rows + 1) << 16)
    add(wrong, 0, 1, rows + 1)
    # Idle slice with a length, on an eight-slice frame of one row
    few = picture_frame(128, 64, 8, 30, "typical")
    # (placed over slice 0's first substream, so only the idle rule is broken)
    placed = few.table[0][0][0]
    for s, p in ((5, 1), (1, 0)):
        add(edit(edit(few.data, entry(s, p), "<I", placed), entry(s, p) + 4, "<I", 64), s, 3,
            few.rows)
    frame = edit(edit(few.data, entry(5, 1), "<I", placed), entry(5, 1) + 4, "<I", 64)
    address = add(frame, 6, 3, few.rows)
    cases.append(make_case(image, address, frame, 0, 3, few.rows, first=1))
    # Poisoned header and table reads
    for beat_offset, kind in ((0, POISON_READ), (32, POISON_WINDOW), (96, POISON_READ),
                              (128, POISON_WINDOW)):
        address = image.place(clean)
        image.poison_beat(address + beat_offset, kind)
        cases.append(make_case(image, address, clean, 1, 1, rows))
        cases.append(make_case(image, address, clean, 0, 1, rows))
        cases.append(make_case(image, address, clean, 0, 1, rows, first=1))

    # Later slices' table faults seen by the first slice
    for slices in (1, 2, 4, 8):
        later_slice_faults(image, cases, slices)

    # Output
    lines = []
    for address in range(0, MEMORY_BYTES, BEAT):
        beat = image.data[address:address + BEAT]
        if any(beat):
            lines.append(f"@{address // BEAT:x}")
            lines.append(f"{int.from_bytes(beat, 'little'):064x}")
    (out_dir / "memory.hex").write_text("\n".join(lines) + "\n")
    (out_dir / "poison.txt").write_text(
        f"{len(image.poison):x}\n" + "".join(f"{b:x} {k:x}\n" for b, k in image.poison.items()))
    (out_dir / "cases.txt").write_text(
        f"{len(cases):x}\n" + "\n".join(" ".join(f"{w:x}" for w in c) for c in cases) + "\n")
    errors = sum(c[ERROR_WORD] for c in cases)
    resumes = sum(c[RESUME_WORD] for c in cases)
    firsts = sum(c[FIRST_WORD] for c in cases)
    print(f"gen.py: {len(cases)} cases, {firsts} first slices, {errors} with a header error, "
          f"{resumes} resumed")


if __name__ == "__main__":
    main()
