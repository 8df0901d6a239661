# =============================================================================
# test_save_area.py
# Save-area layout of suspended frames and resume from it
# =============================================================================

import copy
import struct

import pytest

from dv.model.coder import CONTEXT_BASE, CONTEXT_COUNT, IMAGE_WORDS, PARTITIONS
from dv.model.frame import open_frame
from dv.model.preempt import boundaries, decode_with_suspensions, resume_problems, suspend_at
from dv.model.ring import GRANULE
from dv.model.save_area import (CONTEXT_BYTES, LINE_OFFSET, SAVE_GRANULES, STATE_BYTES,
                                STATE_OFFSET, area_bytes, context_offset, line_words,
                                parse_save_area, property_bytes, save_blocks, save_image,
                                save_words, state_offset)
from dv.model.tests.test_preempt import clean_case
from dv.model.tests.test_syntax import defines

# Width, slice count and CTU rows. Every frame has at least two boundaries,
# and where the row count leaves the last group short, some slices have
# ended at the last boundary.
FRAMES = [(width, slices, rows) for slices, rows in ((1, 4), (2, 5), (4, 9), (8, 17))
          for width in (1920, 3840, 8192)]

# A slice's state block as sixteen words
STATE_FORMAT = "<16I"


def lengths_of(encoded):
    return [[encoded.table[s][p][1] for p in range(PARTITIONS)] for s in range(encoded.slices)]


def through_memory(case, width, max_width=8192, fill=0xA5):
    """A state change that writes the state to a save area and reads it back.

    Bytes the save leaves alone hold fill, so that a parse that reads them
    goes wrong.
    """
    lengths = lengths_of(case.encoded)

    def change(state):
        image = save_image(state, width, max_width, fill)
        return parse_save_area(image, lengths, width, max_width=max_width)
    return change


def states_of(case, groups):
    _, states = decode_with_suspensions(case.memory, case.descriptor, groups)
    assert [state.group for state in states] == groups
    return states


