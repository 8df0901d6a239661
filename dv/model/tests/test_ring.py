# =============================================================================
# test_ring.py
# Descriptors, completion entries, output rings and case files
# =============================================================================

import os
import struct

from dv.model import casefile, corrupt
from dv.model.casefile import ChannelJob, FrameJob, build_system, write_case
from dv.model.errors import DESC, HEADER, OK, TERMINATE, WRITE, LOCATION_FRAME, LOCATION_SLICE
from dv.model.generate import generate_picture
from dv.model.memory import Memory
from dv.model.ring import Channel, FrameOutcome, reservation_bytes, ring_image, run_channel

from .test_syntax import defines


def picture(seed, width=136, height=200, slices=4, preset="typical"):
    return generate_picture(width, height, slices, seed=seed, params=preset)


def test_reservation_formula():
    # rows(s) = ceil((R - s) / S), region = 64 * ceil(rows * B / 64)
    assert reservation_bytes(3, 8, 100) == 64 + 3 * 128
    assert reservation_bytes(68, 4, 1000) == 64 + 4 * 17024
    assert reservation_bytes(5, 2, 64) == 64 + 192 + 128
    assert reservation_bytes(1, 1, 1) == 128


def test_completion_entry_layout():
    d = defines()
    outcome = FrameOutcome(channel=3, index=0x1_0005, tag=0xCAFE_F00D, slices_log2=3,
                           status=TERMINATE, partition=4, row=67, column=127, slice=3,
                           size=0x1240, records=[[1] * 5, [], [2], [], [], [], [], [3] * 2],
                           ctus=[10, 0, 1, 0, 0, 0, 0, 65535])
    words = outcome.entry_words()
    assert len(words) == 16
    assert words[d["JK_COMPLETION_WORD_TAG"]] == 0xCAFE_F00D
    status = words[d["JK_COMPLETION_WORD_STATUS"]]
    assert status & 0xF == TERMINATE
    assert (status >> d["JK_ENTRY_PARTITION_LSB"]) & 7 == 4
    assert (status >> d["JK_ENTRY_ROW_LSB"]) & 0x7F == 67
    assert (status >> d["JK_ENTRY_COLUMN_LSB"]) & 0x7F == 127
    assert (status >> d["JK_ENTRY_SLICES_LSB"]) & 3 == 3
    assert (status >> d["JK_ENTRY_SLICE_LSB"]) & 7 == 3
    assert words[d["JK_COMPLETION_WORD_INDEX"]] == 5
    assert words[3] == 0x1240
    assert words[d["JK_COMPLETION_WORD_BYTES"]:d["JK_COMPLETION_WORD_BYTES"] + 8] == \
        [40, 0, 8, 0, 0, 0, 0, 16]
    assert words[d["JK_COMPLETION_WORD_CTUS"]:] == [10, 1, 0, 65535 << 16]


def build(frames, **options):
    jobs = [ChannelJob([FrameJob(p, v, **extra) for p, v, extra in frames])]
    return build_system(jobs, **options)


def test_clean_channel_image():
    system = build([(picture(1), "clean", {}), (picture(2, 64, 64, 1), "clean", {})])
    channel = system.channels[0]
    outcomes = system.outcomes[0]
    assert [o.status for o in outcomes] == [OK, OK]
    assert outcomes[1].reservation == outcomes[0].size
    image = ring_image(channel, outcomes)
    entry = b"".join(image[channel.ring_address(0) + 8 * i] for i in range(8))
    assert struct.unpack("<16I", entry)[0] == outcomes[0].tag
    start, _ = outcomes[0].regions[2]
    assert int.from_bytes(image[channel.ring_address(start)], "little") == \
        outcomes[0].records[2][0]


def test_descriptor_variants():
    names = [n for n in casefile.DESCRIPTOR_VARIANTS if n != "desc_slices"]
    system = build([(picture(k, 64, 136, 2), name, {}) for k, name in enumerate(names)])
    outcomes = system.outcomes[0]
    assert [o.status for o in outcomes] == [DESC] * len(names), [o.detail for o in outcomes]
    assert all(o.size == 64 and o.partition == LOCATION_FRAME for o in outcomes)
    # Reservations of 64 bytes follow each other
    assert [o.reservation for o in outcomes] == [64 * k for k in range(len(names))]
    poisoned = outcomes[names.index("desc_poison")]
    assert poisoned.tag == 0
    words = poisoned.entry_words()
    assert words[4:] == [0] * 12


def test_variant_function():
    def extended_last(case, rng):
        return corrupt.extended(case, 0, 0, 1)

    system = build([(picture(4, 64, 136, 1), extended_last, {})])
    outcome = system.outcomes[0][0]
    assert (outcome.status, outcome.partition, outcome.row) == (TERMINATE, 0, 2)


def test_slices_above_gang():
    system = build([(picture(3, 64, 200, 4), "desc_slices", {})], num_engines=3)
    assert system.outcomes[0][0].status == DESC
    system = build([(picture(3, 64, 200, 2), "clean", {})], num_engines=3)
    assert system.outcomes[0][0].status == OK


