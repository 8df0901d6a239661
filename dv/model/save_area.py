# =============================================================================
# save_area.py
# Save area of a suspended frame, to bytes and back
# =============================================================================

from .coder import CONTEXT_BASE, CONTEXT_COUNT, IMAGE_WORDS, PARTITIONS
from .frame import MAX_FRAME_WIDTH
from .preempt import BoundaryState, PartitionState, SliceState
from .ring import GRANULE

# =============================================================================
# Layout
# =============================================================================
SAVE_GRANULES = 3
CONTEXT_BYTES = 1024
STATE_OFFSET = 8192
STATE_BYTES = 64
LINE_OFFSET = 8704
SLICES_MAX = 8
WORD_BYTES = 4

ESTIMATE_MASK = 0x7FFF
P1_SHIFT = 16
ENDED_BIT = 16
GROUP_SHIFT = 24
GROUP_MASK = 0xFF
CTUS_MASK = 0xFFFF
RANGE_MASK = 0x1FF
OFFSET_SHIFT = 16
OFFSET_MASK = 0x1FF
WORD_MASK = 0xFFFF_FFFF

# Words of a state block
WORD_COMMITTED_BYTES = 0
WORD_POSITION = 1
WORD_PARTITIONS = 2
STATE_WORDS = STATE_BYTES // WORD_BYTES

# A partition whose decoder never starts
IDLE_RANGE = 510


def line_words(width):
    """64-bit words of the line-buffer block for a frame width W."""
    return (width + 63) // 64


def property_bytes(width):
    return (width + 7) // 8


def area_bytes(max_width=MAX_FRAME_WIDTH):
    return LINE_OFFSET + 8 * line_words(max_width)


def context_offset(slice_index):
    return CONTEXT_BYTES * slice_index


def state_offset(slice_index):
    return STATE_OFFSET + STATE_BYTES * slice_index


def area_address(save_base):
    return save_base * GRANULE


def default_layout():
    """Image indices of each partition's contexts, in context order."""
    return [list(range(CONTEXT_BASE[p], CONTEXT_BASE[p] + CONTEXT_COUNT[p]))
            for p in range(PARTITIONS)]


def _words_to_bytes(words):
    return b"".join((w & WORD_MASK).to_bytes(WORD_BYTES, "little") for w in words)


def _bytes_to_words(data):
    return [int.from_bytes(data[k:k + WORD_BYTES], "little")
            for k in range(0, len(data), WORD_BYTES)]


# =============================================================================
# State to bytes
# =============================================================================
def context_block(saved):
    """1024 bytes: word i holds the estimates of image index i, or zero."""
    words = [0] * IMAGE_WORDS
    for partition in saved.partitions:
        for index, (p0, p1) in partition.estimates.items():
            if not 0 <= index < IMAGE_WORDS:
                raise ValueError(f"slice {saved.index}: image index {index}")
            if not (0 <= p0 <= ESTIMATE_MASK and 0 <= p1 <= ESTIMATE_MASK):
                raise ValueError(f"slice {saved.index}: estimates {p0}, {p1} of index {index}")
            words[index] = p0 | p1 << P1_SHIFT
    return _words_to_bytes(words)


def state_words(saved, group):
    """The sixteen words of a slice's state block."""
    if not 0 <= group <= GROUP_MASK:
        raise ValueError(f"row group {group}")
    if not 0 <= saved.committed_ctus <= CTUS_MASK:
        raise ValueError(f"slice {saved.index}: {saved.committed_ctus} committed CTUs")
    words = [0] * STATE_WORDS
    words[WORD_COMMITTED_BYTES] = saved.committed_bytes & WORD_MASK
    words[WORD_POSITION] = (saved.committed_ctus | int(saved.ended) << ENDED_BIT
                            | group << GROUP_SHIFT)
    if saved.ended:
        return words
    if len(saved.partitions) != PARTITIONS:
        raise ValueError(f"slice {saved.index}: {len(saved.partitions)} partitions")
    for p, partition in enumerate(saved.partitions):
        if not (0 <= partition.range <= RANGE_MASK and 0 <= partition.offset <= OFFSET_MASK):
            raise ValueError(f"slice {saved.index} partition {p}: range {partition.range}"
                             f" offset {partition.offset}")
        words[WORD_PARTITIONS + 2 * p] = partition.bits & WORD_MASK
        words[WORD_PARTITIONS + 2 * p + 1] = partition.range | partition.offset << OFFSET_SHIFT
    return words


def line_block(properties, width):
    """ceil(W / 64) 64-bit words: one property a byte, zero past ceil(W / 8)."""
    if len(properties) != property_bytes(width):
        raise ValueError(f"{len(properties)} properties for width {width}")
    if any(not 0 <= value <= 0xFF for value in properties):
        raise ValueError("property outside a byte")
    data = bytes(properties)
    return data + bytes(8 * line_words(width) - len(data))


