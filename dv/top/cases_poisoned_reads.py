# =============================================================================
# cases_poisoned_reads.py
# Poisoned stream beats inside partition substreams
# =============================================================================

import struct

from dv.model.casefile import ChannelJob, FrameJob
from dv.model.errors import READ
from dv.model.generate import generate_picture
from dv.model.ring import run_channel

# (width, height, slices): 5 to 10 CTU rows, one and two slices
POISONED_SHAPES = ((192, 320, 1), (256, 448, 1), (128, 640, 1),
                   (192, 384, 2), (256, 576, 2), (128, 640, 2))

# Beat positions, a quarter to three quarters into the substream
POISONED_FRACTIONS = (0.25, 0.375, 0.5, 0.625, 0.75)

BEAT_BYTES = 32
TABLE_OFFSET = 64


def poisoned_frames():
    """A 1-slice and a 2-slice frame for each partition, as (width, height,
    slices, slice to poison, partition, fraction)."""
    frames = []
    for partition in range(5):
        for k, slices in enumerate((1, 2)):
            width, height, _ = POISONED_SHAPES[3 * k + (partition + k) % 3]
            frames.append((width, height, slices, partition % slices, partition,
                           POISONED_FRACTIONS[(partition + 2 * k) % len(POISONED_FRACTIONS)]))
    return frames


def test_poisoned_reads():
    """SLVERR beats in every partition of 1- and 2-slice frames of 5 to 10
    rows, a quarter to three quarters into the substream, on a channel with
    PREEMPT set. Each frame ends with READ at the CTU whose decode first
    reads the beat, and the CTUs before it committed."""
    # gen.py runs as a script and imports this module, so its helpers are
    # taken at the call
    from dv.top.gen import capturing_decode, frame_descriptor, preempt_system

    shapes = poisoned_frames()
    frames = [FrameJob(generate_picture(width, height, slices, seed=9100 + k, params="fine"))
              for k, (width, height, slices, _, _, _) in enumerate(shapes)]
    system, case = preempt_system([ChannelJob(frames)], {0}, seed=91)
    for outcome, (_, _, slices, slice_index, partition, fraction) in zip(system.outcomes[0],
                                                                          shapes):
        fields = frame_descriptor(system, 0, outcome)
        table = system.memory.read_bytes(fields["address"] + TABLE_OFFSET, 8 * 5 * slices)
        offset, length = list(struct.iter_unpack("<II", table))[5 * slice_index + partition]
        # Partitions start on 64-byte lines, so the beats of the middle half
        # are found from the substream's start
        middle = [b for b in range(0, length, BEAT_BYTES) if length <= 4 * b <= 3 * length]
        assert middle, (outcome.index, slice_index, partition, length)
        beat = min(middle, key=lambda b: abs(b - length * fraction))
        system.memory.poison_beat(fields["address"] + offset + beat)
    system.outcomes[0] = run_channel(system.memory, system.channels[0], len(frames),
                                     system.num_engines, system.max_width, system.failing_lines,
                                     capturing_decode(case.saves))
    for outcome, (_, _, _, slice_index, partition, _) in zip(system.outcomes[0], shapes):
        seen = (outcome.status, outcome.partition, outcome.slice)
        assert seen == (READ, partition, slice_index), (outcome.index, seen, outcome.detail)
    return system, {"backpressure": 10, "preempt_case": case}
