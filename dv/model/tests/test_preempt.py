# =============================================================================
# test_preempt.py
# Suspend and resume at row-group boundaries against uninterrupted decodes
# =============================================================================

import copy

import pytest

from dv.model import corrupt
from dv.model.arith import RANGE_INIT
from dv.model.coder import CONTEXT_BASE, PARTITIONS, CtuEncoder, PartitionEncoder
from dv.model.corrupt import DEFAULT_CONTEXT_ADDRESS, make_case, same_result
from dv.model.errors import BUDGET, OK, OVERRUN
from dv.model.frame import decode_frame, encode_frame, open_frame
from dv.model.generate import generate_picture
from dv.model.preempt import (boundaries, compare_results, decode_with_suspensions,
                              resume_frame, resume_problems, row_groups, suspend_at)
from dv.model.syntax import PropertyMap, ctu_columns, property_depth

# Width, height and slice count. Heights that are not a multiple of 64 give a
# partial last row, and row counts that are not a multiple of S give slices
# that end in different row groups.
FRAMES = [(1920, 4 * 64, 1), (3840, 3 * 64 - 8, 1), (1920, 7 * 64, 2), (3840, 5 * 64 - 16, 2),
          (1920, 10 * 64 - 40, 4), (3840, 9 * 64, 4), (1920, 19 * 64, 8),
          (3840, 17 * 64 - 24, 8)]


def clean_case(width, height, slices, preset="coarse", seed=1):
    picture = generate_picture(width, height, slices, seed=seed, params=preset)
    return make_case(encode_frame(picture, DEFAULT_CONTEXT_ADDRESS))


@pytest.fixture(scope="module", params=FRAMES, ids=[f"{w}x{h}_s{s}" for w, h, s in FRAMES])
def case(request):
    width, height, slices = request.param
    return clean_case(width, height, slices, seed=width + height + slices)


# =============================================================================
# Independent state
# =============================================================================
def encoder_states(encoded, groups):
    """The state at the end of each row group of groups as the encoder sees it.

    Returns {group: (slices, properties)}, with slices[s] None for an ended
    slice and otherwise (committed bytes, committed CTUs, partitions), each
    partition as (estimates, range, bits). The encoder's range follows the
    decoder's bin by bin, and its position is the decoder's bit count.
    """
    picture = encoded.picture
    width, height, slices = picture.width, picture.height, picture.slices
    columns = ctu_columns(width)
    properties = PropertyMap(width, height)
    encoders = [[PartitionEncoder(p, picture.context_words) for p in range(PARTITIONS)]
                for _ in range(slices)]
    coder = CtuEncoder(width, height, properties)
    committed = [[0, 0] for _ in range(slices)]
    states = {}
    for row in range((max(groups) + 1) * slices):
        s = row % slices
        for column in range(columns):
            coder.encode(picture.ctus[(row, column)], encoders[s])
            committed[s][0] += 8 * len(encoded.records_of(row, column))
            committed[s][1] += 1
        group = row // slices
        if row % slices != slices - 1 or group not in groups:
            continue
        next_row = row + 1
        slice_states = []
        for t in range(slices):
            if max(range(t, encoded.rows, slices)) < next_row:
                slice_states.append(None)
                continue
            partitions = []
            for p, encoder in enumerate(encoders[t]):
                estimates = {CONTEXT_BASE[p] + k: (c.p0, c.p1)
                             for k, c in enumerate(encoder.contexts)}
                coded = encoded.table[t][p][1] > 0
                partitions.append((estimates, encoder.arith.range if coded else RANGE_INIT,
                                   encoder.arith.position if coded else 0))
            slice_states.append((committed[t][0], committed[t][1], partitions))
        states[group] = (slice_states, [int(v) for v in properties.bottom_row(row)])
    return states


