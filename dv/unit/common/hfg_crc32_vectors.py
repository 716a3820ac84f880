#!/usr/bin/env python3
"""Write CRC-32 test frames and their zlib FCS for the CRC unit test."""

import argparse
import pathlib
import random
import zlib

BEAT_BYTES = 8


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--dir", type=pathlib.Path, required=True)
    parser.add_argument("--frames", type=int, default=400)
    args = parser.parse_args()

    generator = random.Random(args.seed)
    lengths = [1, 7, 8, 9, 60, 64, 65, 1518, 9600]
    lengths += [generator.randint(1, 300) for _ in range(args.frames - len(lengths))]

    # One frame line, then one line a beat with keep and data (byte 0 in bits 7:0)
    path = args.dir / "crc32_vectors.txt"
    with path.open("w") as out:
        for length in lengths:
            frame = bytes(generator.getrandbits(8) for _ in range(length))
            beats = [frame[i:i + BEAT_BYTES] for i in range(0, length, BEAT_BYTES)]
            out.write(f"{len(beats)} {zlib.crc32(frame):08x}\n")
            for beat in beats:
                keep = (1 << len(beat)) - 1
                data = int.from_bytes(beat, "little")
                out.write(f"{keep:02x} {data:016x}\n")
    print(f"wrote {len(lengths)} frames to {path}")


if __name__ == "__main__":
    main()
