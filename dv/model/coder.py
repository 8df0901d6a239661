# =============================================================================
# coder.py
# CTU syntax encoder and decoder for the five partitions
# =============================================================================

import numpy as np

from .arith import ArithDecoder, ArithEncoder, ContextState
from .errors import BINCAP, DecodeError, OVERRUN, SYNTAX
from .syntax import (CB, CR, DIAGONAL_4, INTER, INTRA, LUMA, MAX_LEVEL, MAX_MVD,
                     POSITION_INDEX_4, SCANS, SKIP, CodingUnit, QuadNode,
                     ctu_record, cu_record, log2, property_depth,
                     property_intra, property_skip, run_level_record, tu_record)

PARTITIONS = 5
CONTEXT_BASE = (0, 16, 32, 96, 192)
CONTEXT_COUNT = (15, 7, 64, 94, 15)
IMAGE_WORDS = 256

# Partition 1 contexts
CTX_MERGE_FLAG = 0
CTX_MERGE_IDX = 1
CTX_MVP_FLAG = 2
CTX_GREATER0 = 3
CTX_GREATER1 = 4
CTX_MPM_FLAG = 5
CTX_CHROMA_MODE = 6

# Partition 2 contexts
CTX_ROOT_CBF = 0
CTX_CBF_CB = 6
CTX_CBF_CR = 7
LAST_PREFIX_BASE = {(LUMA, "x"): 8, (LUMA, "y"): 22, (CB, "x"): 36, (CB, "y"): 50}
LAST_PREFIX_OFFSET = {4: 0, 8: 2, 16: 5, 32: 9}

EG_MAX_PREFIX = 15

# Significance neighbors of each in-group position: (x+2,y), (x,y+2), (x+1,y+1)
SIG_NEIGHBORS = []
for _x, _y in DIAGONAL_4:
    SIG_NEIGHBORS.append(tuple(POSITION_INDEX_4[(nx, ny)]
                               for nx, ny in ((_x + 2, _y), (_x, _y + 2), (_x + 1, _y + 1))
                               if nx < 4 and ny < 4))
SIG_REGION_0 = [0 if x + y < 2 else 1 for x, y in DIAGONAL_4]


def context_states(words, partition):
    base = CONTEXT_BASE[partition]
    return [ContextState.from_word(words[base + k]) for k in range(CONTEXT_COUNT[partition])]


def significance_set(component, size):
    if component == LUMA:
        return {4: 0, 8: 1}.get(size, 2)
    return 3 if size == 4 else 4


def level_set(component, group):
    if component != LUMA:
        return 2
    return 0 if group == 0 else 1


def last_prefix_contexts(component, axis, size):
    base = LAST_PREFIX_BASE[(LUMA if component == LUMA else CB, axis)]
    return base + LAST_PREFIX_OFFSET[size]


def last_prefix(coordinate):
    """(prefix, suffix, suffix length) of one last-position coordinate."""
    if coordinate < 2:
        return coordinate, 0, 0
    g = coordinate.bit_length()
    return g, coordinate - (1 << (g - 1)), g - 1


# =============================================================================
# Partition encoders
# =============================================================================
class PartitionEncoder:
    """Encoder of one partition of one slice, with its context bank."""

    def __init__(self, partition, words, trace=None):
        self.partition = partition
        self.contexts = context_states(words, partition)
        self.arith = ArithEncoder()
        self.trace = trace

    def context(self, k, value):
        value = 1 if value else 0
        if self.trace is not None:
            self.trace.append(("context", k, value))
        self.arith.encode_context(self.contexts[k], value)

    def bypass(self, value):
        if self.trace is not None:
            self.trace.append(("bypass", 0, value))
        self.arith.encode_bypass(value)

    def bypass_bits(self, value, count):
        for i in range(count - 1, -1, -1):
            self.bypass((value >> i) & 1)

    def terminate(self):
        if self.trace is not None:
            self.trace.append(("terminate", 0, 1))
        self.arith.encode_terminate(1)

    @property
    def bins(self):
        return self.arith.bins

    def truncated_unary(self, value, maximum, contexts):
        """TU(maximum); contexts(i) gives the context of bin i, or None for bypass."""
        for i in range(value + (value < maximum)):
            k = contexts(i)
            bit = 1 if i < value else 0
            if k is None:
                self.bypass(bit)
            else:
                self.context(k, bit)

    def exp_golomb(self, value, k):
        ones = 0
        while value >= (1 << k):
            self.bypass(1)
            value -= 1 << k
            k += 1
            ones += 1
        if ones > EG_MAX_PREFIX:
            raise ValueError("Exp-Golomb prefix longer than 15")
        self.bypass(0)
        self.bypass_bits(value, k)


