#!/usr/bin/env python3
# =============================================================================
# gen.py
# Vectors of the tree and prediction partition test
# =============================================================================
"""Writes cases.txt and case_names.txt into OUTDIR for tb_jk_pe_tree.

Every case is one slice of a model-encoded picture. The model decodes
partitions 0 and 1 of the slice on their own, the way the hardware runs
them: partition 0 goes on after an error of partition 1 and partition 1
decodes whatever CUs partition 0 gave it. That gives each output stream of
the two partitions in full, their own errors, and the final stop point,
which is the earliest (row, column, rank) of the two errors and any stop
the testbench imposes from outside. Output up to the stop point is
required; beyond it the hardware may have run ahead, so there it must only
match the model's stream so far.

cases.txt holds hexadecimal numbers only: the case count, then in this
order per case:

  header   reset measure interrupt (cycles before a reset in mid-slice)
  geometry width8 height8 columns rows first_row step ctus bin_cap
  stop     external_valid row column rank
  final    valid row column rank
  words    22 context image words (partition 0, then partition 1)
  stream   per partition: length bytes poisoned, the bytes, then
           (index status) for each poisoned byte
  above    count, then one 64-bit word per CTU of a row above 0
  lists    cus, below, records, done0, done1: each as count required,
           then the items (a record item is end flag and word, a done
           item is row and column)
  errors   per partition: status row column mandatory
  end      5E1EC7ED and the case index
"""

import os
import random
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, ROOT)

from dv.model.coder import (CONTEXT_BASE, CONTEXT_COUNT, CTX_CHROMA_MODE,  # noqa: E402
                            CTX_GREATER0, CTX_GREATER1, CTX_MPM_FLAG,
                            CTX_MVP_FLAG, CtuDecoder, CtuEncoder, PartitionDecoder,
                            PartitionEncoder)
from dv.model.corrupt import long_mvd_prefix  # noqa: E402
from dv.model.errors import OVERRUN, READ, WINDOW, DecodeError  # noqa: E402
from dv.model.frame import encode_picture  # noqa: E402
from dv.model.generate import generate_picture, with_parameters  # noqa: E402
from dv.model.syntax import (INTER, INTRA, SKIP, PropertyMap, ctu_columns,  # noqa: E402
                             ctu_rows, log2, slice_rows)

NO_RANK = 7
CASE_END = 0x5E1EC7ED
EXTERNAL_RANK = 3


# =============================================================================
# Standalone decode of partitions 0 and 1
# =============================================================================
class Stream:
    """One output stream of the slice under test, each item with its CTU."""

    def __init__(self):
        self.items = []

    def add(self, row, column, *values):
        self.items.append(((row, column), values))


def descriptor(cu, last):
    value = (cu.x >> 3) | (cu.y >> 3) << 3 | (log2(cu.size) - 3) << 6
    value |= int(cu.mode == SKIP) << 8 | int(cu.mode == INTRA) << 9 | int(last) << 10
    return value


def property_word(props, row, column):
    """Properties of the 8x8 row above CTU (row, column), column j in byte j."""
    y = row * 64 - 8
    word = 0
    for j in range(8):
        x = column * 64 + 8 * j
        word |= props.get(x, y) << (8 * j)
    return word


def bottom_word(props, row, column):
    y = row * 64 + 56
    word = 0
    for j in range(8):
        word |= props.get(column * 64 + 8 * j, y) << (8 * j)
    return word


