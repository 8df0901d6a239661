#!/usr/bin/env python3
# =============================================================================
# gen.py
# Vectors of the partition 4 unit test
# =============================================================================
"""Writes vectors.txt for tb_jk_pe_lvl into the folder given as the argument.

Every case is one slice of partition 4: its substream, the context bank, the
tokens partition 3 would pass, and the records, finished CTUs and error that
the reference model gives. The file holds hexadecimal words separated by
white space:

    cases
    per case:
      flags first_row step ctus columns bin_cap length bytes poisons tokens
      stop_valid stop_row stop_column stop_rank stop_delay
      error error_status error_row error_column done_ctus bins
      data bytes
      poison pairs (byte index, status)
      15 bank words
      tokens (kind, payload)
      per finished CTU: row column record_count records

Flag bit 0 runs without stalls and prints the bins per cycle, bit 1
delivers the substream a few bits at a time, and bit 2 holds the record
output back for long stretches. A stop_delay
of zero drives the stop point from the start; a larger one drives it that
many cycles after slice_start, and then only the CTUs before the stop point
are required.
"""

import random
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))

from dv.model.coder import (CtuDecoder, CtuEncoder, PartitionDecoder,  # noqa: E402
                            PartitionEncoder, ctu_tokens, encode_remaining)
from dv.model.errors import DecodeError, READ, WINDOW  # noqa: E402
from dv.model.frame import encode_picture  # noqa: E402
from dv.model.generate import generate_picture, with_parameters  # noqa: E402
from dv.model.syntax import (LUMA, CB, ctu_columns, ctu_rows, slice_rows,  # noqa: E402
                             tu_record)

SEED = 0x4C564C34
PARTITION = 4
BANK_WORDS = 15
BANK_BASE = 192

TOKEN_TU = 0
TOKEN_CTU_END = 1
TOKEN_GROUP = 2

FLAG_THROUGHPUT = 1
FLAG_STARVE = 2
FLAG_RECORD_STALL = 4


# -----------------------------------------------------------------------------
# Bank word of a context (layout of the arithmetic decoder's bank)
# -----------------------------------------------------------------------------
def bank_word(image_word):
    estimate = image_word & 0x7FFF
    s0 = (image_word >> 16) & 15
    s1 = (image_word >> 20) & 15
    m = 2 * (estimate >> 9)
    mps = 1 if m >= 64 else 0
    q = 127 - m if mps else m
    q_half = q >> 1
    return (estimate | estimate << 15 | s0 << 30 | s1 << 34 | mps << 38 | q_half << 39
            | (3 * q_half) << 44)


# -----------------------------------------------------------------------------
# Slices of partition 4
# -----------------------------------------------------------------------------
class SliceCase:
    """One slice: geometry, tokens per CTU and the partition 4 substream."""

    def __init__(self, words, data, length, ctus, columns, first_row, step):
        self.words = list(words)
        self.data = bytes(data)
        self.length = length
        self.ctus = ctus            # [(row, column, units)], units: [(tu word, groups)]
        self.columns = columns
        self.first_row = first_row
        self.step = step
        self.poison = {}
        self.bin_cap = None
        self.stop = None            # (row, column, rank, delay)
        self.flags = 0


def picture_slices(picture):
    """SliceCase of every slice of a picture, with its real substream."""
    substreams = encode_picture(picture)[0]
    rows, columns = ctu_rows(picture.height), ctu_columns(picture.width)
    cases = []
    for s in range(picture.slices):
        ctus = []
        for row in slice_rows(rows, picture.slices, s):
            for column in range(columns):
                _, units = ctu_tokens(picture.ctus[(row, column)])
                ctus.append((row, column, units))
        if not ctus:
            continue
        data = substreams[s][PARTITION]
        cases.append(SliceCase(picture.context_words, data, len(data), ctus, columns, s,
                               picture.slices))
    return cases


