#!/usr/bin/env python3
# =============================================================================
# gen.py
# Case folders of the top-level tests
# =============================================================================
"""Writes the case folder of one top-level test.

usage: gen.py OUTDIR [TEST]

Without TEST the test is named by the folder above OUTDIR, as the test runner
lays out its work folders (build/test/NAME/vectors). The folder receives the
files of the reference model's case (see dv/model/casefile.py) and four more:

============  ================================================================
File          Content
============  ================================================================
entries.hex   512-bit expected completion entry of every frame, in the order
              of frames.hex (32-bit word k at bits 32k+31:32k)
regions.hex   256-bit ring index of each slice's region of every frame
              (word s for slice s), in the order of frames.hex
bins.hex      64-bit count of the bins the model decodes in every frame, in
              the order of frames.hex
tb.cfg        testbench options, one "name value" pair a line (decimal)
============  ================================================================
"""

import copy
import dataclasses
import struct
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from dv.model.casefile import ChannelJob, FrameJob, build_system, write_case  # noqa: E402
from dv.model.errors import (BINCAP, BUDGET, DESC, HEADER, LOCATION_FRAME,  # noqa: E402
                             LOCATION_SLICE, OK, OVERRUN, READ, RESTORE, STATUS_NAMES, SYNTAX,
                             TERMINATE, WATCHDOG, WINDOW, WRITE)
from dv.model.frame import FrameResult, encode_frame, open_frame  # noqa: E402
from dv.model.preempt import capture_state, row_groups  # noqa: E402
from dv.model.save_area import STATE_BYTES as SAVE_STATE_BYTES  # noqa: E402
from dv.model.save_area import STATE_OFFSET as SAVE_STATE_OFFSET, save_words  # noqa: E402
from dv.model.generate import generate_picture  # noqa: E402
from dv.model.ring import (expected_registers, largest_gang, run_channel,  # noqa: E402
                           unpack_descriptor)
from dv.model.syntax import Picture, ctu_columns  # noqa: E402
from dv.model.casefile import MEMORY_BASE  # noqa: E402
from dv.model.register_rules import (ENABLE, IDLE, LOCKED, PREEMPT, REFUSED,  # noqa: E402
                                     SAVE_GRANULES, RegisterModel)
from dv.model.ring import GRANULE  # noqa: E402
from dv.top.cases_poisoned_reads import test_poisoned_reads  # noqa: E402
from dv.top import cases_reset_traffic  # noqa: E402
from dv.top.cases_system_rules import (test_desc_weight_zero,  # noqa: E402
                                      test_reset_one_edge, test_watchdog_wavefront,
                                      test_write_abort)
from dv.top.cases_reset_answer import (test_reset_after_answer,  # noqa: E402
                                       test_reset_after_answer_e1)

import cases_stream_rules  # noqa: E402
import cases_reset_sweep  # noqa: E402

# Testbench options and their defaults; each can be overridden by a plusarg
# +name=value. Latencies are in cycles, backpressure in percent of cycles.
OPTIONS = {
    "seed": 1,
    "engines": 8,                   # NUM_ENGINES the case was made for
    "read_latency_min": 50,
    "read_latency_max": 400,
    "write_latency_min": 50,
    "write_latency_max": 400,
    "fixed_latency": 0,             # nonzero: every read and write response
    "backpressure": 0,              # every AXI4 channel of the memory
    "write_backpressure": 0,        # AWREADY and WREADY low together
    "lite_backpressure": 0,         # BREADY and RREADY of the host
    "reset_cycles": 8,
    "reset_after_frames": 0,        # reset once that many frames were seen
    "reset_delay": 0,               # cycles from that frame to the reset
    "consumer_start": 0,            # cycle from which consumers read frames
    "consumer_delay": 0,            # cycles between a frame and its release
    "poll_interval": 50,
    "hold_address": 0,              # reads touching [address, +bytes) wait
    "hold_bytes": 0,                # hold_cycles longer
    "hold_cycles": 0,
    "stop_at": 0,                   # memory answers nothing from this cycle
    "stop_cycles": 0,               # for this many cycles
    "write_error_id": -1,           # SLVERR on write number write_error_index
    "write_error_index": 0,         # of this AWID
    "read_error_address": 0,        # SLVERR on the read beat holding it
    "write_error_address": 0,       # SLVERR on every write of its line
    "doorbell_step": 0,             # descriptors a doorbell, 0 for all
    "doorbell_delay": 0,            # cycles between doorbells
    "engines_busy_least": 0,        # ENGINE_BUSY must once show this many
    "cycle_limit": 0,               # 0: derived from the case
    "reset_busy": 0,                # reset in the first cycle with a context
                                    # load, a completion retry and a
                                    # head-of-line reservation in progress
    "reset_busy_limit": 40000,      # cycles allowed to reach that cycle
    "reset_busy_write_errors": 3,   # completion writes failed on the way
    "reset_busy_reserve_engines": 0,  # engines the reservation holds at least
    "reset_first_access": 0,        # nonzero: first access after resets of
                                    # the shortest and the usual length, offered
                                    # at each edge up to the first that takes it
    "reset_pulses": 0,              # short resets while transfers wait on both
                                    # ports, each once reset_after_frames frames
                                    # were seen
    "reset_pulse_cycles": 3,        # length of the odd pulses
    "reset_pulse_limit": 20000,     # cycles allowed to reach a pulse's cycle
    "reset_sweep": 0,               # resets in turn, reset k reset_delay plus
    "reset_sweep_step": 0,          # k times this many cycles after
                                    # reset_after_frames frames were seen
    "load_check": 0,                # each context load within 300 cycles
    "error_when_full": 0,           # an engine must report an error while a
                                    # neighbor FIFO is full
    "finish_out_of_order": 0,       # a gang must finish ahead of a gang
                                    # started before it
    "retire_bound": 2000,           # cycles from a bad frame's final error
    "fairness_window": 0,           # frames a window, 0 for no share check
    "fairness_tolerance_pct": 5,    # relative to the weighted share
    "fairness_report_window": 0,    # frames a printed, unchecked window
    "wait_bound": 0,                # nonzero: check the widest frames' wait
    "wait_slack": 64,               # admission cycles allowed on that wait
    "throughput_report": 0,         # nonzero: steady-state figures
    "throughput_least_milli": 0,    # bins per 1,000 cycles the test needs
    "frame_bins": 0,                # nonzero: each gang's bins against the model
    "fairness_channels": -1,        # bit c: check channel c (-1 for all)
    "fairness_lower_only": 0,       # nonzero: only a share below target fails
    "fairness_capacity": 0,         # nonzero: share of every engine's cycles
    "disable_channel": -1,          # channel disabled while its frame waits
    "disable_cycles": 0,            # cycles it stays disabled each time
    "reference_run": 0,             # nonzero: run the reference_ case first
    "faulty_channel": -1,           # channels left out of the isolation
    "stop_consumer_channel": -1,    # figure; the consumer of the second
    "stop_consumer_at": 0,          # stops once from this cycle
    "stop_consumer_cycles": 0,
    "isolation_tolerance_pct": 5,
    "isolation_rate_checked": 1,    # 0: the rate against the reference run
                                    # is printed, not checked
    "isolation_share_least_pct": 0,  # nonzero: each healthy channel's share
                                    # while backlogged, in percent of its
                                    # weight's share of the channels with work
    "isolation_conditions": 0,      # nonzero: the stopped channel must be held
                                    # back and the faulty one send to the end
    "backlog_channel": -1,          # rings all its descriptors at once
    "busy_least_pct": 0,            # engines owned in the reference run
    "share_limit_pct": 100,         # reference load of a checked channel below
                                    # this part of its weight's share
    "stop_admission": 0,            # N: RUN = 0 once N gangs have started and
                                    # every engine has been owned
    "queue_loads": 0,               # context loads the case queues at once
    "queue_spread": 0,              # cycles their gangs may start apart
    "queue_wait_first": 0,          # turn request to first read request, plus
    "queue_wait_per_load": 0,       # this much for each load ahead
    "desc_retire_bound": 0,         # nonzero: DESC frames retire within this
                                    # many cycles of their descriptor's return
    "desc_frames": 0,               # DESC frames the run must take and retire
    "backlog_busy_least_pct": 0,    # engines owned or reserved while every
                                    # channel is backlogged
    "fairness_whole_interval": 0,   # nonzero: a channel with fewer frames than
                                    # a window takes the backlog as one window
    "wait_slices": 0,               # gang size whose wait is checked, 0 for
                                    # the largest
    "stall_reserve_engines": 0,     # nonzero: the stopped consumer stops while
                                    # its channel holds a reservation of this
                                    # many engines
    "stall_search_cycles": 50000,   # cycles allowed to meet that reservation
    "room_grace": 32,               # cycles a holder may keep the reservation
                                    # with no ring room for its head
    "rewind_channel": -1,           # channel rewound after its completion
                                    # write fails for good
    "rewind_attempts": 3,           # failed answers that stop the channel
    "rewind_in_flight_least": 1,    # its fetches in flight at the stop
    "rewind_idle_limit": 30000,     # cycles from the stop to IDLE
    "register_script": 0,           # accesses of register_script.hex, made
                                    # after the first reset and before traffic
    "preempt_checks": 0,            # nonzero: save.hex and preempt.hex given
    "save_words": 0,                # lines of save.hex
    "preempt_frames": 0,            # lines of preempt.hex
    "suspensions_least": 0,         # suspensions the run must show
    "suspensions_most": -1,         # most allowed, -1 for no limit
    "moved_least": 0,               # resumes on other engines than the save's
    "suspension_scenario": 0,       # 1: ENABLE, 2: RUN cleared while suspended
    "scenario_channel": 0,          # channel of that scenario
    "run_settle_cycles": 8000,      # RUN low this long before a resume counts
    "run_hold_cycles": 20000,       # cycles RUN stays low
    "alternate_case": 0,            # nonzero: alternate_*.hex, the results
                                    # without the save-area fault
    "cycles_channel": -1,           # channel whose CYCLES must stay below
    "cycles_limit": 0,              # this many engine-cycles
    "reset_after_answer": 0,        # trials of a one-edge reset 1 to 4 edges
                                    # after a completion write's OKAY answer
    "reset_answer_limit": 20000,    # cycles allowed to reach that answer
    # One-edge resets at random points of traffic
    "reset_traffic": 0,             # resets before the checked run
    "reset_traffic_delay_min": 0,   # cycles from the start of the traffic to
    "reset_traffic_delay_max": 0,   # the drawn point of each reset
    "reset_traffic_limit": 20000,   # cycles from there to an engine that holds
                                    # a stop point
    "reset_traffic_write_error_period": 0,  # one record or completion write in
                                    # each run of this many fails while the
                                    # resets are placed, 0 for none
    "reset_traffic_quiet_cycles": 200,  # cycles after each reset in which no
                                    # memory request may be seen
}


def picture(width, height, slices, seed, preset="typical"):
    return generate_picture(width, height, slices, seed=seed, params=preset)


def statuses(system, channel=0):
    return [o.status for o in system.outcomes[channel]]


# =============================================================================
# Tests
# =============================================================================
def test_e1_frames():
    """One channel of one-slice frames on a single engine, in the build with
    one channel and MAX_WIDTH 1920."""
    frames = [FrameJob(picture(w, h, 1, 10 + k)) for k, (w, h) in
              enumerate([(256, 128), (128, 128), (192, 64), (64, 64), (256, 64)])]
    frames.append(FrameJob(picture(128, 64, 2, 20), "desc_slices"))
    frames.append(FrameJob(picture(128, 128, 1, 21)))
    # A dense frame last, whose bins per engine-cycle stand for the decoder's rate
    frames.append(FrameJob(picture(512, 128, 1, 22, "broadcast")))
    system = build_system([ChannelJob(frames)], num_engines=1, max_width=1920, seed=1)
    assert statuses(system)[-3] == DESC
    return system, {"engines": 1, "backpressure": 20}


