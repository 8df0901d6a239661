# =============================================================================
# test_variants.py
# Corrupted frames against independently derived results
# =============================================================================

import random

import pytest

from dv.model import corrupt
from dv.model.corrupt import DEFAULT_CONTEXT_ADDRESS, make_case, same_result
from dv.model.errors import (BINCAP, BUDGET, HEADER, OK, OVERRUN, READ, SYNTAX, TERMINATE,
                             WINDOW)
from dv.model.frame import encode_frame
from dv.model.generate import generate_picture
from dv.model.syntax import ctu_columns

FRAMES = [(200, 136, 2, "typical"), (128, 64, 4, "fine"), (64, 200, 1, "stress"),
          (72, 8, 8, "skip"), (136, 136, 1, "coarse"), (320, 72, 4, "typical")]


def clean_case(width, height, slices, preset, seed):
    picture = generate_picture(width, height, slices, seed=seed, params=preset)
    return make_case(encode_frame(picture, DEFAULT_CONTEXT_ADDRESS))


@pytest.fixture(scope="module", params=range(len(FRAMES)))
def case(request):
    width, height, slices, preset = FRAMES[request.param]
    return clean_case(width, height, slices, preset, seed=request.param)


def check(variant):
    result = variant.run()
    assert variant.independent is not None, variant.name
    problems = same_result(result, variant.independent)
    assert not problems, f"{variant.name} ({variant.note}): {problems}; {result.summary()}"
    return result


def test_clean(case):
    result = check(case)
    assert result.status == OK


def test_standard_variants(case):
    rng = random.Random(len(case.frame))
    for variant in corrupt.standard_variants(case, rng):
        if variant.name.startswith("flip"):
            result = variant.run()
            # Every CTU before the one that reads the flipped bit is output unchanged
            expected = corrupt.expected_prefix(case.encoded, OK, 7, *variant.flip_ctu)
            for s in range(case.encoded.slices):
                prefix = expected.records[s]
                assert result.records[s][:len(prefix)] == prefix
            if result.status != OK:
                assert (result.row, result.column) >= variant.flip_ctu
            continue
        check(variant)


def test_every_partition_truncated_and_extended(case):
    encoded = case.encoded
    for s in range(min(encoded.slices, encoded.rows)):
        for p in range(5):
            length = case.table_entry(s, p)[1]
            if length == 0:
                continue
            assert check(corrupt.truncated(case, s, p, 1)).status == OVERRUN
            assert check(corrupt.extended(case, s, p, 1)).status == TERMINATE


def test_error_in_last_ctu_of_every_slice(case):
    encoded = case.encoded
    for s in range(min(encoded.slices, encoded.rows)):
        p = max(p for p in range(5) if case.table_entry(s, p)[1])
        result = check(corrupt.extended(case, s, p, 1))
        assert (result.row, result.column) == corrupt.slice_last_ctu(encoded, s)
        # Every other slice keeps all CTUs before that point in raster order
        assert sum(result.ctus) == result.row * ctu_columns(encoded.width) + result.column


def test_zero_length_partition_with_bins(case):
    encoded = case.encoded
    for p in (0, 1):
        variant = corrupt.truncated(case, 0, p, case.table_entry(0, p)[1])
        assert check(variant).status == OVERRUN


def test_poison_every_beat_of_a_partition(case):
    offset, length = case.table_entry(0, 0)
    for byte in range(0, length, 32):
        for status in (READ, WINDOW):
            assert check(corrupt.poisoned(case, 0, 0, byte, status)).status == status


def test_poison_past_length_is_harmless(case):
    offset, length = case.table_entry(0, 1)
    variant = case.copy("poison_after")
    variant.memory.poison_range(case.descriptor.address + offset + length, 64 - length % 64 or 1)
    variant.independent = case.independent
    # Bytes after the substream inside its last line are never consumed
    if length % 32:
        check(variant)


def test_bin_caps(case):
    encoded = case.encoded
    busiest = max(b for stats in encoded.ctu_stats.values() for b, _ in stats)
    for cap in (0, 1, busiest // 2, busiest - 1, busiest):
        result = check(corrupt.bin_capped(case, cap))
        assert result.status == (OK if cap >= busiest else BINCAP)


def test_budgets(case):
    encoded = case.encoded
    for s in range(min(encoded.slices, encoded.rows)):
        for index in (0, len(corrupt.slice_ctus(encoded, s)) - 1):
            result = check(corrupt.budget_limited(case, s, index))
            assert result.status == BUDGET


def test_budget_ranks_after_partitions(case):
    # A partition error and BUDGET in one CTU: the partition error wins
    encoded = case.encoded
    s = 0
    last = corrupt.slice_last_ctu(encoded, s)
    p = max(p for p in range(5) if case.table_entry(s, p)[1])
    variant = corrupt.extended(case, s, p, 1)
    variant.descriptor.budget = corrupt.budget_limited(case, s).descriptor.budget
    expected_budget = corrupt.first_budget_error(encoded, variant.descriptor.budget)
    result = variant.run()
    if (expected_budget.row, expected_budget.column) == last:
        assert result.status == TERMINATE and result.partition == p
    else:
        assert result.status == BUDGET


def test_header_variants(case):
    for variant in corrupt.header_variants(case):
        assert check(variant).status == HEADER, variant.name


def test_partition_order_within_ctu():
    # Truncating two partitions of one slice: the lower one is reported at a
    # CTU no later than the other
    case = clean_case(200, 136, 1, "fine", 40)
    variant = corrupt.truncated(case, 0, 3, 5)
    variant = corrupt.truncated(variant, 0, 1, 3)
    first_3 = corrupt.ctu_reading_bit(case.encoded, 0, 3, 8 * (case.table_entry(0, 3)[1] - 5))
    first_1 = corrupt.ctu_reading_bit(case.encoded, 0, 1, 8 * (case.table_entry(0, 1)[1] - 3))
    result = variant.run()
    expected = min((first_1, 1), (first_3, 3))
    assert result.status == OVERRUN
    assert ((result.row, result.column), result.partition) == expected


def test_syntax_errors():
    # A coded group whose map is empty, and an Exp-Golomb prefix of 16 ones,
    # forced by editing the bins the decoder sees
    from dv.model.arith import ArithEncoder
    from dv.model.coder import PartitionDecoder
    from dv.model.errors import DecodeError
    encoder = ArithEncoder()
    for _ in range(16):
        encoder.encode_bypass(1)
    data = encoder.finish()
    decoder = PartitionDecoder(4, [0x74_4000] * 256, data, len(data))
    decoder.init()
    with pytest.raises(DecodeError) as failure:
        decoder.exp_golomb(0)
    assert failure.value.status == SYNTAX
    assert decoder.total_bins == 16