def check_state(state, encoded, expected):
    """Bounds of a saved state, and its fields against the encoder's."""
    expected_slices, expected_properties = expected
    assert len(state.properties) == encoded.width // 8
    assert state.properties == expected_properties
    assert all(0 <= value < 16 for value in state.properties)
    for s, saved in enumerate(state.slices):
        assert saved.index == s
        records = sum(len(encoded.records_of(r, c)) for r in range(s, state.next_row, len(
            state.slices)) for c in range(ctu_columns(encoded.width)))
        assert saved.committed_bytes == 8 * records
        assert saved.committed_ctus == len(range(s, state.next_row, len(state.slices))) * (
            ctu_columns(encoded.width))
        if expected_slices[s] is None:
            assert saved.ended and saved.partitions == []
            continue
        committed_bytes, committed_ctus, partitions = expected_slices[s]
        assert not saved.ended
        assert (saved.committed_bytes, saved.committed_ctus) == (committed_bytes, committed_ctus)
        assert len(saved.partitions) == PARTITIONS
        for p, (partition, (estimates, range_value, bits)) in enumerate(
                zip(saved.partitions, partitions)):
            length = encoded.table[s][p][1]
            assert partition.length == length
            assert 256 <= partition.range <= 510
            assert 0 <= partition.offset < partition.range
            if length:
                assert 9 <= partition.bits <= 8 * length
            else:
                assert (partition.range, partition.offset, partition.bits) == (510, 0, 0)
            assert all(0 <= e <= 32767 for pair in partition.estimates.values() for e in pair)
            assert (partition.estimates, partition.range, partition.bits) == (
                estimates, range_value, bits), f"slice {s} partition {p}"


# =============================================================================
# Clean frames
# =============================================================================
def test_suspended_at_every_boundary_in_turn(case):
    encoded = case.encoded
    groups = boundaries(encoded.rows, encoded.slices)
    assert len(groups) >= 2
    problems, states = resume_problems(case.memory, case.descriptor, groups)
    assert not problems, problems
    assert [state.group for state in states] == groups
    expected = encoder_states(encoded, groups)
    for state in states:
        check_state(state, encoded, expected[state.group])
    # The resumed output is the encoder's own, not only the decoder's twice
    result, _ = decode_with_suspensions(case.memory, case.descriptor, groups)
    assert result.status == OK and result.records == encoded.records


def test_each_boundary_alone(case):
    encoded = case.encoded
    for group in boundaries(encoded.rows, encoded.slices):
        problems, states = resume_problems(case.memory, case.descriptor, [group])
        assert not problems, f"boundary {group}: {problems}"
        assert len(states) == 1 and states[0].group == group
        # Every slice that owns a row after the boundary decodes more records
        result, _ = decode_with_suspensions(case.memory, case.descriptor, [group])
        for saved, records in zip(states[0].slices, result.records):
            assert saved.ended == (8 * len(records) == saved.committed_bytes)


def test_slices_end_in_different_groups():
    # Rows 0 to 3 form group 0 and rows 4 and 5 group 1, so slices 2 and 3 end at boundary 0
    case = clean_case(320, 6 * 64 - 24, 4, preset="typical", seed=5)
    encoded = case.encoded
    assert boundaries(encoded.rows, 4) == [0]
    problems, states = resume_problems(case.memory, case.descriptor, [0])
    assert not problems, problems
    state = states[0]
    assert [saved.ended for saved in state.slices] == [False, False, True, True]
    for s in (2, 3):
        assert state.slices[s].committed_ctus == encoded.ctu_counts[s]
        assert state.slices[s].committed_bytes == 8 * len(encoded.records[s])
    check_state(state, encoded, encoder_states(encoded, [0])[0])


@pytest.mark.parametrize("width,height,slices", [(1920, 3 * 64, 8), (3840, 4 * 64, 4),
                                                 (1920, 64, 1), (3840, 2 * 64 - 8, 2)])
def test_no_boundary_in_one_row_group(width, height, slices):
    # Fewer rows than slices, or exactly one row group: the last group is never a boundary
    case = clean_case(width, height, slices)
    assert row_groups(case.encoded.rows, slices) == 1
    assert boundaries(case.encoded.rows, slices) == []
    frame = open_frame(case.memory, case.descriptor)
    with pytest.raises(ValueError):
        suspend_at(frame, 0)
    problems, states = resume_problems(case.memory, case.descriptor, [])
    assert not problems and states == []


def test_widest_frame():
    case = clean_case(8192, 3 * 64, 2, seed=8)
    problems, states = resume_problems(case.memory, case.descriptor, [0])
    assert not problems, problems
    assert len(states[0].properties) == 1024
    check_state(states[0], case.encoded, encoder_states(case.encoded, [0])[0])


