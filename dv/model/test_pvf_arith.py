#!/usr/bin/env python3
import os
import sys
from fractions import Fraction

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import lpw_pvf_arith as pa  # noqa: E402
from lpw_self_test import run_tests  # noqa: E402

BINS = 256


def config(**fields):
    cfg = dict(pa.CFG_DEFAULT)
    cfg["eta_bound"] = list(cfg["eta_bound"])
    cfg["dz_cut"] = list(cfg["dz_cut"])
    cfg.update(fields)
    return cfg


def test_recip_table():
    assert len(pa.RECIP) == 256
    assert pa.RECIP[0] == 2044 and pa.RECIP[255] == 1025
    assert all(1024 <= r < 2048 for r in pa.RECIP)
    assert all(b <= a for a, b in zip(pa.RECIP, pa.RECIP[1:]))
    for f, r in enumerate(pa.RECIP):
        exact = Fraction(1 << 20, 513 + 2 * f)
        assert abs(r - exact) <= Fraction(1, 2), f
        assert r == int(exact + Fraction(1, 2)), f


def test_bin_and_cuts():
    assert pa.bin_index(-2048, -2048, 4) == 0
    assert pa.bin_index(2047, -2048, 4) == 255
    assert pa.bin_index(-2048, -2047, 0) == -1
    assert pa.bin_index(-1, 0, 3) == -1
    assert pa.bin_index(2047, -2048, 3) == 511
    cfg = config(quality_cut=3, pt_cut=10, pt_saturation=400)
    assert pa.passes(10, 3, cfg) and not pa.passes(9, 3, cfg) and not pa.passes(10, 2, cfg)
    assert pa.weight(65535, cfg) == 400 and pa.weight(399, cfg) == 399
    assert pa.max_width_shift(256) == 4 and pa.max_width_shift(128) == 5
    assert pa.max_width_shift(64) == 6


def test_full_scale_sum_fits():
    assert 128 * 65535 == 8388480 < 1 << pa.SUM_WIDTH
    hist = [0] * BINS
    hist[BINS - 1] = 128 * 65535
    start, total, captured = pa.peak(hist, 8)
    assert (start, total) == (BINS - 8, 8388480) and captured[7] == 8388480
    v = pa.vertex(start, captured, config(window=8, min_sum=(1 << 23) - 1))
    assert not v["valid"] and v["sum"] == 8388480 and v["moment"] == 7 * 8388480
    assert v["mean"] == 7 << 8


def test_empty_histogram():
    for window in range(1, 9):
        assert pa.peak([0] * BINS, window) == (0, 0, [0] * 8)
    for k in range(5):
        v = pa.vertex(0, [0] * 8, config(width_shift=k, offset=-100, min_sum=0))
        assert not v["valid"] and v["mean"] == 0
        assert v["z0"] == -800 + (4 << k)
    assert pa.vertex_float(0, [0] * 8, config()) is None


def test_peak_rules():
    hist = [0] * BINS
    hist[10] = hist[11] = 5
    hist[100] = 10
    hist[200] = 6
    hist[201] = 4
    start, total, captured = pa.peak(hist, 2)
    assert (start, total) == (10, 10) and captured == [5, 5, 0, 0, 0, 0, 0, 0]
    start, total, captured = pa.peak(hist, 1)
    assert (start, total) == (100, 10) and captured == [10] + [0] * 7
    hist = [0] * BINS
    hist[BINS - 1] = 7
    hist[BINS - 3] = 6
    start, total, captured = pa.peak(hist, 3)
    assert (start, total) == (BINS - 3, 13) and captured == [6, 0, 7, 0, 0, 0, 0, 0]
    hist = [0] * BINS
    hist[0] = 3
    assert pa.peak(hist, 8) == (0, 3, [3, 0, 0, 0, 0, 0, 0, 0])
    hist = [1] * BINS
    assert pa.peak(hist, 4) == (0, 4, [1, 1, 1, 1, 0, 0, 0, 0])


