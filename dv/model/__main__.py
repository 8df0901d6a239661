# =============================================================================
# __main__.py
# Command line of the reference model
# =============================================================================

import argparse
import random
import sys

from .casefile import VARIANTS, ChannelJob, FrameJob, build_system, case_summary, write_case
from .errors import STATUS_NAMES
from .frame import decode_frame_bytes
from .generate import PRESETS, generate_picture


def parse_size(text):
    width, height = text.lower().split("x")
    return int(width), int(height)


def pictures(args, channel, count):
    if args.pattern:
        from .pattern import pattern_pictures
        return pattern_pictures(args.pattern, args.width, args.height, args.slices, count,
                                args.qp)
    return [generate_picture(args.width, args.height, args.slices,
                             seed=args.seed * 10007 + channel * 101 + k, params=args.preset)
            for k in range(count)]


def command_gen(args):
    rng = random.Random(args.seed)
    variants = args.variants.split(",") if args.variants else ["clean"]
    for name in variants:
        if name not in VARIANTS and name != "mixed":
            sys.exit(f"unknown variant {name}; choose from {', '.join(VARIANTS)} or mixed")
    jobs = []
    for c in range(args.channels):
        frames = []
        for k, picture in enumerate(pictures(args, c, args.frames)):
            name = variants[(c * args.frames + k) % len(variants)]
            if name == "mixed":
                name = rng.choice(VARIANTS)
            frames.append(FrameJob(picture, name))
        jobs.append(ChannelJob(frames, bin_cap=args.bin_cap, out_log2=args.out_log2))
    system = build_system(jobs, args.engines, args.max_width, args.seed, fast=args.fast)
    write_case(system, args.folder)
    summary = case_summary(system)
    for channel in summary["channels"]:
        for frame in channel["frames"]:
            location = (f" at row {frame['row']} column {frame['column']} location "
                        f"{frame['location']}" if frame["status"] != "OK" else "")
            print(f"channel {channel['index']} frame {frame['index']}: {frame['status']}"
                  f"{location}, bytes {frame['bytes']}")
    return 0


def command_decode(args):
    with open(args.frame, "rb") as handle:
        frame = handle.read()
    context_words = None
    if args.context:
        with open(args.context, "rb") as handle:
            data = handle.read()
        context_words = [int.from_bytes(data[4 * i:4 * i + 4], "little") for i in range(256)]
    result = decode_frame_bytes(frame, context_words, bin_cap=args.bin_cap,
                                budget=args.budget, max_width=args.max_width)
    print(f"status {STATUS_NAMES[result.status]} location {result.partition} row {result.row}"
          f" column {result.column} slice {result.slice} {result.detail}")
    for s, records in enumerate(result.records):
        print(f"slice {s}: {result.ctus[s]} CTUs, {len(records)} records")
        if args.records:
            for word in records:
                print(f"  {word:016x}")
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m dv.model")
    commands = parser.add_subparsers(dest="command", required=True)

    gen = commands.add_parser("gen", help="write a system test case into a folder")
    gen.add_argument("folder")
    gen.add_argument("--seed", type=int, default=1)
    gen.add_argument("--channels", type=int, default=1)
    gen.add_argument("--frames", type=int, default=2, help="frames per channel")
    gen.add_argument("--size", type=parse_size, default=(256, 128), help="WIDTHxHEIGHT")
    gen.add_argument("--slices", type=int, default=1, choices=(1, 2, 4, 8))
    gen.add_argument("--preset", default="typical", choices=sorted(PRESETS))
    gen.add_argument("--pattern", help="ffmpeg test source instead of synthetic syntax")
    gen.add_argument("--qp", type=int, default=30, help="quantizer of pattern frames")
    gen.add_argument("--variants", default="clean",
                     help="comma-separated variants, dealt to frames in turn, or mixed")
    gen.add_argument("--engines", type=int, default=8)
    gen.add_argument("--max-width", type=int, default=8192)
    gen.add_argument("--bin-cap", type=int, default=0xFFFFF)
    gen.add_argument("--out-log2", type=int, default=None)
    gen.add_argument("--fast", action="store_true",
                     help="take clean frames' results from the encoder, without decoding")
    gen.set_defaults(handler=command_gen)

    decode = commands.add_parser("decode", help="decode one frame file")
    decode.add_argument("frame")
    decode.add_argument("--context", help="1 KB context image file")
    decode.add_argument("--bin-cap", type=int, default=None)
    decode.add_argument("--budget", type=int, default=None)
    decode.add_argument("--max-width", type=int, default=8192)
    decode.add_argument("--records", action="store_true")
    decode.set_defaults(handler=command_decode)

    args = parser.parse_args(argv)
    if args.command == "gen":
        args.width, args.height = args.size
    return args.handler(args)


if __name__ == "__main__":
    sys.exit(main())
