# =============================================================================
# cases_system_rules.py
# Top-level cases of the watchdog, abort, DESC and reset rules
# =============================================================================
"""Cases of the top-level tests of four rules seen at the block's ports.

Each test function returns the reference model's system and the testbench
options, as the tests of gen.py do.
"""

from dv.model.casefile import ChannelJob, FrameJob, build_system
from dv.model.errors import DESC, LOCATION_SLICE, OK, WRITE
from dv.model.generate import generate_picture
from dv.model.syntax import Picture

# Per-engine decode rate bound: five decoders, each one context-coded bin and
# four bypass bins a cycle
ENGINE_BINS_PER_CYCLE_MOST = 5 * (1 + 4)

# WATCHDOG_LIMIT of the wavefront test, and the least ratio of the last
# engine's wait to it
WAVEFRONT_LIMIT = 2000
WAVEFRONT_MARGIN = 2

# Cycles from a failed record write's response to the release of the gang
# (interface specification, Frame End and Retire Bound)
ABORT_BOUND = 2000


def picture(width, height, slices, seed, preset="typical"):
    return generate_picture(width, height, slices, seed=seed, params=preset)


def statuses(system, channel=0):
    return [o.status for o in system.outcomes[channel]]


# =============================================================================
# Watchdog while later engines wait for the wavefront
# =============================================================================
def test_watchdog_wavefront():
    """An 8-slice frame two CTUs wide, one CTU row a slice, at a
    WATCHDOG_LIMIT far below the wait of its later engines.

    With two CTU columns and the two-CTU lag, row r starts only once row
    r - 1 has ended, so engine 7 waits for rows 0 to 6 while the engines
    ahead of it decode. The wait is bounded below by the bins of those rows
    at the most an engine can decode in a cycle.
    """
    width, height, slices = 128, 512, 8
    full = picture(width, height, slices, 9100, "stress")
    system = build_system([ChannelJob([FrameJob(full)])], seed=61, fast=True)
    assert statuses(system) == [OK], statuses(system)

    # Bins of rows 0 to 6 alone, from the model. A bin count follows from the
    # syntax, not from the context state, so one slice gives the same count.
    rows = slices - 1
    upper = Picture(width, 64 * rows, 1,
                    {key: ctu for key, ctu in full.ctus.items() if key[0] < rows},
                    list(full.context_words))
    partial = build_system([ChannelJob([FrameJob(upper)])], seed=61, fast=True)
    assert statuses(partial) == [OK], statuses(partial)
    wait_least = partial.outcomes[0][0].bins // ENGINE_BINS_PER_CYCLE_MOST
    print(f"top_watchdog_wavefront: rows 0 to {rows - 1} hold {partial.outcomes[0][0].bins}"
          f" bins, so engine 7 waits at least {wait_least} cycles for the wavefront;"
          f" WATCHDOG_LIMIT {WAVEFRONT_LIMIT}")
    assert wait_least >= WAVEFRONT_MARGIN * WAVEFRONT_LIMIT, wait_least

    system.register_writes.insert(1, (0x018, WAVEFRONT_LIMIT))
    return system, {"read_latency_min": 100, "read_latency_max": 300,
                    "write_latency_min": 100, "write_latency_max": 300,
                    "engines_busy_least": 8}


# =============================================================================
# Record write failure: the gang stops and the frame retires
# =============================================================================
def record_line(system, channel, frame, slice_index, record):
    """64-byte line of one record of a slice, from the clean run."""
    outcome = system.outcomes[channel][frame]
    start, _ = outcome.regions[slice_index]
    assert record < len(outcome.records[slice_index]), (record, len(outcome.records[slice_index]))
    return system.channels[channel].ring_address(start + 8 * record) & ~63


def test_write_abort():
    """Frames whose record lines fail: the first record write of a one-slice
    frame of dense CTUs, a record in the middle of slice 0 of a two-slice
    frame of dense CTUs, and a record in the middle of slice 1 of a
    four-slice frame four CTUs wide, while the gang's other engines decode.
    Every other write is answered OKAY, and read and write latency are fixed
    at 100 cycles. Each frame must end WRITE with zero counts, and its gang
    must be freed within the bound of the failing response."""
    def jobs():
        return [ChannelJob([FrameJob(picture(256, 128, 1, 9200, "dense"))]),
                ChannelJob([FrameJob(picture(128, 128, 2, 9201, "dense"))]),
                ChannelJob([FrameJob(picture(256, 256, 4, 9202, "stress"))])]

    clean = build_system(jobs(), seed=62, fast=True)
    assert all(statuses(clean, c) == [OK] for c in range(3))
    failing = [
        (0, 0, record_line(clean, 0, 0, 0, 0)),
        (1, 0, record_line(clean, 1, 0, 0, len(clean.outcomes[1][0].records[0]) // 2)),
        (2, 1, record_line(clean, 2, 0, 1, len(clean.outcomes[2][0].records[1]) // 2)),
    ]
    system = build_system(jobs(), seed=62, failing_lines=[line for _, _, line in failing],
                          fast=True)
    for channel, slice_index, _ in failing:
        outcome = system.outcomes[channel][0]
        assert (outcome.status, outcome.partition, outcome.slice) == \
            (WRITE, LOCATION_SLICE, slice_index), outcome
        assert all(not r for r in outcome.records) and not any(outcome.ctus), outcome
    return system, {"fixed_latency": 100, "abort_bound": ABORT_BOUND}


# =============================================================================
# DESC frames of a channel of weight 0
# =============================================================================
def test_desc_weight_zero():
    """Channel 0 at WEIGHT 0 sends only descriptors with budget 0, so every
    frame is DESC and no charge applies, since the floor -(WEIGHT x 512) is 0.
    Channel 1 at weight 1 runs frames meanwhile, so grants are made."""
    bad = picture(64, 64, 1, 9300, "coarse")
    desc = [FrameJob(bad, "desc_budget_zero") for _ in range(6)]
    good = [FrameJob(picture(128, 64, 1, 9310 + k, "coarse")) for k in range(6)]
    system = build_system([ChannelJob(desc, weight=0), ChannelJob(good)], seed=63, fast=True)
    assert statuses(system, 0) == [DESC] * 6, statuses(system, 0)
    assert statuses(system, 1) == [OK] * 6, statuses(system, 1)
    return system, {"backpressure": 10, "doorbell_step": 1, "doorbell_delay": 400}


# =============================================================================
# Shortest reset pulse after frames became visible
# =============================================================================
def test_reset_one_edge():
    """rst_n low at exactly one rising edge once frames of every channel are
    visible, so OUT_PRODUCER is not zero, on the layout build with the
    retire checker bound. The whole case then runs again from the start."""
    jobs = [ChannelJob([FrameJob(picture(128, 64 * (1 + k % 2), 1 + k % 2, 9400 + 4 * c + k,
                                         "coarse"))
                        for k in range(3)]) for c in range(4)]
    system = build_system(jobs, num_engines=2, max_width=8192, seed=64, fast=True)
    assert all(status == OK for c in range(4) for status in statuses(system, c))
    return system, {"engines": 2, "reset_after_frames": 4, "reset_cycles": 1,
                    "backpressure": 10}
