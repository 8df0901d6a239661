# =============================================================================
# corrupt.py
# Frame cases and corrupted variants with expected results
# =============================================================================

import struct
from dataclasses import dataclass, replace

from .coder import CTX_GREATER0, CTX_GREATER1, CTX_MERGE_FLAG, PARTITIONS
from .errors import (BINCAP, BUDGET, HEADER, LOCATION_FRAME, LOCATION_NONE, LOCATION_SLICE,
                     OK, OVERRUN, READ, TERMINATE, WINDOW)
from .frame import (MAX_FRAME_WIDTH, RECORD_BYTES, TABLE_OFFSET, Descriptor,
                    FrameResult, context_image_bytes, decode_frame, region_bytes)
from .memory import BEAT_BYTES, Memory
from .syntax import ctu_columns, ctu_rows

DEFAULT_WINDOW = (0x20_0000_0000, 0x20_0100_0000)
DEFAULT_FRAME_ADDRESS = 0x20_0001_0000
DEFAULT_CONTEXT_ADDRESS = 0x20_0000_1000


@dataclass
class FrameCase:
    """One frame as the decoder sees it, with the model's and, where one
    exists, an independently derived expected result."""

    name: str
    encoded: object
    frame: bytes
    descriptor: Descriptor
    memory: Memory
    bin_cap: int = None
    max_width: int = MAX_FRAME_WIDTH
    independent: FrameResult = None
    note: str = ""
    result: FrameResult = None
    flip_ctu: tuple = None      # CTU that first reads a flipped bit

    def run(self, trace=False):
        self.result = decode_frame(self.memory, self.descriptor, self.bin_cap, self.max_width,
                                   trace)
        return self.result

    def copy(self, name, **changes):
        memory = Memory(self.memory.window)
        memory.pages = {a: bytearray(p) for a, p in self.memory.pages.items()}
        memory.poison = dict(self.memory.poison)
        case = replace(self, name=name, memory=memory, descriptor=replace(self.descriptor),
                       independent=None, result=None, note="")
        for key, value in changes.items():
            setattr(case, key, value)
        return case

    def set_frame(self, frame, length=None):
        self.frame = bytes(frame)
        self.memory.write(self.descriptor.address, self.frame)
        self.descriptor.length = len(self.frame) if length is None else length

    def table_entry(self, slice_index, partition):
        offset = TABLE_OFFSET + 8 * (PARTITIONS * slice_index + partition)
        return struct.unpack_from("<II", self.frame, offset)

    def set_table_entry(self, slice_index, partition, offset, length):
        frame = bytearray(self.frame)
        struct.pack_into("<II", frame, TABLE_OFFSET + 8 * (PARTITIONS * slice_index + partition),
                         offset, length)
        self.set_frame(frame, self.descriptor.length)


def make_case(encoded, name="clean", frame_address=DEFAULT_FRAME_ADDRESS, window=DEFAULT_WINDOW,
              budget=None, bin_cap=None, max_width=MAX_FRAME_WIDTH, tag=0):
    """Place a frame and its context image in a fresh memory."""
    memory = Memory(window)
    memory.write(frame_address, encoded.data)
    memory.write(encoded.context_address, context_image_bytes(encoded.picture.context_words))
    descriptor = Descriptor(frame_address, len(encoded.data), encoded.slices, encoded.rows,
                            budget, tag)
    case = FrameCase(name, encoded, encoded.data, descriptor, memory, bin_cap, max_width)
    case.independent = expected_prefix(encoded, OK, LOCATION_NONE, None, None)
    return case


# =============================================================================
# Independent expectations
# =============================================================================
def expected_prefix(encoded, status, partition, row, column):
    """The result rule applied to the encoder's own syntax: every CTU before
    (row, column) in raster order, in its slice. row None means every CTU."""
    picture = encoded.picture
    slices = encoded.slices
    result = FrameResult(status=status, partition=partition, slices=slices,
                         records=[[] for _ in range(slices)], ctus=[0] * slices)
    if status == HEADER:
        result.row = result.column = 0
        return result
    for r in range(ctu_rows(picture.height)):
        for c in range(ctu_columns(picture.width)):
            if row is not None and (r, c) >= (row, column):
                break
            result.records[r % slices].extend(encoded.records_of(r, c))
            result.ctus[r % slices] += 1
    if row is not None:
        result.row, result.column, result.slice = row, column, row % slices
    return result


