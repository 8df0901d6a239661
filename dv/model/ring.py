# =============================================================================
# ring.py
# Channels, descriptors, completion entries and output ring images
# =============================================================================

import struct
from dataclasses import dataclass, field

from .errors import DESC, LOCATION_FRAME, LOCATION_NONE, LOCATION_SLICE, OK, WRITE
from .frame import (MAX_FRAME_WIDTH, MAX_ROWS, Descriptor, FrameResult, decode_frame,
                    region_bytes, table_end)
from .memory import LINE_BYTES

ADDRESS_LIMIT = 1 << 40
GRANULE = 4096
DESCRIPTOR_BYTES = 32
ENTRY_BYTES = 64
SLICES_MAX = 8


# =============================================================================
# Configuration
# =============================================================================
@dataclass
class Channel:
    """One channel's configuration, as its CFG registers hold it."""

    index: int
    window_base: int            # first 4 KB granule
    window_limit: int           # last 4 KB granule, inclusive
    desc_base: int              # byte address, 32-byte aligned
    desc_log2: int              # ring entries 2^n
    out_base: int               # byte address, 64-byte aligned
    out_log2: int               # ring bytes 2^m
    bin_cap: int = 0xFFFFF
    weight: int = 1
    desc_consumer: int = 0
    out_producer: int = 0

    @property
    def window(self):
        """Window as [first byte, end) for Memory."""
        return (self.window_base * GRANULE, self.window_limit * GRANULE + GRANULE)

    def inside(self, address, count):
        base, end = self.window
        return count > 0 and base <= address and address + count <= end and \
            address + count <= ADDRESS_LIMIT

    def enable_problems(self):
        """Reasons a write of ENABLE = 1 is refused (interface section 5.4)."""
        problems = []
        if self.window_base > self.window_limit:
            problems.append("window base above limit")
        if not self.inside(self.desc_base, DESCRIPTOR_BYTES << self.desc_log2):
            problems.append("descriptor ring outside the window")
        if not 12 <= self.out_log2 <= 31:
            problems.append("output ring size")
        if not self.inside(self.out_base, 1 << self.out_log2):
            problems.append("output ring outside the window")
        return problems

    def descriptor_address(self, index):
        return self.desc_base + DESCRIPTOR_BYTES * (index % (1 << self.desc_log2))

    def ring_address(self, ring_index):
        return self.out_base + (ring_index % (1 << self.out_log2))

    def register_writes(self, page_base=None):
        """(offset, value) CFG writes that program this channel, then nothing else."""
        base = 0x100 + 0x80 * self.index if page_base is None else page_base
        return [
            (base + 0x08, self.weight),
            (base + 0x0C, self.bin_cap),
            (base + 0x10, self.window_base),
            (base + 0x14, self.window_limit),
            (base + 0x18, self.desc_base & 0xFFFF_FFE0),
            (base + 0x1C, (self.desc_base >> 32) & 0xFF),
            (base + 0x20, self.desc_log2),
            (base + 0x28, self.desc_consumer & 0xFFFF),
            (base + 0x2C, self.out_base & 0xFFFF_FFC0),
            (base + 0x30, (self.out_base >> 32) & 0xFF),
            (base + 0x34, self.out_log2),
            (base + 0x38, self.out_producer & 0xFFFF_FFFF),
            (base + 0x3C, self.out_producer & 0xFFFF_FFFF),
        ]


def pack_descriptor(address, length, slices_log2, rows, budget, tag, reserved=0):
    return struct.pack("<8I", address & 0xFFFF_FFFF, (address >> 32) & 0xFF, length,
                       (slices_log2 & 3) | (rows & 0x7F) << 8, budget, tag, reserved, reserved)


def unpack_descriptor(data):
    words = struct.unpack("<8I", data)
    return {
        "address": words[0] | (words[1] & 0xFF) << 32,
        "length": words[2],
        "slices_log2": words[3] & 3,
        "slices": 1 << (words[3] & 3),
        "rows": (words[3] >> 8) & 0x7F,
        "budget": words[4],
        "tag": words[5],
    }


def largest_gang(num_engines):
    gang = 1
    while gang * 2 <= num_engines:
        gang *= 2
    return gang


def reservation_bytes(rows, slices, budget):
    return ENTRY_BYTES + sum(region_bytes(rows, slices, s, budget) for s in range(slices))