def decode_slice(width, height, slices, tested, words, streams, poison, bin_cap):
    """streams[(slice, partition)] = (data, length) for partitions 0 and 1."""
    rows, columns = ctu_rows(height), ctu_columns(width)
    props = PropertyMap(width, height)
    coder = CtuDecoder(width, height, props)
    decoders = {}
    for s in range(min(slices, rows)):
        for p in (0, 1):
            data, length = streams[(s, p)]
            decoders[(s, p)] = PartitionDecoder(p, words, data, length, poison.get((s, p)),
                                                bin_cap)
    alive = {key: True for key in decoders}
    out = {name: Stream() for name in ("cus", "below", "records", "done0", "done1")}
    errors = {0: None, 1: None}

    for row in range(rows):
        s = row % slices
        last_row = row + slices >= rows
        for column in range(columns):
            first = row == s and column == 0
            last = last_row and column == columns - 1
            mine = s == tested

            # Partition 0
            cus = []
            tree_done = False
            if alive[(s, 0)]:
                decoder = decoders[(s, 0)]
                decoder.start_ctu()
                try:
                    if first:
                        decoder.init()
                    coder._quadtree(decoder, column * 64, row * 64, 64, 0, cus)
                    tree_done = True
                    if last and decoder.length > 0:
                        decoder.terminate()
                    if mine:
                        out["done0"].add(row, column, row, column)
                except DecodeError as error:
                    alive[(s, 0)] = False
                    if mine:
                        errors[0] = (error.status, row, column)
                if mine:
                    for index, cu in enumerate(cus):
                        out["cus"].add(row, column,
                                       descriptor(cu, tree_done and index == len(cus) - 1))
                    if tree_done and not row == rows - 1:
                        out["below"].add(row, column, bottom_word(props, row, column))
            if not mine:
                continue

            # Partition 1: the CUs that partition 0 passed on
            if not alive[(s, 1)]:
                continue
            decoder = decoders[(s, 1)]
            decoder.start_ctu()
            try:
                if first:
                    decoder.init()
                if not cus:
                    alive[(s, 1)] = False
                    continue
                out["records"].add(row, column, 0, 1 << 60 | row << 53 | column << 46)
                for cu in cus:
                    data = {"row": row, "column": column, "cus": [cu]}
                    coder._partition_1(decoder, data)
                    out["records"].add(row, column, 0, data["records"][1])
                if not tree_done:
                    alive[(s, 1)] = False
                    continue
                out["records"].add(row, column, 1, 0)
                if last and decoder.length > 0:
                    decoder.terminate()
                out["done1"].add(row, column, row, column)
            except DecodeError as error:
                alive[(s, 1)] = False
                errors[1] = (error.status, row, column)
    return props, out, errors


