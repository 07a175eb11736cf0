#!/usr/bin/env python3
import argparse
import collections
import pathlib
import re
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "py"))
sys.path.insert(0, str(ROOT / "dv" / "tb"))

import hbd_ensemble  # noqa: E402
import hbd_image  # noqa: E402
import hbd_onnx  # noqa: E402
from tb_onnx import TILE  # noqa: E402

SLOTS = ["LOGFLUX_A", "CX_A", "CY_A", "VARX_A", "VARY_A", "COV_A", "ELONG_A",
         "LOGFLUX_B", "CX_B", "CY_B", "VARX_B", "VARY_B", "COV_B", "ELONG_B",
         "AREA_B", "AREA_SAT", "PEAK", "FRAC_B", "DLOGFLUX", "DLOGMIN", "DPEAK",
         "DCX", "DCY", "OFFX_B", "OFFY_B"] + [f"unused {i}" for i in range(25, 32)]
TARGET = 99.9
MIN_TILE_FRAMES = 20000


class Unparsed(Exception):
    pass


def manifest(case_dir):
    frames, tiles, models = 0, 1, {}
    for line in (case_dir / "case.txt").read_text().splitlines():
        p = line.split()
        if not p:
            continue
        if p[0] == "frame":
            frames += 1
        elif p[0] == "set" and p[1] in ("tiles_x", "tiles_y"):
            tiles *= int(p[2])
        elif p[0] == "ensemble":
            models[int(p[3])] = case_dir / p[2]
    return frames, tiles, models


