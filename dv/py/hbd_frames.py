#!/usr/bin/env python3
import json
import pathlib
import sys

import numpy as np


def _source(img, yy, xx, src, scale):
    if src["shape"] == "gauss":
        r2 = (xx - src["x"]) ** 2 + (yy - src["y"]) ** 2
        img += scale * np.exp(-r2 / (2.0 * src["sigma"] ** 2))
    elif src["shape"] == "elongated":
        a = np.deg2rad(src.get("angle", 0.0))
        dx, dy = xx - src["x"], yy - src["y"]
        along = dx * np.cos(a) + dy * np.sin(a)
        across = -dx * np.sin(a) + dy * np.cos(a)
        img += scale * np.exp(-along ** 2 / (2.0 * src["sx"] ** 2) - across ** 2 / (2.0 * src["sy"] ** 2))


def scene_frames(case):
    """Frames of the case's scene, one uint16 array per frame."""
    rng = np.random.default_rng(case["seed"])
    w, h, n = case["width"], case["height"], case["frames"]
    full = (1 << case["pixel_w"]) - 1
    scene = case["scene"]
    yy, xx = np.mgrid[0:h, 0:w].astype(np.float64)
    frames = []

    for f in range(n):
        ramp = f / (n - 1) if n > 1 else 1.0
        sky = np.full((h, w), float(scene["background"]))
        for src in scene.get("sources", []):
            if src["shape"] != "core":
                lo, hi = src["peak"]
                _source(sky, yy, xx, src, lo + (hi - lo) * ramp)
        if scene.get("noise", "poisson") == "poisson":
            img = rng.poisson(sky).astype(np.float64)
        else:
            img = sky.copy()
        img += rng.normal(0.0, scene.get("sigma", 0.0), size=(h, w))
        img = np.clip(np.rint(img), 0, full).astype(np.uint16)
        for src in scene.get("sources", []):
            if src["shape"] == "core" and f >= src.get("from", 0):
                r2 = (xx - src["x"]) ** 2 + (yy - src["y"]) ** 2
                img[r2 <= src["radius"] ** 2] = full
        if scene.get("high_bits") and case["pixel_w"] < 16:
            junk = rng.integers(0, 1 << (16 - case["pixel_w"]), size=(h, w), dtype=np.uint16)
            img |= (junk << case["pixel_w"]).astype(np.uint16)
        frames.append(img)
    return frames


def directed_frames(case):
    """Corner-case frames: an empty tile, a single bright pixel, a tile at all-ones."""
    s = case["set"]
    t = 1 << s["tile_log2"]
    w, h = case["width"], case["height"]
    frames = []

    def tile_box(index):
        r, c = divmod(index, s["tiles_x"])
        y, x = s["grid_y0"] + r * t, s["grid_x0"] + c * t
        return slice(y, y + t), slice(x, x + t)

    base = scene_frames(dict(case, frames=1))[0]
    for kind in case.get("directed", []):
        if kind == "empty_tile":
            img = base.copy()
            img[tile_box(0)] = 0
        elif kind == "single_pixel":
            img = np.zeros((h, w), np.uint16)
            ys, xs = tile_box(min(1, s["tiles_x"] * s["tiles_y"] - 1))
            img[ys.start + t // 3, xs.start + t // 5] = min(3000, (1 << case["pixel_w"]) - 1)
        elif kind == "saturated_tile":
            img = base.copy()
            img[tile_box(min(2, s["tiles_x"] * s["tiles_y"] - 1))] = 0xFFFF
        else:
            raise ValueError(f"unknown directed frame {kind}")
        frames.append(img)
    return frames


def case_frames(case):
    return scene_frames(case) + directed_frames(case)


def write_frames(frames, out):
    out = pathlib.Path(out)
    out.mkdir(parents=True, exist_ok=True)
    for i, img in enumerate(frames):
        img.astype("<u2").tofile(out / f"frame_{i:03d}.raw")


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: hbd_frames.py CASE.json OUTDIR")
    case = json.loads(pathlib.Path(sys.argv[1]).read_text())
    frames = case_frames(case)
    write_frames(frames, sys.argv[2])
    print(f"{len(frames)} frames of {case['width']}x{case['height']} written to {sys.argv[2]}")


if __name__ == "__main__":
    main()
