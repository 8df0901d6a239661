# =============================================================================
# test_roundtrip.py
# Encoder to decoder round trips over random and corner-case frames
# =============================================================================

import random

import pytest

from dv.model.coder import CONTEXT_COUNT, PARTITIONS
from dv.model.errors import OK
from dv.model.frame import decode_frame_bytes, encode_frame
from dv.model.generate import default_context_words, generate_picture
from dv.model.syntax import (SKIP, CodingTreeUnit, CodingUnit, Picture, QuadNode, ctu_columns,
                             ctu_rows)

CONTEXT_ADDRESS = 0x40_0000
SIZES = [8, 16, 56, 64, 72, 120, 128, 136, 192, 200]


def round_trip(picture, **options):
    encoded = encode_frame(picture, CONTEXT_ADDRESS, trace=True, **options)
    result = decode_frame_bytes(encoded.data, picture.context_words, trace=True)
    assert result.status == OK, result.summary() + " " + result.detail
    assert result.records == encoded.records
    assert result.traces == encoded.traces
    assert result.ctus == encoded.ctu_counts
    assert result.bins == encoded.bins
    return encoded, result


def contexts_used(traces, used):
    for slice_traces in traces:
        for p, trace in enumerate(slice_traces):
            for kind, k, _ in trace:
                if kind == "context":
                    used[p].add(k)


def test_thousands_of_random_ctus():
    rng = random.Random(2024)
    used = [set() for _ in range(PARTITIONS)]
    ctus = 0
    bins = 0
    for seed in range(140):
        width = rng.choice(SIZES) if rng.random() < 0.2 else rng.randrange(1, 80) * 8
        height = rng.choice(SIZES) if rng.random() < 0.2 else rng.randrange(1, 48) * 8
        slices = rng.choice([1, 2, 4, 8])
        preset = rng.choices(["typical", "fine", "coarse", "stress", "skip"],
                             [10, 2, 10, 1, 6])[0]
        picture = generate_picture(width, height, slices, seed=seed, params=preset)
        encoded, _ = round_trip(picture)
        contexts_used(encoded.traces, used)
        ctus += ctu_rows(height) * ctu_columns(width)
        bins += encoded.bins
    assert ctus >= 2000
    # Every context that the syntax can select was exercised. Significance
    # sets 0 and 3 (4x4 TUs) have a single group, so region 2 and nbr 1 are
    # unreachable there.
    unreachable = {3: {4 + 18 * s + 6 * region + 3 * nbr + count
                       for s in (0, 3) for region in range(3) for nbr in range(2)
                       for count in range(3) if region == 2 or nbr == 1}}
    for p in range(PARTITIONS):
        expected = set(range(CONTEXT_COUNT[p])) - unreachable.get(p, set())
        assert used[p] == expected, f"partition {p} missed {sorted(expected - used[p])}"


@pytest.mark.parametrize("width,height,slices", [
    (8, 8, 1), (8, 8, 8), (72, 8, 4), (8, 4320, 8), (200, 136, 2), (136, 200, 4),
    (4096 + 8, 8, 1), (8192, 8, 2), (1928, 72, 8)])
def test_sizes(width, height, slices):
    # Widths and heights that are not multiples of 64, and fewer rows than slices
    round_trip(generate_picture(width, height, slices, seed=width + height, params="typical"))


def test_dense_ctu():
    picture = generate_picture(64, 64, 1, seed=3, params="dense")
    cus = picture.ctus[(0, 0)].coding_units()
    assert len(cus) == 64 and all(cu.size == 8 and cu.mode != "skip" for cu in cus)
    assert all(cu.cb is not None and cu.cr is not None and cu.luma[0].coefficients is not None
               for cu in cus)
    encoded, result = round_trip(picture)
    assert len(result.records[0]) > 64 * 4


def test_all_skip_zero_length_partitions():
    picture = generate_picture(320, 200, 4, seed=9, params="skip")
    encoded, _ = round_trip(picture)
    for s in range(4):
        lengths = [length for _, length in encoded.table[s]]
        assert lengths[0] > 0 and lengths[1] > 0
        assert lengths[2:] == [0, 0, 0]


