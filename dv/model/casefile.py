# =============================================================================
# casefile.py
# System test cases: memory layout, expected outputs and files
# =============================================================================
"""System test cases for the top-level testbench.

A case is a set of channels, each with a descriptor ring of frames, laid out
compactly in memory from MEMORY_BASE. Every channel's window covers exactly
its own descriptor ring, context images, bitstreams and output ring, rounded
up to 4 KB granules, and the windows of consecutive channels touch.

write_case() writes the following files into one folder. Every .hex file is
read with $readmemh: one value per line in hexadecimal, lines starting with
// are comments, and fields are packed into one value as given (bit 0 is the
last hex digit).

=======================  ======================================================
File                     Content
=======================  ======================================================
params.hex               64-bit words, in order: MEMORY_BASE, MEMORY_WORDS,
                         poison lines, register writes, expected words, frames,
                         records, expected register reads, NUM_ENGINES,
                         MAX_WIDTH, channels, failing write lines
memory.hex               input memory as 64-bit words, little-endian (byte at
                         address 8w + i in bits 8i+7:8i), with @ word indexes
                         counted from MEMORY_BASE, so word w holds address
                         MEMORY_BASE + 8w. Words not given are zero.
poison.hex               44-bit {status[43:40], address[39:0]}: the 32-byte
                         read beat at address returns SLVERR (status 4, READ)
write_fail.hex           40-bit address of a 64-byte line whose every write
                         returns SLVERR
registers.hex            48-bit {offset[47:32], data[31:0]}: AXI4-Lite writes to
                         issue in order (channel set-up, IRQ enable, channel
                         enables, RUN, then the DESC_PRODUCER doorbells)
frames.hex               256-bit, one per frame in descriptor order, channel
                         by channel. 32-bit word k is at bits 32k+31:32k:
                         word 0 entry address bits 31:0, word 1 entry address
                         bits 39:32, word 2 ring index of the reservation,
                         word 3 reservation bytes, word 4 descriptor index,
                         word 5 tag, word 6 status word, word 7 channel in
                         bits 7:0 and visible in bit 8
records.hex              64-bit committed records of every visible frame, in
                         frame order and slice order (counts are in each
                         frame's completion entry)
expected.hex             104-bit {address[103:64], data[63:0]}: every defined
                         64-bit word of the output rings after all frames,
                         completion entries and committed records
registers_expected.hex   48-bit {offset[47:32], data[31:0]}: register values
                         after every frame has retired
case.json                the same content for people and Python
=======================  ======================================================

The testbench memory must return zero for addresses it was not given, and a
consumer that checks frames one by one uses frames.hex and records.hex and
writes OUT_CONSUMER after each frame.
"""

import json
import os
import random
import struct
from dataclasses import dataclass, field, replace

from . import corrupt
from .errors import OK, READ, STATUS_NAMES
from .frame import MAX_FRAME_WIDTH, FrameResult, decode_frame, encode_frame
from .memory import BEAT_BYTES, Memory
from .ring import (DESCRIPTOR_BYTES, GRANULE, Channel, expected_interrupts, expected_registers,
                   largest_gang, pack_descriptor, reservation_bytes, ring_image, run_channel)
from .syntax import ctu_columns

MEMORY_BASE = 0x10_0000_0000
IMAGE_BYTES = 1024
PLACEHOLDER_CONTEXT = 0x40


def align(value, unit):
    return (value + unit - 1) // unit * unit


@dataclass
class FrameJob:
    """One descriptor of a channel: a picture and how to damage it."""

    picture: object = None
    variant: object = "clean"   # a variant name or a function (see apply_variant)
    budget: int = None          # bytes per CTU row; None gives a fitting budget
    tag: int = None
    options: dict = field(default_factory=dict)


@dataclass
class ChannelJob:
    frames: list
    bin_cap: int = 0xFFFFF
    weight: int = 1
    out_log2: int = None        # None sizes the ring to hold every reservation
    desc_log2: int = None


@dataclass
class SystemCase:
    channels: list
    outcomes: list              # per channel, list of FrameOutcome
    memory: Memory
    memory_end: int
    register_writes: list
    failing_lines: list
    num_engines: int
    max_width: int
    notes: list
    # Expected register reads that replace the ones derived from the outcomes
    # (offset -> value), or leave one out (value None), for a case whose host
    # steps in during the run
    register_overrides: dict = field(default_factory=dict)


def relocate(encoded, context_address):
    """Point a coded frame's header at another context image address."""
    data = bytearray(encoded.data)
    struct.pack_into("<II", data, 12, context_address & 0xFFFF_FFFF, (context_address >> 32) & 0xFF)
    return replace(encoded, data=bytes(data), context_address=context_address)


