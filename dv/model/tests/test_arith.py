# =============================================================================
# test_arith.py
# Round trips and error cases of the arithmetic coder
# =============================================================================

import random

import pytest

from dv.model.arith import ArithDecoder, ArithEncoder, ContextState, lps_split
from dv.model.errors import (DecodeError, OVERRUN, READ, SYNTAX, TERMINATE,
                             WINDOW)


def random_word(rng):
    estimate = rng.choice([0, 1, 511, 512, 16384, 32256, 32767, rng.randrange(32768)])
    return estimate | rng.randrange(16) << 16 | rng.randrange(16) << 20 | rng.randrange(256) << 24


def random_sequence(rng, count, contexts):
    """Bins as (kind, context, value), skewed so long MPS runs occur."""
    bias = [rng.random() for _ in range(contexts)]
    sequence = []
    for _ in range(count):
        kind = rng.choices(["context", "bypass", "terminate"], [80, 18, 2])[0]
        if kind == "context":
            k = rng.randrange(contexts)
            sequence.append((kind, k, int(rng.random() < bias[k])))
        elif kind == "bypass":
            sequence.append((kind, 0, rng.randrange(2)))
        else:
            sequence.append((kind, 0, 0))
    return sequence


def encode(words, sequence):
    states = [ContextState.from_word(w) for w in words]
    encoder = ArithEncoder()
    for kind, k, value in sequence:
        if kind == "context":
            encoder.encode_context(states[k], value)
        elif kind == "bypass":
            encoder.encode_bypass(value)
        else:
            encoder.encode_terminate(value)
    encoder.encode_terminate(1)
    assert encoder.position == encoder.bit_count
    return encoder.finish(), encoder.bit_count, states


def decode(words, sequence, data, length=None, poison=None):
    states = [ContextState.from_word(w) for w in words]
    decoder = ArithDecoder(data, len(data) if length is None else length, poison)
    decoded = []
    for kind, k, _ in sequence:
        if kind == "context":
            decoded.append(decoder.decode_context(states[k]))
        elif kind == "bypass":
            decoded.append(decoder.decode_bypass())
        else:
            decoded.append(decoder.decode_terminate(check_end=False))
        assert 256 <= decoder.range <= 510
        assert 0 <= decoder.offset < decoder.range
    assert decoder.decode_terminate() == 1
    return decoded, decoder, states


@pytest.mark.parametrize("seed", range(40))
def test_round_trip(seed):
    rng = random.Random(seed)
    words = [random_word(rng) for _ in range(rng.choice([1, 3, 16, 94]))]
    sequence = random_sequence(rng, rng.choice([0, 1, 10, 200, 3000]), len(words))
    data, bit_count, encoder_states = encode(words, sequence)
    assert len(data) == (bit_count + 7) // 8
    decoded, decoder, decoder_states = decode(words, sequence, data)
    assert decoded == [value for _, _, value in sequence]
    assert decoder.consumed == bit_count
    assert 8 * len(data) - 8 < decoder.consumed <= 8 * len(data)
    assert decoder_states == encoder_states


def test_exact_byte_end():
    # Find sequences ending exactly on a byte, C == 8L
    rng = random.Random(7)
    hits = 0
    for _ in range(400):
        words = [random_word(rng) for _ in range(4)]
        sequence = random_sequence(rng, rng.randrange(1, 60), 4)
        data, bit_count, _ = encode(words, sequence)
        if bit_count == 8 * len(data):
            hits += 1
            _, decoder, _ = decode(words, sequence, data)
            assert decoder.consumed == 8 * len(data)
    assert hits > 10


def test_bypass_only():
    rng = random.Random(3)
    bins = [rng.randrange(2) for _ in range(5000)]
    encoder = ArithEncoder()
    for b in bins:
        encoder.encode_bypass(b)
    data = encoder.finish()
    decoder = ArithDecoder(data, len(data))
    assert [decoder.decode_bypass() for _ in bins] == bins
    assert decoder.decode_terminate() == 1
    assert decoder.consumed == encoder.bit_count