def test_fewer_rows_than_slices():
    picture = generate_picture(128, 64 * 3, 8, seed=4)
    encoded, result = round_trip(picture)
    for s in range(3, 8):
        assert all(length == 0 for _, length in encoded.table[s])
        assert result.records[s] == [] and result.ctus[s] == 0


def test_terminate_only_partitions():
    # A partition without bins may still carry a 2-byte terminate-only substream
    picture = generate_picture(200, 72, 2, seed=5, params="skip")
    encoded, _ = round_trip(picture, empty_partitions="terminate")
    assert all(length == 2 for s in range(2) for _, length in encoded.table[s][2:])


def uniform_skip_picture(width, height, slices):
    ctus = {}
    for row in range(ctu_rows(height)):
        for column in range(ctu_columns(width)):
            cu = CodingUnit(x=0, y=0, size=64, depth=0, mode=SKIP, merge_flag=1)
            ctus[(row, column)] = CodingTreeUnit(row, column, QuadNode(cu=cu))
    return Picture(width, height, slices, ctus, default_context_words())


def test_layout_options():
    # Partition 1 of every slice codes the same bins, so the substreams can share bytes
    picture = uniform_skip_picture(192, 256, 4)
    rng = random.Random(1)
    order = [(s, p) for s in range(4) for p in range(PARTITIONS)]
    rng.shuffle(order)
    encoded = encode_frame(picture, CONTEXT_ADDRESS, order=order, gap_lines=1, overlap=True,
                           zero_offset=0xDEAD_BEE0, trailing=100, rng=rng)
    offsets = [encoded.table[s][p][0] for s in range(4) for p in range(2)
               if encoded.table[s][p][1]]
    assert len(set(offsets)) < len(offsets), "expected identical substreams to overlap"
    result = decode_frame_bytes(encoded.data, picture.context_words)
    assert result.status == OK and result.records == encoded.records


def test_presets_have_their_statistics():
    stats = {}
    for name in ("coarse", "typical", "fine"):
        picture = generate_picture(256, 128, 1, seed=11, params=name)
        encoded = encode_frame(picture, CONTEXT_ADDRESS)
        stats[name] = encoded.bins
    assert stats["coarse"] < stats["typical"] < stats["fine"]


def test_tokens_match_decoder():
    from dv.model.coder import CtuDecoder, PartitionDecoder, ctu_tokens, cu_descriptor_word
    from dv.model.syntax import PropertyMap, tu_record
    picture = generate_picture(136, 72, 1, seed=21, params="fine")
    encoded = encode_frame(picture, CONTEXT_ADDRESS)
    decoders = [PartitionDecoder(p, picture.context_words, encoded.substreams[0][p],
                                 len(encoded.substreams[0][p])) for p in range(PARTITIONS)]
    coder = CtuDecoder(136, 72, PropertyMap(136, 72))
    captured = {}
    original = coder._partition_4

    def capture(decoder, data):
        captured[(data["row"], data["column"])] = data
        return original(decoder, data)

    coder._partition_4 = capture
    positions = [(r, c) for r in range(2) for c in range(3)]
    for r, c in positions:
        coder.decode(r, c, decoders, first=(r, c) == (0, 0), last=(r, c) == (1, 2))
        descriptors, units = ctu_tokens(picture.ctus[(r, c)])
        data = captured[(r, c)]
        cus = data["cus"]
        assert descriptors == [cu_descriptor_word(cu, i == len(cus) - 1)
                               for i, cu in enumerate(cus)]
        assert [u[0] for u in units] == [tu_record(*unit) for unit in data["units"]]
        assert [u[1] for u in units] == [[(g, sum(bit << i for i, bit in enumerate(m)))
                                          for g, m in groups] for groups in data["groups"]]


def test_decode_frame_bytes_poison():
    from dv.model.errors import READ
    picture = generate_picture(136, 72, 2, seed=31)
    encoded = encode_frame(picture, CONTEXT_ADDRESS)
    offset, _ = encoded.table[1][1]
    result = decode_frame_bytes(encoded.data, picture.context_words, poison={offset: READ})
    # Slice 1 initializes partition 1 at its first CTU (1, 0)
    assert (result.status, result.partition, result.row, result.column) == (READ, 1, 1, 0)
    assert result.ctus == [3, 0]
