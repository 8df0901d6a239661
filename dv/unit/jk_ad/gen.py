#!/usr/bin/env python3
# =============================================================================
# gen.py
# Vectors of the arithmetic decoder unit test
# =============================================================================

import random
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))

from dv.model.arith import ArithDecoder, ArithEncoder, ContextState  # noqa: E402
from dv.model.errors import DecodeError, OVERRUN, READ, SYNTAX, TERMINATE, WINDOW  # noqa: E402

SEED = 0x4A4B4144
BANK_DEPTH = 128

KIND_CONTEXT = 0
KIND_BYPASS = 1
KIND_TERMINATE = 2
KIND_INIT = 3

# Case flags: bits past the end delivered as valid, a window that is always
# full, and requests back to back with no request left waiting
FLAG_PAST_END_VALID = 1
FLAG_FULL_WINDOW = 2
FLAG_THROUGHPUT = 4

# A case without a restore holds this restore index
NO_RESTORE = 0xFFFF


# -----------------------------------------------------------------------------
# Bank word of a context (layout of the decoder's bank)
# -----------------------------------------------------------------------------
def bank_word(state):
    m = (state.p0 >> 9) + (state.p1 >> 9)
    mps = 1 if m >= 64 else 0
    q = 127 - m if mps else m
    q_half = q >> 1
    return (state.p0 | state.p1 << 15 | state.s0 << 30 | state.s1 << 34
            | mps << 38 | q_half << 39)


def image_word(rng, estimate=None, shifts=None, shift_range=(1, 10)):
    if estimate is None:
        estimate = rng.randrange(32768)
    if shifts is None:
        shifts = (rng.randint(*shift_range), rng.randint(*shift_range))
    return estimate | shifts[0] << 16 | shifts[1] << 20 | rng.randrange(256) << 24


def random_image(rng, shift_range=(1, 10)):
    words = []
    for _ in range(BANK_DEPTH):
        roll = rng.random()
        if roll < 0.1:
            estimate = rng.choice([0, 1, 511, 512, 16383, 16384, 32255, 32256, 32767])
        else:
            estimate = None
        words.append(image_word(rng, estimate, shift_range=shift_range))
    return words


# -----------------------------------------------------------------------------
# Streams
# -----------------------------------------------------------------------------
class Case:
    """A restore index r suspends the decoder before request r, which is the
    INIT that a resumed partition issues and which then reads nothing.
    restore_values gives the range and offset that the testbench restores
    where the decoder holds none of its own (a zero-length partition)."""

    def __init__(self, image, data, length, requests, flags=0, poison=None, extra=0,
                 restore_at=NO_RESTORE, restore_reset=0, restore_values=None):
        self.image = image
        self.data = bytes(data)
        self.length = length
        self.requests = requests
        self.flags = flags
        self.poison = dict(poison or {})
        self.extra = extra
        self.restore_at = restore_at
        self.restore_reset = restore_reset
        self.restore_values = restore_values or (0, 0)


def encode(image, ops, terminate=True):
    """Encodes ops with the model's encoder; returns the substream."""
    states = [ContextState.from_word(word) for word in image]
    encoder = ArithEncoder()
    for op in ops:
        if op[0] == KIND_CONTEXT:
            encoder.encode_context(states[op[1]], op[2])
        elif op[0] == KIND_BYPASS:
            encoder.encode_bypass_bits(op[2], op[1])
        else:
            encoder.encode_terminate(op[1])
    if terminate:
        encoder.encode_terminate(1)
    return encoder.finish()


def ops_to_requests(ops, terminate=True):
    requests = [(KIND_INIT, 0, 0)]
    for op in ops:
        if op[0] == KIND_CONTEXT:
            requests.append((KIND_CONTEXT, op[1], 1))
        elif op[0] == KIND_BYPASS:
            requests.append((KIND_BYPASS, 0, op[1]))
        else:
            requests.append((KIND_TERMINATE, 0, 1))
    if terminate:
        requests.append((KIND_TERMINATE, 0, 1))
    return requests


def probability_one(state):
    return (state.p0 + state.p1) / 65536.0


