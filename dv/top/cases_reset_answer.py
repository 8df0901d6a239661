# =============================================================================
# cases_reset_answer.py
# Top-level cases of the reset after a completion answer
# =============================================================================
"""Cases of the top-level tests that reset the block for one edge just after
a completion entry's write response.

Each test function returns the reference model's system and the testbench
options, as the tests of gen.py do.
"""

from dv.model.casefile import ChannelJob, FrameJob, build_system
from dv.model.errors import OK
from dv.top.cases_system_rules import picture, statuses

# Trials of the reset, each at one of four edges after the answer
TRIALS = 16

# Cycles from the start of a trial's traffic to its first completion answer
ANSWER_LIMIT = 20000

# Channels that run frames, at most
CHANNELS_MOST = 4


def answer_jobs(channels, slices_most, seed):
    """Three short frames a channel of one or two CTU rows, the two-row frame
    in up to slices_most slices."""
    return [ChannelJob([FrameJob(picture(128, 64 * (1 + k % 2), min(1 + k % 2, slices_most),
                                         seed + 4 * c + k, "coarse"))
                        for k in range(3)]) for c in range(channels)]


def answer_options(system):
    assert all(status == OK for c in range(len(system.outcomes))
               for status in statuses(system, c))
    return {"engines": system.num_engines, "reset_after_answer": TRIALS,
            "reset_answer_limit": ANSWER_LIMIT, "read_latency_min": 20,
            "read_latency_max": 120, "write_latency_min": 20, "write_latency_max": 120,
            "backpressure": 10}


# =============================================================================
# One-edge reset right after a completion answer
# =============================================================================
def test_reset_after_answer():
    """Four channels on the default build. Each trial starts the traffic and
    holds rst_n low at one edge 1 to 4 edges after the first completion
    entry's OKAY write response, then the whole case runs from the start."""
    system = build_system(answer_jobs(CHANNELS_MOST, 2, 9500), seed=65, fast=True)
    return system, answer_options(system)


def test_reset_after_answer_e1():
    """The same trials with one channel of one-slice frames on the build with
    one engine, one channel and MAX_WIDTH 1920."""
    system = build_system(answer_jobs(1, 1, 9520), num_engines=1, max_width=1920, seed=66,
                          fast=True)
    return system, answer_options(system)
