# =============================================================================
# arith.py
# Binary arithmetic encoder and decoder with dual-rate contexts
# =============================================================================

from .errors import DecodeError, OVERRUN, READ, SYNTAX, TERMINATE, WINDOW

ESTIMATE_MASK = 0x7FFF
ESTIMATE_MAX = 32767
RANGE_INIT = 510
RANGE_MIN = 256


class ContextState:
    """One context: estimates p0 and p1 of the bin being 1, shifts s0 and s1."""

    __slots__ = ("p0", "p1", "s0", "s1")

    def __init__(self, p0=16384, p1=16384, s0=4, s1=7):
        self.p0 = p0
        self.p1 = p1
        self.s0 = s0
        self.s1 = s1

    @classmethod
    def from_word(cls, word):
        estimate = word & ESTIMATE_MASK
        return cls(estimate, estimate, (word >> 16) & 0xF, (word >> 20) & 0xF)

    def copy(self):
        return ContextState(self.p0, self.p1, self.s0, self.s1)

    def as_tuple(self):
        return (self.p0, self.p1, self.s0, self.s1)

    def __eq__(self, other):
        return isinstance(other, ContextState) and self.as_tuple() == other.as_tuple()

    def __repr__(self):
        return f"ContextState(p0={self.p0}, p1={self.p1}, s0={self.s0}, s1={self.s1})"


def lps_split(state, range_value):
    """Return (mps, rLPS) of a context at the given range."""
    m = (state.p0 >> 9) + (state.p1 >> 9)
    if m >= 64:
        return 1, (((range_value >> 3) * ((127 - m) >> 1)) >> 3) + 4
    return 0, (((range_value >> 3) * (m >> 1)) >> 3) + 4


def update_state(state, bin_value):
    if bin_value:
        state.p0 += (ESTIMATE_MAX - state.p0) >> state.s0
        state.p1 += (ESTIMATE_MAX - state.p1) >> state.s1
    else:
        state.p0 -= state.p0 >> state.s0
        state.p1 -= state.p1 >> state.s1


# =============================================================================
# Encoder
# =============================================================================
class ArithEncoder:
    """Encoder with a 10-bit low register and outstanding-bit carry handling.

    Bits are collected MSB first. encode_terminate(1) flushes the coder, after
    which no further bin may be encoded. finish() returns the substream padded
    with zero bits to a whole byte; it encodes the terminate bin 1 first if
    the caller has not done so. An encoder that never coded a bin may return
    an empty substream with finish(empty_if_unused=True).
    """

    def __init__(self):
        self.low = 0
        self.range = RANGE_INIT
        self.outstanding = 0
        self.first_bit = True
        self.bits = bytearray()
        self.bins = 0
        self.terminated = False
        # Bits the decoder has read after the bins so far (its C)
        self.position = 9

    # Bit output
    def _put_bit(self, bit):
        if self.first_bit:
            self.first_bit = False
        else:
            self.bits.append(bit)
        if self.outstanding:
            self.bits.extend(bytes([1 - bit]) * self.outstanding)
            self.outstanding = 0

    def _renormalize(self):
        while self.range < 256:
            if self.low < 256:
                self._put_bit(0)
            elif self.low >= 512:
                self.low -= 512
                self._put_bit(1)
            else:
                self.low -= 256
                self.outstanding += 1
            self.range <<= 1
            self.low <<= 1
            self.position += 1

    def _check_open(self):
        if self.terminated:
            raise RuntimeError("bin encoded after the terminate bin")

    # Bins
    def encode_context(self, state, bin_value):
        if self.terminated:
            raise RuntimeError("bin encoded after the terminate bin")
        bin_value = 1 if bin_value else 0
        p0 = state.p0
        p1 = state.p1
        m = (p0 >> 9) + (p1 >> 9)
        if m >= 64:
            mps = 1
            rlps = (((self.range >> 3) * ((127 - m) >> 1)) >> 3) + 4
        else:
            mps = 0
            rlps = (((self.range >> 3) * (m >> 1)) >> 3) + 4
        if bin_value == mps:
            self.low += rlps
            self.range -= rlps
        else:
            self.range = rlps
        if self.range < 256:
            self._renormalize()
        if bin_value:
            state.p0 = p0 + ((ESTIMATE_MAX - p0) >> state.s0)
            state.p1 = p1 + ((ESTIMATE_MAX - p1) >> state.s1)
        else:
            state.p0 = p0 - (p0 >> state.s0)
            state.p1 = p1 - (p1 >> state.s1)
        self.bins += 1

    def encode_bypass(self, bin_value):
        self._check_open()
        self.position += 1
        self.low <<= 1
        if bin_value:
            self.low += self.range
        if self.low >= 1024:
            self._put_bit(1)
            self.low -= 1024
        elif self.low < 512:
            self._put_bit(0)
        else:
            self.low -= 512
            self.outstanding += 1
        self.bins += 1

    def encode_bypass_bits(self, value, count):
        """Encode count bypass bins, most significant bit of value first."""
        for i in range(count - 1, -1, -1):
            self.encode_bypass((value >> i) & 1)

    def encode_terminate(self, bin_value):
        self._check_open()
        self.bins += 1
        self.range -= 2
        if bin_value:
            self.low += self.range
            self.range = 2
            position = self.position
            self._renormalize()
            self.position = position
            self._put_bit((self.low >> 9) & 1)
            self.bits.append((self.low >> 8) & 1)
            self.bits.append(1)
            self.terminated = True
        else:
            self._renormalize()

    @property
    def bit_count(self):
        """Bits written so far; after termination, the decoder's final C."""
        return len(self.bits)

    def finish(self, empty_if_unused=False):
        if not self.terminated:
            if empty_if_unused and self.bins == 0:
                return b""
            self.encode_terminate(1)
        return pack_bits(self.bits)


