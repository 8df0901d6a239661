# =============================================================================
# syntax.py
# Syntax values, scans, neighbor properties and records
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

CTU_SIZE = 64
MAX_LEVEL = 32767
MAX_MVD = 32767

SKIP = "skip"
INTER = "inter"
INTRA = "intra"

LUMA = 0
CB = 1
CR = 2

RECORD_CTU = 1
RECORD_CU = 2
RECORD_TU = 3
RECORD_RUN_LEVEL = 4


# =============================================================================
# Syntax values
# =============================================================================
@dataclass(eq=False)
class TransformNode:
    """A luma transform tree node of size T.

    A split node has four children in z order. A leaf holds a T x T array of
    coefficients indexed [y, x], or None when its cbf_luma is 0.
    """

    size: int
    split: bool = False
    children: list = None
    coefficients: np.ndarray = None

    def leaves(self, x=0, y=0):
        """Yield (x, y, node) of every leaf in z order, offsets in samples."""
        if self.split:
            half = self.size // 2
            for i, child in enumerate(self.children):
                yield from child.leaves(x + (i & 1) * half, y + (i >> 1) * half)
        else:
            yield x, y, self


@dataclass(eq=False)
class CodingUnit:
    """A CU with its prediction and transform syntax.

    x and y are luma sample offsets inside the CTU. luma holds one transform
    tree for N below 64 and four 32x32 trees (z order) for N of 64. cb and cr
    are N/2 x N/2 coefficient arrays, or None when their cbf is 0.
    """

    x: int
    y: int
    size: int
    depth: int
    mode: str = SKIP
    merge_flag: int = 0
    merge_idx: int = 0
    mvp_flag: int = 0
    mvd_x: int = 0
    mvd_y: int = 0
    mpm_flag: int = 0
    mpm_idx: int = 0
    rem_intra_mode: int = 0
    chroma_mode: int = 0
    root_cbf: int = 1
    luma: list = field(default_factory=list)
    cb: np.ndarray = None
    cr: np.ndarray = None

    @property
    def has_residual(self):
        """True when partition 2 codes a transform tree for this CU."""
        return self.mode == INTRA or (self.mode == INTER and self.root_cbf)

    def luma_tree_origins(self):
        if self.size == 64:
            return [(0, 0), (32, 0), (0, 32), (32, 32)]
        return [(0, 0)]

    def transform_units(self):
        """Yield (component, x, y, size, coefficients) of every coded TU.

        Order is that of the records: luma leaves, then Cb, then Cr. x and y
        are sample offsets in the CTU in the component's own samples.
        """
        if not self.has_residual:
            return
        for (ox, oy), tree in zip(self.luma_tree_origins(), self.luma):
            for lx, ly, leaf in tree.leaves():
                if leaf.coefficients is not None:
                    yield LUMA, self.x + ox + lx, self.y + oy + ly, leaf.size, leaf.coefficients
        half = self.size // 2
        if self.cb is not None:
            yield CB, self.x // 2, self.y // 2, half, self.cb
        if self.cr is not None:
            yield CR, self.x // 2, self.y // 2, half, self.cr


@dataclass(eq=False)
class QuadNode:
    """Coding quadtree node: split with four children (None outside), or a CU."""

    split: bool = False
    children: list = None
    cu: CodingUnit = None


@dataclass(eq=False)
class CodingTreeUnit:
    row: int
    column: int
    root: QuadNode

    def coding_units(self):
        """Every CU in quadtree (z) order."""
        stack = [self.root]
        result = []

        def walk(node):
            if node is None:
                return
            if node.split:
                for child in node.children:
                    walk(child)
            else:
                result.append(node.cu)

        walk(stack[0])
        return result


@dataclass(eq=False)
class Picture:
    """Syntax of one frame: CTUs by (row, column) and the context image."""

    width: int
    height: int
    slices: int
    ctus: dict
    context_words: list

    @property
    def rows(self):
        return ctu_rows(self.height)

    @property
    def columns(self):
        return ctu_columns(self.width)


def ctu_rows(height):
    return (height + CTU_SIZE - 1) // CTU_SIZE


def ctu_columns(width):
    return (width + CTU_SIZE - 1) // CTU_SIZE


def slice_rows(rows, slices, index):
    """CTU rows owned by slice index, in decode order."""
    return list(range(index, rows, slices))


# =============================================================================
# Scans
# =============================================================================
def diagonal_order(n):
    """Up-right diagonal order of an n x n grid as (x, y) pairs."""
    order = []
    for d in range(2 * n - 1):
        for y in range(min(d, n - 1), max(0, d - n + 1) - 1, -1):
            order.append((d - y, y))
    return order


DIAGONAL_4 = diagonal_order(4)
POSITION_INDEX_4 = {position: i for i, position in enumerate(DIAGONAL_4)}