def unit_fields(word):
    component = (word >> 58) & 3
    size = 4 << ((word >> 56) & 3)
    x = ((word >> 52) & 15) * 4
    y = ((word >> 48) & 15) * 4
    last_x = (word >> 43) & 31
    last_y = (word >> 38) & 31
    return component, x, y, size, last_x, last_y


def expected(case):
    """Records of every finished CTU, the first error and the bins, from the model."""
    decoder = PartitionDecoder(PARTITION, case.words, case.data, case.length, case.poison,
                               case.bin_cap)
    coder = CtuDecoder(0, 0, None)
    finished = []
    last = len(case.ctus) - 1
    for index, (row, column, units) in enumerate(case.ctus):
        data = {"records": [],
                "units": [unit_fields(word) for word, _ in units],
                "groups": [[(g, [(bits >> i) & 1 for i in range(16)]) for g, bits in groups]
                           for _, groups in units]}
        decoder.start_ctu()
        try:
            if index == 0:
                decoder.init()
            coder._partition_4(decoder, data)
            if index == last and case.length > 0:
                decoder.terminate()
        except DecodeError as error:
            return finished, (error.status, row, column), decoder.total_bins
        finished.append((row, column, data["records"]))
    return finished, None, decoder.total_bins


def before_stop(row, column, stop):
    stop_row, stop_column, stop_rank, _ = stop
    return (row, column, PARTITION) < (stop_row, stop_column, stop_rank)


def tokens(case):
    out = []
    for _, _, units in case.ctus:
        for word, groups in units:
            out.append((TOKEN_TU, word))
            for g, bits in groups:
                out.append((TOKEN_GROUP, g << 16 | bits))
        out.append((TOKEN_CTU_END, 0))
    return out


def write_case(out, case):
    finished, error, bins = expected(case)
    stop = case.stop
    if stop is not None and error is None:
        if stop[3] == 0:
            finished = [f for f in finished if before_stop(f[0], f[1], stop)]
    elif stop is not None:
        raise ValueError("stop cases are built on clean slices")
    words = []
    stream = tokens(case)
    words += [case.flags, case.first_row, case.step, len(case.ctus), case.columns,
              (1 << 20) - 1 if case.bin_cap is None else case.bin_cap, case.length,
              len(case.data), len(case.poison), len(stream)]
    if stop is None:
        words += [0, 0, 0, 0, 0]
    else:
        words += [1, stop[0], stop[1], stop[2], stop[3]]
    if error is None:
        words += [0, 0, 0, 0]
    else:
        words += [1, error[0], error[1], error[2]]
    words.append(len(finished))
    words.append(bins if error is None and stop is None else 0)
    words += list(case.data)
    for byte, status in sorted(case.poison.items()):
        words += [byte, status]
    words += [bank_word(case.words[BANK_BASE + k]) for k in range(BANK_WORDS)]
    for kind, payload in stream:
        words += [kind, payload]
    for row, column, records in finished:
        words += [row, column, len(records)] + records
    out.append(" ".join(f"{w:x}" for w in words))
    return error, len(finished), sum(len(r) for _, _, r in finished)


# -----------------------------------------------------------------------------
# Crafted substreams for the level errors
# -----------------------------------------------------------------------------
def crafted_case(words, groups_per_unit, encode_group):
    """One CTU, one luma 16x16 TU, groups given as [(g, map, coefficients)]."""
    encoder = PartitionEncoder(PARTITION, words)
    for g, _, coefficients in groups_per_unit:
        encode_group(encoder, 0 if g == 0 else 1, coefficients)
    encoder.terminate()
    data = encoder.arith.finish()
    last_g, last_map, _ = groups_per_unit[0]
    last_index = 16 * last_g + max(i for i in range(16) if (last_map >> i) & 1)
    from dv.model.syntax import SCANS
    last_x, last_y = SCANS[16].positions[last_index]
    word = tu_record(LUMA, 0, 0, 16, last_x, last_y)
    units = [(word, [(g, bits) for g, bits, _ in groups_per_unit])]
    return SliceCase(words, data, len(data), [(0, 0, units)], 1, 0, 1)