def test_smallest_substream():
    encoder = ArithEncoder()
    data = encoder.finish()
    assert len(data) == 2 and encoder.bit_count == 9
    decoder = ArithDecoder(data, 2)
    assert decoder.decode_terminate() == 1
    assert decoder.consumed == 9


def test_lps_range():
    for m0 in range(64):
        for m1 in range(64):
            state = ContextState(m0 << 9, m1 << 9)
            for r in (256, 300, 510):
                _, rlps = lps_split(state, r)
                assert 4 <= rlps <= 248 and rlps <= r // 2


def test_state_update():
    state = ContextState.from_word(0x0054_0100 | 0xFF000000)
    assert state.as_tuple() == (0x100, 0x100, 4, 5)
    rng = random.Random(1)
    for _ in range(5000):
        b = rng.randrange(2)
        p0, p1 = state.p0, state.p1
        ArithEncoder().encode_context(state, b)
        if b:
            assert state.p0 == p0 + ((32767 - p0) >> 4)
            assert state.p1 == p1 + ((32767 - p1) >> 5)
        else:
            assert state.p0 == p0 - (p0 >> 4) and state.p1 == p1 - (p1 >> 5)
        assert 0 <= state.p0 <= 32767 and 0 <= state.p1 <= 32767


def make_stream(seed, count=400):
    rng = random.Random(seed)
    words = [random_word(rng) for _ in range(8)]
    sequence = random_sequence(rng, count, 8)
    sequence = [s for s in sequence if s[0] != "terminate"]
    data, bit_count, _ = encode(words, sequence)
    return words, sequence, data


def test_truncation_overrun():
    words, sequence, data = make_stream(11)
    for length in (len(data) - 1, len(data) // 2, 1):
        with pytest.raises(DecodeError) as failure:
            decode(words, sequence, data, length=length)
        assert failure.value.status == OVERRUN


def test_extra_byte_terminate():
    words, sequence, data = make_stream(12)
    with pytest.raises(DecodeError) as failure:
        decode(words, sequence, data + b"\0")
    assert failure.value.status == TERMINATE


def test_terminate_zero():
    words, sequence, data = make_stream(13)
    # Drop the last element, so the terminate bin sees leftover offset
    outcomes = set()
    for drop in range(1, 30):
        try:
            decode(words, sequence[:-drop], data)
            outcomes.add("ok")
        except DecodeError as failure:
            outcomes.add(failure.status)
    assert outcomes <= {TERMINATE, "ok"} and TERMINATE in outcomes


def test_poison():
    words, sequence, data = make_stream(14)
    with pytest.raises(DecodeError) as failure:
        decode(words, sequence, data, poison={len(data) // 2: READ})
    assert failure.value.status == READ
    with pytest.raises(DecodeError) as failure:
        decode(words, sequence, data, poison={0: WINDOW})
    assert failure.value.status == WINDOW
    # A poisoned byte past the length is an overrun first
    with pytest.raises(DecodeError) as failure:
        decode(words, sequence, data, length=len(data) - 1, poison={len(data) - 1: READ})
    assert failure.value.status == OVERRUN


def test_initial_offset_syntax():
    for data in (b"\xff\x00", b"\xff\x80"):
        with pytest.raises(DecodeError) as failure:
            ArithDecoder(data, 2).init()
        assert failure.value.status == SYNTAX
    decoder = ArithDecoder(b"\xfe\xff", 2)
    decoder.init()
    assert decoder.offset == 509


def test_zero_length():
    decoder = ArithDecoder(b"", 0)
    for call in (decoder.init, decoder.decode_bypass, decoder.decode_terminate,
                 lambda: decoder.decode_context(ContextState())):
        with pytest.raises(DecodeError) as failure:
            call()
        assert failure.value.status == OVERRUN
    assert decoder.consumed == 0
    assert ArithEncoder().finish(empty_if_unused=True) == b""
