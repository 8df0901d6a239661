# =============================================================================
# test_register_rules.py
# Register map ends, enable checks and PREEMPT rules of the model
# =============================================================================

import pytest

from dv.model.register_rules import (ENABLE, IDLE, LOCKED, OKAY, PREEMPT, REFUSED, SLVERR,
                                     RegisterModel, save_area_inside)
from dv.model.tests.test_syntax import defines

PAGE = 0x100
CONTROL = 0x00
STATUS = 0x04
WINDOW_BASE = 0x10
WINDOW_LIMIT = 0x14
OUT_SIZE = 0x34
SAVE_BASE = 0x68
SUSPENDS = 0x6C
THRESHOLD = 0x020


def page(channel, offset):
    return PAGE + 0x80 * channel + offset


def configured(model, channel, window_base, window_limit, save_base):
    """Window of the given granules with both rings in its first two."""
    for offset, value in ((WINDOW_BASE, window_base), (WINDOW_LIMIT, window_limit),
                          (0x18, (window_base << 12) & 0xFFFF_FFFF),
                          (0x1C, window_base >> 20), (0x20, 4),
                          (0x2C, ((window_base + 1) << 12) & 0xFFFF_FFFF),
                          (0x30, (window_base + 1) >> 20), (OUT_SIZE, 12),
                          (SAVE_BASE, save_base)):
        assert model.write(page(channel, offset), value) == OKAY


def read(model, offset):
    value, response = model.read(offset)
    assert response == OKAY
    return value


# =============================================================================
# Map and reset values
# =============================================================================
def test_reset_values_from_the_table_and_defines():
    model = RegisterModel()
    values = defines()
    assert read(model, THRESHOLD) == values["JK_REG_THRESHOLD_RESET"]
    assert model.global_end == values["JK_REG_PREEMPT_THRESHOLD"] == 0x020
    assert model.channel_end == values["JK_CH_SUSPENDS"] == 0x6C
    assert values["JK_CH_SAVE_BASE"] == SAVE_BASE
    assert 1 << values["JK_CONTROL_ENABLE"] == ENABLE
    assert 1 << values["JK_CONTROL_PREEMPT"] == PREEMPT
    for channel in range(16):
        assert read(model, page(channel, CONTROL)) == 0
        assert read(model, page(channel, STATUS)) == IDLE
        assert read(model, page(channel, SAVE_BASE)) == 0
        assert read(model, page(channel, SUSPENDS)) == 0


@pytest.mark.parametrize("offset", [0x024, 0x028, 0x0FC, page(0, 0x70), page(3, 0x7C),
                                    page(15, 0x74), 0x900, 0xFFC])
def test_outside_the_map(offset):
    model = RegisterModel()
    assert model.read(offset) == (0, SLVERR)
    assert model.write(offset, 0xFFFF_FFFF) == SLVERR


def test_narrow_build_ends_at_its_channels():
    model = RegisterModel(num_channels=3)
    assert model.read(page(2, SUSPENDS)) == (0, OKAY)
    assert model.read(page(3, CONTROL)) == (0, SLVERR)


def test_threshold_and_read_only_registers():
    model = RegisterModel()
    for value in (0, 0xFFFF_FFFF, 0x8000_0001):
        assert model.write(THRESHOLD, value) == OKAY
        assert read(model, THRESHOLD) == value
    assert model.write(page(5, SUSPENDS), 0x1234) == OKAY
    assert read(model, page(5, SUSPENDS)) == 0
    assert model.write(page(5, SAVE_BASE), 0xFFFF_FFFF) == OKAY
    assert read(model, page(5, SAVE_BASE)) == 0x0FFF_FFFF


# =============================================================================
# Save-area check
# =============================================================================
@pytest.mark.parametrize("save_base,inside", [(0x100, True), (0x105, True), (0x10D, True),
                                              (0x0FF, False), (0x10E, False), (0x10F, False),
                                              (0x110, False), (0, False)])
