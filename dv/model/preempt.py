# =============================================================================
# preempt.py
# Slice state at row-group boundaries and resume
# =============================================================================

import copy
from dataclasses import dataclass, field

from .arith import RANGE_INIT
from .coder import CONTEXT_BASE
from .corrupt import same_result
from .frame import (MAX_FRAME_WIDTH, SLICE_COUNTS, FrameResult, decode_frame, open_frame)
from .ring import ENTRY_BYTES, FrameOutcome, reservation_bytes
from .syntax import CTU_SIZE, slice_rows


# =============================================================================
# State
# =============================================================================
@dataclass
class PartitionState:
    """One partition of a slice at a row-group boundary.

    length is the partition's declared substream length L in bytes.
    estimates maps the context image index (partition base plus context
    index) of every context of the bank to its estimates (p0, p1). The
    adaptation shifts are not part of the state, because a resume takes them
    from the frame's context image again. range, offset and bits are the
    decoder's R, V and C of the Bitstream Specification, section 3.2, with C
    counted in bits from the start of the partition's substream. A partition
    with L of zero has no decoder and holds 510, 0 and 0.
    """

    length: int
    estimates: dict
    range: int
    offset: int
    bits: int


@dataclass
class SliceState:
    """One slice at a row-group boundary.

    committed_bytes and committed_ctus count the records (8 bytes each) and
    CTUs that the slice has written to its region so far. A slice that owns
    no row after the boundary has ended. It keeps only its counts, and its
    partitions list is empty. Every other slice has its five partitions in
    index order.
    """

    index: int
    ended: bool
    committed_bytes: int
    committed_ctus: int
    partitions: list = field(default_factory=list)


@dataclass
class BoundaryState:
    """Every slice of a frame at the end of row group `group`.

    properties holds one neighbor property byte (Bitstream Specification,
    section 4.3) per 8x8 column over the frame width, from the bottom 8x8
    row of CTU row group x S + S - 1. They are the top neighbors of the next
    group's first row, as the gang's first line buffer holds them.
    """

    group: int
    slices: list
    properties: list

    @property
    def next_row(self):
        return (self.group + 1) * len(self.slices)


def row_groups(rows, slices):
    return (rows + slices - 1) // slices


def boundaries(rows, slices):
    """Row groups whose end can be a boundary: every group but the last."""
    return list(range(max(0, row_groups(rows, slices) - 1)))


# =============================================================================
# Save
# =============================================================================
def partition_state(decoder):
    base = CONTEXT_BASE[decoder.partition]
    estimates = {base + k: (context.p0, context.p1) for k, context in enumerate(decoder.contexts)}
    arith = decoder.arith
    if arith is None:
        return PartitionState(decoder.length, estimates, RANGE_INIT, 0, 0)
    if not arith.initialized:
        raise RuntimeError(f"partition {decoder.partition} was never initialized")
    return PartitionState(decoder.length, estimates, arith.range, arith.offset, arith.consumed)


def capture_state(frame, group):
    """The BoundaryState of a FrameDecode that has decoded exactly row groups 0 to group."""
    slices = frame.slices
    if group not in boundaries(frame.rows, slices):
        raise ValueError(f"row group {group} of {row_groups(frame.rows, slices)} is no boundary")
    if frame.failed or frame.next_row != (group + 1) * slices:
        raise ValueError(f"frame stands at row {frame.next_row}, not at the end of group {group}")
    states = []
    for s in range(slices):
        rows = slice_rows(frame.rows, slices, s)
        ended = not rows or rows[-1] < frame.next_row
        partitions = [] if ended else [partition_state(d) for d in frame.decoders[s]]
        states.append(SliceState(s, ended, frame.used[s], frame.result.ctus[s], partitions))
    properties = [int(value) for value in frame.properties.bottom_row(frame.next_row - 1)]
    return BoundaryState(group, states, properties)


def suspend_at(frame, group):
    """Decode a FrameDecode to the end of row group `group` and return its state.

    Returns None when the frame fails before the boundary. The suspension is
    then dropped, and frame.result is the frame's final result.
    """
    if frame.next_row > group * frame.slices:
        raise ValueError(f"frame at row {frame.next_row} is already past the start of "
                         f"group {group}")
    if group not in boundaries(frame.rows, frame.slices):
        raise ValueError(f"row group {group} of {row_groups(frame.rows, frame.slices)}"
                         " is no boundary")
    if not frame.decode_rows((group + 1) * frame.slices):
        return None
    return capture_state(frame, group)


