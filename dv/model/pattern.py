# =============================================================================
# pattern.py
# Coded frames from ffmpeg test sources
# =============================================================================

import shutil
import subprocess

import numpy as np

from .generate import default_context_words
from .syntax import (INTER, INTRA, MAX_LEVEL, SKIP, CodingTreeUnit, CodingUnit, Picture,
                     QuadNode, TransformNode, ctu_columns, ctu_rows)

SOURCES = ("testsrc2", "smptebars", "testsrc", "rgbtestsrc", "mandelbrot")


class FfmpegMissing(RuntimeError):
    pass


def require_ffmpeg():
    path = shutil.which("ffmpeg")
    if path is None:
        raise FfmpegMissing("ffmpeg is not on PATH; test-pattern streams need it "
                            "(on Debian: apt-get install ffmpeg)")
    return path


def source_frames(source, width, height, count, rate=25):
    """count frames of an ffmpeg lavfi source as (Y, Cb, Cr) uint8 planes, 4:2:0."""
    ffmpeg = require_ffmpeg()
    command = [ffmpeg, "-v", "error", "-nostdin", "-f", "lavfi", "-i",
               f"{source}=size={width}x{height}:rate={rate}", "-frames:v", str(count),
               "-pix_fmt", "yuv420p", "-f", "rawvideo", "pipe:1"]
    output = subprocess.run(command, check=True, capture_output=True, timeout=120).stdout
    luma = width * height
    chroma = luma // 4
    frame_bytes = luma + 2 * chroma
    if len(output) != count * frame_bytes:
        raise RuntimeError(f"ffmpeg gave {len(output)} bytes for {count} frames of {frame_bytes}")
    frames = []
    for i in range(count):
        raw = np.frombuffer(output, dtype=np.uint8, count=frame_bytes, offset=i * frame_bytes)
        y = raw[:luma].reshape(height, width)
        cb = raw[luma:luma + chroma].reshape(height // 2, width // 2)
        cr = raw[luma + chroma:].reshape(height // 2, width // 2)
        frames.append((y, cb, cr))
    return frames


# =============================================================================
# Transform and quantizer
# =============================================================================
def transform_matrix(size):
    """Integer DCT-II basis scaled by 64 * sqrt(2)."""
    k = np.arange(size)[:, None]
    n = np.arange(size)[None, :]
    basis = np.cos(np.pi * (2 * n + 1) * k / (2 * size)) * np.sqrt(2) * 64
    basis[0, :] /= np.sqrt(2)
    return np.rint(basis).astype(np.int64)


MATRICES = {size: transform_matrix(size) for size in (4, 8, 16, 32)}


def quantize(residual, qp):
    """Forward transform and dead-zone quantizer; returns levels [y, x]."""
    size = residual.shape[0]
    matrix = MATRICES[size]
    coefficients = matrix @ residual.astype(np.int64) @ matrix.T
    step = int(round(2.0 ** ((qp - 4) / 6.0) * 4096 * size))
    magnitude = (np.abs(coefficients) + step // 3) // step
    return np.clip(np.sign(coefficients) * magnitude, -MAX_LEVEL, MAX_LEVEL).astype(np.int64)


# =============================================================================
# Coding decisions
# =============================================================================
class PatternCoder:
    """Chooses CUs by block variance and codes DC-intra or zero-motion inter."""

    def __init__(self, width, height, qp):
        self.width = width
        self.height = height
        self.qp = qp
        self.threshold = 4.0 * 2.0 ** (qp / 8.0)

    def picture(self, planes, previous, slices, context_words):
        ctus = {}
        for row in range(ctu_rows(self.height)):
            for column in range(ctu_columns(self.width)):
                root = self._node(planes, previous, column * 64, row * 64, 64, 0)
                ctus[(row, column)] = CodingTreeUnit(row, column, root)
        return Picture(self.width, self.height, slices, ctus, list(context_words))

    def _residual(self, planes, previous, x, y, size):
        luma = planes[0][y:y + size, x:x + size].astype(np.int64)
        cb = planes[1][y // 2:(y + size) // 2, x // 2:(x + size) // 2].astype(np.int64)
        cr = planes[2][y // 2:(y + size) // 2, x // 2:(x + size) // 2].astype(np.int64)
        if previous is None:
            return luma - 128, cb - 128, cr - 128
        return (luma - previous[0][y:y + size, x:x + size],
                cb - previous[1][y // 2:(y + size) // 2, x // 2:(x + size) // 2],
                cr - previous[2][y // 2:(y + size) // 2, x // 2:(x + size) // 2])

    def _node(self, planes, previous, x0, y0, size, depth):
        if x0 >= self.width or y0 >= self.height:
            return None
        inside = x0 + size <= self.width and y0 + size <= self.height
        if size > 8 and inside:
            luma, _, _ = self._residual(planes, previous, x0, y0, size)
            split = float(np.var(luma)) > self.threshold * (1 + depth)
        else:
            split = size > 8
        if split:
            half = size // 2
            return QuadNode(split=True, children=[
                self._node(planes, previous, x0 + (i & 1) * half, y0 + (i >> 1) * half, half,
                           depth + 1) for i in range(4)])
        return QuadNode(cu=self._coding_unit(planes, previous, x0, y0, size, depth))

    def _coding_unit(self, planes, previous, x0, y0, size, depth):
        luma, cb, cr = self._residual(planes, previous, x0, y0, size)
        cu = CodingUnit(x=x0 & 63, y=y0 & 63, size=size, depth=depth)
        if size == 64:
            trees = [self._leaf(luma[oy:oy + 32, ox:ox + 32])
                     for ox, oy in ((0, 0), (32, 0), (0, 32), (32, 32))]
        else:
            trees = [self._leaf(luma)]
        chroma = [self._levels(cb), self._levels(cr)]
        coded = any(t.coefficients is not None for t in trees) or any(
            c is not None for c in chroma)
        if previous is None:
            cu.mode = INTRA
            cu.mpm_flag = 1
            cu.mpm_idx = 0
            cu.chroma_mode = 4
        elif not coded:
            cu.mode = SKIP
            cu.merge_flag = 1
            return cu
        else:
            cu.mode = INTER
            cu.root_cbf = 1
        cu.luma = trees
        cu.cb, cu.cr = chroma
        return cu

    def _levels(self, residual):
        levels = quantize(residual, self.qp)
        return levels if levels.any() else None

    def _leaf(self, residual):
        return TransformNode(size=residual.shape[0], coefficients=self._levels(residual))


def pattern_pictures(source, width, height, slices, count=2, qp=30, context_words=None):
    """count Pictures of an ffmpeg test source: the first intra, the rest inter
    against the previous source frame."""
    if width % 8 or height % 8:
        raise ValueError("width and height must be multiples of 8")
    frames = source_frames(source, width, height, count)
    coder = PatternCoder(width, height, qp)
    words = default_context_words() if context_words is None else context_words
    pictures = []
    previous = None
    for planes in frames:
        pictures.append(coder.picture(planes, previous, slices, words))
        previous = tuple(p.astype(np.int64) for p in planes)
    return pictures
