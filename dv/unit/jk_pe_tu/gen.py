#!/usr/bin/env python3
# =============================================================================
# gen.py
# Vectors of the transform and significance partition test
# =============================================================================
"""Writes cases.txt and names.txt into OUTDIR for tb_jk_pe_tu.

Each case is one slice of a model-encoded picture. The CU descriptors come
from the picture's quadtrees. The model's partition decoders then decode
partitions 2 and 3 of the slice on their own, as the hardware runs them:
partition 2 decodes every CTU until its first error, and partition 3
decodes the CTUs that partition 2 finished, until its own first error. The
earlier of the two errors in (CTU, rank) order, or a stop point given from
outside (an error of another partition or slice), is the stop point. A case
may instead be cut short by a reset, which the next case must survive.

The expected token streams are those of a clean decode, cross-checked
against the model's decode. Every token up to the stop point is required;
beyond it a partition may have run ahead, so there its tokens must only
continue the clean stream.

The file holds hexadecimal numbers only, in this order per case:

  header    measure ready_percent stall_percent gap_percent
  outside   stop valid row column rank delay, reset cycles
  geometry  columns rows width8 height8 first_row step ctus bin_cap
  words     256 context image words
  streams   partition 2, then 3: length, byte count, the bytes
  cus       count, then each descriptor
  ctus      count, then row and column of each CTU of the slice
  tokens    partition 2, then 3: count, required count, most CTU ends,
            then each token as kind and 64-bit payload
  final     valid status row column rank
  done      partition 2 least and most, partition 3 least and most
"""

import os
import random
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, ROOT)

import numpy as np  # noqa: E402

from dv.model.coder import (CtuDecoder, PartitionDecoder, PartitionEncoder)  # noqa: E402
from dv.model.errors import BINCAP, SYNTAX, DecodeError  # noqa: E402
from dv.model.frame import encode_picture  # noqa: E402
from dv.model.generate import generate_picture  # noqa: E402
from dv.model.syntax import (INTRA, SCANS, SKIP, CodingUnit, PropertyMap, ctu_columns,  # noqa: E402
                             ctu_rows, log2, tu_record)

TOKEN_TU = 0
TOKEN_CTU_END = 1
TOKEN_GROUP = 2
NO_ERROR = None
BIN_CAP_OFF = (1 << 20) - 1
CONTEXT_CBF_CB = 6


# =============================================================================
# Clean token streams from the picture
# =============================================================================
def cu_descriptor(cu, last):
    value = (cu.x >> 3) | (cu.y >> 3) << 3 | (log2(cu.size) - 3) << 6
    return value | int(cu.mode == SKIP) << 8 | int(cu.mode == INTRA) << 9 | int(last) << 10


def unit_tokens(component, x, y, size, coefficients):
    """The TU token of a coded TU and its group tokens, in decode order."""
    scan = SCANS[size]
    values = scan.scan_values(coefficients)
    last = scan.last_position(coefficients)
    last_x, last_y = scan.positions[last]
    record = tu_record(component, x, y, size, last_x, last_y)
    groups = []
    for g in range(last >> 4, -1, -1):
        chunk = values[16 * g:16 * g + 16]
        if g == last >> 4 or g == 0 or np.any(chunk):
            significance = sum(1 << i for i in range(16) if chunk[i])
            groups.append((TOKEN_GROUP, g << 16 | significance))
    return record, groups


def clean_tokens(ctu):
    """Tokens of partitions 2 and 3 for one CTU."""
    transform, significance = [], []
    for cu in ctu.coding_units():
        for component, x, y, size, coefficients in cu.transform_units():
            record, groups = unit_tokens(component, x, y, size, coefficients)
            transform.append((TOKEN_TU, record))
            significance.append((TOKEN_TU, record))
            significance.extend(groups)
    transform.append((TOKEN_CTU_END, 0))
    significance.append((TOKEN_CTU_END, 0))
    return transform, significance


