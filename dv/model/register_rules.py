# =============================================================================
# register_rules.py
# Register map, enable checks and PREEMPT rules
# =============================================================================
"""Expected register values of channels that have no descriptor submitted.

The model keeps the global RW registers and each channel's CONTROL, STATUS
and CFG registers as software sees them while no frame runs, so BUSY is
always 0 and the frame counters keep their reset values. SUSPENDS counts the
completed suspensions that the caller reports. Offsets, access types and
reset values come from the register table.
"""

import csv
from dataclasses import dataclass, field
from pathlib import Path

from .ring import Channel

TABLE = Path(__file__).resolve().parents[2] / "doc" / "registers.csv"

PAGE_BASE = 0x100
PAGE_BYTES = 0x80
REGISTER_SPACE = 0x1000
OKAY = 0
SLVERR = 2

# Channel CONTROL
ENABLE = 1 << 0
PREEMPT = 1 << 1

# Channel STATUS
ENABLED = 1 << 0
BUSY = 1 << 1
IDLE = 1 << 2
STOPPED = 1 << 3
LOCKED = 1 << 8
REFUSED = 1 << 9
WRITE_FAILED = 1 << 10
STATUS_W1C = LOCKED | REFUSED | WRITE_FAILED

SAVE_GRANULES = 3
SUSPENDS_MODULUS = 1 << 32

# Writable bits of each RW and CFG register (interface specification,
# sections 5.2 and 5.3)
GLOBAL_FIELDS = {
    "CONTROL": 0x1,
    "WATCHDOG_LIMIT": 0xFFFF_FFFF,
    "PREEMPT_THRESHOLD": 0xFFFF_FFFF,
}
CHANNEL_FIELDS = {
    "CONTROL": ENABLE | PREEMPT,
    "WEIGHT": 0xFF,
    "BIN_CAP": 0xF_FFFF,
    "WINDOW_BASE": 0x0FFF_FFFF,
    "WINDOW_LIMIT": 0x0FFF_FFFF,
    "DESC_BASE_LO": 0xFFFF_FFE0,
    "DESC_BASE_HI": 0xFF,
    "DESC_SIZE": 0xF,
    "DESC_PRODUCER": 0xFFFF,
    "DESC_CONSUMER": 0xFFFF,
    "OUT_BASE_LO": 0xFFFF_FFC0,
    "OUT_BASE_HI": 0xFF,
    "OUT_SIZE": 0x1F,
    "OUT_CONSUMER": 0xFFFF_FFFF,
    "OUT_PRODUCER": 0xFFFF_FFFF,
    "SAVE_BASE": 0x0FFF_FFFF,
}


@dataclass
class Register:
    page: str
    offset: int
    name: str
    access: str
    reset: int          # None where the build sets it


def read_table(path=TABLE):
    """The register table as {(page, offset): Register}."""
    registers = {}
    with open(path, newline="") as handle:
        for row in csv.DictReader(handle):
            reset = None if row["reset"] == "-" else int(row["reset"], 16)
            registers[(row["page"], int(row["offset"], 16))] = Register(
                row["page"], int(row["offset"], 16), row["name"], row["access"], reset)
    return registers


def save_area_inside(window_base, window_limit, save_base):
    """The save area's granules SAVE_BASE to SAVE_BASE + 2 lie inside the window."""
    return window_base <= save_base and save_base + SAVE_GRANULES - 1 <= window_limit


# =============================================================================
# Register file
# =============================================================================
@dataclass
class ChannelRegisters:
    values: dict                # name -> value of the RW and CFG registers
    locked: bool = False
    refused: bool = False

    @property
    def enabled(self):
        return bool(self.values["CONTROL"] & ENABLE)

    @property
    def status(self):
        return ((ENABLED if self.enabled else IDLE) | (LOCKED if self.locked else 0)
                | (REFUSED if self.refused else 0))