def same_result(result, expected):
    """Differences between two FrameResults as text (empty when equal)."""
    problems = []
    for name in ("status", "partition", "row", "column", "slice"):
        if getattr(result, name) != getattr(expected, name):
            problems.append(f"{name} {getattr(result, name)} != {getattr(expected, name)}")
    if result.ctus != expected.ctus:
        problems.append(f"CTU counts {result.ctus} != {expected.ctus}")
    if result.records != expected.records:
        problems.append("records differ")
    return problems


def slice_last_ctu(encoded, slice_index):
    rows = encoded.rows
    last_row = max(range(slice_index, rows, encoded.slices))
    return last_row, ctu_columns(encoded.width) - 1


def slice_ctus(encoded, slice_index):
    return [(r, c) for r in range(slice_index, encoded.rows, encoded.slices)
            for c in range(ctu_columns(encoded.width))]


def ctu_reading_bit(encoded, slice_index, partition, bit):
    """The CTU of the slice during which the decoder reads the given bit."""
    for ctu in slice_ctus(encoded, slice_index):
        if encoded.ctu_stats[ctu][partition][1] > bit:
            return ctu
    return None


# =============================================================================
# Variants
# =============================================================================
def truncated(case, slice_index, partition, drop=1):
    """Substream shortened in the length table: an OVERRUN."""
    offset, length = case.table_entry(slice_index, partition)
    variant = case.copy(f"truncated_s{slice_index}_p{partition}_by{drop}")
    new_length = max(0, length - drop)
    variant.set_table_entry(slice_index, partition, offset, new_length)
    variant.note = f"slice {slice_index} partition {partition} length {length} -> {new_length}"
    if new_length == 0:
        first = next((ctu for ctu in slice_ctus(case.encoded, slice_index)
                      if case.encoded.ctu_stats[ctu][partition][0] > 0), None)
        if first is not None:
            variant.independent = expected_prefix(case.encoded, OVERRUN, partition, *first)
    else:
        location = ctu_reading_bit(case.encoded, slice_index, partition, 8 * new_length)
        if location is not None:
            variant.independent = expected_prefix(case.encoded, OVERRUN, partition, *location)
    return variant


def extended(case, slice_index, partition, extra=1):
    """Substream declared longer than coded: a TERMINATE at the slice's last CTU."""
    offset, length = case.table_entry(slice_index, partition)
    variant = case.copy(f"extended_s{slice_index}_p{partition}_by{extra}")
    frame = bytearray(variant.frame)
    frame.extend(bytes(max(0, offset + length + extra - len(frame))))
    variant.set_frame(frame)
    variant.set_table_entry(slice_index, partition, offset, length + extra)
    variant.note = f"slice {slice_index} partition {partition} length {length} -> {length + extra}"
    if length > 0:
        variant.independent = expected_prefix(case.encoded, TERMINATE, partition,
                                              *slice_last_ctu(case.encoded, slice_index))
    return variant


