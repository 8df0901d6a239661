# =============================================================================
# cases_stream_rules.py
# Top-level cases of the bin cap and header rules
# =============================================================================
"""Cases of the bin cap, of a header that fails after its first slice and of
stop points in a slice's last CTU.

The header tests list the context images that no read may touch in tb.cfg:
unread_ranges gives their number, and unread_base_K and unread_bytes_K the
byte address and size of range K.
"""

import numpy as np

from dv.model import corrupt
from dv.model.casefile import ChannelJob, FrameJob, align, build_system
from dv.model.coder import CTX_MERGE_IDX, PARTITIONS, CtuEncoder, PartitionEncoder
from dv.model.errors import BINCAP, HEADER, LOCATION_FRAME, OK, READ, SYNTAX, TERMINATE
from dv.model.frame import (HEADER_BYTES, IMAGE_BYTES, TABLE_ENTRY_BYTES, TABLE_OFFSET,
                            build_frame, encode_picture, parse_header, table_end)
from dv.model.generate import default_context_words, generate_picture, with_parameters
from dv.model.ring import GRANULE, unpack_descriptor
from dv.model.syntax import (INTER, SCANS, SKIP, CodingTreeUnit, CodingUnit, Picture,
                             PropertyMap, QuadNode, TransformNode, ctu_columns, ctu_rows)


def picture(width, height, slices, seed, preset="typical"):
    return generate_picture(width, height, slices, seed=seed, params=preset)


def statuses(system, channel=0):
    return [o.status for o in system.outcomes[channel]]


def good_channel(count, seed, shape=(192, 128, 2)):
    return ChannelJob([FrameJob(picture(*shape, seed + k)) for k in range(count)])


def rebuilt(case, name, substreams, **layout):
    """The case with its frame laid out again from the given substreams."""
    encoded = case.encoded
    data, _ = build_frame(encoded.width, encoded.height, encoded.slices, substreams,
                          encoded.context_address, **layout)
    # The case keeps a frame's place up to the granule after its end
    address = case.descriptor.address
    room = align(address + len(case.frame) + 64, GRANULE) - address
    if len(data) > room:
        raise ValueError(f"{name}: {len(data)} bytes do not fit the frame's {room}")
    variant = case.copy(name)
    variant.set_frame(data)
    return variant


# =============================================================================
# Bin cap
# =============================================================================
# Bin kinds of the sweep. Partition 1 also names the merge index (its first
# bin is a context bin, the others bypass) and the suffix of a motion vector
# difference's Exp-Golomb code.
KINDS = {
    0: ("context", "terminate"),
    1: ("context", "bypass", "terminate", "merge_index", "mvd_suffix"),
    2: ("context", "bypass", "terminate"),
    3: ("context", "terminate"),
    4: ("context", "bypass", "terminate"),
}


class LabelingEncoder(PartitionEncoder):
    """A partition encoder that names the kind of every bin it codes."""

    def __init__(self, partition, words):
        super().__init__(partition, words)
        self.labels = []
        self.element = None
        self.in_exp_golomb = False

    def context(self, k, value):
        self.labels.append(self.element or "context")
        super().context(k, value)

    def bypass(self, value):
        self.labels.append(self.element or "bypass")
        super().bypass(value)

    def terminate(self):
        self.labels.append("terminate")
        super().terminate()

    def truncated_unary(self, value, maximum, contexts):
        merge = self.partition == 1 and contexts(0) == CTX_MERGE_IDX
        if merge:
            self.element = "merge_index"
        super().truncated_unary(value, maximum, contexts)
        if merge:
            self.element = None

    def exp_golomb(self, value, k):
        self.in_exp_golomb = True
        super().exp_golomb(value, k)
        self.in_exp_golomb = False

    def bypass_bits(self, value, count):
        suffix = self.partition == 1 and self.in_exp_golomb
        if suffix:
            self.element = "mvd_suffix"
        super().bypass_bits(value, count)
        if suffix:
            self.element = None