# =============================================================================
# Cases
# =============================================================================
class Case:
    def __init__(self, name, width, height, slices=1, tested=0, preset="typical", seed=1,
                 bin_cap=None, external=None, external_rank=EXTERNAL_RANK, measure=False,
                 reset=True, interrupt=0):
        self.name = name
        self.width = width
        self.height = height
        self.slices = slices
        self.tested = tested
        self.bin_cap = bin_cap
        self.external = external
        self.external_rank = external_rank
        self.measure = measure
        self.reset = reset
        self.interrupt = interrupt
        self.picture = generate_picture(width, height, slices, seed=seed, params=preset)
        self.substreams = encode_picture(self.picture)[0]
        self.streams = {}
        for s in range(slices):
            for p in (0, 1):
                data = self.substreams[s][p]
                self.streams[(s, p)] = (data, len(data))
        self.poison = {}
        self.rng = random.Random(seed * 7919 + 17)

    # Corruptions of the tested slice
    def empty(self, partition):
        data, _ = self.streams[(self.tested, partition)]
        self.streams[(self.tested, partition)] = (data, 0)

    def truncate(self, partition, fraction):
        data, length = self.streams[(self.tested, partition)]
        self.streams[(self.tested, partition)] = (data, max(1, int(length * fraction)))

    def flip(self, partition, count):
        data, length = self.streams[(self.tested, partition)]
        data = bytearray(data)
        for _ in range(count):
            bit = self.rng.randrange(8 * length)
            data[bit >> 3] ^= 0x80 >> (bit & 7)
        self.streams[(self.tested, partition)] = (bytes(data), length)

    def flip_until(self, partition, status, span=3, tries=40):
        """Flip one bit in the first 1/span of the substream, trying bits in
        a fixed order until the model ends the partition with status."""
        original = self.streams[(self.tested, partition)]
        for _ in range(tries):
            data, length = original
            data = bytearray(data)
            bit = self.rng.randrange(8 * length // span)
            data[bit >> 3] ^= 0x80 >> (bit & 7)
            self.streams[(self.tested, partition)] = (bytes(data), length)
            self.expect()
            if self.errors[partition] is not None and self.errors[partition][0] == status:
                return
        raise ValueError(f"{self.name}: no flip gives status {status}")

    def extend(self, partition, extra):
        data, length = self.streams[(self.tested, partition)]
        data = bytes(data) + bytes(self.rng.randrange(256) for _ in range(extra))
        self.streams[(self.tested, partition)] = (data, length + extra)

    def replace_start(self, partition, prefix):
        data, length = self.streams[(self.tested, partition)]
        data = bytes(prefix) + bytes(data[len(prefix):])
        self.streams[(self.tested, partition)] = (data, length)

    def poison_byte(self, partition, fraction, status):
        _, length = self.streams[(self.tested, partition)]
        index = int(length * fraction)
        self.poison.setdefault((self.tested, partition), {})[index] = status

    def large_mvd(self, ones, suffix=None, nth=2):
        """Recode partition 1 of the tested slice with one motion vector
        difference whose Exp-Golomb prefix has the given number of ones."""
        picture = self.picture
        encoder = PartitionEncoder(1, picture.context_words)
        coder = CtuEncoder(picture.width, picture.height, None)
        rows = slice_rows(ctu_rows(picture.height), self.slices, self.tested)
        columns = ctu_columns(picture.width)
        seen = 0
        for row in rows:
            for column in range(columns):
                for cu in picture.ctus[(row, column)].coding_units():
                    if cu.mode == INTER and seen >= 0:
                        seen += 1
                        if seen == nth:
                            seen = -1
                            long_mvd_prefix(encoder, ones)
                            if ones <= 15:
                                encoder.bypass(0)
                                bits = ones + 1
                                value = ((1 << bits) - 1) if suffix is None else suffix
                                encoder.bypass_bits(value, bits)
                                encoder.bypass(1)
                            encoder.context(CTX_MVP_FLAG, 1)
                            continue
                    coder._prediction(encoder, cu)
        if seen != -1:
            raise ValueError(f"{self.name}: no inter CU number {nth}")
        encoder.terminate()
        data = encoder.arith.finish()
        self.streams[(self.tested, 1)] = (data, len(data))

    def partition_1_ctus(self, terminate):
        """Decodes partitions 0 and 1 CTU by CTU and yields, for each CTU, the
        most bins partition 0 took in one CTU so far and partition 1's bins in
        that CTU. The terminate bins of the last CTU are decoded only when
        asked for."""
        words = self.picture.context_words
        rows, columns = ctu_rows(self.height), ctu_columns(self.width)
        props = PropertyMap(self.width, self.height)
        coder = CtuDecoder(self.width, self.height, props)
        traces = ([], [])
        decoders = [PartitionDecoder(p, words, self.streams[(0, p)][0], self.streams[(0, p)][1],
                                     None, None, traces[p]) for p in (0, 1)]
        tree_most = 0
        for row in range(rows):
            for column in range(columns):
                first = row == 0 and column == 0
                last = terminate and row == rows - 1 and column == columns - 1
                starts = [len(t) for t in traces]
                cus = []
                if first:
                    decoders[0].init()
                    decoders[1].init()
                coder._quadtree(decoders[0], column * 64, row * 64, 64, 0, cus)
                if last:
                    decoders[0].terminate()
                coder._partition_1(decoders[1], {"row": row, "column": column, "cus": cus})
                if last:
                    decoders[1].terminate()
                tree_most = max(tree_most, len(traces[0]) - starts[0])
                yield tree_most, traces[1][starts[1]:]

    def cap_inside_remaining_mode(self, offset):
        """Set the bin cap so that it falls inside the first chunk of a
        remaining intra mode of partition 1, after every bin of the CTUs
        before it and above partition 0's count in every CTU up to it."""
        prediction_most = 0
        for tree_most, bins in self.partition_1_ctus(terminate=False):
            for index, (kind, context, value) in enumerate(bins):
                cap = index + 1 + offset
                if (kind, context, value) == ("context", 5, 0) and cap > tree_most and \
                        cap >= prediction_most:
                    self.bin_cap = cap
                    return
            prediction_most = max(prediction_most, len(bins))
        raise ValueError(f"{self.name}: no remaining intra mode to cap")

    def cap_on_bin(self, kind, context=None, skip=0, after=None):
        """Set the bin cap so that bin cap + 1 of partition 1 in a CTU is the
        (skip + 1)-th bin of that kind (and context) there, optionally right
        after a context bin of the context after, in the first CTU where
        partition 0 stays within the cap up to it and partition 1 within it
        in the CTUs before."""
        prediction_most = 0
        for tree_most, bins in self.partition_1_ctus(terminate=True):
            found = 0
            for cap, (bin_kind, bin_context, _) in enumerate(bins):
                if bin_kind != kind or (context is not None and bin_context != context):
                    continue
                if after is not None and (cap == 0 or bins[cap - 1][:2] != ("context", after)):
                    continue
                if cap < tree_most or cap < prediction_most:
                    continue
                if found == skip:
                    self.bin_cap = cap
                    return
                found += 1
            prediction_most = max(prediction_most, len(bins))
        raise ValueError(f"{self.name}: no {kind} bin to cap")

    # Expected values
    def expect(self):
        words = self.picture.context_words
        props, out, errors = decode_slice(self.width, self.height, self.slices, self.tested,
                                          words, self.streams, self.poison, self.bin_cap)
        candidates = []
        for partition in (0, 1):
            if errors[partition] is not None:
                _, row, column = errors[partition]
                candidates.append((row, column, partition))
        if self.external is not None:
            candidates.append(tuple(self.external) + (self.external_rank,))
        final = min(candidates) if candidates else None

        def required(stream, partition):
            own = errors[partition]
            if own is not None and final == (own[1], own[2], partition):
                return len(stream.items)
            if final is None:
                return len(stream.items)
            count = 0
            for (row, column), _ in stream.items:
                if (row, column, partition) < final:
                    count += 1
                else:
                    break
            return count

        self.out = out
        self.errors = errors
        self.final = final
        self.props = props
        self.required = {
            "cus": required(out["cus"], 0),
            "below": required(out["below"], 0),
            "records": required(out["records"], 1),
            "done0": required(out["done0"], 0),
            "done1": required(out["done1"], 1),
        }

    def write(self, index, lines):
        rows = ctu_rows(self.height)
        columns = ctu_columns(self.width)
        ctus = len(slice_rows(rows, self.slices, self.tested)) * columns
        cap = self.bin_cap if self.bin_cap is not None else (1 << 20) - 1
        lines.append(f"{int(self.reset):x} {int(self.measure):x} {self.interrupt:x}")
        lines.append(" ".join(f"{v:x}" for v in (self.width // 8, self.height // 8, columns,
                                                   rows, self.tested, self.slices, ctus, cap)))
        if self.external is None:
            lines.append("0 0 0 0")
        else:
            lines.append(f"1 {self.external[0]:x} {self.external[1]:x} {self.external_rank:x}")
        if self.final is None:
            lines.append(f"0 0 0 {NO_RANK:x}")
        else:
            lines.append("1 " + " ".join(f"{v:x}" for v in self.final))
        words = self.picture.context_words
        image = [words[CONTEXT_BASE[0] + k] for k in range(CONTEXT_COUNT[0])]
        image += [words[CONTEXT_BASE[1] + k] for k in range(CONTEXT_COUNT[1])]
        lines.append(" ".join(f"{w & 0xFFFF_FFFF:x}" for w in image))
        for partition in (0, 1):
            data, length = self.streams[(self.tested, partition)]
            data = bytes(data[:length]) + bytes(max(0, length - len(data)))
            poisoned = sorted(self.poison.get((self.tested, partition), {}).items())
            lines.append(f"{length:x} {len(data):x} {len(poisoned):x}")
            for start in range(0, len(data), 32):
                lines.append(" ".join(f"{b:x}" for b in data[start:start + 32]))
            for byte, status in poisoned:
                lines.append(f"{byte:x} {status:x}")
        above = []
        for row in slice_rows(rows, self.slices, self.tested):
            if row == 0:
                continue
            for column in range(columns):
                above.append(property_word(self.props, row, column))
        lines.append(f"{len(above):x}")
        lines.extend(f"{w:x}" for w in above)
        for name in ("cus", "below", "records", "done0", "done1"):
            stream = self.out[name]
            lines.append(f"{len(stream.items):x} {self.required[name]:x}")
            for _, values in stream.items:
                lines.append(" ".join(f"{v:x}" for v in values))
        for partition in (0, 1):
            error = self.errors[partition]
            if error is None:
                lines.append("0 0 0 0")
            else:
                mandatory = self.final == (error[1], error[2], partition)
                lines.append(" ".join(f"{v:x}" for v in error) + f" {int(mandatory):x}")
        lines.append(f"{CASE_END:x} {index:x}")

    def summary(self):
        errors = []
        for partition in (0, 1):
            error = self.errors[partition]
            if error is not None:
                errors.append(f"p{partition} status {error[0]} at {error[1]},{error[2]}")
        counts = {name: f"{self.required[name]}/{len(self.out[name].items)}"
                  for name in self.out}
        return f"{self.name}: final {self.final} {'; '.join(errors) or 'clean'} {counts}"


def build_cases():
    cases = []

    def add(case):
        cases.append(case)
        return case

    # Clean slices
    add(Case("typical_edges", 200, 136, preset="typical", seed=11))
    add(Case("fine_back_to_back", 256, 128, preset="fine", seed=12, reset=False))
    add(Case("stress_mvd", 256, 192, preset="stress", seed=13))
    add(Case("slice1_of_2", 192, 264, slices=2, tested=1, preset="typical", seed=14))
    add(Case("slice2_of_4", 136, 328, slices=4, tested=2, preset="coarse", seed=15))
    add(Case("all_skip", 320, 120, preset="skip", seed=16))
    add(Case("narrow_8x8", 8, 72, preset="fine", seed=17))
    add(Case("reset_under_traffic", 256, 128, preset="fine", seed=20, interrupt=400))
    add(Case("dense_measure", 256, 128, preset="dense", seed=18, measure=True))
    add(Case("mixed_measure", 256, 192, preset=with_parameters("fine", intra=0.5, skip=0.05),
             seed=19, measure=True))

    # Motion vector difference limits
    add(Case("mvd_32767", 192, 128, seed=21)).large_mvd(13)
    add(Case("mvd_over_limit", 192, 128, seed=22)).large_mvd(14, suffix=0)
    add(Case("mvd_prefix_15", 192, 128, seed=23)).large_mvd(15, suffix=5)
    add(Case("mvd_prefix_16", 192, 128, seed=24)).large_mvd(16)

    # Truncated, extended and poisoned substreams
    add(Case("truncate_p0", 256, 128, seed=31)).truncate(0, 0.6)
    add(Case("truncate_p1", 256, 128, seed=32)).truncate(1, 0.5)
    add(Case("restart_after_error", 200, 136, seed=30, reset=False))
    add(Case("truncate_both", 200, 136, seed=33)).truncate(0, 0.8)
    cases[-1].truncate(1, 0.3)
    add(Case("terminate_p0", 192, 128, seed=34)).extend(0, 2)
    add(Case("terminate_p1", 192, 128, seed=35)).extend(1, 3)
    add(Case("zero_length_p0", 128, 64, seed=41)).empty(0)
    add(Case("zero_length_p1", 128, 64, seed=42)).empty(1)
    add(Case("init_syntax_p0", 128, 64, seed=36)).replace_start(0, [0xFF, 0x80])
    add(Case("init_syntax_p1", 128, 64, seed=37)).replace_start(1, [0xFF, 0x00])
    add(Case("poison_window_p1", 256, 128, seed=38)).poison_byte(1, 0.4, WINDOW)
    add(Case("poison_read_p0", 256, 128, seed=39)).poison_byte(0, 0.5, READ)

    # Bit flips
    for number in range(6):
        case = add(Case(f"flip_p{number % 2}_{number}", 256, 128, seed=40 + number,
                        preset="stress" if number >= 4 else "typical", reset=number % 3 != 1))
        case.flip(number % 2, 1 + number // 2)

    for partition in (0, 1):
        for seed in range(70, 100):
            case = Case(f"flip_overrun_p{partition}", 256, 128, seed=seed)
            try:
                case.flip_until(partition, OVERRUN)
            except ValueError:
                continue
            add(case)
            break
        else:
            raise ValueError(f"no bit flip gives OVERRUN in partition {partition}")

    # Bin cap
    add(Case("bincap_small", 256, 128, seed=51, bin_cap=24))
    add(Case("bincap_zero", 128, 64, seed=52, bin_cap=0))
    add(Case("bincap_stress", 256, 128, seed=53, preset="stress", bin_cap=60))
    for offset in (1, 2, 3):
        add(Case(f"bincap_in_run_{offset}", 256, 128, seed=54 + offset,
                 preset=with_parameters("fine", intra=0.6, skip=0.05))
            ).cap_inside_remaining_mode(offset)

    # Bin cap on each kind of partition-1 bin, most of them issued in the
    # cycle an earlier result returns
    def add_capped(name, width, height, preset, kind, context=None, count=4, skips=(0, 1),
                   after=None):
        added = 0
        for seed in range(80, 140):
            for skip in skips:
                case = Case(f"{name}_{added}", width, height, preset=preset, seed=seed)
                try:
                    case.cap_on_bin(kind, context, skip, after)
                except ValueError:
                    continue
                add(case)
                added += 1
                if added == count:
                    return
        raise ValueError(f"{name}: {added} of {count} cases found")

    inter = with_parameters("fine", intra=0.1, skip=0.1)
    add_capped("bincap_merge_index", 128, 64, "skip", "bypass", count=6, skips=(0, 1, 2))
    add_capped("bincap_greater0", 256, 128, inter, "context", CTX_GREATER0)
    add_capped("bincap_greater1", 256, 128, inter, "context", CTX_GREATER1)
    add_capped("bincap_mvp", 256, 128, inter, "context", CTX_MVP_FLAG)
    add_capped("bincap_mvd_bypass", 256, 128, "stress", "bypass", count=2, after=CTX_GREATER1)
    add_capped("bincap_mpm_index", 256, 128, with_parameters("fine", intra=0.6, skip=0.05),
               "bypass", count=2, after=CTX_MPM_FLAG)
    add_capped("bincap_chroma", 256, 128, with_parameters("fine", intra=0.6, skip=0.05),
               "context", CTX_CHROMA_MODE)

    # The terminate bin goes out with nothing in flight
    add_capped("bincap_terminate", 64, 64, "typical", "terminate", count=2, skips=(0,))

    # Stop point from outside the partitions
    add(Case("external_stop", 256, 192, seed=61, external=(1, 2)))
    add(Case("external_stop_first", 256, 128, seed=62, external=(0, 0)))
    add(Case("external_stop_rank1", 256, 192, seed=63, external=(1, 1), external_rank=1))
    add(Case("external_stop_rank2", 256, 192, seed=64, external=(0, 2), external_rank=2))
    return cases


def main():
    if len(sys.argv) != 2:
        raise SystemExit("usage: gen.py OUTDIR")
    out_dir = sys.argv[1]
    os.makedirs(out_dir, exist_ok=True)
    cases = build_cases()
    lines = [f"{len(cases):x}"]
    for index, case in enumerate(cases):
        case.expect()
        case.write(index, lines)
        print(case.summary())
    with open(os.path.join(out_dir, "cases.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(out_dir, "case_names.txt"), "w") as handle:
        handle.write("\n".join(case.name for case in cases) + "\n")


if __name__ == "__main__":
    main()