def test_e8_frames():
    """One channel of one-slice frames of mixed sizes on eight engines.

    A large frame is followed by small ones, so later frames retire first
    and must wait to become visible.
    """
    sizes = [(320, 256), (64, 64), (64, 64), (128, 64), (256, 192), (64, 64), (64, 128),
             (64, 64), (384, 128), (64, 64), (128, 64), (64, 64), (64, 64), (192, 128),
             (64, 64), (64, 64)]
    frames = [FrameJob(picture(w, h, 1, 30 + k)) for k, (w, h) in enumerate(sizes)]
    system = build_system([ChannelJob(frames)], seed=2, fast=True)
    return system, {"fixed_latency": 200, "doorbell_step": 3, "doorbell_delay": 3000,
                    "engines_busy_least": 2, "finish_out_of_order": 1}


def test_synthetic():
    """Three channels of realistic synthetic streams in 1, 2 and 4 slices."""
    jobs = [
        ChannelJob([FrameJob(picture(320, 256, 2, 40 + k, "typical")) for k in range(3)]),
        ChannelJob([FrameJob(picture(256, 512, 4, 50 + k, "fine")) for k in range(2)]),
        ChannelJob([FrameJob(picture(512, 128, 1, 60 + k, preset))
                    for k, preset in enumerate(("coarse", "broadcast", "stress"))]),
    ]
    system = build_system(jobs, seed=3, fast=True)
    return system, {"backpressure": 25, "lite_backpressure": 30, "doorbell_step": 1,
                    "doorbell_delay": 500}


def test_pattern():
    """ffmpeg test-source streams: intra then inter frames."""
    from dv.model.pattern import pattern_pictures
    jobs = [
        ChannelJob([FrameJob(p) for p in pattern_pictures("testsrc2", 256, 128, 2, 3, qp=30)]),
        ChannelJob([FrameJob(p) for p in pattern_pictures("smptebars", 192, 136, 1, 2, qp=24)]),
        ChannelJob([FrameJob(p) for p in pattern_pictures("mandelbrot", 128, 192, 4, 2, qp=34)]),
    ]
    system = build_system(jobs, seed=4, fast=True)
    return system, {"backpressure": 10}


def test_all_skip():
    """All-skip frames, whose residual partitions stay empty (zero length)."""
    frames = [FrameJob(picture(w, h, s, 70 + k, "skip")) for k, (w, h, s) in
              enumerate([(200, 136, 4), (72, 8, 1), (256, 128, 2), (64, 64, 8), (1000, 72, 1)])]
    system = build_system([ChannelJob(frames)], seed=5, fast=True)
    empty = 0
    for job in frames:
        encoded = encode_frame(job.picture, 0x40)
        empty += sum(1 for s in encoded.substreams for stream in s if not stream)
    assert empty > 0, "no zero-length partition"
    return system, {}


def test_odd_sizes():
    """Widths and heights that are not multiples of 64."""
    sizes = [(8, 8, 1), (136, 72, 2), (328, 200, 2), (1928, 8, 8), (520, 264, 4), (72, 456, 8)]
    frames = [FrameJob(picture(w, h, s, 80 + k)) for k, (w, h, s) in enumerate(sizes)]
    system = build_system([ChannelJob(frames)], seed=6, fast=True)
    return system, {"backpressure": 15}


def test_status_desc():
    """Every descriptor check, each followed by a good frame."""
    names = ["desc_alignment", "desc_rows_zero", "desc_rows_over", "desc_budget_zero",
             "desc_length", "desc_window", "desc_ring", "desc_poison"]
    frames = []
    for k, name in enumerate(names):
        frames.append(FrameJob(picture(128, 128, 2, 90 + k), name))
        frames.append(FrameJob(picture(64, 128, 1, 100 + k)))
    system = build_system([ChannelJob(frames)], seed=7, fast=True)
    assert statuses(system) == [DESC, OK] * len(names), statuses(system)
    return system, {"backpressure": 10}


def test_status_header():
    """Every kind of frame header and length table error."""
    names = ["header_magic", "header_version", "header_reserved_format", "header_rows",
             "header_offset_alignment", "header_length_past_end", "header_descriptor_rows",
             "header_poisoned", "table_poisoned"]
    frames = []
    for k, name in enumerate(names):
        frames.append(FrameJob(picture(128, 136, 2, 110 + k), name))
        if k % 3 == 2:
            frames.append(FrameJob(picture(64, 64, 1, 120 + k)))
    system = build_system([ChannelJob(frames)], seed=8, fast=True)
    assert all(s in (HEADER, OK) for s in statuses(system)), statuses(system)
    return system, {}


def test_status_stream():
    """WINDOW, READ, SYNTAX, OVERRUN, TERMINATE, BUDGET and BINCAP."""
    variants = ["context_outside", "poison", "context_poison", "flip", "flip", "truncated",
                "extended", "budget", "last_ctu", "clean"]
    wanted = {WINDOW, READ, SYNTAX, OVERRUN, TERMINATE, BUDGET}
    # Seed 7 is the first that gives every status
    for seed in range(7, 200):
        frames = [FrameJob(picture(136, 136, 2, 1000 * seed + k), v)
                  for k, v in enumerate(variants)]
        capped = [FrameJob(picture(128, 128, 1, 1000 * seed + 50 + k)) for k in range(2)]
        system = build_system([ChannelJob(frames), ChannelJob(capped, bin_cap=300)], seed=seed)
        found = set(statuses(system, 0)) | set(statuses(system, 1))
        if wanted <= found and BINCAP in statuses(system, 1):
            return system, {"backpressure": 10}
    raise SystemExit("no seed gives every stream status")


def test_budget():
    """A budget larger than the ring, then frames exactly at their budget.

    The 3840-wide frames have one row a slice, and the second has fewer rows
    than slices. Each budget is the largest row's record bytes, a multiple of
    64, so that slice fills its region exactly.
    """
    chosen = []
    # The searches start at the first seed that fits
    for height, first in ((256, 21), (128, 23)):
        for seed in range(first, 400):
            p = picture(3840, height, 4, 5000 + seed + height)
            encoded = encode_frame(p, 0x40)
            rows = [sum(8 * len(encoded.records_of(r, c)) for c in range(ctu_columns(3840)))
                    for r in range(encoded.rows)]
            if max(rows) % 64 == 0:
                chosen.append((p, max(rows)))
                break
        else:
            raise SystemExit(f"no 3840x{height} frame fills its region exactly")
    frames = [FrameJob(picture(128, 128, 2, 140), "desc_ring"),
              FrameJob(picture(128, 128, 2, 141))]
    frames += [FrameJob(p, budget=budget) for p, budget in chosen]
    system = build_system([ChannelJob(frames)], seed=9, fast=True)
    outcomes = system.outcomes[0]
    assert [o.status for o in outcomes] == [DESC, OK, OK, OK], statuses(system)
    for outcome in outcomes[2:]:
        full = [8 * len(r) == size for r, (_, size) in zip(outcome.records, outcome.regions)]
        assert any(full), "no slice at its budget"
    assert outcomes[3].regions[2][1] == 0 and outcomes[3].regions[3][1] == 0
    return system, {}


