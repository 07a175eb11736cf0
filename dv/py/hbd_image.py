#!/usr/bin/env python3
import struct
import zlib

import numpy as np

MAGIC = 0x4D444248
FORMAT = 1

# broken variant: LOAD_STATUS cause it must raise
BROKEN = {"magic": 1, "format": 1, "trees": 2, "depth": 2, "classes": 3, "base": 3,
          "length": 4, "crc": 5}


def image_bytes(trees, depth):
    return 16 * (4 + trees * ((2 << depth) - 1) // 4 + 1)


def build(e, broken=None):
    trees, depth = e["trees"], e["depth"]
    header = [MAGIC, FORMAT, trees, depth, e["classes"], e["model_id"] & 0xFFFFFFFF]
    header += [int(b) & 0xFFFFFFFF for b in e["base"]] + [0] * 6

    if broken == "magic":
        header[0] ^= 0x100
    elif broken == "format":
        header[1] = 2
    elif broken == "trees":
        header[2] = trees * 2
    elif broken == "depth":
        header[3] = depth + 1
    elif broken == "classes":
        header[4] = 5
    elif broken == "base":
        header[6] = 0x00800000

    words = []
    for d in range(depth + 1):
        for n in range(1 << d):
            if d < depth:
                h = (1 << d) - 1 + n
                f = e["feature"][:, h].astype(np.uint64)
                t = (e["threshold"][:, h].astype(np.int64) & 0xFFFFFF).astype(np.uint64)
                words.append(f | (t << np.uint64(5)))
            else:
                v = (e["leaf"][:, n].astype(np.int64) & 0xFFFF).astype(np.uint64)
                c = e["leaf_class"][:, n].astype(np.uint64)
                words.append(v | (c << np.uint64(16)))
    body = np.concatenate(words).astype("<u4").tobytes()
    if broken == "length":
        body = body[:-16]

    data = struct.pack("<16I", *header) + body
    crc = zlib.crc32(data) & 0xFFFFFFFF
    if broken == "crc":
        crc ^= 1
    data += struct.pack("<4I", crc, 0, 0, 0)
    if broken is None:
        assert len(data) == image_bytes(trees, depth)
    return data