@dataclass
class RegisterModel:
    num_channels: int = 16
    num_engines: int = 8
    max_width: int = 8192
    table: dict = field(default_factory=read_table)

    def __post_init__(self):
        self.global_names = {r.offset: r.name for r in self.table.values() if r.page == "global"}
        self.channel_names = {r.offset: r.name for r in self.table.values()
                              if r.page == "channel"}
        self.global_end = max(self.global_names)
        self.channel_end = max(self.channel_names)
        self.reset()

    def reset(self):
        self.globals = {r.name: r.reset for r in self.table.values() if r.page == "global"}
        self.channels = [ChannelRegisters({r.name: r.reset for r in self.table.values()
                                           if r.page == "channel"})
                         for _ in range(self.num_channels)]

    def reset_value(self, page, name):
        return next(r.reset for r in self.table.values() if r.page == page and r.name == name)

    # -------------------------------------------------------------------------
    # Decoding
    # -------------------------------------------------------------------------
    def locate(self, offset):
        """(None, name) for a global register, (channel, name), or None outside the map."""
        offset &= ~3
        if not 0 <= offset < REGISTER_SPACE:
            return None
        if offset < PAGE_BASE:
            name = self.global_names.get(offset)
            return None if name is None else (None, name)
        channel, local = divmod(offset - PAGE_BASE, PAGE_BYTES)
        if channel >= self.num_channels or local not in self.channel_names:
            return None
        return channel, self.channel_names[local]

    def access(self, page, name):
        return next(r.access for r in self.table.values() if r.page == page and r.name == name)

    # -------------------------------------------------------------------------
    # Accesses
    # -------------------------------------------------------------------------
    def read(self, offset):
        """(value, response) of a register read."""
        place = self.locate(offset)
        if place is None:
            return 0, SLVERR
        channel, name = place
        if channel is None:
            if name == "PARAMS":
                return (self.max_width << 16 | self.num_channels << 8 | self.num_engines), OKAY
            if name in ("IRQ_STATUS", "ENGINE_BUSY"):
                return 0, OKAY
            return self.globals[name], OKAY
        registers = self.channels[channel]
        if name == "STATUS":
            return registers.status, OKAY
        return registers.values[name], OKAY

    def write(self, offset, data):
        """The response of a register write, after applying it."""
        place = self.locate(offset)
        if place is None:
            return SLVERR
        channel, name = place
        data &= 0xFFFF_FFFF
        if channel is None:
            if name in GLOBAL_FIELDS:
                self.globals[name] = data & GLOBAL_FIELDS[name]
            elif name == "IRQ_ENABLE":
                self.globals[name] = data & (0x1_0001 * ((1 << self.num_channels) - 1))
            return OKAY
        registers = self.channels[channel]
        access = self.access("channel", name)
        if name == "CONTROL":
            self.control_write(channel, data)
        elif name == "STATUS":
            if data & LOCKED:
                registers.locked = False
            if data & REFUSED:
                registers.refused = False
        elif access == "CFG":
            if registers.enabled:
                registers.locked = True
            else:
                registers.values[name] = data & CHANNEL_FIELDS[name]
        elif access == "RW":
            if name == "DESC_PRODUCER" and (data & 0xFFFF) != registers.values["DESC_CONSUMER"]:
                raise ValueError("the model covers channels with no descriptor submitted")
            registers.values[name] = data & CHANNEL_FIELDS[name]
        return OKAY

    def suspensions_completed(self, channel, count=1):
        """SUSPENDS after count more completed suspensions, wrapping at 2^32."""
        registers = self.channels[channel]
        registers.values["SUSPENDS"] = (registers.values["SUSPENDS"] + count) % SUSPENDS_MODULUS
        return registers.values["SUSPENDS"]

    # -------------------------------------------------------------------------
    # Enable and PREEMPT
    # -------------------------------------------------------------------------
    def configuration(self, channel):
        v = self.channels[channel].values
        return Channel(channel, v["WINDOW_BASE"], v["WINDOW_LIMIT"],
                       v["DESC_BASE_LO"] | v["DESC_BASE_HI"] << 32, v["DESC_SIZE"],
                       v["OUT_BASE_LO"] | v["OUT_BASE_HI"] << 32, v["OUT_SIZE"])

    def save_area_problems(self, channel):
        v = self.channels[channel].values
        if save_area_inside(v["WINDOW_BASE"], v["WINDOW_LIMIT"], v["SAVE_BASE"]):
            return []
        return ["save area outside the window"]

    def enable_problems(self, channel, preempt):
        """Reasons a write of ENABLE = 1 with this PREEMPT bit is refused."""
        problems = self.configuration(channel).enable_problems()
        if preempt:
            problems += self.save_area_problems(channel)
        return problems

    def control_write(self, channel, data):
        registers = self.channels[channel]
        enable = bool(data & ENABLE)
        preempt = bool(data & PREEMPT)
        old_preempt = bool(registers.values["CONTROL"] & PREEMPT)
        if not enable:
            new = preempt
            enabled = False
        elif not registers.enabled:
            if self.enable_problems(channel, preempt):
                registers.refused = True
                return
            new = preempt
            enabled = True
        else:
            enabled = True
            new = preempt
            if preempt and not old_preempt and self.save_area_problems(channel):
                registers.refused = True
                new = False
        registers.values["CONTROL"] = (ENABLE if enabled else 0) | (PREEMPT if new else 0)
