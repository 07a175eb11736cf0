#!/usr/bin/env python3
import numpy as np

FEATURES_USED = 25


def empty(trees, depth, classes=4, model_id=0, base=(0, 0, 0, 0)):
    """All trees with zero leaves. Nodes are in heap order (level d, node n at 2^d - 1 + n)."""
    return {
        "trees": trees, "depth": depth, "classes": classes, "model_id": model_id,
        "base": np.array(base, np.int64),
        "feature": np.zeros((trees, (1 << depth) - 1), np.int64),
        "threshold": np.zeros((trees, (1 << depth) - 1), np.int64),
        "leaf": np.zeros((trees, 1 << depth), np.int64),
        "leaf_class": np.zeros((trees, 1 << depth), np.int64),
        "class_thr": np.full(4, 0x7FFFFFFF, np.int64),
    }


def random_ensemble(trees, depth, feat, params, rng):
    """Random trees whose thresholds are quantiles of the features they test.

    The quantile is interpolated and rounded down, as a ground tool would
    turn a trained threshold between two values into an integer one, so a
    threshold seldom sits exactly on a training value.

    feat is an (N, 32) array of training vectors. A tree of depth below the
    build's is padded by giving every leaf the value of its ancestor leaf, so
    the dummy nodes below cannot change a score.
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
                e["threshold"][i, (1 << d) - 1 + n] = int(np.floor(np.quantile(feat[:, f], q)))
        small = rng.integers(-leaf_max, leaf_max + 1, size=1 << used_depth)
        small_cls = rng.integers(0, classes, size=1 << used_depth)
        for leaf in range(1 << depth):
            a = leaf >> (depth - used_depth)
            e["leaf"][i, leaf] = small[a]
            e["leaf_class"][i, leaf] = small_cls[a]
    return e


def stump(trees, depth, slot, threshold, value=1000, cls=0, classes=4):
    """Tree 0 alone: feature slot above threshold adds value to class cls."""
    e = empty(trees, depth, classes, model_id=0x57)
    e["feature"][0, 0] = slot
    e["threshold"][0, 0] = threshold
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


def score_exact(e, feat):
    """Independent NumPy walk of the trees on integer vectors (right when feature > threshold)."""
    n = feat.shape[0]
    s = np.tile(e["base"].astype(np.int64), (n, 1))
    rows = np.arange(n)
    for i in range(e["trees"]):
        node = np.zeros(n, np.int64)
        for d in range(e["depth"]):
            h = (1 << d) - 1 + node
            right = feat[rows, e["feature"][i, h]] > e["threshold"][i, h]
            node = 2 * node + right
        np.add.at(s, (rows, e["leaf_class"][i, node]), e["leaf"][i, node])
    return s