def test_ring_wraps():
    frames = [(picture(k, 128, 128, 2), "clean", {"budget": 1000}) for k in range(6)]
    jobs = [ChannelJob([FrameJob(p, v, **e) for p, v, e in frames], out_log2=12)]
    system = build_system(jobs)
    channel = system.channels[0]
    outcomes = system.outcomes[0]
    assert sum(o.size for o in outcomes) > 4096
    image = ring_image(channel, outcomes)
    assert all(channel.out_base <= a < channel.out_base + 4096 for a in image)
    last = outcomes[-1]
    entry = b"".join(image[channel.ring_address(last.reservation + 8 * i)] for i in range(8))
    assert entry == last.entry_bytes()


def test_write_failures():
    pictures = [picture(k, 128, 128, 2) for k in range(3)]
    system = build([(p, "clean", {}) for p in pictures])
    channel = system.channels[0]
    clean = system.outcomes[0]
    record_line = channel.ring_address(clean[1].regions[1][0])
    entry_line = channel.ring_address(clean[1].reservation)
    system = build([(p, "clean", {}) for p in pictures], failing_lines=[record_line])
    outcome = system.outcomes[0][1]
    assert (outcome.status, outcome.partition, outcome.slice) == (WRITE, LOCATION_SLICE, 1)
    assert outcome.entry_words()[4:] == [0] * 12 and outcome.visible
    system = build([(p, "clean", {}) for p in pictures], failing_lines=[entry_line])
    outcomes = system.outcomes[0]
    assert len(outcomes) == 2 and not outcomes[1].visible


def read_hex(path, bits):
    values = []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("//") and not line.startswith("@"):
                values.append(int(line, 16))
                assert values[-1] < 1 << bits
    return values


def test_case_files_reload(tmp_path):
    """Read the written files as a testbench would and recompute the outputs."""
    frames = [(picture(5, 200, 136, 2), "clean", {}), (picture(6, 200, 136, 2), "poison", {}),
              (picture(7, 200, 136, 2), "header_magic", {}),
              (picture(8, 200, 136, 2), "desc_window", {}),
              (picture(9, 200, 136, 2), "last_ctu", {})]
    system = build(frames, seed=3)
    folder = tmp_path / "case"
    write_case(system, str(folder))
    params = read_hex(folder / "params.hex", 64)
    base, words = params[0], params[1]

    # Memory image with @ word indexes
    memory = Memory()
    index = 0
    with open(folder / "memory.hex") as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("//"):
                continue
            if line.startswith("@"):
                index = int(line[1:], 16)
                continue
            assert index < words
            memory.write(base + 8 * index, int(line, 16).to_bytes(8, "little"))
            index += 1
    for value in read_hex(folder / "poison.hex", 44):
        memory.poison_beat(value & ((1 << 40) - 1), value >> 40)
    assert len(read_hex(folder / "poison.hex", 44)) == params[2]

    # Channel registers from the write list
    registers = {v >> 32: v & 0xFFFF_FFFF for v in read_hex(folder / "registers.hex", 48)}
    channel = Channel(0, registers[0x110], registers[0x114],
                      registers[0x118] | registers[0x11C] << 32, registers[0x120],
                      registers[0x12C] | registers[0x130] << 32, registers[0x134],
                      registers[0x10C])
    count = registers[0x124]
    assert count == len(frames)
    outcomes = run_channel(memory, channel, count, params[8], params[9])
    expected = {v >> 64: v & ((1 << 64) - 1) for v in read_hex(folder / "expected.hex", 104)}
    image = {a: int.from_bytes(d, "little") for a, d in ring_image(channel, outcomes).items()}
    assert image == expected and len(expected) == params[4]
    statuses = [(v >> 192) & 0xFFFF_FFFF for v in read_hex(folder / "frames.hex", 256)]
    assert [s & 0xF for s in statuses] == [OK, 4, HEADER, DESC, TERMINATE]
    records = read_hex(folder / "records.hex", 64)
    assert records == [r for o in outcomes for rs in o.records for r in rs]
    expected_registers = dict((v >> 32, v & 0xFFFF_FFFF)
                              for v in read_hex(folder / "registers_expected.hex", 48))
    assert expected_registers[0x13C] == sum(o.size for o in outcomes)
    assert expected_registers[0x148] == 4
    assert expected_registers[0x104] == 1
    assert expected_registers[0x010] == 0x0001_0001


def test_command_line(tmp_path):
    from dv.model.__main__ import main
    folder = tmp_path / "gen"
    assert main(["gen", str(folder), "--channels", "2", "--frames", "3", "--slices", "2",
                 "--size", "136x72", "--variants", "mixed", "--seed", "4"]) == 0
    for name in ("params.hex", "memory.hex", "expected.hex", "frames.hex", "case.json"):
        assert os.path.getsize(folder / name) > 0