def fitting_budget(encoded):
    """Smallest per-row budget that holds every row's records, plus a margin."""
    worst = 0
    for row in range(encoded.rows):
        size = sum(8 * len(encoded.records_of(row, c))
                   for c in range(ctu_columns(encoded.width)))
        worst = max(worst, size)
    return worst + 64


# =============================================================================
# Variants
# =============================================================================
DESCRIPTOR_VARIANTS = ("desc_alignment", "desc_slices", "desc_rows_zero", "desc_rows_over",
                       "desc_budget_zero", "desc_length", "desc_window", "desc_ring",
                       "desc_poison")
STREAM_VARIANTS = ("truncated", "extended", "flip", "poison", "context_outside",
                   "context_poison", "budget", "last_ctu", "first_slice_last_ctu")
HEADER_VARIANTS = ("header_magic", "header_version", "header_reserved_format",
                   "header_rows", "header_offset_alignment", "header_length_past_end",
                   "header_descriptor_rows", "header_poisoned", "table_poisoned")
VARIANTS = ("clean",) + STREAM_VARIANTS + HEADER_VARIANTS + DESCRIPTOR_VARIANTS


def apply_variant(case, name, rng):
    """Return the damaged FrameCase (descriptor variants are applied later).

    name is a variant name, or a function of (case, rng) that returns the
    damaged case, for a test that builds its own frame.
    """
    if callable(name):
        return name(case, rng)
    encoded = case.encoded
    busy = [(s, p) for s in range(min(encoded.slices, encoded.rows)) for p in range(5)
            if case.table_entry(s, p)[1] > 0]
    if name == "clean" or name in DESCRIPTOR_VARIANTS:
        return case
    if name == "truncated":
        s, p = rng.choice(busy)
        return corrupt.truncated(case, s, p, rng.randint(1, case.table_entry(s, p)[1]))
    if name == "extended":
        s, p = rng.choice(busy)
        return corrupt.extended(case, s, p, rng.randint(1, 3))
    if name == "last_ctu":
        # Error in the last CTU of the last slice that owns rows
        s = min(encoded.slices, encoded.rows) - 1
        p = max(p for q, p in busy if q == s)
        return corrupt.extended(case, s, p, 1)
    if name == "first_slice_last_ctu":
        # Error in the last CTU of slice 0, whose rows feed engine 1
        p = max(p for q, p in busy if q == 0)
        return corrupt.extended(case, 0, p, 1)
    if name == "flip":
        s, p = rng.choice(busy)
        return corrupt.bit_flipped(case, s, p, rng.randrange(8 * case.table_entry(s, p)[1]))
    if name == "poison":
        s, p = rng.choice(busy)
        return corrupt.poisoned(case, s, p, rng.randrange(case.table_entry(s, p)[1]), READ)
    if name == "context_outside":
        return corrupt.context_image_outside(case)
    if name == "context_poison":
        return corrupt.context_image_poisoned(case, rng.randrange(256))
    if name == "budget":
        s = rng.randrange(min(encoded.slices, encoded.rows))
        return corrupt.budget_limited(case, s)
    for variant in corrupt.header_variants(case):
        if variant.name == name:
            return variant
    raise ValueError(f"unknown or inapplicable variant {name}")


def descriptor_fields(job, variant_case, channel, num_engines):
    """Descriptor field values of one frame, with descriptor damage applied."""
    d = variant_case.descriptor
    slices_log2 = (1, 2, 4, 8).index(d.slices)
    fields = {"address": d.address, "length": d.length, "slices_log2": slices_log2,
              "rows": d.rows, "budget": d.budget, "tag": d.tag}
    name = job.variant
    if name == "desc_alignment":
        fields["address"] += 32
    elif name == "desc_slices":
        if largest_gang(num_engines) >= 8:
            raise ValueError("desc_slices needs NUM_ENGINES below 8")
        fields["slices_log2"] = (1, 2, 4, 8).index(largest_gang(num_engines) * 2)
    elif name == "desc_rows_zero":
        fields["rows"] = 0
    elif name == "desc_rows_over":
        fields["rows"] = 69
    elif name == "desc_budget_zero":
        fields["budget"] = 0
    elif name == "desc_length":
        fields["length"] = 64 + 40 * (1 << fields["slices_log2"]) - 1
    elif name == "desc_window":
        fields["address"] = channel.window[1]
    elif name == "desc_ring":
        fields["budget"] = 1 << 31
    return fields


# =============================================================================
# Building
# =============================================================================
def encoder_result(encoded, descriptor, bin_cap, max_width):
    """The result of a clean frame from its encoder, or None when a limit
    (bin cap, budget, width) could make it fail."""
    busiest = max(b for stats in encoded.ctu_stats.values() for b, _ in stats)
    if busiest > bin_cap or encoded.width > max_width or descriptor.budget is None:
        return None
    if corrupt.first_budget_error(encoded, descriptor.budget).status != OK:
        return None
    return FrameResult(slices=encoded.slices, records=[list(r) for r in encoded.records],
                       ctus=list(encoded.ctu_counts), bins=encoded.bins)


