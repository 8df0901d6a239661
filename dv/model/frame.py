# =============================================================================
# frame.py
# Frame building and frame decoding with error results
# =============================================================================

import struct
from dataclasses import dataclass, field

from .coder import (IMAGE_WORDS, PARTITIONS, CtuDecoder, CtuEncoder, PartitionDecoder,
                    PartitionEncoder)
from .errors import (BUDGET, HEADER, LOCATION_FRAME, LOCATION_NONE, LOCATION_SLICE, OK, READ,
                     WINDOW, DecodeError, status_name)
from .memory import Memory
from .syntax import PropertyMap, ctu_columns, ctu_records, ctu_rows, slice_rows

MAGIC = 0x4243_4B4A
VERSION = 1
HEADER_BYTES = 64
TABLE_OFFSET = 64
TABLE_ENTRY_BYTES = 8
IMAGE_BYTES = 4 * IMAGE_WORDS
MAX_FRAME_WIDTH = 8192
MAX_HEIGHT = 4320
MAX_ROWS = 68
SLICE_COUNTS = (1, 2, 4, 8)
RECORD_BYTES = 8


def align(value, unit=64):
    return (value + unit - 1) // unit * unit


def table_end(slices):
    return TABLE_OFFSET + PARTITIONS * TABLE_ENTRY_BYTES * slices


def slice_row_count(rows, slices, index):
    return len(slice_rows(rows, slices, index))


def region_bytes(rows, slices, index, budget):
    """Bytes of slice index's output region: its rows times the per-row budget."""
    return align(slice_row_count(rows, slices, index) * budget)


# =============================================================================
# Encoding
# =============================================================================
@dataclass
class EncodedFrame:
    """A coded frame and what the encoder knows about it."""

    data: bytes
    width: int
    height: int
    slices: int
    context_address: int
    substreams: list            # [slice][partition] bytes
    table: list                 # [slice][partition] (offset, length)
    records: list               # [slice] expected records of a clean decode
    ctu_counts: list            # [slice]
    bins: int
    traces: list = None         # [slice][partition] bin traces, when asked for
    ctu_stats: dict = None      # (row, column) -> [(bins, decoder C after the CTU)] x 5
    picture: object = None
    ctu_records: dict = None    # (row, column) -> records of the CTU

    def records_of(self, row, column):
        return self.ctu_records[(row, column)]

    @property
    def rows(self):
        return ctu_rows(self.height)

    @property
    def length(self):
        return len(self.data)


def encode_picture(picture, trace=False, empty_partitions="zero"):
    """Encode a Picture into per-slice, per-partition substreams.

    empty_partitions is "zero" (a partition without bins gets L = 0) or
    "terminate" (it still codes its terminate bin, L = 2).
    Returns (substreams, records, ctu_counts, bins, traces, ctu_stats,
    record_map), where ctu_stats maps (row, column) to each partition's bins
    in the CTU and the decoder's bit count C after it (terminate bins
    included), and record_map to the CTU's records.
    """
    width, height, slices = picture.width, picture.height, picture.slices
    rows, columns = ctu_rows(height), ctu_columns(width)
    properties = PropertyMap(width, height)
    traces = [[[] if trace else None for _ in range(PARTITIONS)] for _ in range(slices)]
    encoders = [[PartitionEncoder(p, picture.context_words, traces[s][p])
                 for p in range(PARTITIONS)] for s in range(slices)]
    records = [[] for _ in range(slices)]
    ctu_counts = [0] * slices
    coder = CtuEncoder(width, height, properties)
    ctu_stats = {}
    for row in range(rows):
        s = row % slices
        last_row = row + slices >= rows
        for column in range(columns):
            ctu = picture.ctus[(row, column)]
            if (ctu.row, ctu.column) != (row, column):
                raise ValueError(f"CTU at ({row}, {column}) names ({ctu.row}, {ctu.column})")
            if trace:
                for p in range(PARTITIONS):
                    traces[s][p].append(("ctu", row, column))
            before = [e.bins for e in encoders[s]]
            coder.encode(ctu, encoders[s])
            if last_row and column == columns - 1:
                for encoder in encoders[s]:
                    if encoder.bins > 0 or empty_partitions == "terminate":
                        encoder.terminate()
            ctu_stats[(row, column)] = [(e.bins - b, e.arith.position)
                                        for e, b in zip(encoders[s], before)]
            ctu_stats[(row, column)] = (ctu_stats[(row, column)], ctu_records(ctu))
            records[s].extend(ctu_stats[(row, column)][1])
            ctu_counts[s] += 1
    record_map = {key: value[1] for key, value in ctu_stats.items()}
    ctu_stats = {key: value[0] for key, value in ctu_stats.items()}
    # A partition that stays empty is never initialized, so it reads nothing
    for (row, column), stats in ctu_stats.items():
        slice_encoders = encoders[row % slices]
        ctu_stats[(row, column)] = [(b, c if slice_encoders[p].arith.terminated else 0)
                                    for p, (b, c) in enumerate(stats)]
    substreams = []
    bins = 0
    for s in range(slices):
        streams = []
        for p in range(PARTITIONS):
            encoder = encoders[s][p]
            if encoder.arith.terminated:
                streams.append(encoder.arith.finish())
            else:
                streams.append(b"")
            bins += encoder.bins
        substreams.append(streams)
    return (substreams, records, ctu_counts, bins, (traces if trace else None), ctu_stats,
            record_map)


