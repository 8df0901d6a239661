# =============================================================================
# test_pattern.py
# Frames coded from ffmpeg test sources
# =============================================================================

import numpy as np
import pytest

from dv.model.errors import OK
from dv.model.frame import decode_frame_bytes, encode_frame
from dv.model.pattern import pattern_pictures, quantize, require_ffmpeg, transform_matrix
from dv.model.syntax import INTER, INTRA, SKIP


def test_ffmpeg_present():
    # Test-pattern streams need ffmpeg. This fails, never skips, without it.
    require_ffmpeg()


def test_transform_is_dct_like():
    for size in (4, 8, 16, 32):
        matrix = transform_matrix(size)
        gram = matrix @ matrix.T
        assert np.all(np.abs(gram - np.diag(np.diag(gram))) < 0.02 * gram[0, 0] + 40)
    flat = np.full((8, 8), 20)
    levels = quantize(flat, 22)
    assert levels[0, 0] > 0 and np.count_nonzero(levels) == 1


@pytest.mark.parametrize("source,width,height,slices,qp", [
    ("testsrc2", 200, 136, 2, 30), ("smptebars", 320, 72, 4, 24)])
def test_pattern_round_trip(source, width, height, slices, qp):
    pictures = pattern_pictures(source, width, height, slices, count=2, qp=qp)
    modes = [set(cu.mode for ctu in p.ctus.values() for cu in ctu.coding_units())
             for p in pictures]
    assert modes[0] == {INTRA}
    assert modes[1] <= {INTER, SKIP}
    for picture in pictures:
        encoded = encode_frame(picture, 0x8000)
        result = decode_frame_bytes(encoded.data, picture.context_words)
        assert result.status == OK and result.records == encoded.records
        assert encoded.bins > 0
