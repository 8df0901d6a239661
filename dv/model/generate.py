# =============================================================================
# generate.py
# Synthetic syntax with realistic statistics
# =============================================================================

from dataclasses import dataclass, replace

import numpy as np

from .coder import IMAGE_WORDS
from .syntax import (INTER, INTRA, MAX_LEVEL, MAX_MVD, SKIP, CodingTreeUnit, CodingUnit,
                     Picture, QuadNode, TransformNode, ctu_columns, ctu_rows)


@dataclass
class StreamParameters:
    """Knobs of the synthetic stream.

    qp acts like a quantizer: low values give dense, large coefficients and
    many coded TUs, high values sparse small ones. split gives the chance of
    a coded split at depths 0, 1 and 2. skip and intra are the chances of
    those modes (inter takes the rest). extreme is the chance that a value
    is drawn from the far tail (levels and MVDs up to 32767, long EG codes).
    """

    qp: int = 30
    split: tuple = (0.7, 0.5, 0.35)
    skip: float = 0.35
    intra: float = 0.2
    merge: float = 0.4
    mvd_scale: float = 6.0
    transform_split: float = 0.3
    extreme: float = 0.0
    dense: bool = False
    all_skip: bool = False


PRESETS = {
    "typical": StreamParameters(),
    "fine": StreamParameters(qp=18, split=(0.9, 0.7, 0.5), skip=0.15, intra=0.3),
    # About 2,500 bins per CTU, the rate of a 250 Mb/s 2160p60 feed
    "broadcast": StreamParameters(qp=20, split=(0.9, 0.7, 0.5), skip=0.2, intra=0.25),
    "coarse": StreamParameters(qp=42, split=(0.4, 0.3, 0.2), skip=0.6, intra=0.1),
    "stress": StreamParameters(qp=12, split=(0.8, 0.6, 0.5), skip=0.1, intra=0.4,
                               extreme=0.02, mvd_scale=200.0),
    # About 255 bytes per CTU on average, a 250 Mb/s 2160p60 feed
    "uhd": StreamParameters(qp=20.3, split=(0.9, 0.7, 0.5), skip=0.2, intra=0.25),
    "dense": StreamParameters(qp=8, dense=True),
    "skip": StreamParameters(all_skip=True),
}


def random_context_words(rng):
    """A context image with mixed estimates and adaptation shifts."""
    words = []
    for _ in range(IMAGE_WORDS):
        kind = rng.random()
        if kind < 0.1:
            estimate = int(rng.choice([0, 1, 511, 512, 32255, 32256, 32767]))
        else:
            estimate = int(np.clip(rng.normal(16384, 9000), 0, 32767))
        if rng.random() < 0.1:
            s0, s1 = int(rng.integers(0, 16)), int(rng.integers(0, 16))
        else:
            s0, s1 = int(rng.integers(3, 6)), int(rng.integers(6, 9))
        junk = int(rng.integers(0, 2)) << 15 | int(rng.integers(0, 256)) << 24
        words.append(estimate | s0 << 16 | s1 << 20 | junk)
    return words


def default_context_words():
    """A plain context image: estimate one half, shifts 4 and 7."""
    return [16384 | 4 << 16 | 7 << 20] * IMAGE_WORDS