def escape_ones(encoder, group_set, coefficients):
    """One coefficient of level 3 or more whose escape prefix has sixteen ones."""
    encoder.context(4 * group_set, 1)
    encoder.context(12 + group_set, 1)
    encoder.bypass(0)
    for _ in range(4 + 16):
        encoder.bypass(1)
    for _ in range(8):
        encoder.bypass(0)


def escape_fifteen(encoder, group_set, coefficients):
    """A legal escape prefix of fifteen ones and its sixteen suffix bins."""
    encoder.context(4 * group_set, 1)
    encoder.context(12 + group_set, 1)
    encoder.bypass(1)
    for _ in range(4 + 15):
        encoder.bypass(1)
    encoder.bypass(0)
    for i in range(16):
        encoder.bypass(i & 1)


def big_level(encoder, group_set, coefficients):
    CtuEncoder._levels(encoder, group_set, coefficients)


def level_groups(rng, count, draw):
    """Groups of a 16x16 TU from group count - 1 down to 0, levels from draw."""
    groups = []
    for g in range(count - 1, -1, -1):
        n = rng.choice([16, 16, 12, rng.randrange(1, 17)])
        positions = sorted(rng.sample(range(16), n), reverse=True)
        bits = sum(1 << i for i in positions)
        levels = [draw(rng) * rng.choice([1, -1]) for _ in positions]
        groups.append((g, bits, levels))
    return groups


def draw_small(rng):
    """Unary parts of every length with k at 0 and 1."""
    return rng.choice([1, 2, 3, 4, 5, 6, 7])


def draw_medium(rng):
    """Levels that raise k step by step, so suffixes of one to four bins."""
    return rng.choice([1, 2, 3, 5, 8, 13, 20, 27, 40, 55, 66, 80])