def bin_labels(pic):
    """(row, column) -> per partition, the kind of every bin of the CTU, in
    raster order, as the encoder codes them (terminate bins included)."""
    rows, columns = ctu_rows(pic.height), ctu_columns(pic.width)
    encoders = [[LabelingEncoder(p, pic.context_words) for p in range(PARTITIONS)]
                for _ in range(pic.slices)]
    coder = CtuEncoder(pic.width, pic.height, PropertyMap(pic.width, pic.height))
    labels = {}
    for row in range(rows):
        slice_encoders = encoders[row % pic.slices]
        for column in range(columns):
            before = [len(e.labels) for e in slice_encoders]
            coder.encode(pic.ctus[(row, column)], slice_encoders)
            if row + pic.slices >= rows and column == columns - 1:
                for encoder in slice_encoders:
                    if encoder.bins > 0:
                        encoder.terminate()
            labels[(row, column)] = [e.labels[b:] for e, b in zip(slice_encoders, before)]
    return labels


def first_over_cap(labels, cap):
    """CTU, partition and kind of the first bin over the cap, in the order
    of the Bitstream Format's result rule, or None."""
    for ctu in sorted(labels):
        for p, kinds in enumerate(labels[ctu]):
            if len(kinds) > cap:
                return ctu, p, kinds[cap]
    return None


def merge_skip_ctu(row, column, merge_indices):
    """A CTU of skipped CUs: one 64x64 CU, or four 32x32 CUs in z order."""
    if len(merge_indices) == 1:
        cu = CodingUnit(x=0, y=0, size=64, depth=0, mode=SKIP, merge_flag=1,
                        merge_idx=merge_indices[0])
        return CodingTreeUnit(row, column, QuadNode(cu=cu))
    children = [QuadNode(cu=CodingUnit(x=32 * (k & 1), y=32 * (k >> 1), size=32, depth=1,
                                       mode=SKIP, merge_flag=1, merge_idx=index))
                for k, index in enumerate(merge_indices)]
    return CodingTreeUnit(row, column, QuadNode(split=True, children=children))


def test_bincap_merge_index():
    """The bin cap runs out in partition 1 at a merge index: BIN_CAP 12, and
    CTU (0, 0) of a 128x64 frame decodes merge indices of 4, 3, 2 and 4 bins
    in partition 1. A frame within the cap follows on the channel."""
    capped = Picture(128, 64, 1, {(0, 0): merge_skip_ctu(0, 0, [3, 2, 1, 4]),
                                  (0, 1): merge_skip_ctu(0, 1, [0])}, default_context_words())
    labels = bin_labels(capped)
    assert len(labels[(0, 0)][1]) == 13 and labels[(0, 0)][1][12] == "merge_index"
    assert all(len(kinds) < 12 for ctu, per in labels.items() for p, kinds in enumerate(per)
               if (ctu, p) != ((0, 0), 1)), labels
    within = Picture(64, 64, 1, {(0, 0): merge_skip_ctu(0, 0, [2, 0, 4, 1])},
                     default_context_words())
    jobs = [ChannelJob([FrameJob(capped), FrameJob(within)], bin_cap=12), good_channel(3, 6100)]
    system = build_system(jobs, seed=61)
    first = system.outcomes[0][0]
    assert first.status_word == 0x0000_0018 and not any(first.records), first.detail
    assert statuses(system) == [BINCAP, OK] and set(statuses(system, 1)) == {OK}
    return system, {"backpressure": 10}


# Caps of the sweep's channels, and the frame shapes searched for each
# (partition, kind) in one-slice and multi-slice frames
SWEEP_CAPS = (3, 4, 5, 6, 8, 10, 12, 16, 20, 24, 32, 48, 64, 96)
SWEEP_SHAPES = {
    False: ((64, 64, 1), (128, 64, 1), (128, 128, 1), (192, 72, 1)),
    True: ((64, 128, 2), (128, 128, 2), (64, 256, 4), (128, 192, 2)),
}
SWEEP_PRESETS = ("skip", "coarse", "typical", "fine")
SWEEP_HITS = 2
SWEEP_SEEDS = 3000

