import ctypes
import os
import pathlib
import subprocess

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
MODEL = ROOT / "dv" / "model"
LIB = ROOT / "build" / "model" / "libhbd_ref.so"

_lib = None


def lib():
    global _lib
    if _lib is None:
        sources = sorted(MODEL.glob("hbd_ref_*.c"))
        newest = max(p.stat().st_mtime for p in sources + [MODEL / "hbd_ref.h"])
        if not LIB.exists() or LIB.stat().st_mtime < newest:
            # Several generators start at once in CI, so each links its own
            # file and renames it into place, never loading a half-written one.
            LIB.parent.mkdir(parents=True, exist_ok=True)
            part = LIB.with_name(f"{LIB.name}.{os.getpid()}")
            subprocess.run(["gcc", "-std=c11", "-O2", "-shared", "-fPIC", "-o", str(part)]
                           + [str(p) for p in sources] + ["-lquadmath", "-lm"], check=True)
            os.replace(part, LIB)
        _lib = ctypes.CDLL(str(LIB))
        _lib.hbd_ref_fe_new.restype = ctypes.c_void_p
        _lib.hbd_ref_fe_free.argtypes = [ctypes.c_void_p]
        _lib.hbd_ref_fe_frame.argtypes = [ctypes.c_void_p, ctypes.c_void_p] + [ctypes.c_int] * 7 \
            + [ctypes.c_uint16] * 3 + [ctypes.c_int] + [ctypes.c_void_p] * 3
        _lib.hbd_ref_score_vectors.argtypes = [ctypes.c_void_p, ctypes.c_size_t, ctypes.c_int,
                                               ctypes.c_int, ctypes.c_void_p, ctypes.c_void_p,
                                               ctypes.c_void_p, ctypes.c_int, ctypes.c_void_p,
                                               ctypes.c_void_p, ctypes.c_void_p]
        _lib.hbd_ref_feature_frac.argtypes = [ctypes.c_int]
        _lib.hbd_ref_image_check.argtypes = [ctypes.c_void_p, ctypes.c_size_t, ctypes.c_int,
                                             ctypes.c_int]
        _lib.hbd_ref_crc32.argtypes = [ctypes.c_void_p, ctypes.c_size_t]
        _lib.hbd_ref_crc32.restype = ctypes.c_uint32
    return _lib


def _ptr(a):
    return a.ctypes.data_as(ctypes.c_void_p)


class FeatureEngine:
    """Features of accepted frames with the per-tile history kept in C."""

    def __init__(self, geom, pixel_w=16):
        self.geom = geom
        self.pixel_w = pixel_w
        self.handle = lib().hbd_ref_fe_new()

    def __del__(self):
        if getattr(self, "handle", None):
            lib().hbd_ref_fe_free(self.handle)

    def frame(self, pix, hist_reset=False):
        g = self.geom
        tiles = g["tiles_x"] * g["tiles_y"]
        pix = np.ascontiguousarray(pix, dtype=np.uint16)
        feat = np.zeros((tiles, 32), np.int32)
        flags = np.zeros(tiles, np.uint32)
        dbl = np.zeros((tiles, 32), np.float64)
        n = lib().hbd_ref_fe_frame(self.handle, _ptr(pix), pix.shape[1], self.pixel_w,
                                   g["tile_log2"], g["grid_x0"], g["grid_y0"], g["tiles_x"],
                                   g["tiles_y"], g["pedestal"], g["sat_level"], g["bright_thr"],
                                   int(hist_reset), _ptr(feat), _ptr(flags), _ptr(dbl))
        if n != tiles:
            raise ValueError("bad geometry")
        return feat, flags, dbl


def image_check(img, trees, depth):
    buf = np.frombuffer(bytes(img), np.uint8)
    return lib().hbd_ref_image_check(_ptr(buf), len(buf), trees, depth)


def crc32(data):
    buf = np.frombuffer(bytes(data), np.uint8)
    return lib().hbd_ref_crc32(_ptr(buf), len(buf))


def feature_frac(slot):
    return lib().hbd_ref_feature_frac(slot)


def score(img, trees, depth, feat, dbl=None, split=None):
    """Exact scores, and double scores and divergence distances when dbl is given.

    split (real thresholds in LSB units, image order) replaces the image's
    integer thresholds in the double walk.
    """
    buf = np.frombuffer(bytes(img), np.uint8)
    sptr = None
    if split is not None:
        split = np.ascontiguousarray(split, np.float64)
        if len(split) != trees * ((1 << depth) - 1):
            raise ValueError("split count")
        sptr = _ptr(split)
    feat = np.ascontiguousarray(feat, np.int32)
    n = feat.shape[0]
    s = np.zeros((n, 4), np.int64)
    sd = np.zeros((n, 4), np.int64)
    dv = np.zeros(n, np.float64)
    dptr = None
    if dbl is not None:
        dbl = np.ascontiguousarray(dbl, np.float64)
        dptr = _ptr(dbl)
    cause = lib().hbd_ref_score_vectors(_ptr(buf), len(buf), trees, depth, sptr, _ptr(feat), dptr,
                                        n, _ptr(s), _ptr(sd), _ptr(dv))
    if cause:
        raise ValueError(f"image refused, cause {cause}")
    return (s, sd, dv) if dbl is not None else s
