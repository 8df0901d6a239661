# =============================================================================
# test_poisoned_reads.py
# READ location of poisoned stream beats
# =============================================================================

import pytest

from dv.model.errors import READ
from dv.model.frame import (HEADER_BYTES, Descriptor, context_image_bytes, encode_frame,
                            open_frame, parse_header)
from dv.model.generate import generate_picture
from dv.model.memory import BEAT_BYTES, Memory
from dv.model.preempt import row_groups

FRAME_ADDRESS = 0x1_0000
CONTEXT_ADDRESS = 0x8_0000

# (width, height, slices, seed): 5 to 10 CTU rows, one and two slices
FRAMES = [(192, 320, 1, 11), (256, 640, 1, 12), (192, 448, 2, 13), (256, 576, 2, 14)]

# Beats a quarter to three quarters into the substream
FRACTIONS = (0.25, 0.5, 0.75)


def placed(width, height, slices, seed):
    picture = generate_picture(width, height, slices, seed=seed, params="fine")
    encoded = encode_frame(picture, CONTEXT_ADDRESS)
    memory = Memory()
    memory.write(FRAME_ADDRESS, encoded.data)
    memory.write(CONTEXT_ADDRESS, context_image_bytes(picture.context_words))
    fields = parse_header(encoded.data[:HEADER_BYTES])
    descriptor = Descriptor(FRAME_ADDRESS, len(encoded.data), slices, fields["rows"])
    return memory, descriptor


def clean_trace(memory, descriptor):
    """Bits each partition has consumed after every CTU, and its records,
    in raster order: [(row, column, slice, consumed, records)]."""
    frame = open_frame(memory, descriptor)
    decode = frame.coder.decode
    trace = []

    def traced(row, column, decoders, first=False, last=False):
        records = decode(row, column, decoders, first, last)
        trace.append((row, column, row % descriptor.slices, [d.consumed for d in decoders],
                      list(records)))
        return records

    frame.coder.decode = traced
    assert frame.decode_rows(frame.rows)
    return frame, trace


def expected_error(trace, slices, slice_index, partition, first_bit):
    """The CTU whose decode first reads a bit at or past first_bit, and the
    records and CTUs committed before it (Bitstream Format, sections 3.7 and
    8.2), from the clean decode alone."""
    records = [[] for _ in range(slices)]
    ctus = [0] * slices
    for row, column, s, consumed, ctu_records in trace:
        if s == slice_index and consumed[partition] > first_bit:
            return (row, column), records, ctus
        records[s].extend(ctu_records)
        ctus[s] += 1
    raise AssertionError(f"bit {first_bit} of partition {partition} is never read")


def stepped(memory, descriptor):
    """Decode a row group at a time, then the rest, as a run that records a
    save at every usable boundary does."""
    frame = open_frame(memory, descriptor)
    for group in range(row_groups(frame.rows, frame.slices) - 2):
        if not frame.decode_rows((group + 1) * frame.slices):
            break
    frame.decode_rows(frame.rows)
    return frame.result


def whole(memory, descriptor):
    frame = open_frame(memory, descriptor)
    frame.decode_rows(frame.rows)
    return frame.result


@pytest.mark.parametrize("shape", FRAMES, ids=lambda s: f"{s[0]}x{s[1]}s{s[2]}")
def test_poisoned_beat_location(shape):
    memory, descriptor = placed(*shape)
    frame, trace = clean_trace(memory, descriptor)
    slices = descriptor.slices
    checked = 0
    for s in range(slices):
        for p in range(5):
            offset, length = frame.fields["table"][s][p]
            assert length >= 2 * BEAT_BYTES, (s, p, length)
            for fraction in FRACTIONS:
                beat = (FRAME_ADDRESS + offset + int(length * fraction)) & ~(BEAT_BYTES - 1)
                first_bit = 8 * (beat - FRAME_ADDRESS - offset)
                where, records, ctus = expected_error(trace, slices, s, p, first_bit)
                memory.poison_beat(beat)
                for decode in (whole, stepped):
                    result = decode(memory, descriptor)
                    seen = (result.status, result.partition, result.row, result.column,
                            result.slice)
                    assert seen == (READ, p, *where, s), (decode.__name__, s, p, fraction, seen)
                    assert result.ctus == ctus, (decode.__name__, s, p, fraction, result.ctus)
                    assert result.records == records, (decode.__name__, s, p, fraction)
                memory.poison.clear()
                checked += 1
    assert checked == 15 * slices


def test_failed_frame_stays_stopped():
    memory, descriptor = placed(*FRAMES[0])
    frame = open_frame(memory, descriptor)
    offset, length = frame.fields["table"][0][2]
    memory.poison_beat((FRAME_ADDRESS + offset + length // 2) & ~(BEAT_BYTES - 1))
    frame = open_frame(memory, descriptor)
    assert not frame.decode_rows(frame.rows)
    before = (frame.result.status, frame.result.row, frame.result.column,
              list(frame.result.ctus), frame.next_row, frame.bins)
    assert not frame.decode_rows(frame.rows)
    assert (frame.result.status, frame.result.row, frame.result.column,
            list(frame.result.ctus), frame.next_row, frame.bins) == before