class SyntaxGenerator:
    """Draws CTU syntax for a picture of a given size."""

    def __init__(self, width, height, rng, params):
        self.width = width
        self.height = height
        self.rng = rng
        self.params = params

    # Quadtree
    def ctu(self, row, column, activity=None):
        if activity is None:
            activity = self.rng.random()
        self.activity = activity
        root = self._node(column * 64, row * 64, 64, 0)
        return CodingTreeUnit(row, column, root)

    def _node(self, x0, y0, size, depth):
        if x0 >= self.width or y0 >= self.height:
            return None
        inside = x0 + size <= self.width and y0 + size <= self.height
        if size > 8 and inside:
            if self.params.dense:
                split = True
            elif self.params.all_skip:
                split = self.rng.random() < 0.3 * self.params.split[depth]
            else:
                chance = self.params.split[depth] * (0.5 + self.activity)
                split = self.rng.random() < min(chance, 0.95)
        else:
            split = size > 8
        if split:
            half = size // 2
            children = [self._node(x0 + (i & 1) * half, y0 + (i >> 1) * half, half, depth + 1)
                        for i in range(4)]
            return QuadNode(split=True, children=children)
        return QuadNode(cu=self.coding_unit(x0 & 63, y0 & 63, size, depth))

    # Coding unit
    def coding_unit(self, x, y, size, depth):
        rng, params = self.rng, self.params
        cu = CodingUnit(x=x, y=y, size=size, depth=depth)
        if params.all_skip:
            cu.mode = SKIP
        elif params.dense:
            cu.mode = INTRA if rng.random() < 0.5 else INTER
        else:
            draw = rng.random()
            cu.mode = SKIP if draw < params.skip else (INTRA if draw < params.skip + params.intra
                                                       else INTER)
        if cu.mode == SKIP:
            cu.merge_flag = 1
            cu.merge_idx = self._small(4, 0.5)
            return cu
        if cu.mode == INTER:
            cu.merge_flag = int(not params.dense and rng.random() < params.merge)
            if cu.merge_flag:
                cu.merge_idx = self._small(4, 0.5)
            else:
                cu.mvd_x = self._mvd()
                cu.mvd_y = self._mvd()
                cu.mvp_flag = int(rng.random() < 0.3)
            cu.root_cbf = 1 if params.dense else int(rng.random() < self._coded_chance() + 0.1)
        else:
            cu.mpm_flag = int(rng.random() < 0.6)
            if cu.mpm_flag:
                cu.mpm_idx = self._small(2, 0.5)
            else:
                cu.rem_intra_mode = int(rng.integers(0, 32))
            cu.chroma_mode = 4 if rng.random() < 0.5 else int(rng.integers(0, 4))
        if cu.has_residual:
            self._residual(cu)
        return cu

    def _small(self, maximum, ratio):
        value = 0
        while value < maximum and self.rng.random() < ratio:
            value += 1
        return value

    def _mvd(self):
        rng = self.rng
        if rng.random() < self.params.extreme:
            magnitude = int(rng.choice([MAX_MVD, MAX_MVD - 1, 32766 // 2, int(rng.integers(0, MAX_MVD + 1))]))
        elif rng.random() < 0.3:
            magnitude = 0
        else:
            magnitude = int(min(rng.exponential(self.params.mvd_scale), MAX_MVD))
        return -magnitude if rng.random() < 0.5 else magnitude

    # Residual
    def _coded_chance(self):
        if self.params.dense:
            return 1.0
        return float(np.clip(1.1 - self.params.qp / 45.0, 0.05, 0.98)) * (0.4 + self.activity)

    def _residual(self, cu):
        chance = self._coded_chance()
        if cu.size == 64:
            cu.luma = [self._tree(32, 1, chance) for _ in range(4)]
        else:
            cu.luma = [self._tree(cu.size, 0, chance)]
        half = cu.size // 2
        cu.cb = self._coefficients(half, chroma=True) if self.rng.random() < chance * 0.6 else None
        cu.cr = self._coefficients(half, chroma=True) if self.rng.random() < chance * 0.6 else None
        if self.params.dense:
            cu.cb = self._coefficients(half, chroma=True)
            cu.cr = self._coefficients(half, chroma=True)

    def _tree(self, size, depth, chance):
        params = self.params
        split = size > 4 and (size == 32 and params.dense or
                              (not params.dense and self.rng.random() < params.transform_split))
        if params.dense and size == 8:
            split = False
        if split:
            return TransformNode(size=size, split=True,
                                 children=[self._tree(size // 2, depth + 1, chance)
                                           for _ in range(4)])
        coded = params.dense or self.rng.random() < chance
        return TransformNode(size=size, coefficients=self._coefficients(size) if coded else None)

    def _coefficients(self, size, chroma=False):
        """Coefficients falling off with frequency, scaled by qp."""
        rng, params = self.rng, self.params
        scale = 2.0 ** ((36 - params.qp) / 6.0) * (0.5 if chroma else 1.0)
        ys, xs = np.mgrid[0:size, 0:size]
        frequency = (xs + ys) / max(1, size // 4)
        density = np.clip(np.exp(-frequency * (params.qp / 24.0 + 0.2)) * (0.3 + scale / 4), 0, 0.95)
        if params.dense:
            density = np.maximum(density, 0.6)
        mask = rng.random((size, size)) < density
        magnitude = 1 + rng.geometric(np.clip(1.0 / (1.0 + scale / (1 + frequency)), 0.02, 1.0))
        magnitude = np.where(rng.random((size, size)) < 0.6, 1, magnitude - 1)
        values = np.where(mask, magnitude, 0).astype(np.int64)
        if params.extreme and rng.random() < params.extreme * 10:
            count = int(rng.integers(1, 4))
            for _ in range(count):
                values[rng.integers(0, size), rng.integers(0, size)] = int(
                    rng.choice([MAX_LEVEL, MAX_LEVEL - 1, 4096, int(rng.integers(17, MAX_LEVEL))]))
        values = np.minimum(values, MAX_LEVEL)
        signs = np.where(rng.random((size, size)) < 0.5, -1, 1)
        values = values * signs
        if not values.any():
            values[int(rng.integers(0, min(size, 2))), int(rng.integers(0, min(size, 2)))] = (
                1 if rng.random() < 0.5 else -1)
        return values


def generate_picture(width, height, slices, seed=0, params="typical", context_words=None):
    """Synthetic Picture of width x height in the given slice count.

    params is a StreamParameters or the name of a preset. context_words
    defaults to a random image drawn from the same seed.
    """
    if isinstance(params, str):
        params = PRESETS[params]
    rng = np.random.default_rng(seed)
    if context_words is None:
        context_words = random_context_words(rng)
    generator = SyntaxGenerator(width, height, rng, params)
    ctus = {}
    for row in range(ctu_rows(height)):
        for column in range(ctu_columns(width)):
            ctus[(row, column)] = generator.ctu(row, column)
    return Picture(width, height, slices, ctus, list(context_words))


def with_parameters(name, **changes):
    return replace(PRESETS[name], **changes)
