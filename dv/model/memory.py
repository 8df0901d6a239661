# =============================================================================
# memory.py
# Sparse byte memory with a channel window and poison
# =============================================================================

from .errors import READ, WINDOW

BEAT_BYTES = 32
LINE_BYTES = 64


class Memory:
    """Sparse little-endian byte memory as one channel sees it.

    Bytes never written read as zero. A byte outside the window
    [window_base, window_limit) reads as poisoned with WINDOW, and a byte in
    the poison map (address to READ or WINDOW) as poisoned with that status.
    A window of None admits every address.
    """

    PAGE = 4096

    def __init__(self, window=None):
        self.pages = {}
        self.window = window
        self.poison = {}

    # Contents
    def write(self, address, data):
        data = bytes(data)
        offset = 0
        while offset < len(data):
            page_address = (address + offset) & ~(self.PAGE - 1)
            start = (address + offset) - page_address
            count = min(self.PAGE - start, len(data) - offset)
            page = self.pages.setdefault(page_address, bytearray(self.PAGE))
            page[start:start + count] = data[offset:offset + count]
            offset += count

    def write_words(self, address, words, width=4):
        self.write(address, b"".join(w.to_bytes(width, "little") for w in words))

    def read_bytes(self, address, count):
        out = bytearray(count)
        offset = 0
        while offset < count:
            page_address = (address + offset) & ~(self.PAGE - 1)
            start = (address + offset) - page_address
            chunk = min(self.PAGE - start, count - offset)
            page = self.pages.get(page_address)
            if page is not None:
                out[offset:offset + chunk] = page[start:start + chunk]
            offset += chunk
        return bytes(out)

    def view(self, window):
        """The same contents and poison seen through another window."""
        other = Memory(window)
        other.pages = self.pages
        other.poison = self.poison
        return other

    # Poison
    def poison_range(self, address, count, status=READ):
        for a in range(address, address + count):
            self.poison[a] = status

    def poison_beat(self, address, status=READ):
        """Poison the 32-byte beat holding address, as an SLVERR beat would."""
        self.poison_range(address & ~(BEAT_BYTES - 1), BEAT_BYTES, status)

    def in_window(self, address, count=1):
        if self.window is None:
            return True
        base, limit = self.window
        return base <= address and address + count <= limit

    def poison_status(self, address):
        if not self.in_window(address):
            return WINDOW
        return self.poison.get(address)

    def read(self, address, count):
        """Return (data, poison) where poison maps a byte offset to its status."""
        data = self.read_bytes(address, count)
        poison = {}
        if self.window is not None:
            base, limit = self.window
            if address < base or address + count > limit:
                for i in range(count):
                    if not base <= address + i < limit:
                        poison[i] = WINDOW
        if self.poison:
            if len(self.poison) < count:
                for a, status in self.poison.items():
                    if address <= a < address + count:
                        poison.setdefault(a - address, status)
            else:
                for i in range(count):
                    status = self.poison.get(address + i)
                    if status is not None:
                        poison.setdefault(i, status)
        return data, poison