def model_tokens(units, groups):
    """Tokens of one CTU as the model's partition decoders produced them."""
    transform, significance = [], []
    for unit, unit_groups in zip(units, groups):
        record = tu_record(*unit)
        transform.append((TOKEN_TU, record))
        significance.append((TOKEN_TU, record))
        for g, flags in unit_groups:
            significance.append((TOKEN_GROUP, g << 16 | sum(f << i for i, f in enumerate(flags))))
    transform.append((TOKEN_CTU_END, 0))
    significance.append((TOKEN_CTU_END, 0))
    return transform, significance


# =============================================================================
# Cases
# =============================================================================
class Case:
    def __init__(self, name, width, height, slices=1, tested=0, preset="typical", seed=1,
                 ready=70, stall=10, gap=20, measure=False, edit=None, empty="zero"):
        self.name = name
        self.width = width
        self.height = height
        self.slices = slices
        self.tested = tested
        self.ready = ready
        self.stall = stall
        self.gap = gap
        self.measure = measure
        self.bin_cap = None
        self.external = None
        self.reset_cycles = 0
        self.picture = generate_picture(width, height, slices, seed=seed, params=preset)
        if edit is not None:
            edit(self.picture)
        encoded = encode_picture(self.picture, trace=True, empty_partitions=empty)
        self.substreams, self.traces, self.stats = encoded[0], encoded[4], encoded[5]
        self.streams = {p: bytes(self.substreams[tested][p]) for p in (2, 3)}
        self.lengths = {p: len(self.streams[p]) for p in (2, 3)}
        rows, columns = ctu_rows(height), ctu_columns(width)
        self.ctus = [(r, c) for r in range(tested, rows, slices) for c in range(columns)]

    # Corruptions of the tested slice
    def truncate(self, partition, keep):
        self.lengths[partition] = keep

    def cap(self, value):
        self.bin_cap = value

    def stop_outside(self, index, rank, delay=0):
        """Stop point at CTU index and rank, applied delay cycles into the slice.
        A late stop is only used on clean streams, whose partitions may run
        past it before it arrives."""
        self.external = (index, rank, delay)

    def replace_stream(self, partition, data):
        self.streams[partition] = data
        self.lengths[partition] = len(data)

    # Standalone decode of partitions 2 and 3
    def decode(self):
        words = self.picture.context_words
        coder = CtuDecoder(self.width, self.height, PropertyMap(self.width, self.height))
        decoders = {p: PartitionDecoder(p, words, self.streams[p], self.lengths[p],
                                        bin_cap=self.bin_cap) for p in (2, 3)}
        errors = {2: NO_ERROR, 3: NO_ERROR}
        outputs = []
        for index, (row, column) in enumerate(self.ctus):
            first = index == 0
            last = index == len(self.ctus) - 1
            ctu = self.picture.ctus[(row, column)]
            cus = [CodingUnit(x=cu.x, y=cu.y, size=cu.size, depth=cu.depth, mode=cu.mode)
                   for cu in ctu.coding_units()]
            data = {"row": row, "column": column, "cus": cus}
            if errors[2] is not NO_ERROR or self.stopped(index, 2):
                break
            decoder = decoders[2]
            decoder.start_ctu()
            try:
                if first:
                    decoder.init()
                coder._partition_2(decoder, data)
                if last and decoder.length > 0:
                    decoder.terminate()
            except DecodeError as error:
                errors[2] = (index, error.status)
                break
            if errors[3] is not NO_ERROR or self.stopped(index, 3):
                outputs.append(None)
                continue
            decoder = decoders[3]
            decoder.start_ctu()
            try:
                if first:
                    decoder.init()
                coder._partition_3(decoder, data)
                if last and decoder.length > 0:
                    decoder.terminate()
            except DecodeError as error:
                errors[3] = (index, error.status)
                outputs.append(None)
                continue
            outputs.append(model_tokens(data["units"], data["groups"]))
        return errors, outputs

    def stopped(self, index, rank):
        return self.external is not None and (index, rank) >= self.external[:2]

    # Expected results
    def write(self, out):
        errors, outputs = self.decode()
        clean = [clean_tokens(self.picture.ctus[ctu]) for ctu in self.ctus]
        for index, tokens in enumerate(outputs):
            if tokens is not None and tokens != clean[index]:
                raise SystemExit(f"{self.name}: model decode of CTU {index} differs from the"
                                 " picture")
        total = len(self.ctus)
        final = None
        for rank in (2, 3):
            if errors[rank] is not NO_ERROR:
                index, status = errors[rank]
                if final is None or (index, rank) < (final[0], final[2]):
                    final = (index, status, rank)

        # Stop point, and the CTUs each partition must finish and may finish
        stop = None if final is None else (final[0], final[2], "error")
        if self.external is not None:
            index, rank, delay = self.external
            if delay and final is not None:
                raise SystemExit(f"{self.name}: a late stop needs a clean stream")
            if stop is None or (index, rank) < stop[:2]:
                stop = (index, rank, "late" if delay else "outside")
        if stop is None:
            done = {2: (total, total), 3: (total, total)}
        else:
            index, rank, kind = stop
            done = {}
            for p in (2, 3):
                least = index + 1 if p < rank else index
                if kind == "outside" or (kind == "error" and p >= rank):
                    most = least
                else:
                    most = total
                done[p] = (least, most)

        words = []
        words += [int(self.measure), self.ready, self.stall, self.gap]
        if self.external is None:
            words += [0, 0, 0, 0, 0]
        else:
            index, rank, delay = self.external
            words += [1, *self.ctus[index], rank, delay]
        words += [self.reset_cycles]
        rows, columns = ctu_rows(self.height), ctu_columns(self.width)
        cap = BIN_CAP_OFF if self.bin_cap is None else self.bin_cap
        words += [columns, rows, self.width // 8, self.height // 8, self.tested, self.slices,
                  total, cap]
        words += [w & 0xFFFF_FFFF for w in self.picture.context_words]
        for p in (2, 3):
            data = self.streams[p]
            words += [self.lengths[p], len(data)]
            words += list(data)
        cus = []
        for ctu in self.ctus:
            units = self.picture.ctus[ctu].coding_units()
            cus += [cu_descriptor(cu, i == len(units) - 1) for i, cu in enumerate(units)]
        words += [len(cus)] + cus
        words += [total]
        for row, column in self.ctus:
            words += [row, column]
        for side, p in ((0, 2), (1, 3)):
            stream = [token for ctu_tokens in clean for token in ctu_tokens[side]]
            least, most = done[p]
            required = sum(len(clean[i][side]) for i in range(least))
            words += [len(stream), required, most]
            for kind, payload in stream:
                words += [kind, payload]
        if final is None:
            words += [0, 0, 0, 0, 0]
        else:
            index, status, rank = final
            row, column = self.ctus[index]
            words += [1, status, row, column, rank]
        words += [done[2][0], done[2][1], done[3][0], done[3][1]]
        out.write(" ".join(f"{w:x}" for w in words) + "\n")
        summary = "clean" if final is None else (
            f"status {final[1]} at CTU {self.ctus[final[0]]} partition {final[2]}")
        if stop is not None and stop[2] != "error":
            summary += f", stopped at CTU {self.ctus[stop[0]]} rank {stop[1]} ({stop[2]})"
        if self.reset_cycles:
            summary += f", reset after {self.reset_cycles} cycles"
        return summary