def build_frame(width, height, slices, substreams, context_address, order=None,
                gap_lines=0, overlap=False, zero_offset=0, trailing=0, rng=None):
    """Lay out header, length table and substreams.

    order lists (slice, partition) placement order (default slice-major).
    gap_lines puts that many unused 64-byte lines before each substream.
    overlap lets identical substreams share one placement. zero_offset is
    written as the offset of zero-length entries (it is ignored by the
    decoder). trailing adds bytes after the last substream.
    Returns (frame bytes, table).
    """
    rows = ctu_rows(height)
    log_slices = SLICE_COUNTS.index(slices)
    header = bytearray(HEADER_BYTES)
    struct.pack_into("<IIIII", header, 0, MAGIC, VERSION | log_slices << 8 | rows << 16,
                     width | height << 16, context_address & 0xFFFF_FFFF,
                     (context_address >> 32) & 0xFF)
    if order is None:
        order = [(s, p) for s in range(slices) for p in range(PARTITIONS)]
    table = [[(zero_offset, 0)] * PARTITIONS for _ in range(slices)]
    body = bytearray()
    start = align(table_end(slices))
    placed = {}
    for s, p in order:
        stream = substreams[s][p]
        if not stream:
            continue
        if overlap and stream in placed:
            table[s][p] = (placed[stream], len(stream))
            continue
        position = align(start + len(body)) + 64 * gap_lines
        body.extend(bytes(position - start - len(body)))
        body.extend(stream)
        placed[stream] = position
        table[s][p] = (position, len(stream))
    frame = bytearray(header)
    for s in range(slices):
        for p in range(PARTITIONS):
            offset, length = table[s][p]
            frame.extend(struct.pack("<II", offset, length))
    frame.extend(bytes(start - len(frame)))
    frame.extend(body)
    if trailing:
        frame.extend(bytes(trailing) if rng is None else rng.randbytes(trailing))
    return bytes(frame), table


def encode_frame(picture, context_address, trace=False, empty_partitions="zero", **layout):
    """Encode a Picture into an EncodedFrame (see build_frame for layout options)."""
    substreams, records, ctu_counts, bins, traces, stats, record_map = encode_picture(
        picture, trace, empty_partitions)
    data, table = build_frame(picture.width, picture.height, picture.slices, substreams,
                              context_address, **layout)
    return EncodedFrame(data, picture.width, picture.height, picture.slices, context_address,
                        substreams, table, records, ctu_counts, bins, traces, stats, picture,
                        record_map)


def context_image_bytes(words):
    return b"".join((w & 0xFFFF_FFFF).to_bytes(4, "little") for w in words)


# =============================================================================
# Decoding
# =============================================================================
@dataclass
class Descriptor:
    """The descriptor fields that the frame decode depends on."""

    address: int
    length: int
    slices: int
    rows: int
    budget: int = None           # record bytes per CTU row, None for no check
    tag: int = 0


@dataclass
class FrameResult:
    """Outcome of one frame: status, location and each slice's output.

    partition is 0 to 4 for a partition error, LOCATION_SLICE for BUDGET,
    LOCATION_FRAME for frame-level errors and LOCATION_NONE for OK.
    """

    status: int = OK
    partition: int = LOCATION_NONE
    row: int = 0
    column: int = 0
    slice: int = 0
    slices: int = 1
    records: list = field(default_factory=list)
    ctus: list = field(default_factory=list)
    bins: int = 0
    detail: str = ""
    traces: list = None

    @property
    def bytes(self):
        return [RECORD_BYTES * len(r) for r in self.records]

    def summary(self):
        location = ("none" if self.partition == LOCATION_NONE else
                    f"partition {self.partition} row {self.row} column {self.column}"
                    f" slice {self.slice}")
        return (f"{status_name(self.status)} at {location}; records "
                f"{[len(r) for r in self.records]}, CTUs {self.ctus}")