def bit_flipped(case, slice_index, partition, bit):
    """One substream bit inverted. Only CTUs before the one that reads the bit
    are known in advance."""
    offset, length = case.table_entry(slice_index, partition)
    variant = case.copy(f"flip_s{slice_index}_p{partition}_bit{bit}")
    frame = bytearray(variant.frame)
    frame[offset + bit // 8] ^= 0x80 >> (bit % 8)
    variant.set_frame(frame, case.descriptor.length)
    variant.note = f"slice {slice_index} partition {partition} bit {bit} of {8 * length}"
    variant.flip_ctu = ctu_reading_bit(case.encoded, slice_index, partition, bit)
    return variant


def poisoned(case, slice_index, partition, byte, status=READ):
    """The beat holding one substream byte returned with an error."""
    offset, length = case.table_entry(slice_index, partition)
    variant = case.copy(f"poison_{'read' if status == READ else 'window'}"
                        f"_s{slice_index}_p{partition}_byte{byte}")
    address = case.descriptor.address + offset + byte
    variant.memory.poison_beat(address, status)
    beat_start = (address & ~(BEAT_BYTES - 1)) - case.descriptor.address - offset
    first = max(0, beat_start)
    variant.note = f"slice {slice_index} partition {partition} beat of byte {byte}, status {status}"
    if first < length:
        location = ctu_reading_bit(case.encoded, slice_index, partition, 8 * first)
        variant.independent = expected_prefix(case.encoded, status, partition, *location)
    return variant


def context_image_outside(case):
    """Context image placed outside the channel window: WINDOW at CTU (0, 0)."""
    base, limit = case.memory.window
    variant = case.copy("context_image_outside")
    variant.memory.window = (base, limit)
    frame = bytearray(variant.frame)
    struct.pack_into("<II", frame, 12, limit & 0xFFFF_FFFF, (limit >> 32) & 0xFF)
    variant.set_frame(frame, case.descriptor.length)
    variant.independent = expected_prefix(case.encoded, WINDOW, 0, 0, 0)
    variant.note = f"context image at {limit:#x}, window limit"
    return variant


def context_image_poisoned(case, word=0):
    variant = case.copy(f"context_image_poison_word{word}")
    variant.memory.poison_beat(case.encoded.context_address + 4 * word, READ)
    variant.independent = expected_prefix(case.encoded, READ, 0, 0, 0)
    return variant


def budget_limited(case, slice_index=0, ctu_index=None):
    """Budget per row set so that slice_index overflows at one of its CTUs."""
    encoded = case.encoded
    ctus = slice_ctus(encoded, slice_index)
    if ctu_index is None:
        ctu_index = len(ctus) - 1
    rows = encoded.rows
    row_count = len(range(slice_index, rows, encoded.slices))
    cumulative = 0
    for r, c in ctus[:ctu_index + 1]:
        cumulative += RECORD_BYTES * len(encoded.records_of(r, c))
    # Largest budget whose region is below the cumulative bytes
    budget = max(1, (cumulative - 1) // row_count)
    while budget > 1 and region_bytes(rows, encoded.slices, slice_index, budget) >= cumulative:
        budget -= 1
    variant = case.copy(f"budget_s{slice_index}_ctu{ctu_index}")
    variant.descriptor.budget = budget
    variant.note = f"budget {budget} bytes per row"
    variant.independent = first_budget_error(encoded, budget)
    return variant


def first_budget_error(encoded, budget):
    rows, slices = encoded.rows, encoded.slices
    used = [0] * slices
    for r in range(rows):
        s = r % slices
        limit = region_bytes(rows, slices, s, budget)
        for c in range(ctu_columns(encoded.width)):
            used[s] += RECORD_BYTES * len(encoded.records_of(r, c))
            if used[s] > limit:
                return expected_prefix(encoded, BUDGET, LOCATION_SLICE, r, c)
    return expected_prefix(encoded, OK, LOCATION_NONE, None, None)


def bin_capped(case, cap=None):
    """Bin cap below the busiest partition of some CTU."""
    encoded = case.encoded
    if cap is None:
        cap = max(b for stats in encoded.ctu_stats.values() for b, _ in stats) - 1
    variant = case.copy(f"bincap_{cap}")
    variant.bin_cap = cap
    variant.note = f"bin cap {cap}"
    variant.independent = expected_prefix(encoded, OK, LOCATION_NONE, None, None)
    for r in range(encoded.rows):
        for c in range(ctu_columns(encoded.width)):
            for p, (bins, _) in enumerate(encoded.ctu_stats[(r, c)]):
                if bins > cap:
                    variant.independent = expected_prefix(encoded, BINCAP, p, r, c)
                    return variant
    return variant


def long_mvd_prefix(encoder, ones):
    """Partition 1's bins of an unmerged inter CU whose first motion vector
    difference begins with an Exp-Golomb prefix of that many ones. Sixteen
    ones are a SYNTAX error; the caller codes what follows."""
    encoder.context(CTX_MERGE_FLAG, 0)
    encoder.context(CTX_GREATER0, 1)
    encoder.context(CTX_GREATER0, 0)
    encoder.context(CTX_GREATER1, 1)
    for _ in range(ones):
        encoder.bypass(1)


def header_variants(case):
    """One HEADER error of each kind that the frame allows."""
    variants = []
    encoded = case.encoded

    def edit(name, offset, fmt, transform):
        variant = case.copy(f"header_{name}")
        frame = bytearray(variant.frame)
        value = struct.unpack_from(fmt, frame, offset)[0]
        struct.pack_into(fmt, frame, offset, transform(value))
        variant.set_frame(frame, case.descriptor.length)
        variant.independent = expected_prefix(encoded, HEADER, LOCATION_FRAME, 0, 0)
        variants.append(variant)
        return variant

    edit("magic", 0, "<I", lambda v: v ^ 1)
    edit("version", 4, "<I", lambda v: (v & ~0xFF) | 2)
    edit("reserved_format", 4, "<I", lambda v: v | 1 << 12)
    edit("reserved_tail", 60, "<I", lambda v: v | 1 << 31)
    edit("reserved_image", 16, "<I", lambda v: v | 1 << 8)
    edit("rows", 4, "<I", lambda v: v + (1 << 16))
    edit("width_odd", 8, "<I", lambda v: v + 4)
    edit("height_zero", 8, "<I", lambda v: v & 0xFFFF)
    edit("width_over", 8, "<I", lambda v: (v & ~0xFFFF) | 8200)
    edit("image_alignment", 12, "<I", lambda v: v + 4)
    edit("offset_alignment", TABLE_OFFSET, "<I", lambda v: v + 8)
    edit("offset_low", TABLE_OFFSET, "<I", lambda v: 64)
    edit("length_past_end", TABLE_OFFSET + 4, "<I",
         lambda v: case.descriptor.length - case.table_entry(0, 0)[0] + 1)
    edit("length_overflow", TABLE_OFFSET + 4, "<I", lambda v: 0xFFFF_FFC0)
    if encoded.slices > encoded.rows:
        edit("idle_slice_length", TABLE_OFFSET + 8 * (PARTITIONS * encoded.slices - 1) + 4, "<I",
             lambda v: 2)
    for name, field_name, delta in (("descriptor_slices", "slices", None),
                                    ("descriptor_rows", "rows", 1)):
        variant = case.copy(f"header_{name}")
        if field_name == "slices":
            variant.descriptor.slices = 2 if encoded.slices == 1 else encoded.slices // 2
        else:
            variant.descriptor.rows = encoded.rows + delta
        expected = expected_prefix(encoded, HEADER, LOCATION_FRAME, 0, 0)
        expected.slices = variant.descriptor.slices
        expected.records = [[] for _ in range(expected.slices)]
        expected.ctus = [0] * expected.slices
        variant.independent = expected
        variants.append(variant)
    variant = case.copy("header_max_width")
    variant.max_width = encoded.width - 8
    variant.independent = expected_prefix(encoded, HEADER, LOCATION_FRAME, 0, 0)
    if encoded.width > 8:
        variants.append(variant)
    variant = case.copy("header_poisoned")
    variant.memory.poison_beat(case.descriptor.address + 32, READ)
    variant.independent = expected_prefix(encoded, HEADER, LOCATION_FRAME, 0, 0)
    variants.append(variant)
    variant = case.copy("table_poisoned")
    variant.memory.poison_beat(case.descriptor.address + TABLE_OFFSET, READ)
    variant.independent = expected_prefix(encoded, HEADER, LOCATION_FRAME, 0, 0)
    variants.append(variant)
    return variants


def standard_variants(case, rng):
    """A spread of corrupted variants of one clean case."""
    encoded = case.encoded
    variants = []
    busy = [(s, p) for s in range(min(encoded.slices, encoded.rows)) for p in range(PARTITIONS)
            if case.table_entry(s, p)[1] > 0]
    for s, p in rng.sample(busy, min(3, len(busy))):
        length = case.table_entry(s, p)[1]
        variants.append(truncated(case, s, p, rng.randint(1, length)))
        variants.append(extended(case, s, p, 1))
        variants.append(bit_flipped(case, s, p, rng.randrange(8 * length)))
        variants.append(poisoned(case, s, p, rng.randrange(length), READ))
    variants.append(context_image_outside(case))
    variants.append(context_image_poisoned(case, rng.randrange(256)))
    variants.append(budget_limited(case, 0))
    variants.append(bin_capped(case))
    variants.extend(header_variants(case))
    return variants