# =============================================================================
# Restore
# =============================================================================
def restore_partition(decoder, saved):
    if saved.length != decoder.length:
        raise ValueError(f"partition {decoder.partition} saved with length {saved.length},"
                         f" declared {decoder.length}")
    base = CONTEXT_BASE[decoder.partition]
    for k, context in enumerate(decoder.contexts):
        context.p0, context.p1 = saved.estimates[base + k]
    if decoder.arith is not None:
        decoder.arith.restore(saved.range, saved.offset, saved.bits)


def resume_frame(memory, descriptor, state, output, bin_cap=None, max_width=MAX_FRAME_WIDTH):
    """Open a frame again and continue it from a saved BoundaryState.

    The header, length table and context image are read and checked again,
    as at a start. output is the FrameResult of the run that was suspended:
    its records are those already in the slices' regions, and its bins those
    already decoded. Returns a FrameDecode that stands at the next group's
    first row, or the FrameResult of an error found on the new reads.
    """
    frame = open_frame(memory, descriptor, bin_cap, max_width)
    if isinstance(frame, FrameResult):
        return frame
    slices = frame.slices
    if len(state.slices) != slices:
        raise ValueError(f"state of {len(state.slices)} slices for a frame of {slices}")
    if state.group not in boundaries(frame.rows, slices):
        raise ValueError(f"row group {state.group} is no boundary of the frame")
    if len(state.properties) != frame.width // 8:
        raise ValueError(f"{len(state.properties)} properties for width {frame.width}")
    for s, saved in enumerate(state.slices):
        rows = slice_rows(frame.rows, slices, s)
        if saved.ended != (not rows or rows[-1] < state.next_row):
            raise ValueError(f"slice {s} saved as ended {saved.ended}")
        if saved.committed_bytes != 8 * len(output.records[s]):
            raise ValueError(f"slice {s} committed {saved.committed_bytes} bytes, its region"
                             f" holds {8 * len(output.records[s])}")
        frame.result.records[s] = list(output.records[s])
        frame.result.ctus[s] = saved.committed_ctus
        frame.used[s] = saved.committed_bytes
        if not saved.ended:
            for decoder, partition in zip(frame.decoders[s], saved.partitions, strict=True):
                restore_partition(decoder, partition)
    line = (state.next_row * CTU_SIZE - 8) >> 3
    frame.properties.blocks[line] = state.properties
    frame.next_row = state.next_row
    frame.bins_before = output.bins
    return frame


# =============================================================================
# Cross-check
# =============================================================================
def decode_with_suspensions(memory, descriptor, groups, bin_cap=None, max_width=MAX_FRAME_WIDTH,
                            alter=None):
    """Decode a frame suspended at each row group of groups in turn and
    resumed from its saved state each time.

    alter, when given, gets a copy of each saved state and returns the state
    to resume from, so that the check itself can be tested. Returns the
    FrameResult and the list of states saved (shorter than groups when the
    frame fails before a boundary).
    """
    frame = open_frame(memory, descriptor, bin_cap, max_width)
    if isinstance(frame, FrameResult):
        return frame, []
    states = []
    for group in groups:
        state = suspend_at(frame, group)
        if state is None:
            return frame.result, states
        states.append(state)
        if alter is not None:
            state = alter(copy.deepcopy(state))
        frame = resume_frame(memory, descriptor, state, frame.result, bin_cap, max_width)
        if isinstance(frame, FrameResult):
            return frame, states
    frame.decode_rows(frame.rows)
    return frame.result, states


def completion_entry(result, descriptor):
    """The 64-byte completion entry of a frame's result."""
    size = (ENTRY_BYTES if descriptor.budget is None else
            reservation_bytes(descriptor.rows, descriptor.slices, descriptor.budget))
    outcome = FrameOutcome(0, 0, descriptor.tag, SLICE_COUNTS.index(descriptor.slices),
                           result.status, result.partition, result.row, result.column,
                           result.slice, size=size, records=result.records, ctus=result.ctus)
    return outcome.entry_bytes()


def compare_results(result, expected, descriptor):
    """Differences between a resumed and an uninterrupted result, as text."""
    problems = same_result(result, expected)
    if result.bins != expected.bins:
        problems.append(f"bins {result.bins} != {expected.bins}")
    if completion_entry(result, descriptor) != completion_entry(expected, descriptor):
        problems.append("completion entries differ")
    return problems


def resume_problems(memory, descriptor, groups, bin_cap=None, max_width=MAX_FRAME_WIDTH,
                    alter=None):
    """Compare the decode suspended at groups with the uninterrupted decode.

    Returns (problems, states), problems as text and empty when the two
    results agree in status, location, records, counts, bins and completion
    entry.
    """
    expected = decode_frame(memory, descriptor, bin_cap, max_width)
    result, states = decode_with_suspensions(memory, descriptor, groups, bin_cap, max_width,
                                             alter)
    return compare_results(result, expected, descriptor), states
