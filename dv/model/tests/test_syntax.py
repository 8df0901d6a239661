# =============================================================================
# test_syntax.py
# Scans, records and binarization details
# =============================================================================

import os
import re

import numpy as np
import pytest

from dv.model import syntax
from dv.model.coder import CONTEXT_BASE, CONTEXT_COUNT, last_prefix
from dv.model.syntax import (INTER, INTRA, SKIP, CodingUnit, Scan, cu_record, ctu_record,
                             diagonal_order, run_level_record, tu_record)

DEFINES = os.path.join(os.path.dirname(__file__), "..", "..", "..", "rtl", "include",
                       "jk_defs.vh")


def defines():
    values = {}
    with open(DEFINES) as handle:
        for line in handle:
            match = re.match(r"`define\s+(\w+)\s+(?:\d+'[dh])?([0-9A-Fa-f_]+)\s*$", line.strip())
            if match:
                text = match.group(2).replace("_", "")
                values[match.group(1)] = int(text, 16 if "'h" in line else 10)
    return values


def test_diagonal_order_start():
    assert diagonal_order(4)[:6] == [(0, 0), (0, 1), (1, 0), (0, 2), (1, 1), (2, 0)]
    assert diagonal_order(4)[-1] == (3, 3)
    for n in (1, 2, 4, 8):
        order = diagonal_order(n)
        assert sorted(order) == sorted((x, y) for x in range(n) for y in range(n))


def test_scan_positions():
    scan = Scan(8)
    # Group 1 of an 8x8 TU is at group position (0, 1), so its first coefficient is (0, 4)
    assert scan.positions[16] == (0, 4)
    assert scan.positions[15] == (3, 3)
    assert len(set(scan.positions)) == 64


def test_last_prefix():
    assert [last_prefix(c)[0] for c in range(8)] == [0, 1, 2, 2, 3, 3, 3, 3]
    assert last_prefix(31) == (5, 15, 4)
    assert last_prefix(16) == (5, 0, 4)


def test_context_layout_matches_defines():
    values = defines()
    for p in range(5):
        assert CONTEXT_BASE[p] == values[f"JK_IMAGE_BASE_{p}"]
        assert CONTEXT_COUNT[p] == values[f"JK_CONTEXTS_{p}"]
        if p < 4:
            assert CONTEXT_BASE[p] + CONTEXT_COUNT[p] <= CONTEXT_BASE[p + 1]


def field(word, msb, lsb):
    return (word >> lsb) & ((1 << (msb - lsb + 1)) - 1)


def test_records_match_defines():
    d = defines()
    word = ctu_record(67, 127)
    assert field(word, 63, 60) == d["JK_RECORD_CTU"]
    assert field(word, d["JK_CTU_ROW_MSB"], d["JK_CTU_ROW_LSB"]) == 67
    assert field(word, d["JK_CTU_COLUMN_MSB"], d["JK_CTU_COLUMN_LSB"]) == 127

    cu = CodingUnit(x=56, y=24, size=8, depth=3, mode=INTER, mvd_x=-5, mvd_y=32767, mvp_flag=1)
    word = cu_record(cu)
    assert field(word, 63, 60) == d["JK_RECORD_CU"]
    assert field(word, d["JK_CU_X_MSB"], d["JK_CU_X_LSB"]) == 7
    assert field(word, d["JK_CU_Y_MSB"], d["JK_CU_Y_LSB"]) == 3
    assert field(word, d["JK_CU_SIZE_MSB"], d["JK_CU_SIZE_LSB"]) == 0
    assert field(word, d["JK_CU_MVD_X_MSB"], d["JK_CU_MVD_X_LSB"]) == 0x10000 - 5
    assert field(word, d["JK_CU_MVD_Y_MSB"], d["JK_CU_MVD_Y_LSB"]) == 32767
    assert (word >> d["JK_CU_MVP"]) & 1 == 1
    assert (word >> d["JK_CU_MERGE"]) & 1 == 0

    cu = CodingUnit(x=0, y=0, size=64, depth=0, mode=SKIP, merge_idx=4)
    word = cu_record(cu)
    assert (word >> d["JK_CU_SKIP"]) & 1 and (word >> d["JK_CU_MERGE"]) & 1
    assert field(word, d["JK_CU_MERGE_INDEX_MSB"], d["JK_CU_MERGE_INDEX_LSB"]) == 4
    assert field(word, d["JK_CU_SIZE_MSB"], d["JK_CU_SIZE_LSB"]) == 3

    cu = CodingUnit(x=8, y=0, size=16, depth=2, mode=INTRA, mpm_flag=0, rem_intra_mode=31,
                    chroma_mode=4)
    word = cu_record(cu)
    assert (word >> d["JK_CU_INTRA"]) & 1
    assert field(word, d["JK_CU_REM_MODE_MSB"], d["JK_CU_REM_MODE_LSB"]) == 31
    assert field(word, d["JK_CU_CHROMA_MODE_MSB"], d["JK_CU_CHROMA_MODE_LSB"]) == 4
    assert field(word, d["JK_CU_MPM_INDEX_MSB"], d["JK_CU_MPM_INDEX_LSB"]) == 0
    # Fields outside a CU's mode stay zero
    assert field(word, d["JK_CU_MVD_X_MSB"], d["JK_CU_MVD_Y_LSB"]) == 0

    word = tu_record(2, 28, 12, 4, 3, 1)
    assert field(word, 63, 60) == d["JK_RECORD_TU"]
    assert field(word, d["JK_TU_COMPONENT_MSB"], d["JK_TU_COMPONENT_LSB"]) == 2
    assert field(word, d["JK_TU_SIZE_MSB"], d["JK_TU_SIZE_LSB"]) == 0
    assert field(word, d["JK_TU_X_MSB"], d["JK_TU_X_LSB"]) == 7
    assert field(word, d["JK_TU_Y_MSB"], d["JK_TU_Y_LSB"]) == 3
    assert field(word, d["JK_TU_LAST_X_MSB"], d["JK_TU_LAST_X_LSB"]) == 3
    assert field(word, d["JK_TU_LAST_Y_MSB"], d["JK_TU_LAST_Y_LSB"]) == 1
    assert word & ((1 << 38) - 1) == 0

    word = run_level_record(1023, 5, -32767)
    assert field(word, 63, 60) == d["JK_RECORD_RUN_LEVEL"]
    assert field(word, d["JK_RL_POSITION_MSB"], d["JK_RL_POSITION_LSB"]) == 1023
    assert field(word, d["JK_RL_RUN_MSB"], d["JK_RL_RUN_LSB"]) == 5
    assert field(word, d["JK_RL_LEVEL_MSB"], d["JK_RL_LEVEL_LSB"]) == 0x10000 - 32767
    assert word & ((1 << 23) - 1) == 0 and (word >> 59) & 1 == 0


def test_transform_unit_records():
    coefficients = np.zeros((8, 8), dtype=np.int64)
    coefficients[0, 0] = 3
    coefficients[4, 0] = -1      # y 4, x 0: scan position 16
    records = syntax.transform_unit_records(0, 8, 16, 8, coefficients)
    assert records[0] == tu_record(0, 8, 16, 8, 0, 4)
    assert records[1:] == [run_level_record(16, 0, -1), run_level_record(0, 15, 3)]
    with pytest.raises(ValueError):
        syntax.transform_unit_records(0, 0, 0, 4, np.zeros((4, 4), dtype=np.int64))