def draw_escape(rng):
    """Escapes, some with prefixes of ten ones and more."""
    return rng.choice([3, 9, 30, 70, 150, 400, 1500, 6000, 20000, 32767])


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def main():
    out_dir = Path(sys.argv[1])
    rng = random.Random(SEED)
    cases = []

    # Realistic slices
    typical = generate_picture(256, 192, 2, seed=11, params="typical")
    cases += picture_slices(typical)
    fine = generate_picture(200, 136, 1, seed=12, params="fine")
    cases += picture_slices(fine)
    stress = generate_picture(192, 128, 2, seed=13,
                              params=with_parameters("stress", extreme=0.2))
    cases += picture_slices(stress)
    few = generate_picture(128, 64, 4, seed=14, params="coarse")
    cases += picture_slices(few)
    skip = generate_picture(128, 128, 1, seed=15, params="skip")
    cases += picture_slices(skip)

    # Dense slice, measured without stalls
    dense = picture_slices(generate_picture(128, 64, 1, seed=16, params="dense"))[0]
    dense.flags = FLAG_THROUGHPUT
    cases.append(dense)

    base = picture_slices(generate_picture(192, 128, 1, seed=17, params="fine"))[0]

    # Truncated substreams: OVERRUN or TERMINATE
    for drop in (1, 2, 5, base.length // 3, base.length - 2):
        case = SliceCase(base.words, base.data, base.length - drop, base.ctus, base.columns, 0, 1)
        cases.append(case)

    # A zero-length partition that has bins to decode
    cases.append(SliceCase(base.words, b"", 0, base.ctus, base.columns, 0, 1))

    # Poisoned bytes
    for status in (WINDOW, READ):
        for byte in (0, 1, rng.randrange(2, base.length)):
            case = SliceCase(base.words, base.data, base.length, base.ctus, base.columns, 0, 1)
            case.poison = {byte: status}
            cases.append(case)

    # Bin caps
    for cap in list(range(0, 320, 3)) + [1000]:
        case = SliceCase(base.words, base.data, base.length, base.ctus, base.columns, 0, 1)
        case.bin_cap = cap
        cases.append(case)

    # Stop points, from the start and late
    columns, first_ctus = base.columns, base.ctus
    for index, rank, delay in ((2, 3, 0), (3, 5, 0), (0, 0, 0), (5, 4, 0), (4, 1, 600)):
        row, column, _ = first_ctus[min(index, len(first_ctus) - 1)]
        case = SliceCase(base.words, base.data, base.length, base.ctus, columns, 0, 1)
        case.stop = (row, column, rank, delay)
        cases.append(case)

    # Level errors: an escape prefix of sixteen ones and a level above 32767
    words = typical.context_words
    cases.append(crafted_case(words, [(0, 0b0000_0000_0000_0100, [5])], escape_ones))
    for cap in (None, 30):
        case = crafted_case(words, [(0, 0b0000_0000_0000_0100, [5])], escape_fifteen)
        case.bin_cap = cap
        cases.append(case)
    cases.append(crafted_case(words, [(3, 0b0000_0000_0001_0011, [2, 40000, 1]),
                                      (0, 0b0000_0000_0000_0001, [1])], big_level))
    largest = crafted_case(words, [(1, 0b0100_0000_0000_0011, [3, 2, 32767]),
                                   (0, 0b1111_1111_1111_1111, [1] * 9 + [4] * 7)], big_level)
    cases.append(largest)

    # Bypass runs: unary parts that end inside a group of four bins, suffixes
    # that straddle two groups, the Rice update, escapes and long runs, with
    # the record output held back on some
    for number, (draw, groups) in enumerate(((draw_small, 4), (draw_medium, 4),
                                             (draw_escape, 3), (draw_medium, 16),
                                             (draw_escape, 16), (draw_small, 16))):
        case = crafted_case(words, level_groups(rng, groups, draw), big_level)
        if number % 2 == 1:
            case.flags |= FLAG_RECORD_STALL
        cases.append(case)
    rising = [(0, 0xFFFF, [1, 2, 3, 4, 6, 7, 12, 13, 24, 25, 48, 49, 97, 200, 1, 2])]
    cases.append(crafted_case(words, rising, big_level))

    # A level error or a sixteenth escape 1 close to the end of the substream:
    # the model reports the level first, then the bins past the end
    overflow = crafted_case(words, [(1, 0b0110_0000_0000_0011, [3, 40000, 2, 5]),
                                    (0, 0b0000_0000_0000_0001, [1])], big_level)
    ones = crafted_case(words, [(0, 0b0000_0000_0000_0100, [5])], escape_ones)
    for crafted in (overflow, ones):
        for drop in range(1, min(5, crafted.length)):
            cases.append(SliceCase(crafted.words, crafted.data, crafted.length - drop,
                                   crafted.ctus, crafted.columns, 0, 1))

    # A cap that the terminate bin of the last CTU is the first to pass
    capped = crafted_case(words, [(1, 0b0100_0000_0000_0011, [3, 2, 32767]),
                                  (0, 0b1111_1111_1111_1111, [1] * 9 + [4] * 7)], big_level)
    capped.bin_cap = expected(largest)[2] - 1
    cases.append(capped)

    # Every third case starves the decoder of bits
    for index, case in enumerate(cases):
        if index % 3 == 1 and not case.flags & FLAG_THROUGHPUT:
            case.flags |= FLAG_STARVE

    lines = []
    summary = []
    for case in cases:
        error, done, records = write_case(lines, case)
        summary.append((error, done, records))
    (out_dir / "vectors.txt").write_text(f"{len(cases):x}\n" + "\n".join(lines) + "\n")
    errors = sum(1 for e, _, _ in summary if e is not None)
    records = sum(r for _, _, r in summary)
    print(f"gen.py: {len(cases)} cases, {errors} with an error, {records} records")


if __name__ == "__main__":
    main()