# =============================================================================
# Corruptions
# =============================================================================
def dc_only(picture):
    """Every coded TU keeps only its DC coefficient: partition 3 has no bin."""
    for ctu in picture.ctus.values():
        for cu in ctu.coding_units():
            if not cu.has_residual:
                continue
            for tree in cu.luma:
                for _, _, leaf in tree.leaves():
                    if leaf.coefficients is not None:
                        leaf.coefficients = dc(leaf.coefficients)
            cu.cb = None if cu.cb is None else dc(cu.cb)
            cu.cr = None if cu.cr is None else dc(cu.cr)


def dc(coefficients):
    result = np.zeros_like(coefficients)
    result[0, 0] = 1
    return result


def replay(trace, words, partition):
    """Re-encode a bin trace into a substream."""
    encoder = PartitionEncoder(partition, words)
    for kind, k, value in trace:
        if kind == "context":
            encoder.context(k, value)
        elif kind == "bypass":
            encoder.bypass(value)
        elif kind == "terminate":
            encoder.terminate()
    return encoder.arith.finish()


def empty_group(case, skip):
    """Partition 3 with one uncoded group turned into a coded group of 16 zero
    flags, which the decoder must refuse with SYNTAX."""
    trace = case.traces[case.tested][3]
    flags = [i for i, (kind, k, value) in enumerate(trace)
             if kind == "context" and k < 4 and value == 0]
    at = flags[min(skip, len(flags) - 1)]
    k = trace[at][1]
    following = next(item[1] for item in trace[at + 1:] if item[0] == "context" and item[1] >= 4)
    significance_set = (following - 4) // 18
    context = 4 + 18 * significance_set + 12 + 3 * (k & 1)
    edited = trace[:at] + [("context", k, 1)] + [("context", context, 0)] * 16 + trace[at + 1:]
    case.replace_stream(3, replay(edited, case.picture.context_words, 3))