# =============================================================================
# Frame outcomes
# =============================================================================
@dataclass
class FrameOutcome:
    """What one descriptor of a channel leads to in the output ring."""

    channel: int
    index: int                  # free-running descriptor index
    tag: int
    slices_log2: int
    status: int
    partition: int = LOCATION_NONE
    row: int = 0
    column: int = 0
    slice: int = 0
    reservation: int = 0        # output ring index of the entry
    size: int = ENTRY_BYTES
    regions: list = field(default_factory=list)   # [(ring index, bytes)] per slice
    records: list = field(default_factory=list)   # committed records per slice
    ctus: list = field(default_factory=list)
    bins: int = 0
    visible: bool = True
    detail: str = ""
    result: FrameResult = None

    @property
    def status_word(self):
        return (self.status | self.partition << 4 | self.row << 8 | self.column << 16
                | self.slices_log2 << 24 | self.slice << 27)

    def entry_words(self):
        words = [self.tag & 0xFFFF_FFFF, self.status_word, self.index & 0xFFFF, self.size]
        counts = [8 * len(r) for r in self.records] + [0] * SLICES_MAX
        words += counts[:SLICES_MAX]
        ctus = list(self.ctus) + [0] * SLICES_MAX
        words += [ctus[2 * k] | ctus[2 * k + 1] << 16 for k in range(4)]
        return words

    def entry_bytes(self):
        return struct.pack("<16I", *self.entry_words())


def _location(outcome, status, partition, row=0, column=0, slice_index=0):
    outcome.status = status
    outcome.partition = partition
    outcome.row = row
    outcome.column = column
    outcome.slice = slice_index


def descriptor_problems(descriptor, poisoned, channel, num_engines):
    """Failed descriptor checks (interface section 6.3), as text."""
    problems = []
    if poisoned:
        return ["descriptor read poisoned"]
    slices = descriptor["slices"]
    if descriptor["address"] % 64:
        problems.append("bitstream alignment")
    if slices > largest_gang(num_engines):
        problems.append(f"slices {slices} above gang {largest_gang(num_engines)}")
    if not 1 <= descriptor["rows"] <= MAX_ROWS:
        problems.append(f"rows {descriptor['rows']}")
    if descriptor["budget"] == 0:
        problems.append("budget zero")
    if descriptor["length"] < table_end(slices):
        problems.append(f"length {descriptor['length']}")
    if not channel.inside(descriptor["address"], descriptor["length"]):
        problems.append("bitstream outside the window")
    if not problems and reservation_bytes(descriptor["rows"], slices, descriptor["budget"]) > (
            1 << channel.out_log2):
        problems.append("reservation larger than the ring")
    return problems


def run_channel(memory, channel, count, num_engines=8, max_width=MAX_FRAME_WIDTH,
                failing_lines=(), decode=decode_frame):
    """Process count descriptors of a channel from its consumer index.

    memory is the system Memory (its own window is ignored: the channel's
    window applies). failing_lines holds 64-byte line addresses whose writes
    fail. Returns the list of FrameOutcome in descriptor order. After a
    completion entry fails for good, later frames are left out, because
    which of them were admitted depends on timing.
    """
    view = memory.view(channel.window)
    outcomes = []
    allocation = channel.out_producer
    failing = {line & ~(LINE_BYTES - 1) for line in failing_lines}
    for i in range(count):
        index = (channel.desc_consumer + i) & 0xFFFF
        data, poison = view.read(channel.descriptor_address(index), DESCRIPTOR_BYTES)
        fields = unpack_descriptor(data)
        problems = descriptor_problems(fields, bool(poison), channel, num_engines)
        if poison:
            # A poisoned descriptor has no trustworthy field to report
            fields = {**fields, "tag": 0, "slices_log2": 0}
        outcome = FrameOutcome(channel.index, index, fields["tag"], fields["slices_log2"], OK,
                               reservation=allocation)
        if problems:
            _location(outcome, DESC, LOCATION_FRAME)
            outcome.detail = "; ".join(problems)
            outcome.records = []
            outcome.ctus = []
        else:
            slices, rows, budget = fields["slices"], fields["rows"], fields["budget"]
            descriptor = Descriptor(fields["address"], fields["length"], slices, rows, budget,
                                    fields["tag"])
            result = decode(view, descriptor, channel.bin_cap, max_width)
            outcome.result = result
            outcome.size = reservation_bytes(rows, slices, budget)
            position = allocation + ENTRY_BYTES
            for s in range(slices):
                size = region_bytes(rows, slices, s, budget)
                outcome.regions.append((position, size))
                position += size
            _location(outcome, result.status, result.partition, result.row, result.column,
                      result.slice)
            outcome.records = [list(r) for r in result.records]
            outcome.ctus = list(result.ctus)
            outcome.bins = result.bins
            outcome.detail = result.detail
            # Record write failures replace every other status
            for s, records in enumerate(outcome.records):
                start = channel.ring_address(outcome.regions[s][0])
                lines = {channel.ring_address(outcome.regions[s][0] + 8 * j) & ~(LINE_BYTES - 1)
                         for j in range(len(records))}
                if failing and (lines & failing):
                    _location(outcome, WRITE, LOCATION_SLICE, 0, 0, s)
                    outcome.records = [[] for _ in range(slices)]
                    outcome.ctus = [0] * slices
                    outcome.detail = f"record write of slice {s} failed at {start:#x}"
                    break
        entry_line = channel.ring_address(allocation) & ~(LINE_BYTES - 1)
        allocation = (allocation + outcome.size) & 0xFFFF_FFFF
        if entry_line in failing:
            outcome.visible = False
            outcome.status, outcome.partition, outcome.row = WRITE, LOCATION_FRAME, 0
            outcome.column, outcome.slice = 0, 0
            outcomes.append(outcome)
            break
        outcomes.append(outcome)
    return outcomes