class CtuEncoder:
    """Encodes CTUs of a picture into the partition encoders of their slices."""

    def __init__(self, width, height, properties):
        self.width = width
        self.height = height
        self.properties = properties

    def encode(self, ctu, encoders):
        x0 = ctu.column * 64
        y0 = ctu.row * 64
        cus = []
        self._quadtree(encoders[0], ctu.root, x0, y0, 64, 0, cus)
        for cu in cus:
            self._prediction(encoders[1], cu)
        units = []
        for cu in cus:
            self._transform(encoders[2], cu, units)
        for component, size, coefficients in units:
            self._significance(encoders[3], encoders[4], component, size, coefficients)
        return cus

    # Partition 0
    def _quadtree(self, encoder, node, x0, y0, size, depth, cus):
        if x0 >= self.width or y0 >= self.height:
            if node is not None:
                raise ValueError(f"quadtree node outside the picture at ({x0}, {y0})")
            return
        properties = self.properties
        left = properties.get(x0 - 8, y0)
        above = properties.get(x0, y0 - 8)
        if size > 8 and x0 + size <= self.width and y0 + size <= self.height:
            k = 3 * depth + (property_depth(left) > depth) + (property_depth(above) > depth)
            encoder.context(k, node.split)
        elif node.split != (size > 8):
            raise ValueError(f"implicit split violated at ({x0}, {y0}) size {size}")
        if node.split:
            half = size // 2
            for i, child in enumerate(node.children):
                self._quadtree(encoder, child, x0 + (i & 1) * half, y0 + (i >> 1) * half,
                               half, depth + 1, cus)
            return
        cu = node.cu
        if (cu.x, cu.y, cu.size, cu.depth) != (x0 & 63, y0 & 63, size, depth):
            raise ValueError(f"CU geometry mismatch at ({x0}, {y0})")
        skip = cu.mode == SKIP
        intra = cu.mode == INTRA
        encoder.context(9 + property_skip(left) + property_skip(above), skip)
        if not skip:
            encoder.context(12 + property_intra(left) + property_intra(above), intra)
        properties.set_cu(x0, y0, size, depth, int(skip), int(intra))
        cus.append(cu)

    # Partition 1
    def _prediction(self, encoder, cu):
        if cu.mode == SKIP:
            encoder.truncated_unary(cu.merge_idx, 4, lambda i: CTX_MERGE_IDX if i == 0 else None)
        elif cu.mode == INTER:
            encoder.context(CTX_MERGE_FLAG, cu.merge_flag)
            if cu.merge_flag:
                encoder.truncated_unary(cu.merge_idx, 4,
                                        lambda i: CTX_MERGE_IDX if i == 0 else None)
            else:
                self._mvd(encoder, cu.mvd_x, cu.mvd_y)
                encoder.context(CTX_MVP_FLAG, cu.mvp_flag)
        else:
            encoder.context(CTX_MPM_FLAG, cu.mpm_flag)
            if cu.mpm_flag:
                encoder.truncated_unary(cu.mpm_idx, 2, lambda i: None)
            else:
                encoder.bypass_bits(cu.rem_intra_mode, 5)
            if cu.chroma_mode == 4:
                encoder.context(CTX_CHROMA_MODE, 0)
            else:
                encoder.context(CTX_CHROMA_MODE, 1)
                encoder.bypass_bits(cu.chroma_mode, 2)

    @staticmethod
    def _mvd(encoder, mvd_x, mvd_y):
        magnitudes = (abs(mvd_x), abs(mvd_y))
        for magnitude in magnitudes:
            if magnitude > MAX_MVD:
                raise ValueError("motion vector difference out of range")
            encoder.context(CTX_GREATER0, magnitude > 0)
        for magnitude in magnitudes:
            if magnitude > 0:
                encoder.context(CTX_GREATER1, magnitude > 1)
        for value, magnitude in zip((mvd_x, mvd_y), magnitudes):
            if magnitude > 0:
                if magnitude > 1:
                    encoder.exp_golomb(magnitude - 2, 1)
                encoder.bypass(1 if value < 0 else 0)

    # Partition 2
    def _transform(self, encoder, cu, units):
        if cu.mode == SKIP:
            return
        if cu.mode == INTER:
            encoder.context(CTX_ROOT_CBF, cu.root_cbf)
            if not cu.root_cbf:
                return
        if cu.size == 64:
            if len(cu.luma) != 4:
                raise ValueError("64x64 CU needs four luma trees")
            for tree in cu.luma:
                if tree.size != 32:
                    raise ValueError("64x64 CU tree size")
                self._transform_tree(encoder, tree, 32, 1, units)
        else:
            if len(cu.luma) != 1 or cu.luma[0].size != cu.size:
                raise ValueError("CU luma tree size")
            self._transform_tree(encoder, cu.luma[0], cu.size, 0, units)
        encoder.context(CTX_CBF_CB, cu.cb is not None)
        encoder.context(CTX_CBF_CR, cu.cr is not None)
        for component, coefficients in ((CB, cu.cb), (CR, cu.cr)):
            if coefficients is not None:
                self._last_position(encoder, component, cu.size // 2, coefficients, units)

    def _transform_tree(self, encoder, node, size, depth, units):
        if size > 4:
            encoder.context(1 + log2(size) - 3, node.split)
        elif node.split:
            raise ValueError("4x4 transform node split")
        if node.split:
            for child in node.children:
                if child.size != size // 2:
                    raise ValueError("transform child size")
                self._transform_tree(encoder, child, size // 2, depth + 1, units)
            return
        encoder.context(4 + (depth == 0), node.coefficients is not None)
        if node.coefficients is not None:
            self._last_position(encoder, LUMA, size, node.coefficients, units)

    @staticmethod
    def _last_position(encoder, component, size, coefficients, units):
        if coefficients.shape != (size, size):
            raise ValueError(f"coefficient array {coefficients.shape} for a {size} TU")
        scan = SCANS[size]
        last = scan.last_position(coefficients)
        if last < 0:
            raise ValueError("coded TU without a nonzero coefficient")
        last_x, last_y = scan.positions[last]
        maximum = log2(size)
        codes = [last_prefix(last_x), last_prefix(last_y)]
        for (prefix, _, _), axis in zip(codes, ("x", "y")):
            base = last_prefix_contexts(component, axis, size)
            encoder.truncated_unary(prefix, maximum, lambda i: base + i)
        for _, suffix, length in codes:
            encoder.bypass_bits(suffix, length)
        units.append((component, size, coefficients))

    # Partitions 3 and 4
    def _significance(self, encoder, level_encoder, component, size, coefficients):
        scan = SCANS[size]
        values = scan.scan_values(coefficients)
        if np.any(np.abs(values) > MAX_LEVEL):
            raise ValueError("coefficient level out of range")
        last = scan.last_position(coefficients)
        last_group, last_index = last >> 4, last & 15
        chroma = int(component != LUMA)
        sig_set = significance_set(component, size)
        n = size // 4
        coded = [[0] * n for _ in range(n)]
        for g in range(last_group, -1, -1):
            gx, gy = scan.groups[g]
            group_values = values[16 * g:16 * g + 16]
            nbr = int((gx + 1 < n and coded[gy][gx + 1]) or (gy + 1 < n and coded[gy + 1][gx]))
            if g == last_group or g == 0:
                flag = 1
            else:
                flag = int(np.any(group_values))
                encoder.context(2 * chroma + nbr, flag)
            coded[gy][gx] = flag
            if not flag:
                continue
            significance = [int(v != 0) for v in group_values]
            first = last_index - 1 if g == last_group else 15
            region_base = 4 + 18 * sig_set + 3 * nbr
            for i in range(first, -1, -1):
                count = 0
                for neighbor in SIG_NEIGHBORS[i]:
                    count += significance[neighbor]
                region = SIG_REGION_0[i] if g == 0 else 2
                encoder.context(region_base + 6 * region + min(count, 2), significance[i])
            self._levels(level_encoder, level_set(component, g),
                         [int(group_values[i]) for i in range(15, -1, -1) if group_values[i]])

    @staticmethod
    def _levels(encoder, group_set, coefficients):
        magnitudes = [abs(c) for c in coefficients]
        first = None
        for j, magnitude in enumerate(magnitudes[:8]):
            encoder.context(4 * group_set + min(j, 3), magnitude > 1)
            if magnitude > 1 and first is None:
                first = j
        if first is not None:
            encoder.context(12 + group_set, magnitudes[first] > 2)
        for c in coefficients:
            encoder.bypass(1 if c < 0 else 0)
        k = 0
        for j, magnitude in enumerate(magnitudes):
            if j >= 8:
                base = 1
            elif magnitude == 1:
                continue
            elif j != first:
                base = 2
            elif magnitude == 2:
                continue
            else:
                base = 3
            encode_remaining(encoder, magnitude - base, k)
            if magnitude > 3 * (1 << k):
                k = min(k + 1, 4)


def encode_remaining(encoder, value, k):
    if value < (4 << k):
        encoder.truncated_unary(value >> k, 4, lambda i: None)
        encoder.bypass_bits(value & ((1 << k) - 1), k)
    else:
        for _ in range(4):
            encoder.bypass(1)
        encoder.exp_golomb(value - (4 << k), k + 1)


# =============================================================================
# Partition decoders
# =============================================================================
class PartitionDecoder:
    """Decoder of one partition of one slice: bank, bin count and bin cap.

    A bin beyond the cap raises BINCAP before it is decoded, and a bin on a
    zero-length partition raises OVERRUN without reading.
    """

    def __init__(self, partition, words, data, length, poison=None, bin_cap=None, trace=None):
        self.partition = partition
        self.contexts = context_states(words, partition)
        self.length = length
        self.arith = ArithDecoder(data, length, poison) if length > 0 else None
        self.bin_cap = bin_cap
        self.ctu_bins = 0
        self.total_bins = 0
        self.trace = trace

    def init(self):
        if self.arith is not None:
            self.arith.init()

    def start_ctu(self):
        self.ctu_bins = 0

    def _count(self):
        if self.bin_cap is not None and self.ctu_bins >= self.bin_cap:
            raise DecodeError(BINCAP, f"partition {self.partition} bin {self.ctu_bins + 1}")
        self.ctu_bins += 1
        self.total_bins += 1
        if self.arith is None:
            raise DecodeError(OVERRUN, f"bin on zero-length partition {self.partition}")

    def context(self, k):
        if self.arith is None or (self.bin_cap is not None and self.ctu_bins >= self.bin_cap):
            self._count()
        self.ctu_bins += 1
        self.total_bins += 1
        value = self.arith.decode_context(self.contexts[k])
        if self.trace is not None:
            self.trace.append(("context", k, value))
        return value

    def bypass(self):
        self._count()
        value = self.arith.decode_bypass()
        if self.trace is not None:
            self.trace.append(("bypass", 0, value))
        return value

    def bypass_bits(self, count):
        value = 0
        for _ in range(count):
            value = (value << 1) | self.bypass()
        return value

    def terminate(self):
        self._count()
        value = self.arith.decode_terminate()
        if self.trace is not None:
            self.trace.append(("terminate", 0, value))
        return value

    @property
    def consumed(self):
        return self.arith.consumed if self.arith is not None else 0

    def truncated_unary(self, maximum, contexts):
        value = 0
        while value < maximum:
            k = contexts(value)
            bit = self.bypass() if k is None else self.context(k)
            if not bit:
                break
            value += 1
        return value

    def exp_golomb(self, k):
        value = 0
        ones = 0
        while self.bypass():
            ones += 1
            if ones > EG_MAX_PREFIX:
                raise DecodeError(SYNTAX, "Exp-Golomb prefix of 16 ones")
            value += 1 << k
            k += 1
        return value + self.bypass_bits(k)


class CtuDecoder:
    """Decodes CTUs of a picture, one partition after the other.

    decode() returns the CTU's records, and raises DecodeError with the
    attribute partition set to the failing partition.
    """

    def __init__(self, width, height, properties):
        self.width = width
        self.height = height
        self.properties = properties

    def decode(self, row, column, decoders, first=False, last=False):
        stages = (self._partition_0, self._partition_1, self._partition_2,
                  self._partition_3, self._partition_4)
        data = {"row": row, "column": column}
        for partition, stage in enumerate(stages):
            decoder = decoders[partition]
            decoder.start_ctu()
            try:
                if first:
                    decoder.init()
                stage(decoder, data)
                if last and decoder.length > 0:
                    decoder.terminate()
            except DecodeError as error:
                error.partition = partition
                raise
        return data["records"]

    # Partition 0
    def _partition_0(self, decoder, data):
        cus = []
        data["root"] = self._quadtree(decoder, data["column"] * 64, data["row"] * 64, 64, 0, cus)
        data["cus"] = cus

    def _quadtree(self, decoder, x0, y0, size, depth, cus):
        if x0 >= self.width or y0 >= self.height:
            return None
        properties = self.properties
        left = properties.get(x0 - 8, y0)
        above = properties.get(x0, y0 - 8)
        if size > 8 and x0 + size <= self.width and y0 + size <= self.height:
            k = 3 * depth + (property_depth(left) > depth) + (property_depth(above) > depth)
            split = decoder.context(k)
        else:
            split = int(size > 8)
        if split:
            half = size // 2
            children = [self._quadtree(decoder, x0 + (i & 1) * half, y0 + (i >> 1) * half,
                                       half, depth + 1, cus) for i in range(4)]
            return QuadNode(split=True, children=children)
        skip = decoder.context(9 + property_skip(left) + property_skip(above))
        intra = 0
        if not skip:
            intra = decoder.context(12 + property_intra(left) + property_intra(above))
        properties.set_cu(x0, y0, size, depth, skip, intra)
        mode = SKIP if skip else (INTRA if intra else INTER)
        cu = CodingUnit(x=x0 & 63, y=y0 & 63, size=size, depth=depth, mode=mode)
        cus.append(cu)
        return QuadNode(cu=cu)

    # Partition 1
    def _partition_1(self, decoder, data):
        records = [ctu_record(data["row"], data["column"])]
        for cu in data["cus"]:
            if cu.mode == SKIP:
                cu.merge_flag = 1
                cu.merge_idx = decoder.truncated_unary(
                    4, lambda i: CTX_MERGE_IDX if i == 0 else None)
            elif cu.mode == INTER:
                cu.merge_flag = decoder.context(CTX_MERGE_FLAG)
                if cu.merge_flag:
                    cu.merge_idx = decoder.truncated_unary(
                        4, lambda i: CTX_MERGE_IDX if i == 0 else None)
                else:
                    cu.mvd_x, cu.mvd_y = self._mvd(decoder)
                    cu.mvp_flag = decoder.context(CTX_MVP_FLAG)
            else:
                cu.mpm_flag = decoder.context(CTX_MPM_FLAG)
                if cu.mpm_flag:
                    cu.mpm_idx = decoder.truncated_unary(2, lambda i: None)
                else:
                    cu.rem_intra_mode = decoder.bypass_bits(5)
                if decoder.context(CTX_CHROMA_MODE):
                    cu.chroma_mode = decoder.bypass_bits(2)
                else:
                    cu.chroma_mode = 4
            records.append(cu_record(cu))
        data["records"] = records

    @staticmethod
    def _mvd(decoder):
        greater0 = [decoder.context(CTX_GREATER0), decoder.context(CTX_GREATER0)]
        greater1 = [decoder.context(CTX_GREATER1) if g else 0 for g in greater0]
        values = []
        for g0, g1 in zip(greater0, greater1):
            magnitude = 0
            if g0:
                magnitude = 1
                if g1:
                    magnitude = decoder.exp_golomb(1) + 2
                    if magnitude > MAX_MVD:
                        raise DecodeError(SYNTAX, f"motion vector difference {magnitude}")
                if decoder.bypass():
                    magnitude = -magnitude
            values.append(magnitude)
        return values

    # Partition 2
    def _partition_2(self, decoder, data):
        units = []
        for cu in data["cus"]:
            if cu.mode == SKIP:
                continue
            if cu.mode == INTER:
                cu.root_cbf = decoder.context(CTX_ROOT_CBF)
                if not cu.root_cbf:
                    continue
            if cu.size == 64:
                origins = [(0, 0), (32, 0), (0, 32), (32, 32)]
                for ox, oy in origins:
                    self._transform_tree(decoder, cu.x + ox, cu.y + oy, 32, 1, units)
            else:
                self._transform_tree(decoder, cu.x, cu.y, cu.size, 0, units)
            cbf_cb = decoder.context(CTX_CBF_CB)
            cbf_cr = decoder.context(CTX_CBF_CR)
            for component, flag in ((CB, cbf_cb), (CR, cbf_cr)):
                if flag:
                    units.append(self._last_position(decoder, component, cu.x // 2, cu.y // 2,
                                                     cu.size // 2))
        data["units"] = units

    def _transform_tree(self, decoder, x, y, size, depth, units):
        split = decoder.context(1 + log2(size) - 3) if size > 4 else 0
        if split:
            half = size // 2
            for i in range(4):
                self._transform_tree(decoder, x + (i & 1) * half, y + (i >> 1) * half, half,
                                     depth + 1, units)
            return
        if decoder.context(4 + (depth == 0)):
            units.append(self._last_position(decoder, LUMA, x, y, size))

    @staticmethod
    def _last_position(decoder, component, x, y, size):
        maximum = log2(size)
        prefixes = []
        for axis in ("x", "y"):
            base = last_prefix_contexts(component, axis, size)
            prefixes.append(decoder.truncated_unary(maximum, lambda i: base + i))
        coordinates = []
        for prefix in prefixes:
            if prefix < 2:
                coordinates.append(prefix)
            else:
                coordinates.append((1 << (prefix - 1)) + decoder.bypass_bits(prefix - 1))
        return (component, x, y, size, coordinates[0], coordinates[1])

    # Partition 3
    def _partition_3(self, decoder, data):
        groups = []
        for component, _, _, size, last_x, last_y in data["units"]:
            scan = SCANS[size]
            last = scan.scan_index[(last_x, last_y)]
            last_group, last_index = last >> 4, last & 15
            chroma = int(component != LUMA)
            sig_set = significance_set(component, size)
            n = size // 4
            coded = [[0] * n for _ in range(n)]
            unit_groups = []
            for g in range(last_group, -1, -1):
                gx, gy = scan.groups[g]
                nbr = int((gx + 1 < n and coded[gy][gx + 1]) or (gy + 1 < n and coded[gy + 1][gx]))
                if g == last_group or g == 0:
                    flag = 1
                else:
                    flag = decoder.context(2 * chroma + nbr)
                coded[gy][gx] = flag
                if not flag:
                    continue
                significance = [0] * 16
                if g == last_group:
                    significance[last_index] = 1
                    first = last_index - 1
                else:
                    first = 15
                region_base = 4 + 18 * sig_set + 3 * nbr
                for i in range(first, -1, -1):
                    count = 0
                    for neighbor in SIG_NEIGHBORS[i]:
                        count += significance[neighbor]
                    region = SIG_REGION_0[i] if g == 0 else 2
                    significance[i] = decoder.context(region_base + 6 * region + min(count, 2))
                if g != last_group and g != 0 and not any(significance):
                    raise DecodeError(SYNTAX, "coded group without a significant coefficient")
                unit_groups.append((g, significance))
            groups.append(unit_groups)
        data["groups"] = groups

    # Partition 4
    def _partition_4(self, decoder, data):
        records = data["records"]
        for (component, x, y, size, last_x, last_y), unit_groups in zip(data["units"],
                                                                       data["groups"]):
            records.append(tu_record(component, x, y, size, last_x, last_y))
            previous = None
            for g, significance in unit_groups:
                positions = [i for i in range(15, -1, -1) if significance[i]]
                levels = self._levels(decoder, level_set(component, g), len(positions))
                for i, level in zip(positions, levels):
                    position = 16 * g + i
                    run = 0 if previous is None else previous - position - 1
                    records.append(run_level_record(position, run, level))
                    previous = position

    @staticmethod
    def _levels(decoder, group_set, n):
        greater1 = [decoder.context(4 * group_set + min(j, 3)) for j in range(min(n, 8))]
        first = None
        for j, flag in enumerate(greater1):
            if flag:
                first = j
                break
        greater2 = decoder.context(12 + group_set) if first is not None else 0
        signs = [decoder.bypass() for _ in range(n)]
        k = 0
        levels = []
        for j in range(n):
            if j >= 8:
                base = 1
            elif not greater1[j]:
                levels.append(1)
                continue
            elif j != first:
                base = 2
            elif not greater2:
                levels.append(2)
                continue
            else:
                base = 3
            level = base + decode_remaining(decoder, k)
            if level > MAX_LEVEL:
                raise DecodeError(SYNTAX, f"level {level}")
            if level > 3 * (1 << k):
                k = min(k + 1, 4)
            levels.append(level)
        return [-level if sign else level for level, sign in zip(levels, signs)]


def decode_remaining(decoder, k):
    prefix = 0
    while prefix < 4 and decoder.bypass():
        prefix += 1
    if prefix < 4:
        return (prefix << k) + decoder.bypass_bits(k)
    return (4 << k) + decoder.exp_golomb(k + 1)


# =============================================================================
# Tokens between partitions
# =============================================================================
def cu_descriptor_word(cu, last):
    """CU descriptor of partition 0 to partitions 1 and 2."""
    return ((cu.x >> 3) | (cu.y >> 3) << 3 | (log2(cu.size) - 3) << 6 | int(cu.mode == SKIP) << 8
            | int(cu.mode == INTRA) << 9 | int(last) << 10)


def group_maps(component, size, coefficients):
    """(group index, 16-bit significance map) of every coded group of a TU,
    in decoding order, bit i of the map for position i of the group."""
    scan = SCANS[size]
    values = scan.scan_values(coefficients)
    last_group = scan.last_position(coefficients) >> 4
    groups = []
    for g in range(last_group, -1, -1):
        group_values = values[16 * g:16 * g + 16]
        if g in (0, last_group) or np.any(group_values):
            groups.append((g, sum(1 << i for i in range(16) if group_values[i])))
    return groups


def ctu_tokens(ctu):
    """What crosses the partitions of one CTU, straight from its syntax.

    Returns (cu_descriptors, units), where units lists, per coded TU in
    record order, (TU record, groups) with groups as in group_maps().
    """
    cus = ctu.coding_units()
    descriptors = [cu_descriptor_word(cu, i == len(cus) - 1) for i, cu in enumerate(cus)]
    units = []
    for cu in cus:
        for component, x, y, size, coefficients in cu.transform_units():
            scan = SCANS[size]
            last_x, last_y = scan.positions[scan.last_position(coefficients)]
            units.append((tu_record(component, x, y, size, last_x, last_y),
                          group_maps(component, size, coefficients)))
    return descriptors, units