def _result_error(result, status, partition, row=0, column=0, slice_index=0, detail=""):
    result.status = status
    result.partition = partition
    result.row = row
    result.column = column
    result.slice = slice_index
    result.detail = detail
    return result


def parse_header(header, table_bytes=None):
    """Decode header fields; table_bytes adds the length table."""
    magic, format_word, size_word, image_low, image_high = struct.unpack_from("<IIIII", header)
    fields = {
        "magic": magic,
        "version": format_word & 0xFF,
        "log_slices": (format_word >> 8) & 3,
        "slices": 1 << ((format_word >> 8) & 3),
        "rows": (format_word >> 16) & 0x7F,
        "width": size_word & 0xFFFF,
        "height": size_word >> 16,
        "context_address": image_low | (image_high & 0xFF) << 32,
        "reserved": [format_word & 0xFC00, format_word & 0xFF80_0000, image_high & 0xFFFF_FF00,
                     int(any(header[20:64]))],
    }
    if table_bytes is not None:
        entries = []
        for s in range(fields["slices"]):
            entries.append([struct.unpack_from("<II", table_bytes, 8 * (5 * s + p))
                            for p in range(PARTITIONS)])
        fields["table"] = entries
    return fields


def header_errors(fields, descriptor, max_width):
    """Every violation of the header checks, as text (empty when clean)."""
    problems = []
    if fields["magic"] != MAGIC:
        problems.append("magic")
    if fields["version"] != VERSION:
        problems.append("version")
    if any(fields["reserved"]):
        problems.append("reserved bits")
    width, height = fields["width"], fields["height"]
    if width % 8 or height % 8:
        problems.append("size not a multiple of 8")
    if not 8 <= width <= MAX_FRAME_WIDTH or width > max_width:
        problems.append(f"width {width}")
    if not 8 <= height <= MAX_HEIGHT:
        problems.append(f"height {height}")
    if fields["context_address"] % 64:
        problems.append("context image address alignment")
    rows = fields["rows"]
    if rows != ctu_rows(height):
        problems.append(f"row count {rows} for height {height}")
    if descriptor.slices != fields["slices"]:
        problems.append(f"descriptor slices {descriptor.slices} != {fields['slices']}")
    if descriptor.rows != rows:
        problems.append(f"descriptor rows {descriptor.rows} != {rows}")
    if "table" in fields:
        lowest = table_end(fields["slices"])
        for s, entries in enumerate(fields["table"]):
            for p, (offset, length) in enumerate(entries):
                if length == 0:
                    continue
                if s >= rows:
                    problems.append(f"slice {s} owns no row but partition {p} has length")
                if offset % 64 or offset < lowest:
                    problems.append(f"slice {s} partition {p} offset {offset}")
                if offset + length > descriptor.length:
                    problems.append(f"slice {s} partition {p} ends past the frame")
    return problems


class FrameDecode:
    """A frame whose header, table and context image passed their checks,
    decoded row by row in raster order.

    decode_rows(end) decodes up to row end (exclusive) and returns False once
    the frame has failed, with the error in result. A failed frame stays
    stopped at its first error (Bitstream Format, section 8.2), so a later
    call decodes nothing. next_row is the first row not yet decoded. The decoders, the property map and the slices' used
    record bytes are the state that crosses a row boundary.
    """

    def __init__(self, memory, descriptor, fields, words, bin_cap=None, trace=False):
        slices = descriptor.slices
        self.descriptor = descriptor
        self.fields = fields
        self.words = words
        self.width, self.height = fields["width"], fields["height"]
        self.slices = slices
        self.rows, self.columns = ctu_rows(self.height), ctu_columns(self.width)
        self.trace = trace
        self.traces = [[[] if trace else None for _ in range(PARTITIONS)] for _ in range(slices)]
        self.decoders = []
        for s in range(slices):
            slice_decoders = []
            for p in range(PARTITIONS):
                offset, length = fields["table"][s][p]
                data, poison = (memory.read(descriptor.address + offset, length) if length
                                else (b"", {}))
                slice_decoders.append(PartitionDecoder(p, words, data, length, poison, bin_cap,
                                                       self.traces[s][p]))
            self.decoders.append(slice_decoders)
        self.properties = PropertyMap(self.width, self.height)
        self.coder = CtuDecoder(self.width, self.height, self.properties)
        self.used = [0] * slices
        self.limits = [None if descriptor.budget is None else
                       region_bytes(self.rows, slices, s, descriptor.budget)
                       for s in range(slices)]
        self.result = FrameResult(slices=slices)
        self.result.records = [[] for _ in range(slices)]
        self.result.ctus = [0] * slices
        if trace:
            self.result.traces = self.traces
        self.next_row = 0
        self.failed = False
        self.bins_before = 0

    @property
    def bins(self):
        return self.bins_before + sum(d.total_bins for ds in self.decoders for d in ds)

    def decode_rows(self, end):
        if self.failed:
            return False
        result, slices, columns = self.result, self.slices, self.columns
        for row in range(self.next_row, min(end, self.rows)):
            s = row % slices
            last_row = row + slices >= self.rows
            for column in range(columns):
                if self.trace:
                    for p in range(PARTITIONS):
                        self.traces[s][p].append(("ctu", row, column))
                try:
                    records = self.coder.decode(row, column, self.decoders[s],
                                                first=(row == s and column == 0),
                                                last=(last_row and column == columns - 1))
                except DecodeError as error:
                    self.failed = True
                    result.bins = self.bins
                    _result_error(result, error.status, error.partition, row, column, s,
                                  error.detail)
                    return False
                size = RECORD_BYTES * len(records)
                if self.limits[s] is not None and self.used[s] + size > self.limits[s]:
                    self.failed = True
                    result.bins = self.bins
                    _result_error(result, BUDGET, LOCATION_SLICE, row, column, s,
                                  f"{self.used[s] + size} bytes over {self.limits[s]}")
                    return False
                self.used[s] += size
                result.records[s].extend(records)
                result.ctus[s] += 1
            self.next_row = row + 1
        result.bins = self.bins
        return True