# Levels of the residual frames, whose few coefficients make partitions 3
# and 4 the first to pass a cap
RESIDUAL_LEVELS = (1, 2, 3, 4, 7, 20, 300, 5000, 32767)


def residual_cu(rng, k, coded):
    """A merged inter 32x32 CU whose unsplit luma TU holds either a few large
    levels near DC or a run of ones up to a last position further out."""
    cu = CodingUnit(x=32 * (k & 1), y=32 * (k >> 1), size=32, depth=1, mode=INTER,
                    merge_flag=1, merge_idx=0, root_cbf=int(coded))
    if not coded:
        return cu
    scan = SCANS[32]
    values = np.zeros((32, 32), dtype=np.int64)
    if rng.random() < 0.5:
        for position in rng.choice(4, size=int(rng.integers(1, 4)), replace=False):
            x, y = scan.positions[int(position)]
            values[y, x] = int(rng.choice(RESIDUAL_LEVELS)) * int(rng.choice((-1, 1)))
    else:
        last = int(rng.integers(1, 48))
        for position in range(last + 1):
            if position == last or rng.random() < 0.2:
                x, y = scan.positions[position]
                values[y, x] = int(rng.choice((-1, 1)))
    cu.luma = [TransformNode(size=32, coefficients=values)]
    return cu


def residual_picture(width, height, slices, seed):
    """A picture of CTUs split into four merged inter CUs, of which one to
    four code a residual."""
    rng = np.random.default_rng(seed)
    ctus = {}
    for row in range(ctu_rows(height)):
        for column in range(ctu_columns(width)):
            coded = rng.permutation([1] + [int(rng.random() < 0.3) for _ in range(3)])
            children = [QuadNode(cu=residual_cu(rng, k, coded[k])) for k in range(4)]
            ctus[(row, column)] = CodingTreeUnit(row, column,
                                                 QuadNode(split=True, children=children))
    return Picture(width, height, slices, ctus, default_context_words())