def test_vertex_by_hand():
    # S = 100, N = 200: e = 6, f = 400 - 256 = 144, R = round(2^20 / 801) = 1309
    captured = [0, 0, 100, 0, 0, 0, 0, 0]
    assert pa.RECIP[144] == 1309
    cfg = config(window=3, offset=-2048, width_shift=4, min_sum=100)
    v = pa.vertex(17, captured, cfg)
    assert v["mean"] == (200 * 1309 + 256) >> 9 == 511
    position = (17 << 8) + 128 + 511
    assert v["z0"] == -2048 * 8 + (((position << 4) + 16) >> 5)
    assert v["valid"] and v["sum"] == 100 and v["moment"] == 200 and v["peak_bin"] == 17
    assert abs(v["z0"] / 8 - pa.vertex_float(17, captured, cfg)) <= 1
    assert not pa.vertex(17, captured, config(window=3, min_sum=101))["valid"]
    assert not pa.vertex(0, [0] * 8, config(min_sum=0))["valid"]


def test_mean_limit():
    for window in range(1, 9):
        for value in (1, 3, 255, 65535, 8388480):
            captured = [0] * 8
            captured[window - 1] = value
            v = pa.vertex(0, captured, config(window=window))
            assert v["mean"] <= (window - 1) << 8
            assert abs(v["mean"] - ((window - 1) << 8)) <= 4


def test_region_and_flag():
    cfg = config(region_last=3, eta_bound=[344, 573, 688], dz_cut=[80, 120, 160, 200])
    assert [pa.region(e, cfg) for e in (0, 343, 344, -344, 573, 687, 688, -2048)] == \
        [0, 0, 1, 1, 2, 2, 3, 3]
    assert pa.region(-2048, config(region_last=0)) == 0
    assert pa.region(2000, config(region_last=1, eta_bound=[0, 0, 0])) == 1
    assert pa.region(100, config(region_last=3, eta_bound=[2047, 0, 50])) == 2
    vertex = {"valid": True, "z0": 800}
    assert pa.flag(110, 1, 0, vertex, cfg) and not pa.flag(111, 1, 0, vertex, cfg)
    assert pa.flag(90, 1, 0, vertex, cfg) and not pa.flag(89, 1, 0, vertex, cfg)
    assert pa.flag(125, 1, 700, vertex, cfg) and not pa.flag(126, 1, 700, vertex, cfg)
    assert not pa.flag(100, 0, 0, vertex, cfg)
    assert not pa.flag(100, 1, 0, {"valid": False, "z0": 800}, cfg)
    low = {"valid": True, "z0": -16384}
    assert pa.flag(-2048, 7, 0, low, config(dz_cut=[0, 0, 0, 0]))


def random_window(rng, window):
    captured = [0] * 8
    style = rng.integers(0, 4)
    for i in range(window):
        if style == 0 and rng.random() < 0.6:
            continue
        if style == 1:
            captured[i] = int(rng.integers(0, 4))
        elif style == 2:
            captured[i] = int(rng.integers(0, 65536)) * int(rng.integers(1, 17))
        else:
            captured[i] = int(rng.integers(0, 1 << 20))
    if sum(captured) == 0:
        captured[int(rng.integers(0, window))] = int(rng.integers(1, 1 << 16))
    return captured


def accuracy_sweep(trials):
    rng = np.random.default_rng(7)
    worst = 0.0
    worst_mean = 0.0
    for window in range(1, 9):
        for k in range(pa.max_width_shift(BINS) + 1):
            for _ in range(trials):
                captured = random_window(rng, window)
                start = int(rng.integers(0, BINS - window + 1))
                cfg = config(window=window, width_shift=k, min_sum=0,
                             offset=int(rng.integers(-2048, 2048)))
                v = pa.vertex(start, captured, cfg)
                assert v["valid"]
                exact = pa.vertex_float(start, captured, cfg)
                unwrapped = v["z0"] + 65536 if v["z0"] / 8 < exact - 4096 else v["z0"]
                worst = max(worst, abs(unwrapped / 8 - exact))
                worst_mean = max(worst_mean, abs(v["mean"] - 256 * v["moment"] / v["sum"]))
    return worst, worst_mean


def test_accuracy():
    worst, worst_mean = accuracy_sweep(4000)
    print(f"largest |z0/8 - z_float| {worst:.4f} (0.1 mm), largest mean error {worst_mean / 256:.4f} bin")
    assert worst <= 1


if __name__ == "__main__":
    sys.exit(run_tests(globals()))
