#!/usr/bin/env python3
import json
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "py"))

import hbd_ensemble  # noqa: E402
import hbd_frames  # noqa: E402
import hbd_image  # noqa: E402
import hbd_inject  # noqa: E402
import hbd_refc  # noqa: E402


def features(case, frames):
    fe = hbd_refc.FeatureEngine(case["set"], case["pixel_w"])
    out = [fe.frame(img, hist_reset=(i == 0)) for i, img in enumerate(frames)]
    return np.stack([o[0] for o in out]), np.stack([o[2] for o in out])


def training_features(case):
    """Integer features and double features in feature units of frames of another seed."""
    train = dict(case, seed=case["train_seed"], frames=case.get("train_frames", case["frames"]))
    feat, dbl = features(train, hbd_frames.scene_frames(train))
    return feat.reshape(-1, 32), hbd_image.to_real(dbl.reshape(-1, 32))


def make_ensemble(case, spec, test_feat, test_dbl, rng):
    b = case["build"]
    kind = spec["kind"]
    if kind == "random":
        if spec.get("thresholds", "train") == "train":
            source, values = training_features(case)
        else:
            source, values = test_feat, hbd_image.to_real(test_dbl)
        e = hbd_ensemble.random_ensemble(b["trees"], b["depth"], values, spec, rng)
        scores = hbd_ensemble.score_exact(e, source)
        e = hbd_ensemble.set_class_thresholds(e, scores, spec.get("hit_share", 0.1))
    elif kind in ("stump", "on_threshold"):
        slot = spec["slot"]
        if kind == "on_threshold":
            values = test_feat[:, slot]
            threshold = int(values[int(np.argsort(values, kind="stable")[len(values) // 2])])
        else:
            threshold = spec["threshold"]
        value = spec.get("value", 1000)
        e = hbd_ensemble.stump(b["trees"], b["depth"], slot, threshold, value)
        e["model_id"] = spec.get("model_id", e["model_id"])
        # class 0 hits exactly when the root goes right, the other classes never
        e["class_thr"] = np.array([value, 0x7FFFFFFF, 0x7FFFFFFF, 0x7FFFFFFF], np.int64)
    elif kind == "zero":
        e = hbd_ensemble.empty(b["trees"], b["depth"], spec.get("classes", 4), spec.get("model_id", 0))
        e["class_thr"] = np.array(spec.get("class_thr", [0, 0, 0, 0]), np.int64)
    else:
        raise ValueError(f"unknown ensemble kind {kind}")
    if "class_thr" in spec and kind != "zero":
        e["class_thr"] = np.array(spec["class_thr"], np.int64)
    return e


def run(path, out_root):
    case = json.loads(pathlib.Path(path).read_text())
    out = pathlib.Path(out_root) / case["name"]
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(case["seed"] + 7)
    s = case["set"]
    lines = [f"name {case['name']}", f"width {case['width']}", f"height {case['height']}",
             f"pixel_w {case['pixel_w']}"]
    lines += [f"set {k} {int(v)}" for k, v in s.items()]

    frames = hbd_frames.case_frames(case)
    kinds = ["scene"] * case["frames"] + list(case.get("directed", []))
    for i, (img, kind) in enumerate(zip(frames, kinds)):
        img.astype("<u2").tofile(out / f"frame_{i:03d}.raw")
        lines.append(f"frame frame_{i:03d}.raw {kind}")
    test_feat, test_dbl = features(case, frames)

    for k, spec in enumerate(case.get("ensembles", [])):
        e = make_ensemble(case, spec, test_feat.reshape(-1, 32), test_dbl.reshape(-1, 32), rng)
        img = hbd_image.build(e)
        (out / f"model_{k}.bin").write_bytes(img)
        hbd_ensemble.save(e, out / f"ensemble_{k}.npz")
        hbd_image.write_splits(out / f"splits_{k}.bin", e)
        thr = " ".join(str(int(x)) for x in e["class_thr"])
        lines.append(f"ensemble model_{k}.bin ensemble_{k}.npz {int(e['model_id']) & 0xFFFFFFFF} "
                     f"{int(e['classes'])} {thr} splits_{k}.bin")
        if k == 0 and case.get("broken"):
            for name in case["broken"]:
                (out / f"broken_{name}.bin").write_bytes(hbd_image.build(e, name))
                lines.append(f"broken {name} broken_{name}.bin {hbd_image.BROKEN[name]}")

    inj = case.get("inject")
    if inj:
        vec = test_feat[: inj["frames"], : inj["tiles"]]
        junk = np.random.default_rng(case["seed"] + 11) if inj.get("junk") else None
        hbd_inject.write(out / "inject.bin", vec, junk)
        lines.append(f"inject inject.bin {inj['frames']} {inj['tiles']}")

    (out / "case.txt").write_text("\n".join(lines) + "\n")
    print(f"{case['name']}: {len(frames)} frames, {len(case.get('ensembles', []))} ensembles")


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: tb_cases.py OUTDIR CASE.json [CASE.json ...]")
    for path in sys.argv[2:]:
        run(path, sys.argv[1])


if __name__ == "__main__":
    main()