def save_blocks(state, width, max_width=MAX_FRAME_WIDTH):
    """Every block written at a suspension, as (offset from the area, bytes).

    Context blocks come first for the slices that have not ended, then the
    state block of every slice of the frame, then the line-buffer block.
    """
    slices = len(state.slices)
    if slices not in (1, 2, 4, 8):
        raise ValueError(f"{slices} slices")
    if not 8 <= width <= max_width:
        raise ValueError(f"width {width} for MAX_WIDTH {max_width}")
    blocks = []
    for saved in state.slices:
        if not saved.ended:
            blocks.append((context_offset(saved.index), context_block(saved)))
    for saved in state.slices:
        blocks.append((state_offset(saved.index), _words_to_bytes(state_words(saved, state.group))))
    blocks.append((LINE_OFFSET, line_block(state.properties, width)))
    return blocks


def save_words(state, width, max_width=MAX_FRAME_WIDTH):
    """Every 32-bit word written, as {offset from the area: word}."""
    words = {}
    for offset, data in save_blocks(state, width, max_width):
        for k, word in enumerate(_bytes_to_words(data)):
            words[offset + WORD_BYTES * k] = word
    return words


def save_image(state, width, max_width=MAX_FRAME_WIDTH, fill=0):
    """The whole area after a save, with unwritten bytes set to fill."""
    image = bytearray([fill]) * area_bytes(max_width)
    for offset, data in save_blocks(state, width, max_width):
        image[offset:offset + len(data)] = data
    return bytes(image)


# =============================================================================
# Bytes to state
# =============================================================================
def parse_save_area(data, lengths, width, layout=None, max_width=MAX_FRAME_WIDTH):
    """The BoundaryState held by a save area.

    data is the area from its first byte (at least area_bytes(max_width)
    bytes), lengths[s][p] the declared substream lengths of the frame's
    slices, and layout[p] the image indices of partition p's contexts
    (default_layout() when None). Raises ValueError where a field that the
    layout gives as zero is not, where the slices disagree on the row group,
    or where a partition of length zero holds other than 510, 0 and 0.
    """
    layout = default_layout() if layout is None else layout
    slices = len(lengths)
    if slices not in (1, 2, 4, 8):
        raise ValueError(f"{slices} slices")
    if len(data) < area_bytes(max_width):
        raise ValueError(f"{len(data)} bytes, the area holds {area_bytes(max_width)}")
    groups = set()
    states = []
    for s in range(slices):
        words = _bytes_to_words(data[state_offset(s):state_offset(s) + STATE_BYTES])
        position = words[WORD_POSITION]
        if position & ~(CTUS_MASK | 1 << ENDED_BIT | GROUP_MASK << GROUP_SHIFT):
            raise ValueError(f"slice {s}: word 1 {position:#010x} has reserved bits set")
        groups.add(position >> GROUP_SHIFT)
        ended = bool(position >> ENDED_BIT & 1)
        saved = SliceState(s, ended, words[WORD_COMMITTED_BYTES], position & CTUS_MASK)
        if ended:
            if any(words[WORD_PARTITIONS:]):
                raise ValueError(f"slice {s} has ended, and its words 2 to 15 are not zero")
            states.append(saved)
            continue
        if any(words[WORD_PARTITIONS + 2 * PARTITIONS:]):
            raise ValueError(f"slice {s}: words 12 to 15 are not zero")
        context_words = _bytes_to_words(
            data[context_offset(s):context_offset(s) + CONTEXT_BYTES])
        used = {index for indices in layout for index in indices}
        for index, word in enumerate(context_words):
            if index not in used and word:
                raise ValueError(f"slice {s}: unused image index {index} holds {word:#010x}")
            if word & ~(ESTIMATE_MASK | ESTIMATE_MASK << P1_SHIFT):
                raise ValueError(f"slice {s}: image index {index} holds {word:#010x}")
        for p in range(PARTITIONS):
            bits = words[WORD_PARTITIONS + 2 * p]
            coder = words[WORD_PARTITIONS + 2 * p + 1]
            if coder & ~(RANGE_MASK | OFFSET_MASK << OFFSET_SHIFT):
                raise ValueError(f"slice {s} partition {p}: word {coder:#010x} has reserved"
                                 " bits set")
            range_value, offset = coder & RANGE_MASK, coder >> OFFSET_SHIFT & OFFSET_MASK
            if lengths[s][p] == 0 and (range_value, offset, bits) != (IDLE_RANGE, 0, 0):
                raise ValueError(f"slice {s} partition {p} of length zero saved as"
                                 f" {range_value}, {offset}, {bits}")
            estimates = {index: (context_words[index] & ESTIMATE_MASK,
                                 context_words[index] >> P1_SHIFT & ESTIMATE_MASK)
                         for index in layout[p]}
            saved.partitions.append(PartitionState(lengths[s][p], estimates, range_value,
                                                   offset, bits))
        states.append(saved)
    if len(groups) != 1:
        raise ValueError(f"slices name the row groups {sorted(groups)}")
    line = data[LINE_OFFSET:LINE_OFFSET + 8 * line_words(width)]
    if any(line[property_bytes(width):]):
        raise ValueError(f"line-buffer bytes past {property_bytes(width)} are not zero")
    return BoundaryState(groups.pop(), states, list(line[:property_bytes(width)]))