def random_ops(rng, image, count, contexts=None, same=0.3, bypass=0.2, follow=0.7):
    """Random context and bypass bins; context bins mostly follow their estimate."""
    states = [ContextState.from_word(word) for word in image]
    contexts = contexts or list(range(BANK_DEPTH))
    ops = []
    previous = rng.choice(contexts)
    for _ in range(count):
        if rng.random() < bypass:
            bins = rng.randint(1, 4)
            ops.append((KIND_BYPASS, bins, rng.randrange(1 << bins)))
            continue
        index = previous if rng.random() < same else rng.choice(contexts)
        previous = index
        if rng.random() < follow:
            value = 1 if rng.random() < probability_one(states[index]) else 0
        else:
            value = rng.randrange(2)
        ops.append((KIND_CONTEXT, index, value))
        # Keep the estimates in step so that later bins follow them
        state = states[index]
        if value:
            state.p0 += (32767 - state.p0) >> state.s0
            state.p1 += (32767 - state.p1) >> state.s1
        else:
            state.p0 -= state.p0 >> state.s0
            state.p1 -= state.p1 >> state.s1
    return ops


def random_requests(rng, count):
    requests = [(KIND_INIT, 0, 0)]
    for _ in range(count):
        roll = rng.random()
        if roll < 0.7:
            requests.append((KIND_CONTEXT, rng.randrange(BANK_DEPTH), 1))
        elif roll < 0.97:
            requests.append((KIND_BYPASS, 0, rng.randint(1, 4)))
        else:
            requests.append((KIND_TERMINATE, 0, 1))
    requests.append((KIND_TERMINATE, 0, 1))
    return requests


# -----------------------------------------------------------------------------
# Expected results from the reference decoder
# -----------------------------------------------------------------------------
def expected_results(case):
    """Results of the uninterrupted decode. The INIT at the restore index
    reads nothing, and the state the decoder holds there is returned as
    (R, V, C)."""
    decoder = ArithDecoder(case.data, case.length, case.poison)
    states = [ContextState.from_word(word) for word in case.image]
    results = []
    failed = False
    saved = (decoder.range, decoder.offset, decoder.consumed)
    for index, (kind, context, count) in enumerate(case.requests):
        if index == case.restore_at:
            saved = (decoder.range, decoder.offset, decoder.consumed)
        try:
            if kind == KIND_INIT and index == case.restore_at:
                results.append((0, 0, 0, 0))
            elif kind == KIND_INIT:
                decoder.init()
                results.append((0, 0, 0, 0))
            elif kind == KIND_CONTEXT:
                results.append((decoder.decode_context(states[context]), 1, 0, 0))
            elif kind == KIND_BYPASS:
                results.append((decoder.decode_bypass_bits(count), count, 0, 0))
            else:
                results.append((decoder.decode_terminate(), 1, 0, 0))
        except DecodeError as error:
            results.append((0, count if kind != KIND_INIT else 0, 1, error.status))
            failed = True
            break
    case.saved = saved
    return results, states, failed


def restored_results(case):
    """Results of a decoder restored from the saved state at the restore
    index, on a fresh copy of the contexts as they stood there. They must
    equal the uninterrupted decode from that point."""
    first = ArithDecoder(case.data, case.length, case.poison)
    states = [ContextState.from_word(word) for word in case.image]
    results = []
    decoder = first
    for index, (kind, context, count) in enumerate(case.requests):
        if index == case.restore_at:
            decoder = ArithDecoder(case.data, case.length, case.poison)
            decoder.restore(first.range, first.offset, first.consumed)
            states = [state.copy() for state in states]
            results.append((0, 0, 0, 0))
            continue
        if kind == KIND_INIT:
            decoder.init()
            results.append((0, 0, 0, 0))
        elif kind == KIND_CONTEXT:
            results.append((decoder.decode_context(states[context]), 1, 0, 0))
        elif kind == KIND_BYPASS:
            results.append((decoder.decode_bypass_bits(count), count, 0, 0))
        else:
            results.append((decoder.decode_terminate(), 1, 0, 0))
    return results


def lps_points(case):
    """Request indices of context bins decoded as an LPS that renormalized."""
    decoder = ArithDecoder(case.data, case.length, case.poison)
    states = [ContextState.from_word(word) for word in case.image]
    points = []
    for index, (kind, context, count) in enumerate(case.requests):
        if kind == KIND_INIT:
            decoder.init()
        elif kind == KIND_CONTEXT:
            before = decoder.consumed
            range_before = decoder.range
            decoder.decode_context(states[context])
            if decoder.consumed - before >= 2 or (decoder.consumed > before and
                                                  decoder.range < range_before):
                points.append(index)
        elif kind == KIND_BYPASS:
            decoder.decode_bypass_bits(count)
        else:
            decoder.decode_terminate()
    return points