def pack_bits(bits):
    padded = bytes(bits) + bytes((-len(bits)) % 8)
    out = bytearray(len(padded) // 8)
    for i in range(len(out)):
        chunk = padded[8 * i:8 * i + 8]
        out[i] = (chunk[0] << 7 | chunk[1] << 6 | chunk[2] << 5 | chunk[3] << 4
                  | chunk[4] << 3 | chunk[5] << 2 | chunk[6] << 1 | chunk[7])
    return bytes(out)


# =============================================================================
# Decoder
# =============================================================================
class ArithDecoder:
    """Decoder of one substream of length bytes.

    data holds at least length bytes (bytes beyond length are never read).
    poison maps a byte index of the substream to WINDOW or READ; reading any
    bit of that byte raises that status, unless the read is an OVERRUN.

    init() reads the 9-bit offset and is called by the first bin if the caller
    has not called it. With length 0 nothing is ever read: init() and every
    bin raise OVERRUN.
    """

    def __init__(self, data, length, poison=None):
        if length < 0 or len(data) < length:
            raise ValueError(f"substream of {len(data)} bytes shorter than its length {length}")
        self.data = bytes(data[:length])
        self.length = length
        self.limit = 8 * length
        self.poison = dict(poison) if poison else {}
        for status in self.poison.values():
            if status not in (WINDOW, READ):
                raise ValueError(f"poison status {status} is neither WINDOW nor READ")
        self.range = RANGE_INIT
        self.offset = 0
        self.consumed = 0
        self.bins = 0
        self.initialized = False

    def read_bit(self):
        position = self.consumed
        if position >= self.limit:
            raise DecodeError(OVERRUN, f"read of bit {position} past {self.limit}")
        byte_index = position >> 3
        if self.poison and byte_index in self.poison:
            raise DecodeError(self.poison[byte_index], f"poisoned byte {byte_index}")
        self.consumed = position + 1
        return (self.data[byte_index] >> (7 - (position & 7))) & 1

    def init(self):
        if self.length == 0:
            raise DecodeError(OVERRUN, "bin on a zero-length partition")
        value = 0
        for _ in range(9):
            value = (value << 1) | self.read_bit()
        if value >= RANGE_INIT:
            raise DecodeError(SYNTAX, f"initial offset {value}")
        self.range = RANGE_INIT
        self.offset = value
        self.initialized = True

    def restore(self, range_value, offset, consumed):
        """Continue from a saved range, offset and bit count, without the initial read."""
        if not RANGE_MIN <= range_value <= RANGE_INIT or not 0 <= offset < range_value:
            raise ValueError(f"range {range_value} and offset {offset} out of bounds")
        if not 9 <= consumed <= self.limit:
            raise ValueError(f"bit count {consumed} outside 9 to {self.limit}")
        self.range = range_value
        self.offset = offset
        self.consumed = consumed
        self.initialized = True

    def _start_bin(self):
        if not self.initialized:
            self.init()
        self.bins += 1

    def decode_context(self, state):
        if not self.initialized:
            self.init()
        self.bins += 1
        p0 = state.p0
        p1 = state.p1
        m = (p0 >> 9) + (p1 >> 9)
        if m >= 64:
            mps = 1
            rlps = (((self.range >> 3) * ((127 - m) >> 1)) >> 3) + 4
        else:
            mps = 0
            rlps = (((self.range >> 3) * (m >> 1)) >> 3) + 4
        offset = self.offset
        if offset < rlps:
            bin_value = 1 - mps
            range_value = rlps
        else:
            bin_value = mps
            offset -= rlps
            range_value = self.range - rlps
        while range_value < 256:
            range_value <<= 1
            offset = (offset << 1) | self.read_bit()
        self.range = range_value
        self.offset = offset
        if bin_value:
            state.p0 = p0 + ((ESTIMATE_MAX - p0) >> state.s0)
            state.p1 = p1 + ((ESTIMATE_MAX - p1) >> state.s1)
        else:
            state.p0 = p0 - (p0 >> state.s0)
            state.p1 = p1 - (p1 >> state.s1)
        return bin_value

    def decode_bypass(self):
        self._start_bin()
        self.offset = (self.offset << 1) | self.read_bit()
        if self.offset >= self.range:
            self.offset -= self.range
            return 1
        return 0

    def decode_bypass_bits(self, count):
        value = 0
        for _ in range(count):
            value = (value << 1) | self.decode_bypass()
        return value

    def decode_terminate(self, check_end=True):
        """Decode the terminate bin.

        With check_end (the slice-end use of section 3.5) a bin of 0, or a
        final C outside 8L - 8 < C <= 8L, raises TERMINATE. A bin of 0 then
        raises before any renormalization read, so it is never an OVERRUN.
        """
        self._start_bin()
        self.range -= 2
        if self.offset >= self.range:
            if check_end and not (self.limit - 8 < self.consumed <= self.limit):
                raise DecodeError(TERMINATE, f"terminate at bit {self.consumed} of {self.limit}")
            return 1
        if check_end:
            raise DecodeError(TERMINATE, "terminate bin of 0")
        while self.range < 256:
            self.range <<= 1
            self.offset = (self.offset << 1) | self.read_bit()
        return 0
