#!/usr/bin/env python3
import sys

import numpy as np
import onnx
import onnxruntime as ort
from onnx import TensorProto, helper, numpy_helper

import hbd_image

BRANCH_LEQ = 0


def build_model(e):
    """ai.onnx.ml TreeEnsemble (opset 5) with 4 targets plus the base scores.

    Inputs are features in feature units and the splits are the ensemble's
    real thresholds. The splits go in as a double tensor and the input is
    double, so onnxruntime holds every threshold exactly and compares in
    double. The image is converted from these same values, so on the block's
    own features (x / 2^F, exact) it must give the block's scores.
    A node sends feature <= threshold to its true branch, which is the left
    child, matching the block's rule that only feature > threshold goes right.
    """
    trees, depth = e["trees"], e["depth"]
    inner = (1 << depth) - 1
    feature, split, true_id, true_leaf, false_id, false_leaf = [], [], [], [], [], []
    leaf_target, leaf_weight, roots = [], [], []

    for i in range(trees):
        node0, leaf0 = i * inner, i * (1 << depth)
        roots.append(node0)
        for h in range(inner):
            d = int(np.floor(np.log2(h + 1)))
            n = h - ((1 << d) - 1)
            feature.append(int(e["feature"][i, h]))
            split.append(float(e["split"][i, h]))
            for child, ids, leafs in ((2 * n, true_id, true_leaf), (2 * n + 1, false_id, false_leaf)):
                if d + 1 == depth:
                    ids.append(leaf0 + child)
                    leafs.append(1)
                else:
                    ids.append(node0 + (1 << (d + 1)) - 1 + child)
                    leafs.append(0)
        for leaf in range(1 << depth):
            leaf_target.append(int(e["leaf_class"][i, leaf]))
            leaf_weight.append(float(e["leaf"][i, leaf]))

    node = helper.make_node(
        "TreeEnsemble", ["X"], ["S"], domain="ai.onnx.ml",
        aggregate_function=1, post_transform=0, n_targets=4, tree_roots=roots,
        nodes_featureids=feature,
        nodes_splits=numpy_helper.from_array(np.array(split, np.float64)),
        nodes_modes=numpy_helper.from_array(np.full(len(split), BRANCH_LEQ, np.uint8)),
        nodes_truenodeids=true_id, nodes_trueleafs=true_leaf,
        nodes_falsenodeids=false_id, nodes_falseleafs=false_leaf,
        leaf_targetids=leaf_target,
        leaf_weights=numpy_helper.from_array(np.array(leaf_weight, np.float64)))
    base = numpy_helper.from_array(np.asarray(e["base"], np.float64).reshape(1, 4), "base")
    add = helper.make_node("Add", ["S", "base"], ["Y"])
    graph = helper.make_graph(
        [node, add], "hbd_ensemble",
        [helper.make_tensor_value_info("X", TensorProto.DOUBLE, [None, 32])],
        [helper.make_tensor_value_info("Y", TensorProto.DOUBLE, [None, 4])], [base])
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 17),
                                                    helper.make_opsetid("ai.onnx.ml", 5)])
    model.ir_version = 9
    onnx.checker.check_model(model)
    return model


class Scorer:
    def __init__(self, e):
        self.model = build_model(e)
        opts = ort.SessionOptions()
        opts.intra_op_num_threads = 1
        self.session = ort.InferenceSession(self.model.SerializeToString(), opts,
                                            providers=["CPUExecutionProvider"])

    def scores(self, values):
        """Scores of features in feature units."""
        x = np.ascontiguousarray(values, np.float64).reshape(-1, 32)
        return self.session.run(["Y"], {"X": x})[0]

    def scores_lsb(self, lsb):
        """Scores of features in LSB units (block integers or model doubles)."""
        return self.scores(hbd_image.to_real(np.asarray(lsb, np.float64).reshape(-1, 32)))


def winners(scores, class_thr, classes):
    """Tile winner (ties to the lower class), its margin and hit."""
    m = np.asarray(scores, np.float64)[:, :classes] - np.asarray(class_thr, np.float64)[:classes]
    cls = np.argmax(m, axis=1)
    margin = m[np.arange(len(m)), cls]
    return cls, margin, margin >= 0


def check_records(e, data):
    """Re-scores the features of valid records and compares scores, class and hit."""
    rec = np.frombuffer(data, "<u4").reshape(-1, 64)
    valid = (rec[:, 0] >> 9 & 1) == 0
    feat = rec[valid, 16:48].view(np.int32).astype(np.float64)
    got = rec[valid, 8:12].view(np.int32).astype(np.float64)
    if not valid.any():
        return 0, 0
    want = Scorer(e).scores_lsb(feat)
    cls, _, hit = winners(want, e["class_thr"], e["classes"])
    ok = np.all(want == got, axis=1)
    ok &= cls == (rec[valid, 0] >> 24 & 3)
    ok &= hit == ((rec[valid, 0] >> 10 & 1) == 1)
    return int(ok.sum()), int((~ok).sum())


def main():
    import hbd_ensemble

    if len(sys.argv) != 3:
        sys.exit("usage: hbd_onnx.py ENSEMBLE.npz RECORDS.bin")
    e = hbd_ensemble.load(sys.argv[1])
    with open(sys.argv[2], "rb") as f:
        passed, failed = check_records(e, f.read())
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed or not passed else 0)


if __name__ == "__main__":
    main()
