# =============================================================================
# cases_reset_traffic.py
# Top-level cases of one-edge resets in mid-traffic
# =============================================================================
"""Cases of six one-edge resets at random points of traffic whose frames
carry stream errors in their first two CTU rows.

Each test function returns the reference model's system and the testbench
options, as the tests of gen.py do.
"""

from dv.model import corrupt
from dv.model.casefile import ChannelJob, FrameJob, build_system
from dv.model.errors import OK, OVERRUN, READ
from dv.model.generate import generate_picture
from dv.model.ring import largest_gang
from dv.model.syntax import ctu_columns

# CTU rows of a frame of each slice count: at least two, and one a slice
FRAME_ROWS = {1: 2, 2: 4, 4: 4, 8: 8}

# Testbench options of both builds. A run of the traffic lasts about 5,000
# cycles in each, and the reset points are drawn from most of it.
RESET_OPTIONS = {
    "reset_traffic": 6,
    "reset_traffic_delay_min": 300,
    "reset_traffic_delay_max": 4000,
    "reset_traffic_write_error_period": 16,
    "backpressure": 10,
    "read_latency_min": 20,
    "read_latency_max": 120,
    "write_latency_min": 20,
    "write_latency_max": 120,
    "poll_interval": 20,
}


def picture(width, height, slices, seed, preset="coarse"):
    return generate_picture(width, height, slices, seed=seed, params=preset)


# =============================================================================
# Stream errors in a chosen CTU row
# =============================================================================
def ctu_bits(encoded, row, column, partition):
    """First and end bit of one partition's substream read in one CTU."""
    slices = encoded.slices
    ctus = corrupt.slice_ctus(encoded, row % slices)
    position = ctus.index((row, column))
    end = encoded.ctu_stats[(row, column)][partition][1]
    first = encoded.ctu_stats[ctus[position - 1]][partition][1] if position > 0 else 0
    return first, end


def row_error(row, kind):
    """Variant: a READ (poisoned beat) or an OVERRUN (shortened length) first
    read in CTU row 0 or 1, at a CTU and partition drawn from the case's
    generator. The model's decode of the variant gives the result."""
    def damage(case, rng):
        encoded = case.encoded
        columns = ctu_columns(encoded.width)
        candidates = [(c, p) for c in range(columns) for p in range(5)]
        rng.shuffle(candidates)
        for column, partition in candidates:
            first, end = ctu_bits(encoded, row, column, partition)
            if end <= first:
                continue
            # A poisoned beat starts up to 31 bytes before the byte, so the
            # poisoned byte is the CTU's last
            bit = end - 1 if kind == READ else rng.randrange(first, end)
            _, length = case.table_entry(row % encoded.slices, partition)
            if kind == READ:
                variant = corrupt.poisoned(case, row % encoded.slices, partition, bit // 8)
            else:
                drop = length - bit // 8
                if drop < 1:
                    continue
                variant = corrupt.truncated(case, row % encoded.slices, partition, drop)
            expected = variant.independent
            if expected is not None and expected.row is not None and expected.row <= 1:
                return variant
        raise ValueError(f"no CTU of row {row} reads a bit, so no error of status {kind} fits")
    return damage


def traffic_channels(channels, count, gang, seed, width):
    """Channels of count frames each, of 1, 2, 4 and 8 slices up to the
    largest gang, each channel starting at another width. Every third frame,
    from the first on, has a READ or an OVERRUN in CTU row 0 or 1."""
    widths = [s for s in (1, 2, 4, 8) if s <= gang]
    jobs = []
    wanted = []
    serial = 0
    for c in range(channels):
        frames = []
        errors = []
        for k in range(count):
            slices = widths[(c + k) % len(widths)]
            pic = picture(width, 64 * FRAME_ROWS[slices], slices, seed + 16 * c + k)
            if serial % 3 == 0:
                row = (serial // 3) % 2
                kind = READ if (serial // 6) % 2 == 0 else OVERRUN
                frames.append(FrameJob(pic, row_error(row, kind)))
                errors.append((kind, row))
            else:
                frames.append(FrameJob(pic))
                errors.append(None)
            serial += 1
        jobs.append(ChannelJob(frames))
        wanted.append(errors)
    return jobs, wanted


def checked_system(jobs, wanted, **layout):
    system = build_system(jobs, **layout)
    for c, outcomes in enumerate(system.outcomes):
        for outcome, error in zip(outcomes, wanted[c]):
            if error is None:
                assert outcome.status == OK, (c, outcome.index, outcome.detail)
            else:
                assert outcome.status == error[0] and outcome.row <= 1, \
                    (c, outcome.index, outcome.status, outcome.row, outcome.detail)
    return system


# =============================================================================
# Tests
# =============================================================================
def test_reset_mid_traffic():
    """Four channels of two frames each, of 1, 2, 4 and 8 slices on eight
    engines, three of them with a stream error in CTU row 0 or 1. The block
    is reset at one edge six times, each at the first falling edge at which
    an engine holds a stop point from a drawn cycle of the traffic on, while
    one record or completion write in each run of sixteen fails. Frames of
    those runs are left unchecked, since a failed write changes them. The
    whole case then runs from the start with no failures and is checked."""
    jobs, wanted = traffic_channels(4, 2, largest_gang(8), 9500, 128)
    system = checked_system(jobs, wanted, seed=65, fast=True)
    return system, dict(RESET_OPTIONS)


def test_reset_mid_traffic_e1():
    """The same on the build with one engine, one channel and MAX_WIDTH 1920:
    eight one-slice frames, three of them with a stream error."""
    jobs, wanted = traffic_channels(1, 8, largest_gang(1), 9600, 192)
    system = checked_system(jobs, wanted, num_engines=1, max_width=1920, seed=66, fast=True)
    return system, {**RESET_OPTIONS, "engines": 1}
