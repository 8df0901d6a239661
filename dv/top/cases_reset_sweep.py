# =============================================================================
# cases_reset_sweep.py
# Top-level cases of one-edge resets in mid-traffic
# =============================================================================
"""Cases of the top-level tests that reset the block with rst_n low at exactly
one rising edge while transfers and unit state are in flight.

Every test sets reset_cycles to 1, the shortest reset pulse of the interface
specification (Reset Timing), so the first reset of the test is one edge long
as well. Each test function returns the reference model's system and the
testbench options, as the tests of gen.py do.
"""

from dv.model.casefile import ChannelJob, FrameJob, build_system
from dv.model.errors import OK
from dv.model.ring import largest_gang
from dv.top.cases_system_rules import picture

SHORTEST_RESET = {"reset_cycles": 1}

# Resets of each sweep, and the cycles added to the delay of each
SWEEP_RESETS = 6
SWEEP_STEP = 37

# Failing frames beside the long frame, their width, and the long frame's
# height
SWEEP_ERROR_FRAMES = 3
ERROR_WIDTH = 128
LONG_HEIGHT = 384


def statuses(system):
    return [[o.status for o in outcomes] for outcomes in system.outcomes]


# =============================================================================
# Busy point
# =============================================================================
def test_reset_one_edge_busy():
    """A one-edge reset in the first cycle in which a context load, a
    completion retry and a reservation of all eight engines are in progress
    together, as top_reset_busy places it, then the whole case again.

    Eight channels start one-slice frames on every engine at once, so their
    context loads queue at the staging unit. The 8-slice frame that follows
    on channel 0 reserves every engine until the long frames end, and the
    testbench fails completion writes with SLVERR on the way to the reset.
    The frames of channels 1, 3, 5 and 7 are cut short, so their engines
    hold an error while the reservation keeps them idle.
    """
    wide = [FrameJob(picture(64, 64, 1, 9500)), FrameJob(picture(128, 512, 8, 9501))]
    narrow = [[FrameJob(picture(*((64, 64) if c <= 3 else (192, 128)), 1, 9510 + c),
                        "truncated" if c % 2 else "clean")]
              for c in range(1, 8)]
    jobs = [ChannelJob(wide, weight=4)] + [ChannelJob(frames) for frames in narrow]
    system = build_system(jobs, seed=95, fast=True)
    found = statuses(system)
    assert all(status == OK for c in range(0, 8, 2) for status in found[c]), found
    assert all(status != OK for c in range(1, 8, 2) for status in found[c]), found
    return system, {**SHORTEST_RESET, "fixed_latency": 200, "reset_busy": 1,
                    "reset_busy_reserve_engines": 8}


# =============================================================================
# Held transfers on both ports
# =============================================================================
def test_reset_one_edge_pulses():
    """Four one-edge resets in the default build with every checker bound,
    each while frames of 1, 2 and 4 slices run on four channels, two thirds
    of them with a flipped bit or a fault in the last CTU of slice 0. Even
    pulses fall while a memory read address and a register read response
    are held, odd ones while a memory write and a register response are.
    The case is laid out again after each and runs to its end after the
    last."""
    shapes = [(128, 64, 1), (128, 128, 2), (192, 256, 4)]
    variants = ["flip", "clean", "first_slice_last_ctu"]
    jobs = [ChannelJob([FrameJob(picture(w, h, s, 9600 + 4 * c + k, "coarse"),
                                 variants[(c + k) % len(variants)])
                        for k, (w, h, s) in enumerate(shapes)]) for c in range(4)]
    system = build_system(jobs, seed=96, fast=True)
    found = statuses(system)
    assert all(status == OK for c in range(4) for k, status in enumerate(found[c])
               if variants[(c + k) % len(variants)] == "clean"), found
    return system, {**SHORTEST_RESET, "reset_pulses": 4, "reset_pulse_cycles": 1,
                    "reset_after_frames": 2, "backpressure": 30, "lite_backpressure": 50,
                    "poll_interval": 4}


# =============================================================================
# Swept delays on the parameter-range builds
# =============================================================================
def error_frames(width, slices, seed):
    """A frame that fails in the last CTU of slice 0, so that the later
    engines of its gang take a stop point, or a one-slice frame with a
    flipped bit."""
    if slices == 1:
        return FrameJob(picture(width, 128, 1, seed), "flip")
    return FrameJob(picture(width, 64 * slices, slices, seed), "first_slice_last_ctu")


def sweep(engines, channels, max_width, seed):
    """One-edge resets swept over SWEEP_RESETS delays after every frame but
    one long clean frame has been checked, each followed by the whole case
    again from the start.

    Channel 0 sends the long frame, one slice of CTU rows of the typical
    preset. The other channels send SWEEP_ERROR_FRAMES failing frames of
    each gang width up to half the engines, so that a free aligned block is
    left beside the long frame's engine wherever it runs. At each reset the
    long frame reads its stream and writes records while the engines that
    ran the failing frames hold their error and stop points.
    """
    widths = []
    gang = 1
    while gang <= largest_gang(max(1, engines // 2)):
        widths.append(gang)
        gang *= 2
    width = min(256, max_width // 8 * 8)
    failing = [[] for _ in range(1, channels)]
    for k in range(SWEEP_ERROR_FRAMES):
        failing[k % len(failing)].append(error_frames(ERROR_WIDTH, widths[k % len(widths)],
                                                      seed + 1 + k))
    jobs = [ChannelJob([FrameJob(picture(width, LONG_HEIGHT, 1, seed))])]
    jobs += [ChannelJob(frames) for frames in failing]
    system = build_system(jobs, num_engines=engines, max_width=max_width, seed=seed, fast=True)
    found = statuses(system)
    assert found[0] == [OK], found
    assert all(status != OK for channel in found[1:] for status in channel), found
    checked_before = sum(len(channel) for channel in found[1:])
    return system, {**SHORTEST_RESET, "engines": engines, "reset_sweep": SWEEP_RESETS,
                    "reset_after_frames": checked_before, "reset_delay": 0,
                    "reset_sweep_step": SWEEP_STEP, "backpressure": 10}


def test_reset_one_edge_e6c3w1920():
    return sweep(6, 3, 1920, 9700)


def test_reset_one_edge_e3c4w2000():
    return sweep(3, 4, 2000, 9800)


def test_reset_one_edge_e4c16w8192():
    """The sweep on four of the build's sixteen channels."""
    return sweep(4, 4, 8192, 9900)