def check_roundtrip(ops, results):
    """An encoded stream must decode to the bins that were encoded."""
    decoded = results[1:1 + len(ops)]
    for op, result in zip(ops, decoded):
        if result[2]:
            raise SystemExit(f"reference decoder failed on an encoded stream: {result}")
        if op[0] == KIND_CONTEXT and result[0] != op[2]:
            raise SystemExit("reference decoder disagrees with its encoder")
        if op[0] == KIND_BYPASS and result[0] != op[2]:
            raise SystemExit("reference decoder disagrees with its encoder on bypass bins")


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def build_cases(rng):
    cases = []

    def stream_case(image, ops, flags=0, tail=b"", length_change=0, poison=None,
                    roundtrip=True, extra=0):
        data = encode(image, ops) + tail
        length = len(data) + length_change
        case = Case(image, data, length, ops_to_requests(ops), flags, poison, extra)
        if roundtrip and not tail and not length_change and not poison:
            results, _, _ = expected_results(case)
            check_roundtrip(ops, results)
        cases.append(case)
        return case

    # Random streams mixing context and bypass bins
    for index in range(40):
        image = random_image(rng)
        pool = rng.sample(range(BANK_DEPTH), rng.choice([4, 16, 128]))
        ops = random_ops(rng, image, rng.randint(20, 400), pool)
        flags = rng.choice([0, 0, FLAG_PAST_END_VALID, FLAG_FULL_WINDOW])
        stream_case(image, ops, flags)

    # Bypass runs of every count
    for bins in range(1, 5):
        image = random_image(rng)
        ops = [(KIND_BYPASS, bins, rng.randrange(1 << bins)) for _ in range(120)]
        stream_case(image, ops, FLAG_FULL_WINDOW | FLAG_THROUGHPUT)
        stream_case(image, ops)
    image = random_image(rng)
    ops = []
    for _ in range(200):
        bins = rng.randint(1, 4)
        ops.append((KIND_BYPASS, bins, rng.randrange(1 << bins)))
    stream_case(image, ops, FLAG_FULL_WINDOW | FLAG_THROUGHPUT)

    # Long runs on one context, back to back
    for shifts in [(1, 1), (4, 7), (10, 10), (0, 0), (15, 15), (0, 15)]:
        image = random_image(rng)
        context = rng.randrange(BANK_DEPTH)
        image[context] = image_word(rng, rng.randrange(32768), shifts)
        ops = random_ops(rng, image, 300, [context], same=1.0, bypass=0.0,
                         follow=rng.choice([0.5, 0.9, 1.0]))
        stream_case(image, ops, FLAG_FULL_WINDOW | FLAG_THROUGHPUT)
        stream_case(image, ops)

    # Two contexts alternating, and runs mixed with bypass, back to back
    image = random_image(rng)
    pair = rng.sample(range(BANK_DEPTH), 2)
    ops = random_ops(rng, image, 300, pair, same=0.0, bypass=0.0, follow=0.6)
    stream_case(image, ops, FLAG_FULL_WINDOW | FLAG_THROUGHPUT)
    ops = random_ops(rng, image, 300, pair, same=0.5, bypass=0.3, follow=0.6)
    stream_case(image, ops, FLAG_FULL_WINDOW | FLAG_THROUGHPUT)

    # Renormalization extremes: q = 0 (six-shift LPS), q = 63 and q = 62
    for estimate in (0, 1, 511, 32767, 32256, 16384, 16383, 16895):
        image = random_image(rng)
        contexts = rng.sample(range(BANK_DEPTH), 4)
        for context in contexts:
            image[context] = image_word(rng, estimate, (15, 15))
        ops = []
        for _ in range(200):
            if rng.random() < 0.15:
                bins = rng.randint(1, 4)
                ops.append((KIND_BYPASS, bins, rng.randrange(1 << bins)))
            else:
                ops.append((KIND_CONTEXT, rng.choice(contexts), rng.randrange(2)))
        stream_case(image, ops, rng.choice([0, FLAG_FULL_WINDOW]))
        # LPS after LPS on q = 0, each shifting six
        ops = [(KIND_CONTEXT, contexts[0], 1 if estimate < 16384 else 0) for _ in range(60)]
        stream_case(image, ops, FLAG_FULL_WINDOW | FLAG_THROUGHPUT)

    # Terminate: a bin of 0 inside the stream, and a length that is too long
    for _ in range(4):
        image = random_image(rng)
        ops = random_ops(rng, image, rng.randint(5, 60))
        ops.insert(rng.randrange(len(ops) + 1), (KIND_TERMINATE, 0))
        stream_case(image, ops, roundtrip=False, extra=rng.randint(0, 3))
    for tail in (b"\x00", b"\x00\x00", b"\x55"):
        image = random_image(rng)
        ops = random_ops(rng, image, rng.randint(0, 60))
        stream_case(image, ops, rng.choice([0, FLAG_PAST_END_VALID]), tail=tail)
    # Shortest stream: the terminate bin alone
    stream_case(random_image(rng), [])

    # OVERRUN: truncated lengths
    for _ in range(12):
        image = random_image(rng)
        ops = random_ops(rng, image, rng.randint(10, 200))
        data = encode(image, ops)
        cut = rng.randint(1, len(data) - 1)
        flags = rng.choice([0, FLAG_PAST_END_VALID, FLAG_FULL_WINDOW])
        cases.append(Case(image, data, cut, ops_to_requests(ops), flags, extra=rng.randint(0, 3)))
    # Lengths of one byte: the initialization itself overruns
    cases.append(Case(random_image(rng), b"\x12", 1, [(KIND_INIT, 0, 0)]))

    # Poisoned bytes
    for index in range(12):
        image = random_image(rng)
        ops = random_ops(rng, image, rng.randint(10, 200))
        data = encode(image, ops)
        status = WINDOW if index % 2 else READ
        poison = {rng.randrange(len(data)): status}
        if index % 3 == 0:
            poison[rng.randrange(len(data))] = READ if status == WINDOW else WINDOW
        cases.append(Case(image, data, len(data), ops_to_requests(ops),
                          rng.choice([0, FLAG_FULL_WINDOW]), poison, extra=rng.randint(0, 3)))
    # Poison in the initial offset, and poison past the end (OVERRUN wins)
    image = random_image(rng)
    data = encode(image, random_ops(rng, image, 30))
    cases.append(Case(image, data, len(data), [(KIND_INIT, 0, 0)], 0, {1: WINDOW}))
    cases.append(Case(image, data + b"\x00", len(data), random_requests(rng, 40),
                      FLAG_PAST_END_VALID, {len(data): READ}))

    # Zero-length partitions
    cases.append(Case(random_image(rng), b"", 0, [(KIND_INIT, 0, 0)]))
    cases.append(Case(random_image(rng), b"", 0, [(KIND_CONTEXT, 5, 1)]))
    cases.append(Case(random_image(rng), b"", 0, [(KIND_BYPASS, 0, 3)]))
    cases.append(Case(random_image(rng), b"", 0, [(KIND_TERMINATE, 0, 1)]))

    # Initial offsets of 510 and 511, and 509
    for first in (b"\xff\x00", b"\xff\x80", b"\xfe\x80"):
        data = first + bytes(rng.randrange(256) for _ in range(8))
        cases.append(Case(random_image(rng), data, len(data), random_requests(rng, 20)))

    # Random start states: random bytes and random requests
    for _ in range(40):
        length = rng.randint(2, 120)
        data = bytes(rng.randrange(256) for _ in range(length))
        image = random_image(rng, shift_range=(0, 15))
        flags = rng.choice([0, FLAG_PAST_END_VALID, FLAG_FULL_WINDOW])
        cases.append(Case(image, data, length, random_requests(rng, rng.randint(10, 300)),
                          flags, extra=rng.randint(0, 3)))

    # Restores: the decoder is suspended between two requests, restored from
    # its read-out with the bit feeder restarted at C, and the rest must
    # decode as without the suspension. The point is right after the INIT,
    # right after an LPS that renormalized, or anywhere.
    for index in range(90):
        image = random_image(rng)
        pool = rng.sample(range(BANK_DEPTH), rng.choice([4, 16, 128]))
        ops = random_ops(rng, image, rng.randint(10, 300), pool,
                         follow=rng.choice([0.5, 0.7, 0.9]))
        data = encode(image, ops)
        requests = ops_to_requests(ops)
        probe = Case(image, data, len(data), requests)
        choice = index % 3
        if choice == 0:
            point = 0
        elif choice == 1:
            points = lps_points(probe)
            point = rng.choice(points) if points else rng.randrange(len(requests) - 1)
        else:
            point = rng.randrange(len(requests) - 1)
        requests = requests[:point + 1] + [(KIND_INIT, 0, 0)] + requests[point + 1:]
        flags = rng.choice([0, 0, FLAG_PAST_END_VALID, FLAG_FULL_WINDOW,
                            FLAG_FULL_WINDOW | FLAG_THROUGHPUT])
        case = Case(image, data, len(data), requests, flags, restore_at=point + 1,
                    restore_reset=rng.randrange(2))
        results, _, failed = expected_results(case)
        if failed or restored_results(case) != results:
            raise SystemExit("reference decoder differs after its own restore")
        cases.append(case)
    # A restore at the end, before the terminate bin alone
    image = random_image(rng)
    ops = random_ops(rng, image, 40)
    requests = ops_to_requests(ops)
    requests.insert(len(requests) - 1, (KIND_INIT, 0, 0))
    cases.append(Case(image, encode(image, ops), len(encode(image, ops)), requests,
                      restore_at=len(requests) - 2, restore_reset=1))
    # A zero-length partition ignores the restore and keeps R = 510, V = 0
    for kind, count in ((KIND_CONTEXT, 1), (KIND_BYPASS, 2), (KIND_TERMINATE, 1)):
        values = (256 + rng.randrange(255), rng.randrange(256))
        cases.append(Case(random_image(rng), b"", 0, [(kind, 3, count)], restore_at=0,
                          restore_reset=rng.randrange(2), restore_values=values))

    # Every case uses a fresh decoder after its INIT, so order them randomly
    rng.shuffle(cases)
    return cases


