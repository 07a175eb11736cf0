#!/usr/bin/env python3
"""Model images for the model store testbench, one 128-bit beat per hex line."""

import argparse
import os
import random
import struct
import zlib

MAGIC = 0x4D444248
FORMAT = 1

LERR_NONE = 0
LERR_MAGIC = 1
LERR_BUILD = 2
LERR_CLASSES = 3
LERR_CRC = 5


def sign_extend_24(value):
    value &= 0xFFFFFF
    return value | 0xFF000000 if value & 0x800000 else value


def tree_words(rng, trees, depth):
    words = []
    for level in range(depth + 1):
        for _node in range(1 << level):
            for _tree in range(trees):
                if level < depth:
                    feature = rng.randrange(32)
                    threshold = rng.randrange(1 << 24)
                    words.append(feature | (threshold << 5))
                else:
                    leaf = rng.randrange(1 << 16)
                    leaf_class = rng.randrange(4)
                    words.append(leaf | (leaf_class << 16))
    return words


def image_bytes(header, body):
    words = header + body
    data = b"".join(struct.pack("<I", w & 0xFFFFFFFF) for w in words)
    crc = zlib.crc32(data) & 0xFFFFFFFF
    return data + struct.pack("<IIII", crc, 0, 0, 0)


def write_hex(path, data):
    with open(path, "w") as out:
        for offset in range(0, len(data), 16):
            beat = int.from_bytes(data[offset:offset + 16], "little")
            out.write("%032x\n" % beat)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--trees", type=int, required=True)
    parser.add_argument("--depth", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)
    images = []

    def make_header(classes):
        bases = [sign_extend_24(rng.randrange(1 << 24)) for _ in range(4)]
        return [MAGIC, FORMAT, args.trees, args.depth, classes,
                rng.randrange(1 << 32)] + bases + [rng.randrange(1 << 32) for _ in range(6)]

    def add(name, header, body, cause, corrupt_crc=False, top_byte=None):
        data = bytearray(image_bytes(header, body))
        if corrupt_crc:
            data[-16] ^= 0x01
        if top_byte is not None:
            data[-16 + top_byte] ^= 0x80
        write_hex(os.path.join(args.out, name + ".hex"), bytes(data))
        images.append((name, header[5], header[4], header[6:10], cause))

    # Good images with every class count
    for index, classes in enumerate([4, 1, 3, 2]):
        add("good%d" % index, make_header(classes),
            tree_words(rng, args.trees, args.depth), LERR_NONE)

    # One fault each, CRC recomputed so that only the named field is wrong
    body = tree_words(rng, args.trees, args.depth)
    faults = [
        ("bad_magic", 0, MAGIC ^ 0x100, LERR_MAGIC),
        ("bad_format", 1, 2, LERR_MAGIC),
        ("bad_trees", 2, args.trees * 2, LERR_BUILD),
        ("bad_depth", 3, args.depth + 1, LERR_BUILD),
        ("bad_classes0", 4, 0, LERR_CLASSES),
        ("bad_classes5", 4, 5, LERR_CLASSES),
        ("bad_base1", 7, 0x00800000, LERR_CLASSES),
        ("bad_base3", 9, 0xFF7FFFFF, LERR_CLASSES),
    ]
    for name, word, value, cause in faults:
        header = make_header(2)
        header[word] = value
        add(name, header, body, cause)
    add("bad_crc", make_header(4), body, LERR_CRC, corrupt_crc=True)

    # Correct CRC with one bit set above bit 31 of the last beat
    add("bad_crc_low", make_header(4), body, LERR_CRC, top_byte=4)
    add("bad_crc_high", make_header(4), body, LERR_CRC, top_byte=15)

    with open(os.path.join(args.out, "images.txt"), "w") as out:
        for name, model_id, classes, bases, cause in images:
            out.write("%s %08x %d %08x %08x %08x %08x %d\n" %
                      ((name, model_id, classes) + tuple(bases) + (cause,)))


if __name__ == "__main__":
    main()
