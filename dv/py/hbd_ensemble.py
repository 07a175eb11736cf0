#!/usr/bin/env python3
import numpy as np

import hbd_image

FEATURES_USED = 25


def empty(trees, depth, classes=4, model_id=0, base=(0, 0, 0, 0)):
    """All trees with zero leaves. Nodes are in heap order (level d, node n at 2^d - 1 + n).

    split holds the real thresholds (feature units) and threshold the image's
    integer thresholds converted from them.
    """
    return {
        "trees": trees, "depth": depth, "classes": classes, "model_id": model_id,
        "base": np.array(base, np.int64),
        "feature": np.zeros((trees, (1 << depth) - 1), np.int64),
        "split": np.zeros((trees, (1 << depth) - 1), np.float64),
        "threshold": np.zeros((trees, (1 << depth) - 1), np.int64),
        "leaf": np.zeros((trees, 1 << depth), np.int64),
        "leaf_class": np.zeros((trees, 1 << depth), np.int64),
        "class_thr": np.full(4, 0x7FFFFFFF, np.int64),
    }


def random_ensemble(trees, depth, values, params, rng):
    """Random trees whose real thresholds are quantiles of the features they test.

    values is an (N, 32) array of training features in feature units, the
    double-precision values a ground tool trains on. The quantile is
    interpolated, so a threshold lies between training values as a trained
    one does, and the image gets it through the threshold conversion.

    A tree of depth below the build's is padded by giving every leaf the
    value of its ancestor leaf, so the dummy nodes below cannot change a score.
    """
    used = params.get("used_trees", trees)
    used_depth = params.get("used_depth", depth)
    classes = params.get("classes", 4)
    leaf_max = params.get("leaf_max", 2000)
    e = empty(trees, depth, classes, params.get("model_id", 1),
              rng.integers(-(1 << 16), 1 << 16, size=4))
    slots = params.get("slots", list(range(FEATURES_USED)))

    for i in range(used):
        for d in range(used_depth):
            for n in range(1 << d):
                f = int(rng.choice(slots))
                q = rng.uniform(0.02, 0.98)
                e["feature"][i, (1 << d) - 1 + n] = f
                e["split"][i, (1 << d) - 1 + n] = float(np.quantile(values[:, f], q))
        small = rng.integers(-leaf_max, leaf_max + 1, size=1 << used_depth)
        small_cls = rng.integers(0, classes, size=1 << used_depth)
        for leaf in range(1 << depth):
            a = leaf >> (depth - used_depth)
            e["leaf"][i, leaf] = small[a]
            e["leaf_class"][i, leaf] = small_cls[a]
    e["threshold"] = hbd_image.thresholds(e)
    return e


def stump(trees, depth, slot, threshold, value=1000, cls=0, classes=4):
    """Tree 0 alone: feature slot above threshold (LSB units) adds value to class cls."""
    e = empty(trees, depth, classes, model_id=0x57)
    e["feature"][0, 0] = slot
    e["split"][0, 0] = float(hbd_image.to_real(threshold, slot))
    e["threshold"] = hbd_image.thresholds(e)
    e["leaf"][0, 1 << (depth - 1):] = value
    e["leaf_class"][0, :] = cls
    return e


def set_class_thresholds(e, scores, hit_share):
    """Class thresholds at the (1 - hit_share) quantile of each class score."""
    for c in range(4):
        e["class_thr"][c] = int(np.quantile(scores[:, c], 1.0 - hit_share, method="nearest"))
    return e


def save(e, path):
    np.savez(path, **{k: np.asarray(v) for k, v in e.items()})


def load(path):
    z = np.load(path)
    e = {k: z[k] for k in z.files}
    for k in ("trees", "depth", "classes", "model_id"):
        e[k] = int(e[k])
    return e


def _walk(e, x, thr, tree, rows):
    node = np.zeros(len(rows), np.int64)
    for d in range(e["depth"]):
        h = (1 << d) - 1 + node
        node = 2 * node + (x[rows, e["feature"][tree, h]] > thr[tree, h])
    return node


def _score(e, x, thr):
    n = x.shape[0]
    s = np.tile(e["base"].astype(np.int64), (n, 1))
    rows = np.arange(n)
    for i in range(e["trees"]):
        node = _walk(e, x, thr, i, rows)
        np.add.at(s, (rows, e["leaf_class"][i, node]), e["leaf"][i, node])
    return s


def score_exact(e, feat):
    """Independent NumPy walk on integer vectors against the image thresholds."""
    return _score(e, np.asarray(feat, np.int64), e["threshold"])


def score_real(e, values):
    """The double-precision ensemble: real features against the real thresholds."""
    return _score(e, np.asarray(values, np.float64), e["split"])


def diverge(e, feat, values):
    """Nearest parting node of the exact and double walks, per vector.

    Returns the distance |value - split| in LSB of the slot and the slot,
    (inf, -1) where no tree parts.
    """
    feat = np.asarray(feat, np.int64)
    values = np.asarray(values, np.float64)
    n = feat.shape[0]
    rows = np.arange(n)
    best = np.full(n, np.inf)
    slot = np.full(n, -1, np.int64)
    for i in range(e["trees"]):
        node = np.zeros(n, np.int64)
        alive = np.ones(n, bool)
        for d in range(e["depth"]):
            h = (1 << d) - 1 + node
            f = e["feature"][i, h]
            right = feat[rows, f] > e["threshold"][i, h]
            right_dbl = values[rows, f] > e["split"][i, h]
            part = alive & (right != right_dbl)
            dist = np.abs(np.ldexp(values[rows, f] - e["split"][i, h], hbd_image.FRAC[f]))
            closer = part & (dist < best)
            best[closer] = dist[closer]
            slot[closer] = f[closer]
            alive &= ~part
            node = 2 * node + right
    return best, slot