def simulation(run, name):
    status = run / "status"
    log = run / "sim.log"
    if not status.exists() or not log.exists():
        raise Unparsed(f"{name}: simulation left no status or log")
    rc, secs = (int(x) for x in status.read_text().split())
    text = log.read_text(errors="replace")
    line = re.findall(r"^case: (\d+) passed, (\d+) failed$", text, re.M)
    feat = re.findall(r"FIGURE features compared (\d+), correctly rounded (\d+) \([^)]*\), "
                      r"largest error ([0-9.]+) LSB \(slot (-?\d+)\)", text)
    if not line or not feat:
        raise Unparsed(f"{name}: no closing line or feature figure in {log} (exit {rc})")
    passed, failed = (int(x) for x in line[-1])
    asserts = text.count("%Error")
    fails = [x for x in text.splitlines() if "FAIL" in x or "%Error" in x][:10]
    return {"rc": rc, "secs": secs, "passed": passed, "failed": failed, "asserts": asserts,
            "fails": fails, "features": int(feat[-1][0]), "rounded": int(feat[-1][1]),
            "max_err": float(feat[-1][2]), "max_slot": int(feat[-1][3])}


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--full", type=int, default=1)
    ap.add_argument("out")
    ap.add_argument("names", nargs="+")
    args = ap.parse_args()
    out = pathlib.Path(args.out)

    problems = []
    total = agree = features = rounded = 0
    max_err, max_slot = 0.0, -1
    per_slot = collections.Counter()
    listed = []
    for name in args.names:
        run = out / "run" / name
        sim = simulation(run, name)
        frames, tiles, models = manifest(out / "cases" / name)
        if sim["rc"] != 0 or sim["failed"] or sim["asserts"] or not sim["passed"]:
            problems.append(f"{name}: simulation {sim['passed']} passed, {sim['failed']} failed, "
                            f"{sim['asserts']} assertion errors, exit {sim['rc']}")
            problems += [f"{name}: {x}" for x in sim["fails"]]
        features += sim["features"]
        rounded += sim["rounded"]
        if sim["max_err"] > max_err:
            max_err, max_slot = sim["max_err"], sim["max_slot"]

        rec = np.fromfile(run / "tiles.bin", TILE) if (run / "tiles.bin").exists() else np.zeros(0, TILE)
        if len(rec) != frames * tiles:
            problems.append(f"{name}: {len(rec)} tile records measured, expected {frames} x {tiles}")
        case_agree = 0
        for model_id, npz in models.items():
            e = hbd_ensemble.load(npz)
            sel = rec[rec["model"] == model_id]
            if not len(sel):
                continue

            # exact: onnxruntime on the block's features gives the block's own scores
            path = run / f"records_{model_id}.bin"
            if not path.exists():
                raise Unparsed(f"{name}: no records of model {model_id}")
            ok, bad = hbd_onnx.check_records(e, path.read_bytes())
            if bad or not ok:
                problems.append(f"{name}: {bad} records differ from onnxruntime on their own features")

            # the double-precision ensemble, in NumPy and in onnxruntime
            values = hbd_image.to_real(sel["dbl"])
            ref = hbd_ensemble.score_real(e, values)
            ort = hbd_onnx.Scorer(e).scores(values)
            if not np.array_equal(ort, ref.astype(np.float64)):
                problems.append(f"{name}: onnxruntime and the NumPy walk differ on double features")
            cls, _, hit = hbd_onnx.winners(ref, e["class_thr"], e["classes"])
            same = (cls == sel["cls"]) & (hit.astype(np.uint32) == sel["hit"])
            dist, slot = hbd_ensemble.diverge(e, sel["feat"], values)
            finite = np.isfinite(dist)
            if not (np.array_equal(finite, np.isfinite(sel["dist"])) and
                    np.allclose(dist[finite], sel["dist"][finite], rtol=0, atol=1e-6)):
                problems.append(f"{name}: C and NumPy parting distances differ")
            case_agree += int(same.sum())
            for i in np.nonzero(~same)[0]:
                t = sel[i]
                listed.append((name, int(t["frame"]), int(t["tile"]), int(t["cls"]), int(t["hit"]),
                               int(cls[i]), int(hit[i]), int(slot[i]), float(dist[i])))
                per_slot[int(slot[i])] += 1
        total += len(rec)
        agree += case_agree
        share = 100.0 * case_agree / len(rec) if len(rec) else 0.0
        print(f"{name}: {frames} frames of {tiles} tiles, {len(rec)} tile-frames, {case_agree} agree "
              f"({share:.3f} %), {sim['features']} features {100.0 * sim['rounded'] / max(sim['features'], 1):.4f} % "
              f"correctly rounded, simulation {sim['secs']} s")

    for name, frame, tile, c, h, cd, hd, s, d in listed:
        print(f"disagreement {name} frame {frame} tile {tile}: block class {c} hit {h}, double class {cd} "
              f"hit {hd}, nearest threshold slot {s} ({SLOTS[s] if s >= 0 else 'none'}) at {d:.4f} LSB")
        if not d <= 1.0:
            problems.append(f"{name} frame {frame} tile {tile}: no feature within 1 LSB of a threshold")
    for s, n in sorted(per_slot.items()):
        print(f"disagreements in slot {s} ({SLOTS[s] if s >= 0 else 'none'}): {n}")

    if total == 0 or features == 0:
        raise Unparsed("nothing was measured")
    share = 100.0 * agree / total
    fshare = 100.0 * rounded / features
    worst = max((x[-1] for x in listed), default=0.0)
    print(f"FIGURE features compared {features}, correctly rounded {rounded} ({fshare:.4f} %), "
          f"largest error {max_err:.4f} LSB (slot {max_slot})")
    print(f"FIGURE tile-frame decisions {total}, equal to the double-precision ensemble {agree} "
          f"({share:.4f} %), {len(listed)} disagreements, largest feature-to-threshold distance "
          f"{worst:.4f} LSB")
    if share < TARGET:
        problems.append(f"decision agreement {share:.4f} % below the {TARGET} % target")
    if fshare < TARGET or max_err > 1.0:
        problems.append(f"features {fshare:.4f} % correctly rounded, largest error {max_err:.4f} LSB")
    if args.full and total < MIN_TILE_FRAMES:
        problems.append(f"only {total} tile-frames measured, the run needs {MIN_TILE_FRAMES}")
    for p in problems:
        print(f"FAIL {p}")
    print(f"accuracy: {'FAIL' if problems else 'PASS'}")
    return 1 if problems else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (Unparsed, OSError, ValueError, IndexError, KeyError) as err:
        print(f"accuracy run cannot complete: {err}")
        sys.exit(2)