def test_enable_with_preempt(save_base, inside):
    model = RegisterModel()
    configured(model, 2, 0x100, 0x10F, save_base)
    assert save_area_inside(0x100, 0x10F, save_base) == inside
    model.write(page(2, CONTROL), ENABLE | PREEMPT)
    if inside:
        assert read(model, page(2, CONTROL)) == ENABLE | PREEMPT
        assert read(model, page(2, STATUS)) == 1
    else:
        assert read(model, page(2, CONTROL)) == 0
        assert read(model, page(2, STATUS)) == IDLE | REFUSED


def test_save_area_at_the_top_of_the_address_space():
    # SAVE_BASE + 2 passes 28 bits; a 28-bit sum would wrap to a small value
    model = RegisterModel()
    top = 0x0FFF_FFFF
    for save_base, inside in ((top - 2, True), (top - 1, False), (top, False)):
        configured(model, 1, top - 15, top, save_base)
        model.write(page(1, CONTROL), ENABLE | PREEMPT)
        assert read(model, page(1, CONTROL)) == (ENABLE | PREEMPT if inside else 0)
        model.write(page(1, CONTROL), 0)
        model.write(page(1, STATUS), REFUSED)


def test_refused_enable_keeps_the_old_preempt():
    model = RegisterModel()
    configured(model, 0, 0x200, 0x20F, 0x1FF)
    model.write(page(0, CONTROL), PREEMPT)
    assert read(model, page(0, CONTROL)) == PREEMPT
    model.write(page(0, CONTROL), ENABLE | PREEMPT)
    assert read(model, page(0, CONTROL)) == PREEMPT
    assert read(model, page(0, STATUS)) == IDLE | REFUSED
    # Without PREEMPT the save area is not checked
    model.write(page(0, CONTROL), ENABLE)
    assert read(model, page(0, CONTROL)) == ENABLE


def test_other_checks_still_refuse():
    model = RegisterModel()
    configured(model, 4, 0x300, 0x30F, 0x300)
    model.write(page(4, OUT_SIZE), 11)
    model.write(page(4, CONTROL), ENABLE | PREEMPT)
    assert read(model, page(4, CONTROL)) == 0
    assert read(model, page(4, STATUS)) == IDLE | REFUSED


def test_preempt_change_on_an_enabled_channel():
    model = RegisterModel()
    configured(model, 6, 0x400, 0x40F, 0x40E)
    model.write(page(6, CONTROL), ENABLE)
    assert read(model, page(6, CONTROL)) == ENABLE
    model.write(page(6, CONTROL), ENABLE | PREEMPT)
    assert read(model, page(6, CONTROL)) == ENABLE
    assert read(model, page(6, STATUS)) == 1 | REFUSED
    model.write(page(6, STATUS), REFUSED)
    assert read(model, page(6, STATUS)) == 1
    # A CFG write while enabled is ignored
    model.write(page(6, SAVE_BASE), 0x405)
    assert read(model, page(6, SAVE_BASE)) == 0x40E
    assert read(model, page(6, STATUS)) == 1 | LOCKED
    model.write(page(6, CONTROL), 0)
    model.write(page(6, SAVE_BASE), 0x405)
    model.write(page(6, CONTROL), ENABLE)
    model.write(page(6, CONTROL), ENABLE | PREEMPT)
    assert read(model, page(6, CONTROL)) == ENABLE | PREEMPT
    model.write(page(6, CONTROL), ENABLE)
    assert read(model, page(6, CONTROL)) == ENABLE
    # A disable takes the written PREEMPT bit
    model.write(page(6, CONTROL), PREEMPT)
    assert read(model, page(6, CONTROL)) == PREEMPT
    assert read(model, page(6, STATUS)) == IDLE | LOCKED


def test_suspends_counts_and_wraps():
    model = RegisterModel()
    assert read(model, page(3, SUSPENDS)) == 0
    assert model.suspensions_completed(3, 0xFFFF_FFFE) == 0xFFFF_FFFE
    assert model.suspensions_completed(3) == 0xFFFF_FFFF
    assert model.suspensions_completed(3) == 0
    assert read(model, page(4, SUSPENDS)) == 0
    assert model.write(page(3, SUSPENDS), 0x1234) == OKAY
    assert read(model, page(3, SUSPENDS)) == 0
    model.reset()
    assert read(model, page(3, SUSPENDS)) == 0