def split_cap(case):
    """A bin cap that falls inside a bypass run of partition 2."""
    for index, ctu in enumerate(case.ctus):
        bins = partition_bins(case, 2, ctu)
        for j in range(1, len(bins)):
            if bins[j] != "bypass" or bins[j - 1] != "bypass":
                continue
            if all(max(case.stats[c][2][0], case.stats[c][3][0]) <= j
                   for c in case.ctus[:index]):
                return j
    raise SystemExit("no CTU with a bypass run for the split cap")


def exact_cap(case):
    """A bin cap equal to the most bins partition 2 decodes in one CTU, which
    partition 3 never exceeds: the slice must decode clean."""
    cap = max(case.stats[c][2][0] for c in case.ctus)
    if any(case.stats[c][3][0] > cap for c in case.ctus):
        raise SystemExit("partition 3 exceeds the exact cap")
    return cap


def wait_cap(case):
    """A bin cap that falls on the bin after a context bin whose value picks
    the next element, so no bin is in flight when the cap is reached."""
    for index, ctu in enumerate(case.ctus):
        bins = partition_bins(case, 2, ctu, contexts=True)
        for j in range(max(1, len(bins) // 2), len(bins)):
            kind, context = bins[j - 1]
            if kind != "context" or context == CONTEXT_CBF_CB:
                continue
            if all(max(case.stats[c][2][0], case.stats[c][3][0]) <= j
                   for c in case.ctus[:index]):
                return j
    raise SystemExit("no CTU with a decision bin for the wait cap")


def partition_bins(case, partition, ctu, contexts=False):
    trace = case.traces[case.tested][partition]
    bins, inside = [], False
    for kind, a, b in trace:
        if kind == "ctu":
            inside = (a, b) == ctu
        elif inside:
            bins.append((kind, a) if contexts else kind)
    return bins


def cases():
    result = []
    result.append(Case("typical_slice0", 200, 136, slices=2, tested=0, seed=11))
    result.append(Case("typical_slice1", 200, 136, slices=2, tested=1, seed=11))
    result.append(Case("fine", 136, 128, seed=12, preset="fine", ready=50, stall=20))
    result.append(Case("stress", 128, 128, seed=13, preset="stress", ready=85, stall=5))
    result.append(Case("coarse", 192, 128, seed=14, preset="coarse", ready=40, stall=30,
                       gap=50))
    result.append(Case("dc_only", 128, 64, seed=15, edit=dc_only))
    result.append(Case("all_skip", 192, 64, seed=16, preset="skip"))
    result.append(Case("dc_only_terminate", 128, 64, seed=15, edit=dc_only, empty="terminate"))
    result.append(Case("all_skip_terminate", 192, 64, seed=16, preset="skip", empty="terminate"))

    case = Case("overrun_p2", 128, 128, seed=17)
    case.truncate(2, case.lengths[2] // 2)
    result.append(case)
    case = Case("overrun_p3", 128, 128, seed=18, ready=60)
    case.truncate(3, case.lengths[3] * 2 // 3)
    result.append(case)
    case = Case("overrun_p3_empty", 128, 64, seed=19, preset="fine")
    case.truncate(3, 0)
    result.append(case)
    case = Case("overrun_p2_tail", 128, 64, seed=20)
    case.truncate(2, case.lengths[2] - 1)
    result.append(case)

    case = Case("terminate_p3", 128, 64, seed=33, preset="fine")
    case.replace_stream(3, case.streams[3] + bytes(1))
    result.append(case)

    case = Case("syntax_empty_group", 128, 128, seed=21, preset="fine")
    empty_group(case, 5)
    result.append(case)

    case = Case("bincap", 128, 128, seed=22, preset="fine")
    busiest = sorted(max(case.stats[c][2][0], case.stats[c][3][0]) for c in case.ctus)
    case.cap(busiest[len(busiest) // 2])
    result.append(case)
    case = Case("bincap_split", 192, 64, seed=23, preset="fine", stall=0)
    case.cap(split_cap(case))
    result.append(case)
    case = Case("bincap_exact", 192, 64, seed=34, edit=dc_only)
    case.cap(exact_cap(case))
    result.append(case)
    case = Case("bincap_wait", 192, 64, seed=34, edit=dc_only)
    case.cap(wait_cap(case))
    result.append(case)

    # Stop points from outside, from the start and arriving late
    case = Case("stop_before", 192, 128, seed=25, preset="fine")
    case.stop_outside(3, 1)
    result.append(case)
    case = Case("stop_after", 192, 128, seed=26, preset="fine")
    case.stop_outside(2, 4)
    result.append(case)
    case = Case("stop_rank2", 192, 64, seed=31, preset="fine")
    case.stop_outside(1, 2)
    result.append(case)
    case = Case("stop_rank3", 192, 64, seed=32, preset="fine")
    case.stop_outside(1, 3)
    result.append(case)
    case = Case("stop_late", 192, 128, seed=27, preset="fine")
    case.stop_outside(1, 4, delay=600)
    result.append(case)
    case = Case("stop_over_error", 128, 128, seed=28)
    case.truncate(3, case.lengths[3] // 2)
    case.stop_outside(1, 0)
    result.append(case)

    # Reset in mid-slice; the case after it starts in the first cycle out of reset
    case = Case("reset_mid_slice", 128, 128, seed=29, preset="fine")
    case.reset_cycles = 700
    result.append(case)
    result.append(Case("after_reset", 128, 64, seed=30, preset="fine"))

    result.append(Case("dense", 128, 64, seed=24, preset="dense", ready=100, stall=0, gap=0,
                       measure=True))
    return result


def main():
    out_dir = sys.argv[1] if len(sys.argv) > 1 else "."
    os.makedirs(out_dir, exist_ok=True)
    random.seed(1)
    with open(os.path.join(out_dir, "cases.txt"), "w") as out, \
            open(os.path.join(out_dir, "names.txt"), "w") as names:
        for case in cases():
            summary = case.write(out)
            names.write(f"{case.name}\n")
            print(f"{case.name}: {summary}")


if __name__ == "__main__":
    main()