@pytest.fixture(scope="module", params=FRAMES, ids=[f"w{w}_s{s}_r{r}" for w, s, r in FRAMES])
def frame(request):
    width, slices, rows = request.param
    return clean_case(width, 64 * rows, slices, seed=width // 64 + 10 * slices + rows)


# =============================================================================
# Sizes and the shared defines
# =============================================================================
def test_layout_constants_match_the_defines():
    values = defines()
    assert values["JK_SAVE_GRANULES"] == SAVE_GRANULES
    assert values["JK_SAVE_CONTEXT_BYTES"] == CONTEXT_BYTES
    assert values["JK_SAVE_STATE_OFFSET"] == STATE_OFFSET
    assert values["JK_SAVE_STATE_BYTES"] == STATE_BYTES
    assert values["JK_SAVE_LINE_OFFSET"] == LINE_OFFSET
    assert values["JK_MAX_FRAME_WIDTH"] == 8192


@pytest.mark.parametrize("max_width,size", [(8192, 9728), (1920, 8944), (64, 8712),
                                            (4100, 9224)])
def test_area_size(max_width, size):
    assert area_bytes(max_width) == size
    assert size <= SAVE_GRANULES * GRANULE


def test_blocks_do_not_overlap():
    # Eight context blocks end where the state blocks start, and eight state
    # blocks where the line buffer starts
    assert context_offset(7) + CONTEXT_BYTES == STATE_OFFSET
    assert state_offset(7) + STATE_BYTES == LINE_OFFSET
    assert LINE_OFFSET + 8 * line_words(8192) == area_bytes(8192)


# =============================================================================
# Round trip and resume
# =============================================================================
def test_round_trip_at_every_boundary(frame):
    encoded = frame.encoded
    groups = boundaries(encoded.rows, encoded.slices)
    assert len(groups) >= 2
    states = states_of(frame, groups)
    change = through_memory(frame, encoded.width)
    for state in states:
        parsed = change(copy.deepcopy(state))
        assert parsed == state, f"boundary {state.group}"
        # Every written byte lies inside the area
        for offset, data in save_blocks(state, encoded.width):
            assert 0 <= offset and offset + len(data) <= area_bytes(8192)


def test_resume_from_the_save_area(frame):
    encoded = frame.encoded
    groups = boundaries(encoded.rows, encoded.slices)
    problems, states = resume_problems(frame.memory, frame.descriptor, groups,
                                       alter=through_memory(frame, encoded.width))
    assert not problems, problems
    assert len(states) == len(groups)


def test_each_boundary_alone_through_memory():
    case = clean_case(3840, 64 * 9, 2, preset="typical", seed=77)
    change = through_memory(case, 3840)
    for group in boundaries(9, 2):
        problems, states = resume_problems(case.memory, case.descriptor, [group], alter=change)
        assert not problems, f"boundary {group}: {problems}"


def test_save_area_of_a_small_build():
    # MAX_WIDTH 1920: the area is 8,944 bytes and a full-width frame fills its line block
    case = clean_case(1920, 64 * 5, 2, seed=19)
    states = states_of(case, [0, 1])
    for state in states:
        image = save_image(state, 1920, 1920, fill=0x5A)
        assert len(image) == 8944
        assert parse_save_area(image, lengths_of(case.encoded), 1920, max_width=1920) == state
    problems, _ = resume_problems(case.memory, case.descriptor, [0, 1],
                                  alter=through_memory(case, 1920, 1920))
    assert not problems, problems


# =============================================================================
# Fields, against the layout and not the parser
# =============================================================================
def state_block_words(state, width, s):
    image = save_image(state, width)
    return struct.unpack(STATE_FORMAT, image[state_offset(s):state_offset(s) + STATE_BYTES])


def test_fields_of_a_running_slice():
    case = clean_case(640, 64 * 9, 2, preset="typical", seed=12)
    state = states_of(case, [2])[0]
    image = save_image(state, 640)
    words = save_words(state, 640)
    for s, saved in enumerate(state.slices):
        assert not saved.ended
        block = state_block_words(state, 640, s)
        assert block[0] == saved.committed_bytes
        assert block[1] == saved.committed_ctus | 2 << 24
        assert saved.committed_ctus == 3 * 10
        for p, partition in enumerate(saved.partitions):
            assert block[2 + 2 * p] == partition.bits
            assert block[3 + 2 * p] == partition.range | partition.offset << 16
        assert block[12:] == (0, 0, 0, 0)
        contexts = struct.unpack("<256I", image[context_offset(s):context_offset(s) + 1024])
        used = set()
        for p, partition in enumerate(saved.partitions):
            for k in range(CONTEXT_COUNT[p]):
                index = CONTEXT_BASE[p] + k
                p0, p1 = partition.estimates[index]
                assert contexts[index] == p0 | p1 << 16
                assert contexts[index] & 0x8000_8000 == 0
                used.add(index)
        assert all(contexts[i] == 0 for i in range(IMAGE_WORDS) if i not in used)
        assert words[context_offset(s) + 4 * CONTEXT_BASE[2]] == contexts[CONTEXT_BASE[2]]
    # Only the blocks of the two slices and the line buffer are written
    assert set(words) == ({context_offset(s) + 4 * i for s in range(2) for i in range(256)}
                          | {state_offset(s) + 4 * i for s in range(2) for i in range(16)}
                          | {LINE_OFFSET + 4 * i for i in range(2 * line_words(640))})


def test_zero_length_partitions():
    # All-skip CTUs leave partitions 2 to 4 empty, whose decoders never start
    case = clean_case(640, 64 * 6, 2, preset="skip", seed=4)
    lengths = lengths_of(case.encoded)
    assert all(lengths[s][p] == 0 for s in range(2) for p in (2, 3, 4))
    assert all(lengths[s][p] > 0 for s in range(2) for p in (0, 1))
    state = states_of(case, [0])[0]
    for s in range(2):
        block = state_block_words(state, 640, s)
        for p in (2, 3, 4):
            assert block[2 + 2 * p] == 0
            assert block[3 + 2 * p] == 510
        for p in (0, 1):
            assert block[2 + 2 * p] >= 9
    problems, _ = resume_problems(case.memory, case.descriptor, [0, 1],
                                  alter=through_memory(case, 640))
    assert not problems, problems
    # A parse refuses a partition of length zero saved as a started decoder
    image = bytearray(save_image(state, 640))
    struct.pack_into("<I", image, state_offset(1) + 4 * (3 + 2 * 4), 509)
    with pytest.raises(ValueError):
        parse_save_area(bytes(image), lengths, 640)


def test_ended_slices():
    # Rows 0 to 3 form group 0 and rows 4 and 5 group 1, so slices 2 and 3 end at boundary 0
    case = clean_case(320, 6 * 64 - 24, 4, preset="typical", seed=5)
    state = states_of(case, [0])[0]
    assert [saved.ended for saved in state.slices] == [False, False, True, True]
    offsets = [offset for offset, _ in save_blocks(state, 320)]
    assert context_offset(0) in offsets and context_offset(1) in offsets
    assert context_offset(2) not in offsets and context_offset(3) not in offsets
    for s in (2, 3):
        block = state_block_words(state, 320, s)
        assert block[0] == state.slices[s].committed_bytes
        assert block[1] == state.slices[s].committed_ctus | 1 << 16
        assert block[2:] == (0,) * 14
    # The unwritten context blocks are never read
    image = save_image(state, 320, fill=0xFF)
    assert parse_save_area(image, lengths_of(case.encoded), 320) == state
    problems, _ = resume_problems(case.memory, case.descriptor, [0],
                                  alter=through_memory(case, 320))
    assert not problems, problems


def test_line_block_of_a_narrow_frame():
    # Width 200: four 64-bit words, of which bytes 25 to 31 are zero
    case = clean_case(200, 7 * 64, 4, preset="typical", seed=3)
    state = states_of(case, [0])[0]
    assert property_bytes(200) == 25 and line_words(200) == 4
    (offset, data), = [(o, d) for o, d in save_blocks(state, 200) if o == LINE_OFFSET]
    assert data == bytes(state.properties) + bytes(7)
    image = bytearray(save_image(state, 200))
    assert parse_save_area(bytes(image), lengths_of(case.encoded), 200) == state
    image[LINE_OFFSET + 25] = 1
    with pytest.raises(ValueError):
        parse_save_area(bytes(image), lengths_of(case.encoded), 200)


def test_row_group_in_word_one():
    case = clean_case(256, 64 * 12, 1, seed=6)
    frame = open_frame(case.memory, case.descriptor)
    for group in (0, 5, 10):
        state = suspend_at(frame, group)
        block = state_block_words(state, 256, 0)
        assert block[1] >> 24 == group
        assert block[1] & 0xFFFF == 4 * (group + 1)


# =============================================================================
# Parse refusals
# =============================================================================
def test_parse_refuses_fields_that_must_be_zero():
    case = clean_case(200, 7 * 64, 4, preset="typical", seed=3)
    state = states_of(case, [0])[0]
    lengths = lengths_of(case.encoded)
    clean = save_image(state, 200)
    assert parse_save_area(clean, lengths, 200) == state
    for offset, value in ((state_offset(0) + 4, 1 << 20),          # word 1, bit 20
                          (state_offset(1) + 4 * 12, 1),            # word 12
                          (state_offset(2) + 4 * 3, 1 << 15),       # R/V word, bit 15
                          (context_offset(0) + 4 * 15, 1),          # unused index 15
                          (context_offset(1) + 4 * CONTEXT_BASE[1], 1 << 15)):  # bit 15
        image = bytearray(clean)
        word = struct.unpack_from("<I", image, offset)[0]
        struct.pack_into("<I", image, offset, word | value)
        with pytest.raises(ValueError):
            parse_save_area(bytes(image), lengths, 200)
    # The slices must name one row group
    image = bytearray(clean)
    image[state_offset(3) + 7] = 1
    with pytest.raises(ValueError):
        parse_save_area(bytes(image), lengths, 200)