# =============================================================================
# Expected images
# =============================================================================
def ring_image(channel, outcomes):
    """Defined bytes of the output ring after the outcomes, as {address: byte}.

    A byte is defined when the latest reservation that covers it defines it
    (completion entry of a visible frame, or a committed record). Bytes of a
    reservation's regions beyond the committed counts are undefined and hide
    older contents.
    """
    image = {}
    for outcome in outcomes:
        span = outcome.size
        for offset in range(0, span, 8):
            image.pop(channel.ring_address(outcome.reservation + offset), None)
        if not outcome.visible:
            continue
        entry = outcome.entry_bytes()
        for offset in range(0, ENTRY_BYTES, 8):
            image[channel.ring_address(outcome.reservation + offset)] = entry[offset:offset + 8]
        for (start, _), records in zip(outcome.regions, outcome.records):
            for j, record in enumerate(records):
                image[channel.ring_address(start + 8 * j)] = record.to_bytes(8, "little")
    return image


def expected_registers(channel, outcomes):
    """Channel registers after every outcome has retired (offset -> value).

    BINS is given only when every frame is OK, because a failed frame's
    partitions may decode bins of CTUs that are later discarded. Counters
    start from zero (a fresh reset). STATUS is ENABLED for a channel that ran
    normally, and IDLE with WRITE_FAILED after a completion write failed.
    """
    base = 0x100 + 0x80 * channel.index
    visible = [o for o in outcomes if o.visible]
    producer = channel.out_producer
    for o in visible:
        producer = (producer + o.size) & 0xFFFF_FFFF
    stopped = not all(o.visible for o in outcomes)
    values = {base + 0x3C: producer,
              base + 0x04: (1 << 10 | 1 << 2) if stopped else 1}
    # After a completion write fails for good, the younger frames that were
    # already admitted depend on timing, so the frame counts are not given
    if all(o.visible for o in outcomes):
        values[base + 0x28] = (channel.desc_consumer + len(outcomes)) & 0xFFFF
        values[base + 0x40] = len(outcomes)
        values[base + 0x48] = sum(1 for o in outcomes if o.status != OK)
    if outcomes:
        values[base + 0x60] = outcomes[-1].tag
        values[base + 0x64] = outcomes[-1].status_word
    if outcomes and all(o.status == OK for o in outcomes):
        values[base + 0x50] = sum(o.bins for o in outcomes) & 0xFFFF_FFFF
    return values


def expected_interrupts(channels, outcomes):
    """IRQ_STATUS after every frame, when software has cleared nothing."""
    value = 0
    for channel, channel_outcomes in zip(channels, outcomes):
        if any(o.visible for o in channel_outcomes):
            value |= 1 << channel.index
        if any(o.status != OK for o in channel_outcomes):
            value |= 1 << (16 + channel.index)
    return value