# =============================================================================
# Errors
# =============================================================================
def test_error_after_the_boundaries():
    # Slice 0's last CTU lies in the last group, so every boundary comes before its OVERRUN
    case = clean_case(640, 9 * 64, 2, preset="typical", seed=12)
    length = case.table_entry(0, 2)[1]
    variant = corrupt.truncated(case, 0, 2, 1)
    assert variant.independent.status == OVERRUN
    assert variant.independent.row >= 2 * (row_groups(9, 2) - 1)
    groups = boundaries(9, 2)
    problems, states = resume_problems(variant.memory, variant.descriptor, groups)
    assert not problems, problems
    assert len(states) == len(groups)
    assert states[-1].slices[0].partitions[2].length == length - 1
    result, _ = decode_with_suspensions(variant.memory, variant.descriptor, groups)
    assert not same_result(result, variant.independent)


def test_error_before_a_boundary_drops_the_suspension():
    case = clean_case(640, 9 * 64, 2, preset="typical", seed=12)
    # Cut slice 1's partition 3 inside row group 1 (rows 2 and 3)
    stats = case.encoded.ctu_stats
    bits = stats[(3, 4)][3][1]
    variant = corrupt.truncated(case, 1, 3, case.table_entry(1, 3)[1] - bits // 8)
    expected = variant.independent
    assert expected.status == OVERRUN and expected.row // 2 == 1
    problems, states = resume_problems(variant.memory, variant.descriptor, [0, 1, 2])
    assert not problems, problems
    assert [state.group for state in states] == [0]
    result, _ = decode_with_suspensions(variant.memory, variant.descriptor, [0, 1, 2])
    assert not same_result(result, expected)


def test_budget_continues_from_the_committed_bytes():
    case = clean_case(640, 9 * 64, 2, preset="typical", seed=12)
    variant = corrupt.budget_limited(case, 0)
    expected = variant.independent
    assert expected.status == BUDGET
    groups = [g for g in boundaries(9, 2) if (g + 1) * 2 <= expected.row]
    assert groups
    problems, states = resume_problems(variant.memory, variant.descriptor, groups)
    assert not problems, problems
    assert len(states) == len(groups)
    result, _ = decode_with_suspensions(variant.memory, variant.descriptor, groups)
    assert not same_result(result, expected)


# =============================================================================
# The check itself
# =============================================================================
def corrupt_offset(state):
    partition = state.slices[0].partitions[4]
    partition.offset += 1 if partition.offset + 1 < partition.range else -1
    return state


def corrupt_estimate(state):
    # Slice 0's first bin after the boundary is the depth-0 split flag of a whole
    # CTU at column 0, whose context counts only the depth above. Complementing
    # both estimates swaps its most probable symbol.
    k = CONTEXT_BASE[0] + int(property_depth(state.properties[0]) > 0)
    partition = state.slices[0].partitions[0]
    p0, p1 = partition.estimates[k]
    partition.estimates[k] = (32767 - p0, 32767 - p1)
    return state


def corrupt_properties(state):
    state.properties = [value ^ 0x3 for value in state.properties]
    return state


@pytest.mark.parametrize("alter", [corrupt_offset, corrupt_estimate, corrupt_properties])
def test_check_fails_on_a_corrupted_state(alter):
    case = clean_case(200, 7 * 64, 4, preset="typical", seed=3)
    problems, states = resume_problems(case.memory, case.descriptor, [0], alter=lambda s: s)
    assert not problems and len(states) == 1
    problems, _ = resume_problems(case.memory, case.descriptor, [0], alter=alter)
    assert problems, f"{alter.__name__} went unnoticed"


def test_resume_refuses_a_state_that_does_not_fit():
    case = clean_case(200, 7 * 64, 4, preset="typical", seed=3)
    frame = open_frame(case.memory, case.descriptor)
    state = suspend_at(frame, 0)
    output = frame.result
    expected = decode_frame(case.memory, case.descriptor)

    def resumed(state_change):
        changed = copy.deepcopy(state)
        state_change(changed)
        return resume_frame(case.memory, case.descriptor, changed, output)

    for change in (lambda s: setattr(s.slices[0].partitions[1], "range", 255),
                   lambda s: setattr(s.slices[0].partitions[1], "offset",
                                     s.slices[0].partitions[1].range),
                   lambda s: setattr(s.slices[1].partitions[0], "bits",
                                     8 * s.slices[1].partitions[0].length + 1),
                   lambda s: setattr(s.slices[3], "ended", not s.slices[3].ended),
                   lambda s: setattr(s.slices[2], "committed_bytes",
                                     s.slices[2].committed_bytes + 8),
                   lambda s: s.properties.pop()):
        with pytest.raises(ValueError):
            resumed(change)
    frame = resumed(lambda s: None)
    frame.decode_rows(frame.rows)
    assert not compare_results(frame.result, expected, case.descriptor)