def open_frame(memory, descriptor, bin_cap=None, max_width=MAX_FRAME_WIDTH, trace=False):
    """Read and check a frame's header, table and context image.

    Returns a FrameDecode ready at row 0, or the FrameResult of a HEADER or
    context image error.
    """
    result = FrameResult(slices=descriptor.slices)
    result.records = [[] for _ in range(descriptor.slices)]
    result.ctus = [0] * descriptor.slices

    # Header and table
    header, poison = memory.read(descriptor.address, HEADER_BYTES)
    if poison:
        return _result_error(result, HEADER, LOCATION_FRAME, detail="header read poisoned")
    fields = parse_header(header)
    end = table_end(fields["slices"])
    if descriptor.length < end:
        return _result_error(result, HEADER, LOCATION_FRAME,
                             detail=f"frame length {descriptor.length} below table end {end}")
    table_bytes, poison = memory.read(descriptor.address + TABLE_OFFSET, end - TABLE_OFFSET)
    if poison:
        return _result_error(result, HEADER, LOCATION_FRAME, detail="table read poisoned")
    fields = parse_header(header, table_bytes)
    problems = header_errors(fields, descriptor, max_width)
    if problems:
        return _result_error(result, HEADER, LOCATION_FRAME, detail="; ".join(problems))

    # Context image
    image, poison = memory.read(fields["context_address"], IMAGE_BYTES)
    if poison:
        status = WINDOW if WINDOW in poison.values() else READ
        return _result_error(result, status, 0, detail="context image read poisoned")
    words = list(struct.unpack(f"<{IMAGE_WORDS}I", image))
    return FrameDecode(memory, descriptor, fields, words, bin_cap, trace)


def decode_frame(memory, descriptor, bin_cap=None, max_width=MAX_FRAME_WIDTH, trace=False):
    """Decode a frame from memory as the hardware would, returning a FrameResult.

    memory is a Memory holding the frame at descriptor.address and its
    context image. bin_cap of None disables the bin cap.
    """
    frame = open_frame(memory, descriptor, bin_cap, max_width, trace)
    if isinstance(frame, FrameResult):
        return frame
    frame.decode_rows(frame.rows)
    return frame.result


def decode_frame_bytes(frame, context_words=None, slices=None, rows=None, length=None,
                       budget=None, bin_cap=None, max_width=MAX_FRAME_WIDTH, poison=None,
                       frame_address=0x1_0000, trace=False):
    """Decode frame bytes placed at frame_address.

    The context image (context_words) is placed at the header's address.
    Descriptor fields default to the header's. poison maps a byte offset from
    the frame start to READ or WINDOW; a negative offset or one past the
    frame reaches the context image or other memory.
    """
    memory = Memory()
    memory.write(frame_address, frame)
    fields = parse_header(frame[:HEADER_BYTES])
    if context_words is not None:
        memory.write(fields["context_address"], context_image_bytes(context_words))
    for offset, status in (poison or {}).items():
        memory.poison[frame_address + offset] = status
    descriptor = Descriptor(frame_address, len(frame) if length is None else length,
                            fields["slices"] if slices is None else slices,
                            fields["rows"] if rows is None else rows, budget)
    return decode_frame(memory, descriptor, bin_cap, max_width, trace)
