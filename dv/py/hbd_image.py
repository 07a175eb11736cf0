#!/usr/bin/env python3
import struct
import zlib

import numpy as np

MAGIC = 0x4D444248
FORMAT = 1
FEAT_MIN = -(1 << 23)
FEAT_MAX = (1 << 23) - 1

# fraction bits of feature slots 0 to 31
FRAC = np.array([18, 23, 23, 25, 25, 25, 22,
                 18, 23, 23, 25, 25, 25, 22,
                 22, 22, 0, 18, 20, 20, 0, 23, 23, 23, 23,
                 0, 0, 0, 0, 0, 0, 0], np.int64)

# broken variant: LOAD_STATUS cause it must raise
BROKEN = {"magic": 1, "format": 1, "trees": 2, "depth": 2, "classes": 3, "base": 3,
          "length": 4, "crc": 5}


def image_bytes(trees, depth):
    return 16 * (4 + trees * ((2 << depth) - 1) // 4 + 1)


def to_real(lsb, slots=None):
    """Feature values from LSB units, exactly (a power-of-two scaling)."""
    lsb = np.asarray(lsb, np.float64)
    frac = FRAC if slots is None else FRAC[np.asarray(slots)]
    return np.ldexp(lsb, -frac)


def convert(split, slots):
    """Image threshold h = clamp(floor(t * 2^F)) of real thresholds t on feature slots.

    An integer feature x then goes right (x > h) exactly when x / 2^F > t,
    except for x = -2^23 under a threshold below -2^23 LSB, which the clamp
    cannot express.
    """
    lsb = np.ldexp(np.asarray(split, np.float64), FRAC[np.asarray(slots)])
    return np.clip(np.floor(lsb), FEAT_MIN, FEAT_MAX).astype(np.int64)


def thresholds(e):
    return convert(e["split"], e["feature"])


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

    h_all = thresholds(e)
    words = []
    for d in range(depth + 1):
        for n in range(1 << d):
            if d < depth:
                h = (1 << d) - 1 + n
                f = e["feature"][:, h].astype(np.uint64)
                t = (h_all[:, h] & 0xFFFFFF).astype(np.uint64)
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


def splits_lsb(e):
    """Real thresholds in LSB units in image order (level, node, tree), for the C model."""
    trees, depth = e["trees"], e["depth"]
    lsb = np.ldexp(np.asarray(e["split"], np.float64), FRAC[e["feature"]])
    order = [lsb[:, h] for h in range((1 << depth) - 1)]
    return np.concatenate(order).reshape(-1) if order else np.zeros(0)


def write_splits(path, e):
    splits_lsb(e).astype("<f8").tofile(path)