class Scan:
    """Scan tables of one TU size."""

    def __init__(self, size):
        self.size = size
        self.groups = diagonal_order(size // 4)
        self.group_index = {position: g for g, position in enumerate(self.groups)}
        self.positions = []
        for gx, gy in self.groups:
            for x, y in DIAGONAL_4:
                self.positions.append((4 * gx + x, 4 * gy + y))
        self.scan_index = {position: s for s, position in enumerate(self.positions)}
        self.x = np.array([p[0] for p in self.positions])
        self.y = np.array([p[1] for p in self.positions])

    def scan_values(self, coefficients):
        """Coefficients in scan order."""
        return coefficients[self.y, self.x]

    def last_position(self, coefficients):
        """Scan position of the last nonzero coefficient, or -1."""
        nonzero = np.flatnonzero(self.scan_values(coefficients))
        return int(nonzero[-1]) if nonzero.size else -1


SCANS = {size: Scan(size) for size in (4, 8, 16, 32)}


# =============================================================================
# Neighbor properties
# =============================================================================
class PropertyMap:
    """Properties of every 8x8 block of the picture (section 4.3)."""

    def __init__(self, width, height):
        self.width = width
        self.height = height
        self.blocks = np.zeros((height // 8, width // 8), dtype=np.uint8)

    def get(self, x, y):
        if x < 0 or y < 0 or x >= self.width or y >= self.height:
            return 0
        return int(self.blocks[y >> 3, x >> 3])

    def set_cu(self, x, y, size, depth, skip, intra):
        value = depth | (skip << 2) | (intra << 3)
        self.blocks[y >> 3:(y + size) >> 3, x >> 3:(x + size) >> 3] = value

    def bottom_row(self, row):
        """The properties of the last 8x8 row of CTU row `row`."""
        y = min(self.height, (row + 1) * CTU_SIZE) - 8
        return self.blocks[y >> 3].copy()


def property_depth(value):
    return value & 3


def property_skip(value):
    return (value >> 2) & 1


def property_intra(value):
    return (value >> 3) & 1


# =============================================================================
# Records
# =============================================================================
def _signed(value, bits):
    return value & ((1 << bits) - 1)


def _from_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def log2(n):
    return n.bit_length() - 1


def ctu_record(row, column):
    return RECORD_CTU << 60 | row << 53 | column << 46


def cu_record(cu):
    skip = cu.mode == SKIP
    intra = cu.mode == INTRA
    merge = 1 if skip else (cu.merge_flag if cu.mode == INTER else 0)
    word = RECORD_CU << 60 | (cu.x >> 3) << 57 | (cu.y >> 3) << 54 | (log2(cu.size) - 3) << 52
    word |= int(skip) << 51 | int(intra) << 50 | merge << 49
    if merge:
        word |= cu.merge_idx << 46
    elif cu.mode == INTER:
        word |= cu.mvp_flag << 45
        word |= _signed(cu.mvd_x, 16) << 29 | _signed(cu.mvd_y, 16) << 13
    if intra:
        word |= cu.mpm_flag << 12
        if cu.mpm_flag:
            word |= cu.mpm_idx << 10
        else:
            word |= cu.rem_intra_mode << 5
        word |= cu.chroma_mode << 2
    return word


def tu_record(component, x, y, size, last_x, last_y):
    return (RECORD_TU << 60 | component << 58 | (log2(size) - 2) << 56 | (x >> 2) << 52
            | (y >> 2) << 48 | last_x << 43 | last_y << 38)


def run_level_record(position, run, level):
    return RECORD_RUN_LEVEL << 60 | position << 49 | run << 39 | _signed(level, 16) << 23


def transform_unit_records(component, x, y, size, coefficients):
    """The TU record and run-level records of one coded TU."""
    scan = SCANS[size]
    values = scan.scan_values(coefficients)
    nonzero = np.flatnonzero(values)
    if nonzero.size == 0:
        raise ValueError("coded TU without a nonzero coefficient")
    last = int(nonzero[-1])
    last_x, last_y = scan.positions[last]
    records = [tu_record(component, x, y, size, last_x, last_y)]
    previous = None
    for position in nonzero[::-1]:
        position = int(position)
        run = 0 if previous is None else previous - position - 1
        records.append(run_level_record(position, run, int(values[position])))
        previous = position
    return records


def ctu_records(ctu):
    """Records of one CTU computed straight from its syntax (section 7)."""
    records = [ctu_record(ctu.row, ctu.column)]
    cus = ctu.coding_units()
    records.extend(cu_record(cu) for cu in cus)
    for cu in cus:
        for component, x, y, size, coefficients in cu.transform_units():
            records.extend(transform_unit_records(component, x, y, size, coefficients))
    return records


def record_type(word):
    return word >> 60


def describe_record(word):
    """A readable form of one record, for messages."""
    kind = record_type(word)
    if kind == RECORD_CTU:
        return f"CTU row={(word >> 53) & 127} column={(word >> 46) & 127}"
    if kind == RECORD_CU:
        return (f"CU x={(word >> 57) & 7} y={(word >> 54) & 7} size={(word >> 52) & 3}"
                f" skip={(word >> 51) & 1} intra={(word >> 50) & 1} merge={(word >> 49) & 1}"
                f" merge_idx={(word >> 46) & 7} mvp={(word >> 45) & 1}"
                f" mvd=({_from_signed(word >> 29, 16)},{_from_signed(word >> 13, 16)})"
                f" mpm={(word >> 12) & 1} mpm_idx={(word >> 10) & 3}"
                f" rem={(word >> 5) & 31} chroma={(word >> 2) & 7}")
    if kind == RECORD_TU:
        return (f"TU component={(word >> 58) & 3} size={(word >> 56) & 3} x={(word >> 52) & 15}"
                f" y={(word >> 48) & 15} last=({(word >> 43) & 31},{(word >> 38) & 31})")
    if kind == RECORD_RUN_LEVEL:
        return (f"RL position={(word >> 49) & 1023} run={(word >> 39) & 1023}"
                f" level={_from_signed(word >> 23, 16)}")
    return f"unknown {word:016x}"
