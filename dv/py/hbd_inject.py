#!/usr/bin/env python3
import numpy as np


def vectors_bytes(feat, junk_rng=None):
    """feat is (frames, tiles, 32) or (vectors, 32). Bits 31:24 carry junk when a
    generator is given, because the block must ignore them."""
    f = np.asarray(feat, np.int64).reshape(-1, 32)
    w = (f & 0xFFFFFF).astype(np.uint32)
    if junk_rng is not None:
        w |= junk_rng.integers(0, 256, size=w.shape, dtype=np.uint32) << np.uint32(24)
    return w.astype("<u4").tobytes()


def write(path, feat, junk_rng=None):
    data = vectors_bytes(feat, junk_rng)
    with open(path, "wb") as f:
        f.write(data)
    return len(data)
