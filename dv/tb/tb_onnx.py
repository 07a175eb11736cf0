#!/usr/bin/env python3
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "py"))

import hbd_ensemble  # noqa: E402
import hbd_onnx  # noqa: E402

# tiles.bin entry: model ID, frame, tile, class, hit, 32 features, 32 doubles, distance
TILE = np.dtype([("model", "<u4"), ("frame", "<u4"), ("tile", "<u4"), ("cls", "<u4"),
                 ("hit", "<u4"), ("feat", "<i4", 32), ("dbl", "<f8", 32), ("dist", "<f8")])


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: tb_onnx.py RUNDIR")
    run = pathlib.Path(sys.argv[1])
    models, enforce = {}, False
    for line in (run / "onnx_jobs.txt").read_text().split("\n"):
        parts = line.split()
        if len(parts) == 2 and parts[0] == "enforce":
            enforce = parts[1] == "1"
        elif len(parts) == 2:
            models[int(parts[0])] = parts[1]

    passed = failed = 0
    tiles = np.fromfile(run / "tiles.bin", TILE) if (run / "tiles.bin").exists() else np.zeros(0, TILE)
    measured = agree = 0
    for model_id, npz in sorted(models.items()):
        e = hbd_ensemble.load(npz)

        # exact: onnxruntime on the block's own features gives the block's scores, class and hit
        path = run / f"records_{model_id}.bin"
        if path.exists():
            ok, bad = hbd_onnx.check_records(e, path.read_bytes())
            print(f"model {model_id}: {ok} records equal onnxruntime on their own features, {bad} differ")
            passed += ok
            failed += bad

        # floating point: onnxruntime on the double features against the block's decision
        sel = tiles[tiles["model"] == model_id]
        if len(sel):
            scores = hbd_onnx.Scorer(e).scores_lsb(sel["dbl"])
            cls, _, hit = hbd_onnx.winners(scores, e["class_thr"], e["classes"])
            same = (cls == sel["cls"]) & (hit.astype(np.uint32) == sel["hit"])
            measured += len(sel)
            agree += int(same.sum())
            for t in sel[~same]:
                print(f"FIGURE onnxruntime disagreement model {model_id} frame {t['frame']} tile {t['tile']}: "
                      f"block class {t['cls']} hit {t['hit']}, nearest feature-to-threshold "
                      f"distance {t['dist']:.6f} LSB")
                if t["dist"] > 1.0:
                    failed += 1
                    print("FAIL disagreement with no feature within 1 LSB of a threshold")

    if measured:
        share = 100.0 * agree / measured
        print(f"FIGURE tile-frame decisions {measured}, equal to onnxruntime on double features "
              f"{agree} ({share:.4f} %)")
        if enforce and share < 99.9:
            failed += 1
            print("FAIL agreement with onnxruntime below the 99.9 % target")
        else:
            passed += 1
    if passed + failed == 0:
        failed += 1
        print("FAIL nothing to score")
    print(f"onnx: {passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
