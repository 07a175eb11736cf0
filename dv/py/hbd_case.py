#!/usr/bin/env python3
import json
import pathlib
import sys
import zlib
from fractions import Fraction

import numpy as np

import hbd_ensemble
import hbd_frames
import hbd_image
import hbd_inject
import hbd_onnx
import hbd_refc



class Checks:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, ok, what):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            print(f"FAIL {what}")


def frame_features(case, frames):
    s = case["set"]
    fe = hbd_refc.FeatureEngine(s, case["pixel_w"])
    out = [fe.frame(img, hist_reset=(i == 0)) for i, img in enumerate(frames)]
    return (np.stack([o[0] for o in out]), np.stack([o[1] for o in out]),
            np.stack([o[2] for o in out]))


def training_features(case):
    """Features of scene frames drawn with another seed, as a ground team trains on other data.

    Returns the integer features and the double features in feature units.
    """
    train = dict(case, seed=case.get("train_seed", case["seed"] + 1000),
                 frames=case.get("train_frames", case["frames"]))
    feat, _, dbl = frame_features(train, hbd_frames.scene_frames(train))
    return feat.reshape(-1, 32), hbd_image.to_real(dbl.reshape(-1, 32))


def make_ensemble(case, feat, dbl, rng, thresholds=None):
    b, p = case["build"], case["ensemble"]
    flat = feat.reshape(-1, 32)
    kind = p["kind"]
    if kind == "random":
        source, values = flat, hbd_image.to_real(dbl.reshape(-1, 32))
        if (thresholds or p.get("thresholds", "same")) == "train":
            source, values = training_features(case)
        e = hbd_ensemble.random_ensemble(b["trees"], b["depth"], values, p, rng)
        exact = hbd_ensemble.score_exact(e, source)
        return hbd_ensemble.set_class_thresholds(e, exact, p.get("hit_share", 0.1))
    elif kind == "stump":
        e = hbd_ensemble.stump(b["trees"], b["depth"], p["slot"], p["threshold"], p.get("value", 1000))
    elif kind == "on_threshold":
        # threshold exactly on one tile's value, which must go left
        values = flat[:, p["slot"]]
        pick = int(np.argsort(values)[len(values) // 2])
        e = hbd_ensemble.stump(b["trees"], b["depth"], p["slot"], int(values[pick]), p.get("value", 1000))
        e["on_threshold_vector"] = pick
    else:
        raise ValueError(kind)
    exact = hbd_ensemble.score_exact(e, flat)
    return hbd_ensemble.set_class_thresholds(e, exact, p.get("hit_share", 0.1))


def check_directed(case, feat, flags, checks):
    s = case["set"]
    n_scene = case["frames"]
    full = (1 << case["pixel_w"]) - 1
    for k, kind in enumerate(case.get("directed", [])):
        f, fl = feat[n_scene + k], flags[n_scene + k]
        if kind == "empty_tile":
            checks.check(f[0, 0] == -(1 << 23) and fl[0] & 0x7F == 0x7F, "empty tile takes defaults")
        elif kind == "single_pixel":
            t = min(1, s["tiles_x"] * s["tiles_y"] - 1)
            bright = min(3000, full) - s["pedestal"] > s["bright_thr"]
            checks.check(f[t, 3] == 0 and f[t, 4] == 0 and f[t, 5] == 0, "single pixel variances are 0")
            if bright:
                checks.check(f[t, 10] == 0 and f[t, 11] == 0 and f[t, 12] == 0 and fl[t] >> 13 & 1,
                             "single bright pixel: bright variances 0, ELONG_B default")
        elif kind == "saturated_tile":
            t = min(2, s["tiles_x"] * s["tiles_y"] - 1)
            sat_all = full >= s["sat_level"]
            checks.check(f[t, 16] == full - s["pedestal"], "saturated tile peak")
            checks.check(f[t, 15] == ((1 << int(hbd_image.FRAC[15])) if sat_all else 0),
                         "saturated tile area")
            size = 1 << s["tile_log2"]
            var = Fraction(size * size - 1, 12 * size * size) * (1 << int(hbd_image.FRAC[3]))
            checks.check(f[t, 3] == f[t, 4] == round(var) and f[t, 5] == 0, "flat tile variances")
            checks.check(f[t, 6] == 0 and fl[t] >> 6 & 1 == 0, "flat tile ELONG_A is 0 and computed")


def check_conversion(checks):
    """Threshold conversion on half-LSB points, on integers and at the clamps."""
    lo, hi = hbd_image.FEAT_MIN, hbd_image.FEAT_MAX
    for slot in range(32):
        checks.check(hbd_refc.feature_frac(slot) == hbd_image.FRAC[slot], f"slot {slot}: F in C and Python")

    points = []
    for slot in (0, 1, 3, 6, 16, 18):
        frac = int(hbd_image.FRAC[slot])
        for k in (5, -6, 1000001, -7340033):
            half = np.ldexp(k + 0.5, -frac)
            whole = np.ldexp(float(k), -frac)
            points += [(slot, np.nextafter(half, -np.inf), k), (slot, half, k),
                       (slot, np.nextafter(half, np.inf), k), (slot, whole, k),
                       (slot, np.nextafter(whole, -np.inf), k - 1), (slot, np.nextafter(whole, np.inf), k)]
        points += [(slot, 0.0, 0), (slot, -1e-300, -1), (slot, 1e-300, 0),
                   (slot, np.ldexp(float(hi), -frac), hi), (slot, np.ldexp(hi + 0.5, -frac), hi),
                   (slot, np.ldexp(float(hi + 1), -frac), hi), (slot, 1e9, hi),
                   (slot, np.ldexp(float(lo), -frac), lo), (slot, np.ldexp(lo + 0.5, -frac), lo),
                   (slot, np.nextafter(np.ldexp(float(lo), -frac), -np.inf), lo), (slot, -1e9, lo)]

    bad_convert = bad_image = bad_onnx = 0
    for slot, t, want in points:
        e = hbd_ensemble.empty(4, 1, classes=1)
        e["feature"][0, 0] = slot
        e["split"][0, 0] = t
        e["threshold"] = hbd_image.thresholds(e)
        e["leaf"][0, 1] = 1
        bad_convert += int(e["threshold"][0, 0] != want)

        img = hbd_image.build(e)
        word = int.from_bytes(img[64:68], "little")
        h = ((word >> 5) & 0xFFFFFF) - ((word >> 5 & 0x800000) << 1)
        bad_image += int(h != want or word & 31 != slot)

        # block rule on the image against onnxruntime on the real threshold
        x = np.unique(np.clip([want - 1, want, want + 1], lo, hi))
        feat = np.zeros((len(x), 32), np.int64)
        feat[:, slot] = x
        block = hbd_refc.score(img, 4, 1, feat)[:, 0]
        onnx = hbd_onnx.Scorer(e).scores_lsb(feat)[:, 0]
        inexpressible = (x == lo) & (np.ldexp(t, int(hbd_image.FRAC[slot])) < lo)
        bad_onnx += int(np.any((block != onnx) & ~inexpressible))
    n = len(points)
    checks.check(bad_convert == 0, f"threshold conversion: {bad_convert} of {n} points off floor and clamp")
    checks.check(bad_image == 0, f"threshold conversion: {bad_image} of {n} image node words wrong")
    checks.check(bad_onnx == 0, f"threshold conversion: {bad_onnx} of {n} points where the block and "
                 "onnxruntime part")
    print(f"threshold conversion: {n} points, {bad_convert + bad_image + bad_onnx} wrong")


def agreement(case, e, source, exact, on_dbl, diverge, checks):
    """Print the exact-against-double decision agreement and every disagreement."""
    if source == "case":
        source = case["ensemble"].get("thresholds", "same") if case["ensemble"]["kind"] == "random" else "directed"
    cls_x, _, hit_x = hbd_onnx.winners(exact, e["class_thr"], e["classes"])
    cls_d, _, hit_d = hbd_onnx.winners(on_dbl, e["class_thr"], e["classes"])
    differ = np.nonzero((cls_x != cls_d) | (hit_x != hit_d))[0]
    checks.check(all(diverge[i] <= 1.0 for i in differ),
                 f"every disagreement has a feature within 1 LSB, thresholds from {source} frames")
    for i in differ:
        print(f"disagreement tile-frame {i}, thresholds from {source} frames: class {cls_x[i]}/{cls_d[i]} "
              f"hit {hit_x[i]}/{hit_d[i]} nearest threshold {diverge[i]:.6f} LSB")
    n = len(cls_x)
    print(f"FIGURE {case['name']} decision agreement, thresholds from {source} frames: "
          f"{n - len(differ)} of {n} tile-frames ({100.0 * (n - len(differ)) / n:.3f} %)")
    return differ, hit_x


def run(case_path, out):
    case = json.loads(pathlib.Path(case_path).read_text())
    out = pathlib.Path(out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(case["seed"] + 1)
    b = case["build"]
    checks = Checks()

    frames = hbd_frames.case_frames(case)
    hbd_frames.write_frames(frames, out)
    feat, flags, dbl = frame_features(case, frames)
    check_directed(case, feat, flags, checks)

    # features against their doubles: every one within half an LSB
    err = np.abs(feat - dbl)
    checks.check(err.max() <= 0.5, f"model feature off its double by {err.max()}")

    e = make_ensemble(case, feat, dbl, rng)
    hbd_ensemble.save(e, out / "ensemble.npz")
    img = hbd_image.build(e)
    (out / "model.bin").write_bytes(img)
    checks.check(len(img) == hbd_image.image_bytes(b["trees"], b["depth"]), "image size")
    checks.check(hbd_refc.image_check(img, b["trees"], b["depth"]) == 0, "image accepted")
    checks.check(hbd_refc.crc32(img[:-16]) == zlib.crc32(img[:-16]), "C and zlib CRC agree")
    causes = {}
    for name, cause in hbd_image.BROKEN.items():
        bad = hbd_image.build(e, name)
        (out / f"broken_{name}.bin").write_bytes(bad)
        got = hbd_refc.image_check(bad, b["trees"], b["depth"])
        causes[name] = {"file": f"broken_{name}.bin", "cause": cause, "bytes": len(bad)}
        checks.check(got == cause, f"broken image {name}: cause {got}, expected {cause}")

    flat, flat_dbl = feat.reshape(-1, 32), dbl.reshape(-1, 32)
    split = hbd_image.splits_lsb(e)
    exact, sdbl, diverge = hbd_refc.score(img, b["trees"], b["depth"], flat, flat_dbl, split)
    scorer = hbd_onnx.Scorer(e)
    (out / "model.onnx").write_bytes(scorer.model.SerializeToString())
    on_int = scorer.scores_lsb(flat)
    on_dbl = scorer.scores_lsb(flat_dbl)
    checks.check(np.array_equal(hbd_ensemble.score_exact(e, flat), exact), "NumPy walk equals C exact scores")
    checks.check(np.array_equal(hbd_ensemble.score_real(e, hbd_image.to_real(flat_dbl)), sdbl),
                 "NumPy double walk equals C double-ensemble scores")
    dist, _ = hbd_ensemble.diverge(e, flat, hbd_image.to_real(flat_dbl))
    finite = np.isfinite(dist)
    checks.check(np.array_equal(finite, np.isfinite(diverge)) and
                 np.allclose(dist[finite], diverge[finite], rtol=0, atol=1e-6),
                 "NumPy and C parting distances agree")
    checks.check(np.array_equal(on_int, exact.astype(np.float64)), "onnxruntime equals C exact scores")
    checks.check(np.array_equal(on_dbl, sdbl.astype(np.float64)), "onnxruntime equals C double-ensemble scores")
    if "on_threshold_vector" in e:
        v = int(e["on_threshold_vector"])
        checks.check(np.array_equal(exact[v], e["base"]), "feature on its threshold goes left")

    # decision agreement, exact against double, per tile-frame
    differ, hit_x = agreement(case, e, "case", exact, on_dbl, diverge, checks)

    # A random ensemble is also drawn with thresholds from training frames of
    # another seed, and both figures are printed. Thresholds drawn from the
    # scored frames themselves sit on feature values far more often.
    p = case["ensemble"]
    if p["kind"] == "random":
        other = "train" if p.get("thresholds", "same") == "same" else "same"
        e2 = make_ensemble(case, feat, dbl, np.random.default_rng(case["seed"] + 2), other)
        img2 = hbd_image.build(e2)
        exact2, _, diverge2 = hbd_refc.score(img2, b["trees"], b["depth"], flat, flat_dbl,
                                             hbd_image.splits_lsb(e2))
        on_dbl2 = hbd_onnx.Scorer(e2).scores_lsb(flat_dbl)
        checks.check(np.array_equal(hbd_ensemble.score_exact(e2, flat), exact2),
                     f"NumPy walk equals C exact scores, thresholds from {other} frames")
        agreement(case, e2, other, exact2, on_dbl2, diverge2, checks)

    inj = case.get("inject")
    if inj:
        vec = feat[: inj["frames"], : inj["tiles"]]
        size = hbd_inject.write(out / "inject.bin", vec, rng if inj.get("junk") else None)
        checks.check(size == 128 * inj["frames"] * inj["tiles"], "injection file size")

    s = case["set"]
    summary = {
        "case": case["name"], "frames": len(frames), "width": case["width"], "height": case["height"],
        "set": s, "class_thr": [int(x) & 0xFFFFFFFF for x in e["class_thr"]],
        "model_id": e["model_id"], "classes": e["classes"], "image_bytes": len(img), "broken": causes,
        "tile_frames": int(len(flat)), "disagreements": int(len(differ)),
        "hits": int(hit_x.sum()),
    }
    (out / "case.json").write_text(json.dumps(summary, indent=1))
    print(f"{case['name']}: {len(frames)} frames, {len(flat)} tile-frames, {int(hit_x.sum())} hits, "
          f"{len(differ)} exact/double disagreements")
    return checks


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: hbd_case.py OUTDIR CASE.json [CASE.json ...]")
    total = Checks()
    check_conversion(total)
    for path in sys.argv[2:]:
        c = run(path, pathlib.Path(sys.argv[1]) / pathlib.Path(path).stem)
        total.passed += c.passed
        total.failed += c.failed
    print(f"{total.passed} passed, {total.failed} failed")
    sys.exit(1 if total.failed else 0)


if __name__ == "__main__":
    main()