def test_write_error():
    """SLVERR on a record write, on every attempt of a completion write, and
    on one completion write that is retried."""
    def jobs():
        return [ChannelJob([FrameJob(picture(128, 128, 2, 150 + k)) for k in range(3)]),
                ChannelJob([FrameJob(picture(128, 64, 1, 160 + k)) for k in range(4)]),
                ChannelJob([FrameJob(picture(192, 64, 1, 170 + k)) for k in range(3)])]

    clean = build_system(jobs(), seed=10, fast=True)
    channel = clean.channels[0]
    outcome = clean.outcomes[0][1]
    start, _ = outcome.regions[1]
    middle = start + 8 * (len(outcome.records[1]) // 2)
    record_line = channel.ring_address(middle) & ~63
    entry_line = clean.channels[1].ring_address(clean.outcomes[1][2].reservation)
    system = build_system(jobs(), seed=10, failing_lines=[record_line, entry_line], fast=True)
    first = system.outcomes[0][1]
    assert (first.status, first.partition, first.slice) == (WRITE, LOCATION_SLICE, 1)
    stopped = system.outcomes[1][-1]
    assert stopped.status == WRITE and not stopped.visible
    # The third completion write fails once and must be retried
    return system, {"write_error_id": system.num_engines, "write_error_index": 2}


def test_watchdog():
    """Memory stops answering reads of one partition for longer than the
    watchdog limit."""
    frames = [FrameJob(picture(256, 128, 1, 180)), FrameJob(picture(128, 128, 1, 181))]
    system = build_system([ChannelJob(frames)], seed=11, fast=True)
    channel = system.channels[0]
    descriptor = unpack_descriptor(system.memory.read_bytes(channel.descriptor_address(0), 32))
    table = system.memory.read_bytes(descriptor["address"] + 64, 8)
    offset, length = struct.unpack("<II", table)
    assert length > 0
    hold_address = (descriptor["address"] + offset) & ~63

    # Expected outcome of the stalled frame
    outcome = system.outcomes[0][0]
    outcome.status, outcome.partition, outcome.row, outcome.column = WATCHDOG, 5, 0, 0
    outcome.slice = 0
    outcome.records = [[] for _ in outcome.records]
    outcome.ctus = [0] * len(outcome.ctus)
    system.register_writes.insert(1, (0x018, 3000))
    # The good frame is submitted after the hold, so that no read of it can
    # queue behind the held one on a shared ID
    return system, {"hold_address": hold_address, "hold_bytes": 64, "hold_cycles": 12000,
                    "read_latency_max": 300, "doorbell_step": 1, "doorbell_delay": 30000}


def test_reset():
    """Reset in mid-traffic, then the whole case again from the start."""
    jobs = [ChannelJob([FrameJob(picture(192, 128, 2, 190 + k)) for k in range(4)]),
            ChannelJob([FrameJob(picture(128, 64, 1, 200 + k)) for k in range(5)])]
    system = build_system(jobs, seed=12, fast=True)
    return system, {"reset_after_frames": 2, "reset_delay": 150, "backpressure": 10}


def test_random_init():
    """A one-cycle reset from a random start state."""
    frames = [FrameJob(picture(128, 128, 2, 210 + k)) for k in range(3)]
    system = build_system([ChannelJob(frames)], seed=13, fast=True)
    return system, {"reset_cycles": 1}


def test_reset_first_access():
    """The first register access after resets of one and eight cycles, offered
    as rst_n rises, one edge before the first edge that can take it and at
    that edge, on the layout build. Frames then run to the end."""
    jobs = [ChannelJob([FrameJob(picture(128, 64, 1, 370 + c, "coarse")),
                        FrameJob(picture(128, 128, 2, 374 + c))]) for c in range(2)]
    system = build_system(jobs, num_engines=2, max_width=8192, seed=370, fast=True)
    assert all(status == OK for c in range(2) for status in statuses(system, c))
    return system, {"engines": 2, "reset_first_access": 1, "backpressure": 10}


def test_reset_pulses():
    """A one-cycle and a three-cycle reset while frames run on the layout
    build, each falling while a memory transfer and a register response are
    held, then the whole case again from the start."""
    jobs = [ChannelJob([FrameJob(picture(128, 64 * (1 + k % 2), 1 + k % 2, 380 + 4 * c + k))
                        for k in range(3)]) for c in range(4)]
    system = build_system(jobs, num_engines=2, max_width=8192, seed=371, fast=True)
    assert all(status == OK for c in range(4) for status in statuses(system, c))
    return system, {"engines": 2, "reset_pulses": 2, "reset_after_frames": 2,
                    "backpressure": 30, "lite_backpressure": 50, "poll_interval": 4}


def test_ring_wrap():
    """A 4 KB output ring that fills: admission waits for the consumer."""
    frames = [FrameJob(picture(w, 64, s, 220 + k)) for k, (w, s) in
              enumerate([(128, 1), (64, 1), (192, 1), (64, 1), (128, 1), (256, 1), (64, 1),
                         (128, 1), (64, 1), (192, 1), (128, 1), (64, 1)])]
    system = build_system([ChannelJob(frames, out_log2=12)], seed=14, fast=True)
    total = sum(o.size for o in system.outcomes[0])
    assert total > 2 * 4096, total
    return system, {"consumer_start": 20000, "consumer_delay": 400, "backpressure": 10}


# =============================================================================
# Parameter ranges
# =============================================================================
def parameter_range(engines, channels, max_width, seed):
    """Every gang width the build allows, a frame wider than its largest gang,
    and frames at and just below MAX_WIDTH over several CTU rows.

    The frame at MAX_WIDTH runs on the largest gang with one row more than
    it has engines, so the last engine's row wraps into the first engine's
    line buffer. The frame 8 samples narrower runs three rows on one engine.
    Every channel of the build gets at least one frame.
    """
    gang = largest_gang(engines)
    widest = max_width // 8 * 8
    cheap = "coarse" if widest <= 2048 else "skip"
    frames = [FrameJob(picture(128, 64 * s, s, seed + s)) for s in (1, 2, 4, 8) if s <= gang]
    if gang < 8:
        frames.append(FrameJob(picture(128, 128, gang, seed + 10), "desc_slices"))
    frames.append(FrameJob(picture(widest, 64 * gang + 8, gang, seed + 11, "skip")))
    frames.append(FrameJob(picture(widest - 8, 136, 1, seed + 12, cheap)))
    frames += [FrameJob(picture(64, 64, 1, seed + 20 + k, "coarse"))
               for k in range(max(0, channels - len(frames)))]
    lists = [[] for _ in range(channels)]
    for k, job in enumerate(frames):
        lists[k % channels].append(job)
    system = build_system([ChannelJob(jobs) for jobs in lists], num_engines=engines,
                          max_width=max_width, seed=seed, fast=True)
    found = [o.status for outcomes in system.outcomes for o in outcomes]
    assert found.count(DESC) == (1 if gang < 8 else 0), found
    assert found.count(OK) == len(found) - found.count(DESC), found
    return system, {"engines": engines, "engines_busy_least": gang, "backpressure": 10}


def test_e1c1w1920():
    return parameter_range(1, 1, 1920, 300)


def test_e2c3w4100():
    return parameter_range(2, 3, 4100, 310)


def test_e3c4w2000():
    return parameter_range(3, 4, 2000, 320)


def test_e4c16w8192():
    return parameter_range(4, 16, 8192, 330)


def test_e6c3w1920():
    return parameter_range(6, 3, 1920, 340)


def test_e8c16w8192():
    return parameter_range(8, 16, 8192, 350)


def test_e2c4_frames():
    """Frames of one and two slices on each channel of the layout build (two
    engines, four channels, MAX_WIDTH 8192), short enough for the routed
    netlist."""
    jobs = [ChannelJob([FrameJob(picture(128, 64, 1, 360 + 2 * c, "coarse")),
                        FrameJob(picture(128, 128, 2, 361 + 2 * c))]) for c in range(4)]
    system = build_system(jobs, num_engines=2, max_width=8192, seed=360)
    assert all(status == OK for c in range(4) for status in statuses(system, c))
    return system, {"engines": 2, "engines_busy_least": 2, "backpressure": 10}


# =============================================================================
# Corner cases
# =============================================================================
def banded(width, height, slices, seed, upper, lower, first_lower_row):
    """A picture whose CTU rows from first_lower_row on use another preset."""
    top = picture(width, height, slices, seed, upper)
    bottom = picture(width, height, slices, seed + 1, lower)
    ctus = {key: (top if key[0] < first_lower_row else bottom).ctus[key] for key in top.ctus}
    return Picture(width, height, slices, ctus, list(top.context_words))


def test_last_ctu_full():
    """An error in the last CTU of a slice of a 4-slice and of an 8-slice
    frame while the neighbor FIFOs are full.

    Each frame has one CTU row a slice. Row 0 is all skip and the rows below
    it are dense, so engine 0 runs ahead of engine 1, fills the FIFO between
    them and ends its slice with the error while engine 1 is still decoding.
    A clean frame follows each.
    """
    frames = []
    for k, slices in enumerate((4, 8)):
        bad = banded(1024, 64 * slices, slices, 400 + 10 * k, "skip", "stress", 1)
        frames.append(FrameJob(bad, "first_slice_last_ctu"))
        frames.append(FrameJob(picture(256, 64 * slices, slices, 405 + 10 * k)))
    system = build_system([ChannelJob(frames)], seed=40)
    found = statuses(system)
    assert found[1] == OK and found[3] == OK and found[0] != OK and found[2] != OK, found
    for outcome in system.outcomes[0][0::2]:
        assert (outcome.slice, outcome.row, outcome.column) == (0, 0, 15), outcome
    return system, {"backpressure": 10, "error_when_full": 1}


def test_out_of_order():
    """Frames of one channel that finish out of order on different gangs.

    A large 4-slice frame is followed by a small 2-slice frame, and a large
    2-slice frame by a small 4-slice one. Each small frame retires first and
    must wait for the older one to become visible.
    """
    frames = [FrameJob(picture(512, 512, 4, 410)), FrameJob(picture(128, 128, 2, 411)),
              FrameJob(picture(512, 256, 2, 412)), FrameJob(picture(128, 256, 4, 413)),
              FrameJob(picture(64, 64, 1, 414))]
    system = build_system([ChannelJob(frames)], seed=41, fast=True)
    assert statuses(system) == [OK] * len(frames)
    return system, {"backpressure": 10, "engines_busy_least": 6, "finish_out_of_order": 1}


def test_ctx_two_gangs():
    """Context images of several gangs loading at the same time, at a fixed
    200-cycle read latency; the load monitor holds each load to 300 cycles."""
    jobs = [ChannelJob([FrameJob(picture(256, 256, 4, 420 + k)) for k in range(2)]),
            ChannelJob([FrameJob(picture(256, 256, 4, 430 + k)) for k in range(2)]),
            ChannelJob([FrameJob(picture(128, 128, 2, 440 + k)) for k in range(2)]),
            ChannelJob([FrameJob(picture(128, 64, 1, 450 + k)) for k in range(3)])]
    system = build_system(jobs, seed=42, fast=True)
    return system, {"fixed_latency": 200, "engines_busy_least": 8, "load_check": 1}


# Context load bounds of the interface specification, section 10.5, at a fixed
# 200-cycle read latency
LOAD_WAIT_FIRST = 2
LOAD_WAIT_PER_LOAD = 305


def test_ctx_eight_gangs():
    """Eight channels start one-slice frames on every engine within a few
    cycles, at a fixed 200-cycle read latency, so that eight context loads
    queue at the staging unit. Every load is held to 300 cycles from its
    first memory read, and the wait for its first read request to the bound
    for the loads ahead of it."""
    jobs = [ChannelJob([FrameJob(picture(192, 128, 1, 4800 + c))]) for c in range(8)]
    system = build_system(jobs, seed=44, fast=True)
    assert all(s == OK for c in range(8) for s in statuses(system, c))
    return system, {"fixed_latency": 200, "engines_busy_least": 8, "load_check": 1,
                    "queue_loads": 8, "queue_spread": 64,
                    "queue_wait_first": LOAD_WAIT_FIRST,
                    "queue_wait_per_load": LOAD_WAIT_PER_LOAD}


def test_reset_busy():
    """Reset in the first cycle in which a context load, a completion retry
    and a reservation of all eight engines are in progress together, then
    the whole case again from the start.

    Eight channels start one-slice frames on every engine at once, so their
    context loads queue at the staging unit for about 2,000 cycles. The
    8-slice frame that follows on channel 0 reserves every engine until the
    long frames end. The short frames finish while later loads still run,
    and the testbench fails the completion write of one of them with SLVERR
    once a load and the reservation are seen together.
    """
    wide = [FrameJob(picture(64, 64, 1, 460)), FrameJob(picture(128, 512, 8, 461))]
    narrow = [[FrameJob(picture(*((64, 64) if c <= 3 else (192, 128)), 1, 470 + c))]
              for c in range(1, 8)]
    jobs = [ChannelJob(wide, weight=4)] + [ChannelJob(frames) for frames in narrow]
    system = build_system(jobs, seed=43, fast=True)
    assert all(s == OK for c in range(8) for s in statuses(system, c))
    return system, {"fixed_latency": 200, "reset_busy": 1, "reset_busy_reserve_engines": 8}


# =============================================================================
# System tests: service share, wait of wide frames, isolation, throughput
# =============================================================================
# Frame shapes of the share tests as (width, height, slices). Every slice is
# one CTU row of one or two CTUs, so a frame's engine-cycles grow with its
# gang width. The mean widths of the patterns are about 1.25, 1.25, 2.25 and
# 3.25 engines, so plain round robin would give the four weight groups shares
# of about 16, 16, 28 and 40 % against the targets 12.5, 12.5, 25 and 50 %.
SHAPES = {
    1: [(64, 64, 1), (128, 64, 1), (64, 64, 1), (64, 64, 1)],
    2: [(64, 64, 1), (64, 128, 2), (64, 256, 4), (128, 128, 2)],
    4: [(64, 64, 1), (64, 512, 8), (64, 128, 2), (128, 128, 2)],
}
# Frames a channel of each weight sends: the lightest reach 100 frames before
# any channel runs dry, with a margin
FRAMES = {1: 150, 2: 170, 4: 220}
# In top_fairness a frame of the weight-2 and weight-4 channels costs about
# 1.4 times a weight-1 frame per unit of weight. The sixteen-channel run sends
# frames so that the weight-1 channels run dry first, and each weight-4
# channel reaches 100 frames before that while its frames cost up to 1.65
# times what they cost in top_fairness.
FULL_FRAMES = {1: 240, 2: 180, 4: 170}


def share_frames(weight, count, seed):
    shapes = SHAPES[weight]
    return [FrameJob(picture(*shapes[k % len(shapes)], seed + k, "coarse")) for k in range(count)]


def fairness_system(per_group, seed, frames=None):
    """Weights 1, 1, 2 and 4 with per_group channels each, all backlogged."""
    frames = frames or FRAMES
    jobs = []
    for group, weight in enumerate((1, 1, 2, 4)):
        for member in range(per_group):
            first = 100_000 * (group * per_group + member + 1) + seed
            jobs.append(ChannelJob(share_frames(weight, frames[weight], first), weight=weight))
    return build_system(jobs, seed=seed, fast=True)


SHARE_OPTIONS = {"fairness_window": 100, "wait_bound": 1, "read_latency_min": 10,
                 "read_latency_max": 30, "write_latency_min": 10, "write_latency_max": 30,
                 "poll_interval": 200}


def test_fairness():
    """Weights 1, 1, 2 and 4, one channel each, every gang width."""
    return fairness_system(1, seed=21), dict(SHARE_OPTIONS)


def test_fairness_full():
    """Weights 1, 1, 2 and 4, four channels each (sixteen channels)."""
    return fairness_system(4, seed=22, frames=FULL_FRAMES), dict(SHARE_OPTIONS)


def test_wait_wide():
    """8-slice frames among narrow long frames that would keep every engine
    busy: each must start within the longest frame running at its head."""
    wide = [FrameJob(picture(128, 512, 8, 2100 + k)) for k in range(4)]
    narrow = [[FrameJob(picture(192, 128, 1, 2200 + 100 * c + k)) for k in range(16)]
              for c in range(2)]
    jobs = [ChannelJob(wide, weight=4)] + [ChannelJob(frames) for frames in narrow]
    system = build_system(jobs, seed=23, fast=True)
    return system, {"wait_bound": 1, "doorbell_step": 1, "doorbell_delay": 3000,
                    "read_latency_min": 50, "read_latency_max": 200}


def test_wide_header_errors():
    """Second-review case 2.2: 8-slice frames with corrupt headers among long
    4-slice frames of two other channels. The narrow channels keep at least
    their share of the engine-cycles spent, the reserved idle engines charged
    to the 8-slice channel. Each has fewer than 100 frames, so the backlogged
    interval is its one window."""
    names = ["header_magic", "header_version", "header_rows", "header_length_past_end"]
    wide = [FrameJob(picture(128, 512, 8, 2300 + k), names[k % len(names)]) for k in range(12)]
    narrow = [[FrameJob(picture(256, 256, 4, 2400 + 100 * c + k)) for k in range(10)]
              for c in range(2)]
    jobs = [ChannelJob(wide)] + [ChannelJob(frames) for frames in narrow]
    system = build_system(jobs, seed=24, fast=True)
    assert all(s == HEADER for s in statuses(system, 0)), statuses(system, 0)
    return system, {"fairness_window": 100, "fairness_channels": 0b110, "fairness_lower_only": 1,
                    "fairness_whole_interval": 1}


def test_wide_long_streams():
    """Second-review case 2.1: 8-slice frames with long substreams, whose
    engines wait on the wavefront while their streams prefetch, beside a
    channel of narrow frames. No engine may starve or fire its watchdog."""
    wide = [FrameJob(picture(512, 512, 8, 3400, "broadcast"))]
    narrow = [FrameJob(picture(256, 128, 1, 3500 + k, "broadcast")) for k in range(4)]
    system = build_system([ChannelJob(wide), ChannelJob(narrow)], seed=29, fast=True)
    assert all(s == OK for c in range(2) for s in statuses(system, c))
    return system, {"read_latency_min": 200, "read_latency_max": 400,
                    "engines_busy_least": 8}


# Frames of the credit test: the weight-1 channel reaches 100 frames, with a
# margin, before the weight-4 channel runs dry
CREDIT_FRAMES = {4: 480, 1: 130}


def test_credit_fetching():
    """Second-review case 2.6: weights 4 and 1 at a 400-cycle latency, so that
    the heavy channel's next descriptor is often still being fetched. The
    shares must follow the weights over windows of 100 frames, and the worst
    window of 10 frames is printed. Frames of two slices keep the heavy
    channel's need to under one start per fetch."""
    heavy = [FrameJob(picture(256, 128, 2, 2500 + k)) for k in range(CREDIT_FRAMES[4])]
    light = [FrameJob(picture(256, 128, 2, 12500 + k)) for k in range(CREDIT_FRAMES[1])]
    jobs = [ChannelJob(heavy, weight=4), ChannelJob(light, weight=1)]
    system = build_system(jobs, seed=25, fast=True)
    return system, {"fixed_latency": 400, "fairness_window": 100, "fairness_report_window": 10,
                    "poll_interval": 200}


# Descriptor flood: channel 0 sends only descriptors that fail their check,
# every kind but the slice count, which the 8-engine build cannot fail, and
# the poisoned read, whose entry carries no tag to match its fetch by. Three backlogged channels of weights 1, 1 and 2 send ordinary
# frames beside it, one-slice frames on the weight-1 channels and two-slice
# frames on the weight-2 channel, so that all three start frames at about
# the same rate, well below one per descriptor fetch. Each has whole windows
# of 100 frames before any channel runs dry, and channel 0, at one
# descriptor each 300 to 500 cycles, outlasts them.
FLOOD_KINDS = ["desc_alignment", "desc_rows_zero", "desc_rows_over", "desc_budget_zero",
               "desc_length", "desc_window", "desc_ring"]
FLOOD_DESCRIPTORS = 900
FLOOD_CHANNELS = [(1, 125, [(128, 64, 1), (192, 64, 1), (256, 64, 1)]),
                  (1, 125, [(192, 64, 1), (128, 64, 1), (256, 64, 1)]),
                  (2, 150, [(128, 128, 2), (64, 128, 2), (256, 128, 2)])]
FLOOD_PICTURES = 12
FLOOD_BUSY_LEAST_PCT = 85


def test_desc_flood():
    """A channel of failing descriptors, rung all at once, beside three
    backlogged channels of ordinary frames. The engines must stay busy, every
    DESC frame must retire soon after its check, and the three channels must
    share the engines by weight."""
    flood_picture = picture(64, 64, 1, 8000, "coarse")
    flood = [FrameJob(flood_picture, FLOOD_KINDS[k % len(FLOOD_KINDS)])
             for k in range(FLOOD_DESCRIPTORS)]
    jobs = [ChannelJob(flood)]
    for c, (weight, count, shapes) in enumerate(FLOOD_CHANNELS):
        pictures = [picture(*shapes[k % len(shapes)], 8100 + 100 * c + k, "coarse")
                    for k in range(FLOOD_PICTURES)]
        frames = [FrameJob(pictures[k % FLOOD_PICTURES]) for k in range(count)]
        jobs.append(ChannelJob(frames, weight=weight))
    system = build_system(jobs, seed=32, fast=True)
    assert all(s == DESC for s in statuses(system, 0)), statuses(system, 0)
    assert all(s == OK for c in range(1, 4) for s in statuses(system, c))

    # The control run sends the same three channels without the flood
    reference = build_system([ChannelJob([])] + jobs[1:], seed=32, fast=True)
    assert all(s == OK for c in range(1, 4) for s in statuses(reference, c))
    return system, {"fairness_window": 100, "desc_retire_bound": 2000,
                    "desc_frames": FLOOD_DESCRIPTORS,
                    "backlog_busy_least_pct": FLOOD_BUSY_LEAST_PCT, "poll_interval": 200,
                    "reference_system": reference, "reference_run": 1, "faulty_channel": 0,
                    "cycle_limit": cycle_limit(system) + cycle_limit(reference)}


def test_disable_reserved():
    """Second-review case 2.3: the channel of a waiting 8-slice frame is
    disabled, once with its descriptor read in flight and once with the
    frame at the head, and enabled again. The others go on, and the frame is
    fetched again and decoded."""
    wide = [FrameJob(picture(128, 512, 8, 2800 + k)) for k in range(3)]
    narrow = [[FrameJob(picture(256, 128, 1, 2900 + 100 * c + k)) for k in range(16)]
              for c in range(2)]
    jobs = [ChannelJob(frames) for frames in narrow] + [ChannelJob(wide, weight=2)]
    system = build_system(jobs, seed=26, fast=True)
    return system, {"disable_channel": 2, "disable_cycles": 4000, "read_latency_min": 100,
                    "read_latency_max": 200}


def test_dense_ctu():
    """Design review row 1 at the top level: frames of dense CTUs, each of 64
    8x8 CUs with every TU coded, in one and in two slices, while AWREADY and
    WREADY stay low together in 80 % of cycles, so the record lane waits on
    the writes."""
    pictures = [picture(128, 192, 1, 4100, "dense"), picture(128, 192, 2, 4101, "dense")]
    for p in pictures:
        for ctu in p.ctus.values():
            units = ctu.coding_units()
            assert len(units) == 64 and all(cu.size == 8 and cu.has_residual for cu in units)
            assert all(cu.cb is not None and cu.cr is not None and
                       all(leaf.coefficients is not None
                           for tree in cu.luma for _, _, leaf in tree.leaves())
                       for cu in units)
    system = build_system([ChannelJob([FrameJob(p) for p in pictures])], seed=48, fast=True)
    assert statuses(system) == [OK, OK], statuses(system)
    return system, {"write_backpressure": 80, "frame_bins": 1}


def test_isolation():
    """One channel sends corrupted frames while another channel's consumer
    stops. A reference run of the clean versions with a draining consumer
    comes first. The other channels are backlogged, so their rate follows
    what the faulty and the stopped channel leave, and is printed only. Over
    their backlogged interval each must receive at least 95 % of its weight's
    share of the engine-cycles spent, among the channels with work in it."""
    faults = ["truncated", "flip", "desc_window", "header_magic", "context_outside", "poison",
              "header_length_past_end", "extended"]
    shapes = [(64, 512, 8), (128, 128, 1), (64, 512, 8), (128, 128, 2)]

    def jobs(faulty):
        bad = [FrameJob(picture(*shapes[k % len(shapes)], 3100 + k),
                        faults[k] if faulty else "clean") for k in range(len(faults))]
        held = [FrameJob(picture(128, 128, 1, 3200 + k)) for k in range(6)]
        others = [[FrameJob(picture(256, 128, 2, 3300 + 100 * c + k)) for k in range(10)]
                  for c in range(2)]
        return ([ChannelJob(bad), ChannelJob(held, out_log2=12)] +
                [ChannelJob(frames) for frames in others])

    system = build_system(jobs(True), seed=28, fast=True)
    reference = build_system(jobs(False), seed=28, fast=True)
    assert all(s != OK for s in statuses(system, 0)), statuses(system, 0)
    assert all(s == OK for s in statuses(reference, 0)), statuses(reference, 0)
    return system, {"reference_system": reference, "reference_run": 1, "faulty_channel": 0,
                    "stop_consumer_channel": 1, "stop_consumer_at": 2000,
                    "stop_consumer_cycles": 12000, "doorbell_step": 1, "doorbell_delay": 2500,
                    "isolation_rate_checked": 0, "isolation_share_least_pct": 95,
                    "cycle_limit": cycle_limit(system) + cycle_limit(reference)}


# Corrupted frames of the paced isolation test. The eight kinds go round five
# shapes, so every kind meets every shape once in 40 frames. One frame in five
# is 8-slice, so that the clean channel 0 keeps up with its doorbells and its
# wide frames do not pile up at the end of the other channels' intervals.
PACED_FAULTS = ["truncated", "flip", "context_outside", "header_magic", "desc_window",
                "header_length_past_end", "poison", "extended"]
PACED_SHAPES = [(64, 128, 8), (128, 64, 1), (128, 64, 2), (128, 64, 1), (128, 64, 2)]
PACED_FRAMES = 40
PACED_DELAY = 2000
PACED_STOP_AT = 2000
PACED_STOP_CYCLES = 24000


def test_isolation_paced():
    """Isolation with the healthy channels' load below their share.

    Every channel rings one doorbell each 2,000 cycles. Channel 0 sends a
    corrupted frame at each, of every kind, in 8-slice and narrow gangs, so it
    keeps failing to the end. The consumer of channel 1 stops for 24,000
    cycles while its 4 KB ring fills. Channels 2 and 3 need less than a
    quarter of the engines, so their throughput is set by their own traffic
    in the clean reference run, and must stay there in the faulty run.
    """
    def jobs(faulty):
        bad = [FrameJob(picture(*PACED_SHAPES[k % len(PACED_SHAPES)], 5100 + k, "coarse"),
                        PACED_FAULTS[k % len(PACED_FAULTS)] if faulty else "clean")
               for k in range(PACED_FRAMES)]
        held = [FrameJob(picture(128, 64, 1, 5200 + k)) for k in range(8)]
        healthy = [[FrameJob(picture(*shape, 5300 + 100 * c + k)) for k in range(PACED_FRAMES)]
                   for c, shape in enumerate([(128, 128, 1), (192, 64, 1)])]
        return ([ChannelJob(bad), ChannelJob(held, out_log2=12)] +
                [ChannelJob(frames) for frames in healthy])

    system = build_system(jobs(True), seed=30, fast=True)
    reference = build_system(jobs(False), seed=30, fast=True)
    assert all(s != OK for s in statuses(system, 0)), statuses(system, 0)
    assert all(s == OK for c in range(4) for s in statuses(reference, c))
    assert statuses(system, 0)[-1] != DESC, "the last corrupted frame must run on a gang"

    # The held channel's frames rung in the stop must overfill its ring, not
    # counting the one its consumer may be waiting on as the stop begins
    held = system.outcomes[1]
    first = PACED_STOP_AT // PACED_DELAY + 2
    last = (PACED_STOP_AT + PACED_STOP_CYCLES) // PACED_DELAY
    assert sum(o.size for o in held[first:last + 1]) > 1 << 12, "the stopped ring never fills"
    return system, {"reference_system": reference, "reference_run": 1, "faulty_channel": 0,
                    "stop_consumer_channel": 1, "stop_consumer_at": PACED_STOP_AT,
                    "stop_consumer_cycles": PACED_STOP_CYCLES, "doorbell_step": 1,
                    "doorbell_delay": PACED_DELAY, "isolation_conditions": 1,
                    "cycle_limit": cycle_limit(system) + cycle_limit(reference)}


# Loaded isolation test. Channel 0 rings all of its frames at once and stays
# backlogged; its corrupted kinds go round five shapes, one in five 8-slice.
# Four healthy channels of weight 2 ring one frame each LOADED_DELAY cycles,
# each in its own mix of gangs of 1, 2 and 4, at most 90 % of their share of
# the engines in the clean run, because their engine needs move by several
# percent between runs and simulators.
LOADED_FAULTS = ["truncated", "flip", "context_outside", "header_magic", "desc_window",
                 "header_rows", "header_length_past_end", "extended"]
LOADED_BAD_SHAPES = [(64, 128, 8), (128, 64, 1), (128, 64, 2), (128, 64, 1), (128, 64, 2)]
LOADED_HEALTHY_SHAPES = [[(128, 128, 1), (192, 128, 1)],
                         [(128, 128, 2), (128, 64, 1)],
                         [(64, 256, 4), (128, 64, 1), (128, 64, 1)],
                         [(128, 64, 1), (128, 128, 2), (128, 64, 1), (64, 256, 4)]]
LOADED_BACKLOG = 112
LOADED_FRAMES = 24
LOADED_HELD = 12
LOADED_DELAY = 4400
LOADED_STOP_AT = 2000
LOADED_STOP_CYCLES = 60000


def test_isolation_loaded():
    """Isolation with the engines loaded in the reference run.

    Channel 0 rings every frame at once, corrupted in every kind in 8-slice
    and narrow gangs, so it takes the spare engine time to the end of the
    run. The consumer of channel 1 stops for most of the run. Channels 2 to 5
    ring one frame each LOADED_DELAY cycles, below 90 % of their share, and must keep
    their rate of the clean reference run, in which the engines are owned at
    least 85 % of the time.
    """
    def jobs(faulty):
        bad = [FrameJob(picture(*LOADED_BAD_SHAPES[k % len(LOADED_BAD_SHAPES)], 7200 + k,
                                "coarse"),
                        LOADED_FAULTS[k % len(LOADED_FAULTS)] if faulty else "clean")
               for k in range(LOADED_BACKLOG)]
        held = [FrameJob(picture(128, 64, 1, 6200 + k)) for k in range(LOADED_HELD)]
        healthy = [[FrameJob(picture(*shapes[k % len(shapes)], 6300 + 100 * c + k))
                    for k in range(LOADED_FRAMES)]
                   for c, shapes in enumerate(LOADED_HEALTHY_SHAPES)]
        return ([ChannelJob(bad), ChannelJob(held, out_log2=12)] +
                [ChannelJob(frames, weight=2) for frames in healthy])

    system = build_system(jobs(True), seed=31, fast=True)
    reference = build_system(jobs(False), seed=31, fast=True)
    assert all(s != OK for s in statuses(system, 0)), statuses(system, 0)
    assert all(s == OK for c in range(6) for s in statuses(reference, c))
    assert statuses(system, 0)[-1] != DESC, "the last corrupted frame must run on a gang"
    held = system.outcomes[1]
    first = LOADED_STOP_AT // LOADED_DELAY + 2
    last = (LOADED_STOP_AT + LOADED_STOP_CYCLES) // LOADED_DELAY
    assert sum(o.size for o in held[first:last + 1]) > 1 << 12, "the stopped ring never fills"
    return system, {"reference_system": reference, "reference_run": 1, "faulty_channel": 0,
                    "stop_consumer_channel": 1, "stop_consumer_at": LOADED_STOP_AT,
                    "stop_consumer_cycles": LOADED_STOP_CYCLES, "doorbell_step": 1,
                    "doorbell_delay": LOADED_DELAY, "backlog_channel": 0,
                    "isolation_conditions": 1, "busy_least_pct": 85, "share_limit_pct": 90,
                    "cycle_limit": cycle_limit(system) + cycle_limit(reference)}


# Consumer stalled under a reservation. The holder channel rings one frame of
# its gang width each STALL_DELAY cycles into a 4 KB ring, and its consumer
# stops while the channel holds the reservation, so its next heads find no
# room. Paced channels of narrower gangs ring at the same times, each below
# its share of the engines, and must keep the rate of the control run. The
# 4-slice holder has 1- and 2-slice channels beside it, so that no wider head
# can take its reservation over and its wait stays bounded.
STALL_FRAMES = 16
STALL_DELAY = 4000
STALL_STOP_AT = 8000
STALL_CYCLES = 16000
STALL_PACED = {
    8: [[(128, 128, 1), (192, 128, 1)], [(128, 128, 2)], [(64, 256, 4), (128, 64, 1), (128, 64, 1)]],
    4: [[(128, 128, 1), (192, 128, 1)], [(128, 128, 2), (128, 64, 1)], [(256, 128, 1)],
        [(128, 256, 2), (128, 64, 1), (128, 64, 1)]],
}
STALL_HOLDER = {8: (64, 512, 8), 4: (64, 512, 4)}


def stall_holder(slices, seed):
    """The holder channel's consumer stops while it holds a reservation of
    its gang width, beside paced channels of narrower gangs; a control run
    without the stop comes first."""
    holder = [FrameJob(picture(*STALL_HOLDER[slices], seed * 100 + k, "coarse"))
              for k in range(STALL_FRAMES)]
    paced = [[FrameJob(picture(*shapes[k % len(shapes)], seed * 100 + 1000 * (c + 1) + k))
              for k in range(STALL_FRAMES)]
             for c, shapes in enumerate(STALL_PACED[slices])]
    jobs = [ChannelJob(holder, out_log2=12)] + [ChannelJob(frames) for frames in paced]
    system = build_system(jobs, seed=seed, fast=True)
    assert all(s == OK for c in range(len(jobs)) for s in statuses(system, c))

    # The frames rung during the stop, after the one that holds the
    # reservation, must overfill the ring
    rung = sum(o.size for o in system.outcomes[0][STALL_STOP_AT // STALL_DELAY + 1:
                                                   (STALL_STOP_AT + STALL_CYCLES) // STALL_DELAY])
    assert rung > 1 << 12, f"the stopped ring never fills ({rung} bytes)"
    return system, {"reference_system": system, "reference_run": 1, "stop_consumer_channel": 0,
                    "stop_consumer_at": STALL_STOP_AT, "stop_consumer_cycles": STALL_CYCLES,
                    "stall_reserve_engines": slices, "doorbell_step": 1,
                    "doorbell_delay": STALL_DELAY, "wait_bound": 1, "wait_slices": slices,
                    "cycle_limit": 2 * cycle_limit(system)}


def test_stall_holder_eight():
    """The consumer of an 8-slice channel stops while the channel holds the
    reservation of all eight engines."""
    return stall_holder(8, 45)


def test_stall_holder_four():
    """The consumer of a 4-slice channel stops while the channel holds the
    reservation of four engines."""
    return stall_holder(4, 46)


# Rewind after a failed completion write. The completion entry of frame
# REWIND_FAILED of channel 0 fails for good. The frame after it is narrow and
# starts at once, and the next one is 8-slice and waits at the head for the
# engines, which two backlogged channels of long 2-slice frames keep busy.
# The descriptors from there on take REWIND_HOLD cycles longer to read than
# the memory's latency, so the fetch that follows the narrow frame's
# admission is still in flight when the channel stops.
REWIND_FRAMES = 12
REWIND_FAILED = 3
REWIND_WIDE = REWIND_FAILED + 2
REWIND_HOLD = 5000


def test_rewind_stopped():
    """A channel stops on a completion write that fails for good while a
    descriptor fetch is in flight. The host disables it, waits for IDLE,
    rewinds DESC_CONSUMER to the frame after the failed one and enables it,
    and the frames from there run once each, in ring order."""
    def jobs():
        stopped = [FrameJob(picture(*((64, 512, 8) if k == REWIND_WIDE else (128, 64, 1)),
                                    9000 + k, "coarse")) for k in range(REWIND_FRAMES)]
        busy = [[FrameJob(picture(256, 256, 2, 9100 + 100 * c + k, "coarse")) for k in range(6)]
                for c in range(2)]
        return [ChannelJob(stopped)] + [ChannelJob(frames) for frames in busy]

    clean = build_system(jobs(), seed=47, fast=True)
    channel = clean.channels[0]
    entry_line = channel.ring_address(clean.outcomes[0][REWIND_FAILED].reservation) & ~63
    system = build_system(jobs(), seed=47, failing_lines=[entry_line], fast=True)
    first = system.outcomes[0]
    assert len(first) == REWIND_FAILED + 1, statuses(system)
    assert first[-1].status == WRITE and not first[-1].visible

    # After the rewind the frames from REWIND_FAILED + 1 on are placed from
    # the failed entry, which OUT_PRODUCER still points at
    rewound = dataclasses.replace(channel, desc_consumer=REWIND_FAILED + 1,
                                  out_producer=first[-1].reservation)
    second = run_channel(system.memory, rewound, REWIND_FRAMES - REWIND_FAILED - 1,
                         system.num_engines, system.max_width)
    assert all(o.status == OK and o.visible for o in second)
    system.outcomes[0] = first + second

    # Counts of retired frames depend on how many were discarded, and the
    # host clears WRITE_FAILED before the enable
    base = 0x100 + 0x80 * channel.index
    overrides = {offset: value for offset, value in expected_registers(rewound, second).items()
                 if offset in (base + 0x28, base + 0x3C, base + 0x60, base + 0x64)}
    overrides[base + 0x04] = 1
    system.register_overrides = overrides
    held = channel.descriptor_address(REWIND_WIDE + 1)
    return system, {"rewind_channel": 0, "hold_address": held,
                    "hold_bytes": channel.descriptor_address(REWIND_FRAMES - 1) + 32 - held,
                    "hold_cycles": REWIND_HOLD}


def uhd_picture(rows, seed):
    """3840-wide picture at about 255 bytes a CTU in four slices."""
    return picture(3840, 64 * rows, 4, seed, "uhd")


def throughput_system(rows, frames_per_channel, distinct):
    pictures = [uhd_picture(rows, 3000 + k) for k in range(distinct)]
    jobs = [ChannelJob([FrameJob(pictures[(c + k) % distinct])
                        for k in range(frames_per_channel)]) for c in range(16)]
    return build_system(jobs, seed=27, fast=True)


THROUGHPUT_OPTIONS = {"fixed_latency": 200, "backpressure": 20, "throughput_report": 1,
                      "throughput_least_milli": 10_000, "poll_interval": 400, "frame_bins": 1}


def test_throughput():
    """Sixteen backlogged channels of two 3840x512 frames each, in four slices
    of two CTU rows at 255 bytes a CTU, 200-cycle latency, 20 % backpressure.

    Admission stops after the fourth gang start, so the steady state runs
    from the second start to the fourth and holds a whole frame and the gap
    to the next one on both gangs, while twelve channels wait.
    """
    return throughput_system(8, 2, 2), {**THROUGHPUT_OPTIONS, "stop_admission": 4}


def test_throughput_full():
    """Sixteen channels of one whole 3840x2160 frame each, with the memory of
    the CI run, to the end of the run."""
    return throughput_system(34, 1, 2), dict(THROUGHPUT_OPTIONS)


# =============================================================================
# Preemption registers
# =============================================================================
# Register script lines: {kind, response, offset, data, mask}, kinds as the
# testbench's register_script task takes them
SCRIPT_WRITE = 0
SCRIPT_READ = 1
SCRIPT_POLL = 2
SCRIPT_RESET = 3
ALL_BITS = 0xFFFF_FFFF

CH_CONTROL = 0x00
CH_STATUS = 0x04
CH_WINDOW_BASE = 0x10
CH_WINDOW_LIMIT = 0x14
CH_DESC_BASE_LO = 0x18
CH_DESC_BASE_HI = 0x1C
CH_DESC_SIZE = 0x20
CH_OUT_BASE_LO = 0x2C
CH_OUT_BASE_HI = 0x30
CH_OUT_SIZE = 0x34
CH_SAVE_BASE = 0x68
CH_SUSPENDS = 0x6C
CH_PAST_END = 0x70
REG_PREEMPT_THRESHOLD = 0x020
REG_PAST_END = 0x024


def channel_register(channel, offset):
    return 0x100 + 0x80 * channel + offset


class RegisterScript:
    """Register accesses with their expected results from the register model."""

    def __init__(self, model):
        self.model = model
        self.lines = []

    def add(self, kind, response, offset, data, mask):
        self.lines.append(kind << 84 | response << 80 | offset << 64 | data << 32 | mask)

    def write(self, offset, value):
        self.add(SCRIPT_WRITE, self.model.write(offset, value), offset, value, 0)

    def read(self, offset, poll=False):
        value, response = self.model.read(offset)
        self.add(SCRIPT_POLL if poll else SCRIPT_READ, response, offset, value, ALL_BITS)

    def reset(self):
        self.model.reset()
        self.add(SCRIPT_RESET, 0, 0, 0, 0)

    def reset_values(self):
        self.read(REG_PREEMPT_THRESHOLD)
        for channel in range(self.model.num_channels):
            for offset in (CH_CONTROL, CH_STATUS, CH_SAVE_BASE, CH_SUSPENDS):
                self.channel_read(channel, offset)

    def channel_write(self, channel, offset, value):
        self.write(channel_register(channel, offset), value)

    def channel_read(self, channel, offset, poll=False):
        self.read(channel_register(channel, offset), poll)

    def configure(self, channel, window_base, window_limit, save_base, out_log2=12):
        """Window of the given granules, descriptor ring in its first granule
        and output ring from its second."""
        desc_base = window_base * GRANULE
        out_base = (window_base + 1) * GRANULE
        for offset, value in ((CH_WINDOW_BASE, window_base), (CH_WINDOW_LIMIT, window_limit),
                              (CH_DESC_BASE_LO, desc_base & 0xFFFF_FFFF),
                              (CH_DESC_BASE_HI, desc_base >> 32), (CH_DESC_SIZE, 4),
                              (CH_OUT_BASE_LO, out_base & 0xFFFF_FFFF),
                              (CH_OUT_BASE_HI, out_base >> 32), (CH_OUT_SIZE, out_log2),
                              (CH_SAVE_BASE, save_base)):
            self.channel_write(channel, offset, value)

    def control(self, channel, value):
        """CONTROL write, then CONTROL and STATUS read back."""
        self.channel_write(channel, CH_CONTROL, value)
        self.channel_read(channel, CH_CONTROL)
        self.channel_read(channel, CH_STATUS, poll=not value & ENABLE)

    def clear_status(self, channel):
        self.channel_write(channel, CH_STATUS, LOCKED | REFUSED)
        self.channel_read(channel, CH_STATUS, poll=True)


def preempt_register_script(model, channels):
    """Reset values, map ends, enable checks and PREEMPT changes on channels.

    Every channel is left disabled with PREEMPT 0 and no sticky STATUS bit.
    """
    script = RegisterScript(model)

    # Reset values
    script.read(0x008)
    script.reset_values()

    # Threshold, and the ends of both pages
    for value in (ALL_BITS, 0x8000_0001, 0x0000_1000, 0):
        script.write(REG_PREEMPT_THRESHOLD, value)
        script.read(REG_PREEMPT_THRESHOLD)
    script.write(REG_PAST_END, ALL_BITS)
    script.read(REG_PAST_END)
    script.read(0x0FC)
    script.read(REG_PREEMPT_THRESHOLD)
    last = model.num_channels - 1
    for channel in (channels[0], last):
        script.channel_read(channel, CH_SUSPENDS)
        script.channel_write(channel, CH_PAST_END, ALL_BITS)
        script.channel_read(channel, CH_PAST_END)
        script.channel_read(channel, 0x7C)
    script.channel_write(channels[0], CH_SUSPENDS, ALL_BITS)
    script.channel_read(channels[0], CH_SUSPENDS)
    # Address bits 1:0 are ignored
    script.read(REG_PREEMPT_THRESHOLD + 3)
    script.read(REG_PAST_END + 1)
    script.channel_read(channels[0], CH_SUSPENDS + 2)
    script.channel_read(channels[0], CH_PAST_END + 3)

    # Enable with PREEMPT against the save area: inside, at both edges, below
    # and above the window
    first = 0x0200_0000
    cases = [(5, ALL_BITS), (0, ENABLE | PREEMPT), (13, ENABLE | PREEMPT), (-1, ENABLE | PREEMPT),
             (14, ENABLE | PREEMPT), (16, ENABLE | PREEMPT)]
    for channel, (place, value) in zip(channels, cases):
        base = first + 0x100 * channel
        script.configure(channel, base, base + 15, base + place)
        script.channel_read(channel, CH_SAVE_BASE)
        script.control(channel, value)
    spare = channels[len(cases):]

    # A refused enable keeps the old PREEMPT bit, and a good area is then taken
    channel = spare[0]
    base = first + 0x100 * channel
    script.configure(channel, base, base + 15, base - 3)
    script.control(channel, PREEMPT)
    script.control(channel, ENABLE | PREEMPT)
    script.clear_status(channel)
    script.channel_write(channel, CH_SAVE_BASE, base)
    script.control(channel, ENABLE | PREEMPT)

    # Enabled without PREEMPT beside a bad area, then PREEMPT refused
    channel = spare[1]
    base = first + 0x100 * channel
    script.configure(channel, base, base + 15, base + 15)
    script.control(channel, ENABLE)
    script.control(channel, ENABLE | PREEMPT)
    script.clear_status(channel)
    script.control(channel, ENABLE | PREEMPT)
    script.clear_status(channel)

    # PREEMPT set and cleared while enabled, CFG writes locked, and a disable
    # that takes the written PREEMPT bit
    channel = spare[2]
    base = first + 0x100 * channel
    script.configure(channel, base, base + 15, base + 13)
    script.control(channel, ENABLE)
    script.control(channel, ENABLE | PREEMPT)
    script.control(channel, ENABLE)
    script.control(channel, ENABLE | PREEMPT)
    script.channel_write(channel, CH_SAVE_BASE, base + 7)
    script.channel_read(channel, CH_SAVE_BASE)
    script.channel_read(channel, CH_STATUS)
    script.channel_write(channel, CH_WINDOW_LIMIT, base + 1)
    script.channel_read(channel, CH_WINDOW_LIMIT)
    script.control(channel, ENABLE)
    script.control(channel, ENABLE | PREEMPT)
    script.control(channel, PREEMPT)
    script.clear_status(channel)
    script.control(channel, 0)

    # The other checks still refuse when the area is good
    channel = spare[3]
    base = first + 0x100 * channel
    script.configure(channel, base, base + 15, base + 2, out_log2=11)
    script.control(channel, ENABLE | PREEMPT)
    script.clear_status(channel)
    script.configure(channel, base + 15, base, base + 2)
    script.control(channel, PREEMPT)
    script.control(channel, ENABLE | PREEMPT)
    script.clear_status(channel)

    # The top of the address space, where SAVE_BASE + 2 passes 28 bits
    channel = spare[4]
    top = 0x0FFF_FFFF
    for save_base in (top - 2, top - 1, top, ALL_BITS):
        script.configure(channel, top - 15, top, save_base)
        script.channel_read(channel, CH_SAVE_BASE)
        script.control(channel, ENABLE | PREEMPT)
        script.control(channel, 0)
        script.clear_status(channel)

    # The bottom of the address space, where SAVE_BASE + 2 wraps past 28 bits
    channel = spare[5]
    for save_base in (0, 13, 14, top - 1, top):
        script.configure(channel, 0, 15, save_base)
        script.control(channel, ENABLE | PREEMPT)
        script.control(channel, 0)
        script.clear_status(channel)

    # A reset clears what the script wrote: an enabled channel with PREEMPT,
    # disabled ones with PREEMPT and with REFUSED, SAVE_BASE and the threshold
    script.write(REG_PREEMPT_THRESHOLD, 0x0BAD_F00D)
    script.control(spare[0], ENABLE | PREEMPT)
    script.control(spare[1], PREEMPT)
    script.control(spare[2], ENABLE | PREEMPT)
    script.reset()
    script.reset_values()

    # Leave every channel disabled, with PREEMPT 0 and no sticky bit
    for channel in channels:
        script.control(channel, 0)
        script.clear_status(channel)
    for channel in channels:
        if model.read(channel_register(channel, CH_STATUS))[0] != IDLE:
            raise AssertionError(f"channel {channel} is not left idle")
    return script.lines


def test_preempt_registers():
    """Preemption registers and enable rules, then frames on channels with
    PREEMPT set at PREEMPT_THRESHOLD 0 beside channels without it.

    Channels 0 and 3 run with PREEMPT, their save areas at the lower edge of
    channel 0's window and the upper edge of channel 3's, outside the other
    channels' data. Channel 1's SAVE_BASE lies outside its window, which
    does not matter without PREEMPT. The register script runs on channels 4
    to 15 first.
    """
    sizes = [[(320, 256, 2), (256, 320, 1), (192, 512, 4)],
             [(256, 256, 2), (320, 192, 1)],
             [(384, 256, 4), (192, 192, 1)],
             [(256, 384, 2), (192, 256, 1), (128, 576, 8)]]
    jobs = [ChannelJob([FrameJob(picture(w, h, s, 6100 + 10 * c + k))
                        for k, (w, h, s) in enumerate(frames)])
            for c, frames in enumerate(sizes)]
    system = build_system(jobs, seed=61, memory_base=MEMORY_BASE + SAVE_GRANULES * GRANULE,
                          fast=True)

    # Widen the outer windows over the save areas and run the model on them
    channels = list(system.channels)
    channels[0] = dataclasses.replace(channels[0],
                                      window_base=channels[0].window_base - SAVE_GRANULES)
    channels[3] = dataclasses.replace(channels[3],
                                      window_limit=channels[3].window_limit + SAVE_GRANULES)
    save_bases = {0: channels[0].window_base, 1: channels[0].window_base,
                  3: system.channels[3].window_limit + 1}
    preempt = {0, 3}
    for c in (0, 3):
        system.outcomes[c] = run_channel(system.memory, channels[c], len(jobs[c].frames),
                                         system.num_engines, system.max_width)
        assert all(o.status == OK for o in system.outcomes[c]), statuses(system, c)
    system.channels = channels
    system.memory_end += SAVE_GRANULES * GRANULE

    # Set-up writes in the usual order, with SAVE_BASE, the threshold and PREEMPT
    doorbells = [(o, v) for o, v in system.register_writes if o >= 0x100 and o % 0x80 == 0x24]
    writes = [(0x014, 0)]
    for channel in channels:
        writes.extend(channel.register_writes())
        if channel.index in save_bases:
            writes.append((channel_register(channel.index, CH_SAVE_BASE),
                           save_bases[channel.index]))
    writes.append((REG_PREEMPT_THRESHOLD, 0))
    writes.append((0x014, 0xFFFF_FFFF))
    for channel in channels:
        writes.append((channel_register(channel.index, CH_CONTROL),
                       ENABLE | (PREEMPT if channel.index in preempt else 0)))
    writes.append((0x00C, 1))
    system.register_writes = writes + doorbells

    # Expected registers of the frame channels, from the model after the set-up
    model = RegisterModel(16, system.num_engines, system.max_width)
    for offset, value in writes:
        model.write(offset, value)
    overrides = {REG_PREEMPT_THRESHOLD: model.read(REG_PREEMPT_THRESHOLD)[0]}
    for channel in channels:
        assert model.read(channel_register(channel.index, CH_STATUS))[0] == ENABLE
        for offset in (CH_CONTROL, CH_WINDOW_BASE, CH_WINDOW_LIMIT, CH_SAVE_BASE, CH_SUSPENDS):
            overrides[channel_register(channel.index, offset)] = model.read(
                channel_register(channel.index, offset))[0]
    system.register_overrides = overrides

    script = preempt_register_script(RegisterModel(16, system.num_engines, system.max_width),
                                     list(range(4, 16)))
    return system, {"register_script_lines": script, "backpressure": 10,
                    "lite_backpressure": 30}


# =============================================================================
# Suspension and resume
# =============================================================================
@dataclasses.dataclass
class PreemptCase:
    """Save areas and the model's boundary states of a preemption test.

    saves maps a frame's descriptor address to [(group, {offset: word})] for
    every usable boundary (group j <= G - 3) that the uninterrupted decode
    reaches. least maps (channel, frame index) to the suspensions that frame
    must show.
    """

    save_bases: dict
    saves: dict
    least: dict = dataclasses.field(default_factory=dict)


# The final engines of an 8-slice frame whose dense rows follow light ones
# wait out a ramp of 14 dense CTU-times, longer than the reset value of
# WATCHDOG_LIMIT, so the tests with such frames raise the limit
REG_WATCHDOG_LIMIT = 0x018
RAMP_WATCHDOG_LIMIT = 0x0040_0000

# Remaining declared bits a boundary needs per slice (interface specification,
# section 10.9)
REMAINING_BITS_PER_SLICE = 60_000


def remaining_bits(frame):
    """Sum of 8L - C over every partition of every slice of a FrameDecode."""
    total = 0
    for decoders in frame.decoders:
        for decoder in decoders:
            arith = decoder.arith
            consumed = arith.consumed if arith is not None and arith.initialized else 0
            total += 8 * decoder.length - consumed
    return total


def capturing_decode(saves):
    """A run_channel decode that records the save words of every boundary
    that the boundary rule may use.

    Group j qualifies when at least two groups follow it and the remaining
    declared bits can exceed 60,000 x S at the decision. The bit counts may
    be taken at any cycle from the request, which comes once partition 0 of
    the first engine has begun a CTU of group j. The final engine is then at
    least two CTUs into its row of group j - 1, so every partition has read
    at least its bits up to the end of group j - 2, whose remaining count
    bounds the decision's from above. A group whose bound fails is left out.
    """
    def decode(memory, descriptor, bin_cap, width_limit):
        frame = open_frame(memory, descriptor, bin_cap, width_limit)
        if isinstance(frame, FrameResult):
            return frame
        taken = []
        bounds = [remaining_bits(frame)] * 2
        for group in range(row_groups(frame.rows, frame.slices) - 2):
            if not frame.decode_rows((group + 1) * frame.slices):
                break
            if bounds[0] > REMAINING_BITS_PER_SLICE * frame.slices:
                state = capture_state(frame, group)
                taken.append((group, save_words(state, frame.width, width_limit)))
            bounds = [bounds[1], remaining_bits(frame)]
        frame.decode_rows(frame.rows)
        saves[descriptor.address] = taken
        return frame.result
    return decode


def tail_heavy(width, height, slices, seed, heavy_columns=5, light="typical"):
    """A picture whose last two row groups hold enough declared bits for
    every earlier boundary: their first heavy_columns CTUs of each row are
    dense, the rest and every earlier row light."""
    rows = (height + 63) // 64
    first_heavy = max(0, (row_groups(rows, slices) - 2) * slices)
    light_picture = picture(width, height, slices, seed, light)
    heavy_picture = picture(width, height, slices, seed + 1, "stress")
    ctus = {key: (heavy_picture if key[0] >= first_heavy and key[1] < heavy_columns
                  else light_picture).ctus[key] for key in light_picture.ctus}
    return Picture(width, height, slices, ctus, list(light_picture.context_words))


def preempt_system(jobs, preempt, seed, threshold=0, save_areas=None, num_engines=8,
                   max_width=8192, least=None, failing_lines=(), watchdog=None):
    """Channels of FrameJobs, with PREEMPT set on the channels of preempt.

    Each channel of save_areas (preempt when None) gets three granules of its
    own after the case's memory as its save area, and its window is widened
    to the end of that area. Those channels are decoded again by the model
    with every usable boundary's save recorded. threshold None leaves
    PREEMPT_THRESHOLD at its reset value.
    """
    system = build_system(jobs, num_engines=num_engines, max_width=max_width, seed=seed,
                          failing_lines=failing_lines, fast=True)
    save_areas = set(preempt if save_areas is None else save_areas)
    channels = list(system.channels)
    cursor = (system.memory_end + GRANULE - 1) // GRANULE * GRANULE
    case = PreemptCase({}, {}, dict(least or {}))
    for c in sorted(save_areas):
        case.save_bases[c] = cursor // GRANULE
        channels[c] = dataclasses.replace(channels[c],
                                          window_limit=case.save_bases[c] + SAVE_GRANULES - 1)
        cursor += SAVE_GRANULES * GRANULE
        system.outcomes[c] = run_channel(system.memory, channels[c], len(jobs[c].frames),
                                         num_engines, max_width, system.failing_lines,
                                         capturing_decode(case.saves))
    system.channels = channels
    system.memory_end = cursor

    doorbells = [(o, v) for o, v in system.register_writes if o >= 0x100 and o % 0x80 == 0x24]
    writes = [(0x014, 0)]
    for channel in channels:
        writes.extend(channel.register_writes())
        if channel.index in case.save_bases:
            writes.append((channel_register(channel.index, CH_SAVE_BASE),
                           case.save_bases[channel.index]))
    if threshold is not None:
        writes.append((REG_PREEMPT_THRESHOLD, threshold))
    if watchdog is not None:
        writes.append((REG_WATCHDOG_LIMIT, watchdog))
    writes.append((0x014, 0xFFFF_FFFF))
    for channel in channels:
        writes.append((channel_register(channel.index, CH_CONTROL),
                       ENABLE | (PREEMPT if channel.index in preempt else 0)))
    writes.append((0x00C, 1))
    system.register_writes = writes + doorbells
    return system, case


def frame_descriptor(system, channel, outcome):
    fields = unpack_descriptor(system.memory.read_bytes(
        system.channels[channel].descriptor_address(outcome.index), 32))
    return fields


def preempt_files(system, case, folder):
    """save.hex and preempt.hex, with frames numbered as in frames.hex."""
    lines = []
    frames = []
    number = 0
    for c, outcomes in enumerate(system.outcomes):
        for outcome in outcomes:
            fields = frame_descriptor(system, c, outcome)
            taken = case.saves.get(fields["address"], [])
            if c in case.save_bases and taken:
                least = case.least.get((c, outcome.index), 0)
                frames.append(number << 32 | least << 16 | taken[-1][0])
                for group, words in taken:
                    lines.extend(number << 80 | group << 64 | offset << 32 | word
                                 for offset, word in sorted(words.items()))
            number += 1
    write_hex(folder / "save.hex", lines, 24)
    write_hex(folder / "preempt.hex", frames, 12)
    return {"preempt_checks": 1, "save_words": len(lines), "preempt_frames": len(frames)}


def fail_outcome(outcome, status, location, slice_index=0):
    """The outcome of a frame that a save or resume failure ends."""
    outcome.status, outcome.partition, outcome.row, outcome.column = status, location, 0, 0
    outcome.slice = slice_index
    outcome.records = [[] for _ in outcome.records]
    outcome.ctus = [0] * len(outcome.ctus)


def competitor(count, seed, shape=(64, 512, 8), weight=4):
    """A channel of 8-slice frames, whose heads reserve every engine."""
    return ChannelJob([FrameJob(picture(*shape, seed + k, "coarse")) for k in range(count)],
                      weight=weight)


PREEMPT_OPTIONS = {"backpressure": 10, "suspensions_least": 1}


def test_preempt_basic():
    """Long 1-slice and 2-slice frames on a channel with PREEMPT set, at
    PREEMPT_THRESHOLD 0, beside a channel of 8-slice frames whose heads
    reserve every engine. Their last two row groups hold the declared bits
    that every earlier boundary needs. The 1-slice frame of 12 groups must
    be suspended at least twice, and at least one resume must land on other
    engines than its save."""
    long = [(256, 768, 1), (256, 1024, 2)]
    jobs = [ChannelJob([FrameJob(tail_heavy(w, h, s, 6500 + 10 * k))
                        for k, (w, h, s) in enumerate(long)]),
            competitor(4, 6600)]
    system, case = preempt_system(jobs, {0}, seed=65, least={(0, 0): 2, (0, 1): 1})
    assert all(s == OK for c in range(2) for s in statuses(system, c))
    return system, {**PREEMPT_OPTIONS, "preempt_case": case, "moved_least": 1}


def test_preempt_gangs():
    """Gangs of 1, 2, 4 and 8 suspended and resumed, each at least once.

    The 4-slice frame has 14 rows, so slices 2 and 3 end one row group
    before slices 0 and 1, and the 8-slice frame of 20 rows has slices that
    end in its second and in its third group. A 128x320 8-slice frame has
    fewer rows than slices and a 2-group frame has no usable boundary; any
    save at a group past G - 3 (a request in the last two groups) or one
    whose remaining declared bits were too few fails the save-area check.
    """
    frames = [tail_heavy(256, 384, 1, 6700), tail_heavy(256, 512, 2, 6710),
              tail_heavy(320, 896, 4, 6720), tail_heavy(320, 1280, 8, 6730),
              picture(128, 320, 8, 6740, "coarse"), picture(128, 256, 2, 6750, "coarse")]
    jobs = [ChannelJob([FrameJob(p) for p in frames]), competitor(4, 6800),
            ChannelJob([FrameJob(picture(64, 64, 1, 6900 + k, "coarse")) for k in range(3)])]
    system, case = preempt_system(jobs, {0}, seed=67, least={(0, k): 1 for k in range(4)},
                                  watchdog=RAMP_WATCHDOG_LIMIT)
    assert all(s == OK for c in range(3) for s in statuses(system, c))
    return system, {**PREEMPT_OPTIONS, "preempt_case": case}


def test_preempt_widths():
    """Frames 1920, 3840 and 8192 wide suspended and resumed, each at least
    once. The 8192-wide frame writes the line-buffer block of MAX_WIDTH 8192
    whole, and the 3840-wide 4-slice and 1920-wide 8-slice frames have their
    final engine end its row long after the first."""
    frames = [(3840, 384, 2, 5), (8192, 256, 1, 5), (3840, 768, 4, 4), (1920, 1088, 8, 7)]
    jobs = [ChannelJob([FrameJob(tail_heavy(w, h, s, 7000 + 10 * k, heavy, light="coarse"))
                        for k, (w, h, s, heavy) in enumerate(frames)]),
            competitor(4, 7100)]
    system, case = preempt_system(jobs, {0}, seed=70,
                                  least={(0, k): 1 for k in range(len(frames))},
                                  watchdog=RAMP_WATCHDOG_LIMIT)
    assert all(s == OK for c in range(2) for s in statuses(system, c))
    return system, {**PREEMPT_OPTIONS, "preempt_case": case}


# A channel whose work in the whole test stays below this threshold can never
# reach a deficit below -T
OFF_THRESHOLD = 400_000


def test_preempt_off():
    """No suspension: channel 0 has PREEMPT clear and long frames beside the
    8-slice channel, and channel 2 has PREEMPT set but sends so little work
    that its deficit stays above -T. Every result is exact and SUSPENDS of
    every channel reads 0."""
    jobs = [ChannelJob([FrameJob(tail_heavy(256, 512, s, 7200 + 10 * s)) for s in (1, 2)]),
            competitor(4, 7300),
            ChannelJob([FrameJob(picture(64, 512, 1, 7400 + k, "coarse")) for k in range(2)])]
    system, case = preempt_system(jobs, {2}, seed=72, threshold=OFF_THRESHOLD)
    assert all(s == OK for c in range(3) for s in statuses(system, c))
    # Channel 2's deficit can fall no further than the engine-cycles charged
    # to it, which the testbench holds below T
    return system, {"backpressure": 10, "preempt_case": case, "suspensions_most": 0,
                    "cycles_channel": 2, "cycles_limit": OFF_THRESHOLD}


def fields_width(system, fields):
    """Frame width from the header of the frame a descriptor points at."""
    return struct.unpack("<I", system.memory.read_bytes(fields["address"] + 8, 4))[0] & 0xFFFF


def poison_in_rows(system, case, channel, index, rows):
    """Poison a beat of slice 0 so that the frame fails with READ in one of
    the given CTU rows; returns that row. Partitions are tried longest first
    and beats from the middle of the rows out."""
    fields = frame_descriptor(system, channel, system.outcomes[channel][index])
    columns = (fields_width(system, fields) + 63) // 64
    table = system.memory.read_bytes(fields["address"] + 64, 40)
    for offset, length in sorted(struct.iter_unpack("<II", table), key=lambda entry: -entry[1]):
        base = fields["address"] + offset
        middle = base + length * (rows[0] + rows[-1]) // (2 * fields["rows"])
        for beat in sorted(range(base & ~31, base + length, 32), key=lambda b: abs(b - middle)):
            if beat < base:
                continue
            system.memory.poison_beat(beat)
            outcome = run_channel(system.memory, system.channels[channel],
                                  len(system.outcomes[channel]), system.num_engines,
                                  system.max_width, system.failing_lines,
                                  capturing_decode(case.saves))[index]
            if outcome.status == READ and outcome.row in rows:
                # The committed CTUs are those before the error's CTU
                # (Bitstream Format, section 8.2)
                assert outcome.ctus[0] == outcome.row * columns + outcome.column, outcome.ctus
                return outcome.row
            for address in range(beat, beat + 32):
                system.memory.poison.pop(address, None)
            if outcome.status == READ and outcome.row > rows[-1] + 2:
                break
    raise SystemExit(f"no beat fails the frame in rows {rows[0]} to {rows[-1]}")


def test_preempt_error_row():
    """A read error in a middle row of a 1-slice frame of 16 rows, suspended
    at the boundaries before it: the suspension requested in the error's row
    group is dropped and the frame ends with exactly its error."""
    jobs = [ChannelJob([FrameJob(tail_heavy(256, 1024, 1, 7500))]), competitor(4, 7600)]
    system, case = preempt_system(jobs, {0}, seed=75)
    row = poison_in_rows(system, case, 0, 0, range(4, 10))
    system.outcomes[0] = run_channel(system.memory, system.channels[0], 1, system.num_engines,
                                     system.max_width, system.failing_lines,
                                     capturing_decode(case.saves))
    outcome = system.outcomes[0][0]
    assert (outcome.status, outcome.row) == (READ, row), (outcome.status, outcome.row)
    return system, {**PREEMPT_OPTIONS, "preempt_case": case}


def test_preempt_save_error():
    """SLVERR on the line of slice 1's state block: the first save of the
    2-slice frame fails, and the frame retires with WRITE of slice 1."""
    jobs = [ChannelJob([FrameJob(tail_heavy(256, 768, 2, 7700))]), competitor(4, 7800)]
    system, case = preempt_system(jobs, {0}, seed=77)
    alternate = copy.deepcopy(system)
    area = case.save_bases[0] * GRANULE
    system.failing_lines.append(area + SAVE_STATE_OFFSET + SAVE_STATE_BYTES)
    alternate.failing_lines = list(system.failing_lines)
    fail_outcome(system.outcomes[0][0], WRITE, LOCATION_SLICE, 1)
    return system, {"backpressure": 10, "preempt_case": case, "alternate_system": alternate}


def test_preempt_restore_error():
    """SLVERR on the beat of slice 0's state block: the save completes, the
    resume's read of it fails, and the frame retires with RESTORE."""
    jobs = [ChannelJob([FrameJob(tail_heavy(256, 512, 1, 7900))]), competitor(4, 8000)]
    system, case = preempt_system(jobs, {0}, seed=79)
    alternate = copy.deepcopy(system)
    area = case.save_bases[0] * GRANULE
    system.memory.poison_beat(area + SAVE_STATE_OFFSET, READ)
    alternate.memory.poison_beat(area + SAVE_STATE_OFFSET, READ)
    fail_outcome(system.outcomes[0][0], RESTORE, LOCATION_FRAME)
    return system, {**PREEMPT_OPTIONS, "preempt_case": case, "alternate_system": alternate}


def test_preempt_disable():
    """ENABLE cleared once the channel's only frame is suspended: the frame
    resumes, retires and becomes visible before the channel reports IDLE,
    and the channel is enabled again."""
    jobs = [ChannelJob([FrameJob(tail_heavy(256, 512, 1, 8100))]), competitor(4, 8200)]
    system, case = preempt_system(jobs, {0}, seed=81)
    return system, {**PREEMPT_OPTIONS, "preempt_case": case, "suspension_scenario": 1,
                    "scenario_channel": 0}


def test_preempt_run_clear():
    """RUN cleared once a frame is suspended: no frame resumes for 20,000
    cycles and the channel stays busy; with RUN set again every frame
    finishes."""
    jobs = [ChannelJob([FrameJob(tail_heavy(256, 512, s, 8300 + 10 * s)) for s in (1, 2)]),
            competitor(4, 8400)]
    system, case = preempt_system(jobs, {0}, seed=83)
    return system, {**PREEMPT_OPTIONS, "preempt_case": case, "suspension_scenario": 2,
                    "scenario_channel": 0}


TESTS = {
    "top_e1_frames": test_e1_frames,
    "top_e8_frames": test_e8_frames,
    "top_synthetic": test_synthetic,
    "top_pattern": test_pattern,
    "top_all_skip": test_all_skip,
    "top_odd_sizes": test_odd_sizes,
    "top_status_desc": test_status_desc,
    "top_status_header": test_status_header,
    "top_status_stream": test_status_stream,
    "top_budget": test_budget,
    "top_write_error": test_write_error,
    "top_watchdog": test_watchdog,
    "top_reset": test_reset,
    "top_random_init": test_random_init,
    "top_reset_first_access": test_reset_first_access,
    "top_reset_pulses": test_reset_pulses,
    "top_ring_wrap": test_ring_wrap,
    "top_e1c1w1920": test_e1c1w1920,
    "top_e2c3w4100": test_e2c3w4100,
    "top_e3c4w2000": test_e3c4w2000,
    "top_e4c16w8192": test_e4c16w8192,
    "top_e6c3w1920": test_e6c3w1920,
    "top_e8c16w8192": test_e8c16w8192,
    "top_e2c4_frames": test_e2c4_frames,
    "top_last_ctu_full": test_last_ctu_full,
    "top_out_of_order": test_out_of_order,
    "top_ctx_two_gangs": test_ctx_two_gangs,
    "top_ctx_eight_gangs": test_ctx_eight_gangs,
    "top_reset_busy": test_reset_busy,
    "top_fairness": test_fairness,
    "top_fairness_full": test_fairness_full,
    "top_wait_wide": test_wait_wide,
    "top_wide_header_errors": test_wide_header_errors,
    "top_wide_long_streams": test_wide_long_streams,
    "top_credit_fetching": test_credit_fetching,
    "top_desc_flood": test_desc_flood,
    "top_disable_reserved": test_disable_reserved,
    "top_dense_ctu": test_dense_ctu,
    "top_isolation": test_isolation,
    "top_isolation_paced": test_isolation_paced,
    "top_isolation_loaded": test_isolation_loaded,
    "top_stall_holder_eight": test_stall_holder_eight,
    "top_stall_holder_four": test_stall_holder_four,
    "top_rewind_stopped": test_rewind_stopped,
    "top_throughput": test_throughput,
    "top_throughput_full": test_throughput_full,
    "top_preempt_registers": test_preempt_registers,
    "top_preempt_basic": test_preempt_basic,
    "top_preempt_gangs": test_preempt_gangs,
    "top_preempt_widths": test_preempt_widths,
    "top_preempt_off": test_preempt_off,
    "top_preempt_error_row": test_preempt_error_row,
    "top_preempt_save_error": test_preempt_save_error,
    "top_preempt_restore_error": test_preempt_restore_error,
    "top_preempt_disable": test_preempt_disable,
    "top_preempt_run_clear": test_preempt_run_clear,
    "top_poisoned_reads": test_poisoned_reads,
    "top_watchdog_wavefront": test_watchdog_wavefront,
    "top_write_abort": test_write_abort,
    "top_desc_weight_zero": test_desc_weight_zero,
    "top_reset_one_edge": test_reset_one_edge,
    "top_reset_after_answer": test_reset_after_answer,
    "top_reset_after_answer_e1": test_reset_after_answer_e1,
    "top_reset_mid_traffic": cases_reset_traffic.test_reset_mid_traffic,
    "top_reset_mid_traffic_e1": cases_reset_traffic.test_reset_mid_traffic_e1,
    # One-edge resets in mid-traffic with every checker bound
    "top_reset_one_edge_busy": cases_reset_sweep.test_reset_one_edge_busy,
    "top_reset_one_edge_pulses": cases_reset_sweep.test_reset_one_edge_pulses,
    "top_reset_one_edge_e6c3w1920": cases_reset_sweep.test_reset_one_edge_e6c3w1920,
    "top_reset_one_edge_e3c4w2000": cases_reset_sweep.test_reset_one_edge_e3c4w2000,
    "top_reset_one_edge_e4c16w8192": cases_reset_sweep.test_reset_one_edge_e4c16w8192,
    # Bin cap, header and stop-point rules at the ports
    "top_bincap_merge_index": cases_stream_rules.test_bincap_merge_index,
    "top_bincap_sweep": cases_stream_rules.test_bincap_sweep,
    "top_header_last_slice": cases_stream_rules.test_header_last_slice,
    "top_header_table_sweep": cases_stream_rules.test_header_table_sweep,
    "top_partition1_stop": cases_stream_rules.test_partition1_stop,
}


# =============================================================================
# Writing
# =============================================================================
def frame_files(system):
    entries = []
    regions = []
    for outcomes in system.outcomes:
        for outcome in outcomes:
            entries.append(sum(w << (32 * k) for k, w in enumerate(outcome.entry_words())))
            starts = [start & 0xFFFF_FFFF for start, _ in outcome.regions] + [0] * 8
            regions.append(sum(w << (32 * k) for k, w in enumerate(starts[:8])))
    return entries, regions


def write_hex(path, values, digits):
    with open(path, "w") as handle:
        handle.write(f"// {path.name}, {len(values)} values\n")
        handle.writelines(f"{v:0{digits}x}\n" for v in values)


# The test runner copies files only, so a second case goes beside the first
REFERENCE_PREFIX = "reference_"
ALTERNATE_PREFIX = "alternate_"


def write_case_files(system, folder, prefix=""):
    with tempfile.TemporaryDirectory(dir=folder) as scratch:
        write_case(system, scratch)
        entries, regions = frame_files(system)
        write_hex(Path(scratch) / "entries.hex", entries, 128)
        write_hex(Path(scratch) / "regions.hex", regions, 64)
        write_hex(Path(scratch) / "bins.hex",
                  [o.bins for outcomes in system.outcomes for o in outcomes], 16)
        for item in Path(scratch).iterdir():
            item.replace(folder / (prefix + item.name))


def cycle_limit(system):
    bins = sum(o.bins for outcomes in system.outcomes for o in outcomes)
    frames = sum(len(outcomes) for outcomes in system.outcomes)
    return 200_000 + 4 * bins + 20_000 * frames


def main(argv):
    if len(argv) not in (2, 3):
        raise SystemExit(__doc__)
    folder = Path(argv[1])
    name = argv[2] if len(argv) == 3 else folder.resolve().parent.name
    if name not in TESTS:
        raise SystemExit(f"gen.py: unknown test {name}; known: {', '.join(TESTS)}")
    system, options = TESTS[name]()
    reference = options.pop("reference_system", None)
    script = options.pop("register_script_lines", None)
    preempt = options.pop("preempt_case", None)
    alternate = options.pop("alternate_system", None)

    folder.mkdir(parents=True, exist_ok=True)
    write_case_files(system, folder)
    if reference is not None:
        write_case_files(reference, folder, REFERENCE_PREFIX)
    if script is not None:
        write_hex(folder / "register_script.hex", script, 22)
        options["register_script"] = len(script)
    if preempt is not None:
        options.update(preempt_files(system, preempt, folder))
    if alternate is not None:
        write_case_files(alternate, folder, ALTERNATE_PREFIX)
        options["alternate_case"] = 1

    values = dict(OPTIONS)
    values["engines"] = system.num_engines
    values.update(options)
    if not values["cycle_limit"]:
        values["cycle_limit"] = cycle_limit(system)
    with open(folder / "tb.cfg", "w") as handle:
        for key, value in values.items():
            handle.write(f"{key} {value}\n")

    for c, outcomes in enumerate(system.outcomes):
        for o in outcomes:
            where = "" if o.status == OK else (f" location {o.partition} row {o.row}"
                                               f" column {o.column} slice {o.slice}")
            print(f"{name}: channel {c} frame {o.index} tag {o.tag:#x}"
                  f" {STATUS_NAMES[o.status]}{where}, size {o.size},"
                  f" records {[len(r) for r in o.records]}{'' if o.visible else ', not visible'}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