def sweep_pictures():
    """Synthetic pictures and residual pictures in turn, one-slice and
    multi-slice in turn."""
    for seed in range(7000, 7000 + SWEEP_SEEDS):
        multi = bool(seed % 2)
        shapes = SWEEP_SHAPES[multi]
        width, height, slices = shapes[(seed // 2) % len(shapes)]
        if seed % 4 >= 2:
            yield multi, (residual_picture(64, 128, 2, seed) if multi else
                          residual_picture(64, 64, 1, seed))
        else:
            preset = SWEEP_PRESETS[(seed // 4) % len(SWEEP_PRESETS)]
            yield multi, picture(width, height, slices, seed, preset)


def sweep_frames():
    """Frames whose first bin over their cap is of each kind of each
    partition, in one-slice and multi-slice frames, with their caps."""
    wanted = {(p, kind, multi): [] for p, kinds in KINDS.items() for kind in kinds
              for multi in (False, True)}
    for multi, pic in sweep_pictures():
        labels = bin_labels(pic)
        for cap in SWEEP_CAPS:
            found = first_over_cap(labels, cap)
            if found is None:
                continue
            ctu, p, kind = found
            hits = wanted[(p, kind, multi)]
            if len(hits) < SWEEP_HITS and cap not in [c for _, c, _ in hits]:
                hits.append((pic, cap, ctu))
                break
        if all(len(hits) == SWEEP_HITS for hits in wanted.values()):
            return wanted
    missing = [key for key, hits in wanted.items() if len(hits) < SWEEP_HITS]
    raise SystemExit(f"no frame found for {missing}")


def later_error(cap_ctu, cap_partition):
    """A variant that lengthens another partition's substream of the slice
    whose last CTU comes latest, for a TERMINATE after the bin cap's CTU."""

    def variant(case, rng):
        encoded = case.encoded
        choices = []
        for s in range(min(encoded.slices, encoded.rows)):
            last = corrupt.slice_last_ctu(encoded, s)
            for p in range(PARTITIONS):
                if p != cap_partition and last > cap_ctu and case.table_entry(s, p)[1] > 0:
                    choices.append((last, s, p))
        if not choices:
            return case
        _, s, p = max(choices)
        return corrupt.extended(case, s, p, 1)

    return variant


def test_bincap_sweep():
    """The bin cap runs out at each kind of bin of each partition, in
    one-slice and multi-slice frames, each with a TERMINATE of another
    partition in a later CTU where the frame has one. One channel per cap,
    and a channel of good frames beside them."""
    wanted = sweep_frames()
    by_cap = {}
    expected = []
    for (p, kind, multi), hits in sorted(wanted.items(), key=lambda item: str(item[0])):
        for pic, cap, ctu in hits:
            by_cap.setdefault(cap, []).append((pic, ctu, p))
    jobs = []
    for cap in sorted(by_cap):
        frames = [FrameJob(pic, later_error(ctu, p)) for pic, ctu, p in by_cap[cap]]
        expected.append([(ctu, p) for _, ctu, p in by_cap[cap]])
        jobs.append(ChannelJob(frames, bin_cap=cap))
    jobs.append(good_channel(4, 6200))
    system = build_system(jobs, seed=62)
    for c, locations in enumerate(expected):
        for outcome, (ctu, p) in zip(system.outcomes[c], locations):
            seen = (outcome.status, outcome.partition, (outcome.row, outcome.column))
            assert seen == (BINCAP, p, ctu), (c, outcome.index, seen, outcome.detail)
    assert set(statuses(system, len(jobs) - 1)) == {OK}
    return system, {"backpressure": 10}


# =============================================================================
# Header failing after slice 0
# =============================================================================
def last_slice_entry(case):
    """Slice index, partition and entry of the first coded partition of the
    last slice."""
    s = case.encoded.slices - 1
    for p in range(PARTITIONS):
        offset, length = case.table_entry(s, p)
        if length > 0:
            return s, p, offset, length
    raise ValueError("the last slice codes nothing")


def idle_slice_length(case, rng):
    """A slice without rows given a length of 2 at a legal offset."""
    assert case.encoded.rows < case.encoded.slices
    offset = case.table_entry(0, 0)[0]
    variant = case.copy("last_slice_idle_length")
    variant.set_table_entry(case.encoded.slices - 1, 0, offset, 2)
    return variant


def last_slice_offset(case, rng):
    """An offset of the last slice that is not a multiple of 64, its
    substream still inside the frame."""
    s, p, offset, length = last_slice_entry(case)
    assert offset + 8 + length <= case.descriptor.length
    variant = case.copy("last_slice_offset_alignment")
    variant.set_table_entry(s, p, offset + 8, length)
    return variant


def last_slice_past_end(case, rng):
    """A substream of the last slice that ends one byte past the frame."""
    s, p, offset, _ = last_slice_entry(case)
    variant = case.copy("last_slice_length_past_end")
    variant.set_table_entry(s, p, offset, case.descriptor.length - offset + 1)
    return variant


def last_slice_slverr(case, rng):
    """SLVERR on the read beat holding the last slice's entries, from
    partition 1 on (partition 0 shares its beat with the slice before)."""
    s = case.encoded.slices - 1
    address = case.descriptor.address + TABLE_OFFSET + TABLE_ENTRY_BYTES * (PARTITIONS * s + 1)
    assert address & 31 == 0
    variant = case.copy("last_slice_table_slverr")
    variant.memory.poison_beat(address, READ)
    return variant


def context_image_range(system, channel, index):
    """Byte address and size of the context image a frame's header names."""
    fields = unpack_descriptor(system.memory.read_bytes(
        system.channels[channel].descriptor_address(index), 32))
    header = parse_header(system.memory.read_bytes(fields["address"], HEADER_BYTES))
    return header["context_address"], IMAGE_BYTES


def test_header_last_slice():
    """8-slice frames whose header and slice-0 entries are valid and whose
    last slice's entries are not, each after a good 8-slice frame, beside a
    channel of good 4-slice frames. No read may touch a failing frame's
    context image."""
    bad = [(picture(128, 448, 8, 6300), idle_slice_length),
           (picture(64, 512, 8, 6301), last_slice_offset),
           (picture(64, 512, 8, 6302), last_slice_past_end),
           (picture(128, 512, 8, 6303), last_slice_slverr)]
    frames = []
    for k, (pic, variant) in enumerate(bad):
        frames.append(FrameJob(picture(64, 512, 8, 6310 + k, "coarse")))
        frames.append(FrameJob(pic, variant))
    jobs = [ChannelJob(frames), good_channel(6, 6320, (256, 256, 4))]
    system = build_system(jobs, seed=63)
    assert statuses(system) == [OK, HEADER] * len(bad), statuses(system)
    assert set(statuses(system, 1)) == {OK}
    options = {"backpressure": 10}
    failing = [o for o in system.outcomes[0] if o.status == HEADER]
    for k, outcome in enumerate(failing):
        assert outcome.partition == LOCATION_FRAME and not any(outcome.ctus)
        base, size = context_image_range(system, 0, outcome.index)
        options[f"unread_base_{k}"] = base
        options[f"unread_bytes_{k}"] = size
    options["unread_ranges"] = len(failing)
    return system, options


# Faults of the table sweep, each in the entries of slice k of S
TABLE_FAULTS = ("idle_length", "offset_alignment", "offset_in_table", "length_past_end",
                "length_wraps", "entries_poisoned")
TABLE_SWEEP_SHIFTS = (8, 32, 1)
TABLE_SWEEP_WIDTHS = (64, 128, 64, 192)
TABLE_SWEEP_CHANNELS = ((8,), (2, 4))
TABLE_SWEEP_GOOD_CHANNELS = 3


def table_sweep_shape(slices, k, fault, turn):
    """Width, height and slice count of a frame whose slice k owns no row
    for the idle fault and at least one row for the others."""
    if fault == "idle_length":
        rows = 1 + turn % k
    else:
        rows = k + 1 + turn % (slices + 2 - k)
    return TABLE_SWEEP_WIDTHS[turn % len(TABLE_SWEEP_WIDTHS)], 64 * rows, slices


def coded_entry(case, s, turn, fits=lambda offset, length: True):
    """Partition, offset and length of a coded entry of slice s, the turn
    choosing among those that fit."""
    entries = [(p,) + case.table_entry(s, p) for p in range(PARTITIONS)]
    coded = [entry for entry in entries if entry[2] > 0 and fits(*entry[1:])]
    if not coded:
        raise ValueError(f"slice {s} has no coded entry that fits")
    return coded[turn % len(coded)]


def table_fault(k, fault, turn, expected):
    """A variant that breaks the entries of slice k, with the header and
    every other slice's entries valid. It sets expected["problem"] to the
    text of the one problem that the model must find."""

    def variant(case, rng):
        slices, length = case.encoded.slices, case.descriptor.length
        changed = case.copy(f"slice{k}_of_{slices}_{fault}")
        if fault == "idle_length":
            assert case.encoded.rows <= k
            _, offset, _ = coded_entry(case, 0, turn, lambda o, n: o + 2 <= length)
            p = turn % PARTITIONS
            changed.set_table_entry(k, p, offset, 2)
            expected["problem"] = f"slice {k} owns no row but partition {p} has length"
        elif fault == "offset_alignment":
            shift = TABLE_SWEEP_SHIFTS[turn % len(TABLE_SWEEP_SHIFTS)]
            p, offset, size = coded_entry(case, k, turn, lambda o, n: o + shift + n <= length)
            changed.set_table_entry(k, p, offset + shift, size)
            expected["problem"] = f"slice {k} partition {p} offset {offset + shift}"
        elif fault == "offset_in_table":
            below = list(range(0, table_end(slices), 64))
            p, _, size = coded_entry(case, k, turn)
            offset = below[-1 - turn % len(below)]
            changed.set_table_entry(k, p, offset, size)
            expected["problem"] = f"slice {k} partition {p} offset {offset}"
        elif fault == "length_past_end":
            p, offset, _ = coded_entry(case, k, turn)
            changed.set_table_entry(k, p, offset, length - offset + 1)
            expected["problem"] = f"slice {k} partition {p} ends past the frame"
        elif fault == "length_wraps":
            # offset + L wraps in 32 bits to byte 64, inside the frame
            p, offset, _ = coded_entry(case, k, turn)
            changed.set_table_entry(k, p, offset, (1 << 32) - offset + 64)
            expected["problem"] = f"slice {k} partition {p} ends past the frame"
        else:
            # First beat that starts at or after slice k's first entry
            start = align(TABLE_OFFSET + TABLE_ENTRY_BYTES * PARTITIONS * k, 32)
            assert start < table_end(slices)
            changed.memory.poison_beat(case.descriptor.address + start, READ)
            expected["problem"] = "table read poisoned"
        return changed

    return variant


def table_sweep_frames(slice_counts, seed):
    """Good and failing frames of one channel: every (S, k, fault) once,
    each failing frame after a good frame of S slices, in shuffled order."""
    rng = np.random.default_rng(seed)
    sweep = [(slices, k, fault) for slices in slice_counts for k in range(1, slices)
             for fault in TABLE_FAULTS]
    frames, wanted = [], []
    for turn, index in enumerate(rng.permutation(len(sweep))):
        slices, k, fault = sweep[index]
        good_shape = (TABLE_SWEEP_WIDTHS[(turn + 1) % len(TABLE_SWEEP_WIDTHS)],
                      64 * (1 + turn % (slices + 1)), slices)
        frames.append(FrameJob(picture(*good_shape, seed * 100 + 2 * turn, "coarse")))
        wanted.append(None)
        shape = table_sweep_shape(slices, k, fault, turn)
        expected = {"fault": (slices, k, fault), "problem": None}
        frames.append(FrameJob(picture(*shape, seed * 100 + 2 * turn + 1),
                               table_fault(k, fault, turn, expected)))
        wanted.append(expected)
    return frames, wanted


def test_header_table_sweep():
    """2-, 4- and 8-slice frames whose header and slice-0 entries are valid
    and whose slice k fails its entries, for every k from 1 to S - 1 and
    every table fault, each after a good frame of its channel. Two channels
    carry the sweep, three channels of good 1-, 2- and 4-slice frames run
    beside. No read may touch a failing frame's context image."""
    jobs, wanted = [], []
    for c, slice_counts in enumerate(TABLE_SWEEP_CHANNELS):
        frames, faults = table_sweep_frames(slice_counts, 66 + c)
        jobs.append(ChannelJob(frames))
        wanted.append(faults)
    for c in range(TABLE_SWEEP_GOOD_CHANNELS):
        shapes = [(128, 128, 1), (192, 128, 2), (256, 256, 4)]
        jobs.append(ChannelJob([FrameJob(picture(*shapes[(c + k) % 3], 6700 + 10 * c + k))
                                for k in range(6)]))
    system = build_system(jobs, seed=66)
    options = {"backpressure": 20}
    ranges = 0
    for c, faults in enumerate(wanted):
        for outcome, expected in zip(system.outcomes[c], faults):
            if expected is None:
                assert outcome.status == OK, (c, outcome.index, outcome.detail)
                continue
            seen = (outcome.status, outcome.partition, outcome.detail)
            assert seen == (HEADER, LOCATION_FRAME, expected["problem"]), \
                (c, outcome.index, expected["fault"], seen)
            assert not any(outcome.records) and not any(outcome.ctus) and outcome.bins == 0
            base, size = context_image_range(system, c, outcome.index)
            options[f"unread_base_{ranges}"] = base
            options[f"unread_bytes_{ranges}"] = size
            ranges += 1
        assert len(system.outcomes[c]) == len(faults)
    for c in range(len(wanted), len(jobs)):
        assert set(statuses(system, c)) == {OK}
    options["unread_ranges"] = ranges
    return system, options


# =============================================================================
# Stop points of partition 1 in a slice's last CTU
# =============================================================================
def terminate_only(words):
    """A substream of one terminate bin."""
    encoder = PartitionEncoder(2, words)
    encoder.terminate()
    stream = encoder.arith.finish()
    assert len(stream) == 2
    return stream


def syntax_stream(words):
    """Partition 1 of an unmerged inter CU whose first motion vector
    difference has an Exp-Golomb prefix of 16 ones."""
    encoder = PartitionEncoder(1, words)
    syntax_bins(encoder)
    return encoder.arith.finish()


def syntax_bins(encoder):
    corrupt.long_mvd_prefix(encoder, 16)
    for _ in range(8):
        encoder.bypass(0)
    encoder.terminate()


def partition1_syntax(case, rng):
    """Partition 1 codes an Exp-Golomb prefix of 16 ones in the first CU's
    motion vector difference, and partitions 2 to 4 share one
    terminate-only substream."""
    pic = case.encoded.picture
    substreams = encode_picture(pic)[0]
    shared = terminate_only(pic.context_words)
    streams = [substreams[0][0], syntax_stream(pic.context_words), shared, shared, shared]
    return rebuilt(case, "partition1_syntax_shared_terminate", [streams], overlap=True)


def partition1_syntax_coded(case, rng):
    """The same Exp-Golomb prefix in partition 1, with partitions 0, 2, 3
    and 4 as coded."""
    pic = case.encoded.picture
    streams = list(encode_picture(pic)[0][0])
    streams[1] = syntax_stream(pic.context_words)
    return rebuilt(case, "partition1_syntax_coded", [streams])


HEAVY_LEVELS = (300, 5000, 32767)


def heavy_picture(width, height, seed, mvd):
    """One CTU of four unmerged inter 32x32 CUs with motion vector
    differences up to mvd, each with a luma TU of one to three large levels
    near DC, so that partition 4 decodes far more bins than 2 and 3."""
    rng = np.random.default_rng(seed)
    scan = SCANS[32]
    children = []
    for k in range(4):
        x, y = 32 * (k & 1), 32 * (k >> 1)
        if x >= width or y >= height:
            children.append(None)
            continue
        cu = CodingUnit(x=x, y=y, size=32, depth=1, mode=INTER, merge_flag=0,
                        mvd_x=int(rng.integers(-mvd, mvd + 1)),
                        mvd_y=int(rng.integers(-mvd, mvd + 1)), root_cbf=1)
        values = np.zeros((32, 32), dtype=np.int64)
        for position in range(int(rng.integers(1, 4))):
            px, py = scan.positions[position]
            values[py, px] = int(rng.choice(HEAVY_LEVELS)) * int(rng.choice((-1, 1)))
        cu.luma = [TransformNode(size=32, coefficients=values)]
        children.append(QuadNode(cu=cu))
    root = QuadNode(split=True, children=children)
    return Picture(width, height, 1, {(0, 0): CodingTreeUnit(0, 0, root)},
                   default_context_words())


def syntax_in_cu(index):
    """Partition 1 coded up to CU index, whose first motion vector
    difference then has an Exp-Golomb prefix of 16 ones, the others as
    coded."""

    def variant(case, rng):
        pic = case.encoded.picture
        streams = list(encode_picture(pic)[0][0])
        encoder = PartitionEncoder(1, pic.context_words)
        coder = CtuEncoder(pic.width, pic.height, PropertyMap(pic.width, pic.height))
        for cu in pic.ctus[(0, 0)].coding_units()[:index]:
            coder._prediction(encoder, cu)
        syntax_bins(encoder)
        streams[1] = encoder.arith.finish()
        return rebuilt(case, f"partition1_syntax_cu{index}", [streams])

    return variant


def partition1_extended(case, rng):
    """Partition 1 one byte longer than coded, the others as coded."""
    return corrupt.extended(case, 0, 1, 1)


def partition1_long(overlap):
    """Partition 1 one byte longer than coded, partitions 2 to 4 holding
    only their terminate bin (in one shared substream with overlap)."""

    def variant(case, rng):
        substreams = encode_picture(case.encoded.picture, empty_partitions="terminate")[0]
        streams = list(substreams[0])
        streams[1] += bytes(1)
        return rebuilt(case, "partition1_long", [streams], overlap=overlap)

    return variant


STOP_CHANNELS = 4


def test_partition1_stop():
    """One-CTU frames whose partition 1 stops in the slice's last CTU: a
    SYNTAX error while partitions 2 to 4 decode a shared terminate-only
    substream or their coded syntax, and a TERMINATE while they hold only
    their terminate bin or their coded syntax. The frames are dealt to four
    channels, with a good frame after every fourth, so that the partitions'
    reads meet many different latencies."""
    inter = with_parameters("typical", skip=0.0, intra=0.0, merge=0.0)
    sizes = [(32, 16), (64, 64), (8, 8), (16, 16), (64, 32), (24, 8)]
    syntax = [generate_picture(*sizes[k % len(sizes)], 1, seed=6400 + k, params=inter)
              for k in range(24)]
    single = [Picture(64, 64, 1, {(0, 0): merge_skip_ctu(0, 0, [index])}, default_context_words())
              for index in (0, 1, 2, 3, 4)]
    quad = [Picture(64, 64, 1, {(0, 0): merge_skip_ctu(0, 0, indices)}, default_context_words())
            for indices in ([0, 1, 0, 2], [4, 4, 4, 4])]
    skip_sizes = [(32, 16), (8, 8), (64, 8), (48, 40), (16, 64), (64, 64)]
    skipped = [picture(*skip_sizes[k % len(skip_sizes)], 1, 6430 + k, "skip") for k in range(17)]
    residual = with_parameters("fine", skip=0.0, intra=0.0, merge=0.0)
    coded = [generate_picture(width, height, 1, seed=6460 + k, params=residual)
             for k, (width, height) in enumerate([(64, 64), (32, 16), (64, 64), (48, 24)])]
    heavy = [heavy_picture(64, 64, 6470 + k, mvd) for k, mvd in enumerate((40, 2000, 32767))]
    bad = [(pic, partition1_syntax, SYNTAX) for pic in syntax]
    bad += [(pic, partition1_long(k % 2 == 1), TERMINATE)
            for k, pic in enumerate(single + quad + skipped)]
    bad += [(pic, partition1_syntax_coded, SYNTAX) for pic in coded]
    bad += [(pic, partition1_extended, TERMINATE) for pic in coded + heavy]
    bad += [(pic, syntax_in_cu(index), SYNTAX) for pic in heavy for index in range(4)]
    channels = [[] for _ in range(STOP_CHANNELS)]
    wanted = [[] for _ in range(STOP_CHANNELS)]
    for k, (pic, variant, status) in enumerate(bad):
        c = k % STOP_CHANNELS
        channels[c].append(FrameJob(pic, variant))
        wanted[c].append(status)
        if len(wanted[c]) % 5 == 4:
            channels[c].append(FrameJob(picture(64, 64, 1, 6500 + k)))
            wanted[c].append(OK)
    system = build_system([ChannelJob(frames) for frames in channels], seed=64)
    for c in range(STOP_CHANNELS):
        for outcome, status in zip(system.outcomes[c], wanted[c]):
            seen = (outcome.status, outcome.partition, outcome.row, outcome.column)
            if status != OK:
                assert seen == (status, 1, 0, 0) and not any(outcome.records), \
                    (c, outcome.index, seen, outcome.detail)
        assert statuses(system, c) == wanted[c], (c, statuses(system, c))
    return system, {"backpressure": 10}