def build_system(jobs, num_engines=8, max_width=MAX_FRAME_WIDTH, seed=0,
                 memory_base=MEMORY_BASE, failing_lines=(), fast=False):
    """Lay out channels of FrameJobs, damage them and compute every expectation.

    With fast, a clean frame takes its result from the encoder instead of
    being decoded again (the round-trip tests hold the two equal).
    """
    rng = random.Random(seed)
    clean = {}
    encodings = {}

    def decode(memory, descriptor, bin_cap, width_limit):
        encoded = clean.get(descriptor.address)
        if encoded is not None:
            result = encoder_result(encoded, descriptor, bin_cap, width_limit)
            if result is not None:
                return result
        return decode_frame(memory, descriptor, bin_cap, width_limit)

    memory = Memory()
    cursor = memory_base
    channels = []
    outcomes = []
    notes = []
    writes = [(0x014, 0)]
    tag_counter = 0x100
    for c, channel_job in enumerate(jobs):
        # Encode first, then place; a picture sent more than once is encoded once
        encoded_frames = []
        for job in channel_job.frames:
            if id(job.picture) not in encodings:
                encodings[id(job.picture)] = (job.picture,
                                              encode_frame(job.picture, PLACEHOLDER_CONTEXT))
            encoded_frames.append(encodings[id(job.picture)][1])
        count = len(channel_job.frames)
        desc_log2 = channel_job.desc_log2
        if desc_log2 is None:
            desc_log2 = max(0, (count - 1).bit_length())
        window_base = cursor
        desc_base = cursor
        cursor = align(desc_base + (DESCRIPTOR_BYTES << desc_log2), GRANULE)
        budgets = []
        reservations = 0
        layout = []
        for job, encoded in zip(channel_job.frames, encoded_frames):
            context_address = cursor
            cursor = align(cursor + IMAGE_BYTES, 64)
            frame_address = cursor
            cursor = align(cursor + len(encoded.data) + 64, GRANULE)
            budget = job.budget if job.budget is not None else fitting_budget(encoded)
            budgets.append(budget)
            reservations += reservation_bytes(encoded.rows, encoded.slices, budget)
            layout.append((context_address, frame_address))
        out_log2 = channel_job.out_log2
        if out_log2 is None:
            out_log2 = max(12, (reservations - 1).bit_length())
        out_base = align(cursor, GRANULE)
        cursor = out_base + (1 << out_log2)
        channel = Channel(c, window_base // GRANULE, (cursor - 1) // GRANULE, desc_base,
                          desc_log2, out_base, out_log2, channel_job.bin_cap,
                          channel_job.weight)
        channels.append(channel)

        # Damage and place every frame
        for k, (job, encoded) in enumerate(zip(channel_job.frames, encoded_frames)):
            context_address, frame_address = layout[k]
            encoded = relocate(encoded, context_address)
            tag = job.tag if job.tag is not None else tag_counter
            tag_counter += 1
            case = corrupt.make_case(encoded, frame_address=frame_address,
                                     window=channel.window, budget=budgets[k],
                                     bin_cap=channel.bin_cap, max_width=max_width, tag=tag)
            variant = apply_variant(case, job.variant, rng)
            memory.write(frame_address, variant.frame)
            memory.write(context_address, variant.memory.read_bytes(context_address, IMAGE_BYTES))
            for address, status in variant.memory.poison.items():
                memory.poison[address] = status
            fields = descriptor_fields(job, variant, channel, num_engines)
            descriptor = pack_descriptor(fields["address"], fields["length"],
                                         fields["slices_log2"], fields["rows"],
                                         fields["budget"], fields["tag"])
            memory.write(channel.descriptor_address(k), descriptor)
            if job.variant == "desc_poison":
                memory.poison_beat(channel.descriptor_address(k), READ)
            notes.append(f"channel {c} frame {k}: {variant.name} {variant.note}".rstrip())
            if fast and job.variant == "clean":
                clean[frame_address] = encoded

        outcomes.append(run_channel(memory, channel, count, num_engines, max_width,
                                    failing_lines, decode))
        writes.extend(channel.register_writes())
    writes.append((0x014, 0xFFFF_FFFF))
    for channel in channels:
        writes.append((0x100 + 0x80 * channel.index, 1))
    writes.append((0x00C, 1))
    for channel, channel_job in zip(channels, jobs):
        writes.append((0x100 + 0x80 * channel.index + 0x24,
                       (channel.desc_consumer + len(channel_job.frames)) & 0xFFFF))
    return SystemCase(channels, outcomes, memory, cursor, writes, list(failing_lines),
                      num_engines, max_width, notes)