# -----------------------------------------------------------------------------
# Output
# -----------------------------------------------------------------------------
def write_vectors(path, cases):
    """Hexadecimal words: the case count, then for each case its header
    (length, data bytes, flags, poisons, requests, extra requests, final
    check, restore index, reset before the restore, saved R, V and C,
    restored R and V), the data, the poison pairs, 128 bank words, the requests with
    their results, the extra requests, and the final bank words."""
    lines = [f"{len(cases):x}"]
    totals = {"requests": 0, "errors": 0, "bins": 0}
    for case in cases:
        results, states, failed = expected_results(case)
        requests = case.requests[:len(results)]
        extra = case.requests[len(results):len(results) + case.extra] if failed else []
        if case.length == 0:
            extra = []
        check_final = 0 if failed else 1
        saved_range, saved_offset, saved_count = case.saved
        if case.restore_at != NO_RESTORE and case.length == 0:
            restore_range, restore_offset = case.restore_values
        else:
            restore_range, restore_offset = saved_range, saved_offset
        lines.append(" ".join(f"{value:x}" for value in (
            case.length, len(case.data), case.flags, len(case.poison),
            len(requests), len(extra), check_final, case.restore_at, case.restore_reset,
            saved_range, saved_offset, saved_count, restore_range, restore_offset)))
        lines.append(" ".join(f"{byte:02x}" for byte in case.data) or "")
        for byte_index, status in sorted(case.poison.items()):
            lines.append(f"{byte_index:x} {status:x}")
        lines.append(" ".join(f"{bank_word(ContextState.from_word(word)):x}" for word in case.image))
        for (kind, context, count), (values, result_count, error, status) in zip(requests, results):
            lines.append(" ".join(f"{value:x}" for value in (
                kind, context, count, values, result_count, error, status)))
            totals["requests"] += 1
            totals["errors"] += error
            totals["bins"] += result_count if not error else 0
        for kind, context, count in extra:
            lines.append(" ".join(f"{value:x}" for value in (kind, context, count)))
        if check_final:
            lines.append(" ".join(f"{bank_word(state):x}"
                                  for context, state in enumerate(states)))
    Path(path).write_text("\n".join(lines) + "\n")
    return totals


def main():
    if len(sys.argv) != 2:
        raise SystemExit("usage: gen.py OUTDIR")
    out_dir = Path(sys.argv[1])
    out_dir.mkdir(parents=True, exist_ok=True)
    rng = random.Random(SEED)
    cases = build_cases(rng)
    totals = write_vectors(out_dir / "vectors.txt", cases)
    statuses = {}
    for case in cases:
        results, _, _ = expected_results(case)
        status = results[-1][3]
        statuses[status] = statuses.get(status, 0) + 1
    restores = sum(1 for case in cases if case.restore_at != NO_RESTORE)
    print(f"{len(cases)} cases, {totals['requests']} requests, {totals['bins']} bins, "
          f"{totals['errors']} errors, {restores} restores; "
          f"last status per case {dict(sorted(statuses.items()))}")
    for needed in (OVERRUN, WINDOW, READ, SYNTAX, TERMINATE):
        if needed not in statuses:
            raise SystemExit(f"no case ends in status {needed}")


if __name__ == "__main__":
    main()
