#!/usr/bin/env python3
import argparse
import random
import zlib

BEAT_BYTES = 16


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("output")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--messages", type=int, default=200)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    lengths = [0, 1, 64] + [rng.randint(1, 64) for _ in range(args.messages - 3)]
    # Message count, then per message its beat count and one line per beat
    # with the beat in hex (byte 0 in the low bits) and zlib's CRC so far.
    with open(args.output, "w") as out:
        out.write(f"{len(lengths)}\n")
        for beats in lengths:
            out.write(f"{beats}\n")
            message = b""
            for _ in range(beats):
                kind = rng.random()
                if kind < 0.05:
                    beat = bytes(BEAT_BYTES)
                elif kind < 0.10:
                    beat = b"\xff" * BEAT_BYTES
                else:
                    beat = bytes(rng.getrandbits(8) for _ in range(BEAT_BYTES))
                message += beat
                word = int.from_bytes(beat, "little")
                out.write(f"{word:032x} {zlib.crc32(message):08x}\n")


if __name__ == "__main__":
    main()