# =============================================================================
# Writing
# =============================================================================
def _hex_lines(values, digits):
    return "".join(f"{v:0{digits}x}\n" for v in values)


def memory_words(memory, base, end):
    """Nonzero 64-bit words of memory between base and end, as (index, word)."""
    words = []
    for page_address in sorted(memory.pages):
        if page_address + memory.PAGE <= base or page_address >= end:
            continue
        page = memory.pages[page_address]
        for offset in range(0, memory.PAGE, 8):
            value = int.from_bytes(page[offset:offset + 8], "little")
            if value:
                words.append(((page_address + offset - base) // 8, value))
    return words


def write_case(system, folder, memory_base=MEMORY_BASE):
    os.makedirs(folder, exist_ok=True)
    words = memory_words(system.memory, memory_base, system.memory_end)
    lines = [f"// memory.hex, word w at {memory_base:#x} + 8w\n"]
    previous = None
    for index, value in words:
        if previous is None or index != previous + 1:
            lines.append(f"@{index:x}\n")
        lines.append(f"{value:016x}\n")
        previous = index
    with open(os.path.join(folder, "memory.hex"), "w") as handle:
        handle.writelines(lines)

    beats = sorted({(a & ~(BEAT_BYTES - 1), s) for a, s in system.memory.poison.items()})
    poison = [s << 40 | a for a, s in beats]
    frames = []
    records = []
    expected = {}
    register_reads = {}
    for channel, outcomes in zip(system.channels, system.outcomes):
        for outcome in outcomes:
            entry = channel.ring_address(outcome.reservation)
            words8 = [entry & 0xFFFF_FFFF, entry >> 32, outcome.reservation, outcome.size,
                      outcome.index, outcome.tag, outcome.status_word,
                      channel.index | int(outcome.visible) << 8]
            frames.append(sum(w << (32 * k) for k, w in enumerate(words8)))
            if outcome.visible:
                for slice_records in outcome.records:
                    records.extend(slice_records)
        for address, data in ring_image(channel, outcomes).items():
            expected[address] = int.from_bytes(data, "little")
        register_reads.update(expected_registers(channel, outcomes))
    register_reads[0x010] = expected_interrupts(system.channels, system.outcomes)
    for offset, value in system.register_overrides.items():
        if value is None:
            register_reads.pop(offset, None)
        else:
            register_reads[offset] = value
    expected_lines = [a << 64 | d for a, d in sorted(expected.items())]
    params = [memory_base, (system.memory_end - memory_base + 7) // 8, len(poison),
              len(system.register_writes), len(expected_lines), len(frames), len(records),
              len(register_reads), system.num_engines, system.max_width, len(system.channels),
              len(system.failing_lines)]
    files = {
        "params.hex": _hex_lines(params, 16),
        "poison.hex": _hex_lines(poison, 11),
        "write_fail.hex": _hex_lines(sorted(system.failing_lines), 10),
        "registers.hex": _hex_lines([o << 32 | v for o, v in system.register_writes], 12),
        "frames.hex": _hex_lines(frames, 64),
        "records.hex": _hex_lines(records, 16),
        "expected.hex": _hex_lines(expected_lines, 26),
        "registers_expected.hex": _hex_lines([o << 32 | v for o, v in
                                              sorted(register_reads.items())], 12),
    }
    for name, text in files.items():
        with open(os.path.join(folder, name), "w") as handle:
            handle.write(f"// {name}, {text.count(chr(10))} values\n")
            handle.write(text)
    with open(os.path.join(folder, "case.json"), "w") as handle:
        json.dump(case_summary(system, memory_base), handle, indent=1)
    return files


def case_summary(system, memory_base=MEMORY_BASE):
    channels = []
    for channel, outcomes in zip(system.channels, system.outcomes):
        channels.append({
            "index": channel.index,
            "window_base": channel.window_base, "window_limit": channel.window_limit,
            "desc_base": hex(channel.desc_base), "desc_log2": channel.desc_log2,
            "out_base": hex(channel.out_base), "out_log2": channel.out_log2,
            "bin_cap": channel.bin_cap, "weight": channel.weight,
            "frames": [{
                "index": o.index, "tag": o.tag, "status": STATUS_NAMES[o.status],
                "status_word": hex(o.status_word), "location": o.partition, "row": o.row,
                "column": o.column, "slice": o.slice, "reservation": o.reservation,
                "size": o.size, "visible": o.visible, "bytes": [8 * len(r) for r in o.records],
                "ctus": o.ctus, "bins": o.bins, "detail": o.detail,
            } for o in outcomes],
        })
    return {"memory_base": hex(memory_base), "memory_end": hex(system.memory_end),
            "num_engines": system.num_engines, "max_width": system.max_width,
            "channels": channels, "notes": system.notes,
            "failing_lines": [hex(a) for a in system.failing_lines]}
