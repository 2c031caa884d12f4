#!/usr/bin/env python3
import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import lpw_arith as arith  # noqa: E402
import lpw_events as ev  # noqa: E402
from lpw_model import Block  # noqa: E402
from lpw_tables import LOG_UNIT_FLOAT  # noqa: E402

ALPHA_TARGET = 0.01
PT_FRACTION_TARGET = 0.999
PT_RELATIVE = 0.01
PT_ABSOLUTE = 0.25
UNIT = math.pi / 720
MAX_DR2 = 2 * 255 * 255


def r_squared(radius):
    return int(round((radius / UNIT) ** 2))


class AlphaSweep:
    def __init__(self):
        self.worst = 0.0
        self.worst_case = None
        self.low = math.inf
        self.high = -math.inf
        self.count = 0

    def add(self, fixed, exact, label):
        valid = fixed != arith.SENTINEL
        if not valid.any():
            return
        error = np.abs(fixed[valid] / 512 - exact[valid])
        self.count += int(valid.sum())
        self.low = min(self.low, float(exact[valid].min()))
        self.high = max(self.high, float(exact[valid].max()))
        position = int(np.argmax(error))
        if error[position] > self.worst:
            self.worst = float(error[position])
            self.worst_case = "%s, log2 sum %.3f" % (label, exact[valid][position])


def single_terms(pt, dr2):
    """alpha of one kept pair for every (pt, dr2) given, through term, sum and log"""
    pairs = [arith.pt_squared(int(p)) for p in pt]
    ref_exp = np.array([p[0] for p in pairs], dtype=np.int64)
    ref_man = np.array([p[1] for p in pairs], dtype=np.int64)
    dr2 = np.asarray(dr2, dtype=np.int64)
    keep = np.ones((len(dr2), len(pt)), dtype=bool)
    term_exp, term_man = arith.terms(keep, np.broadcast_to(dr2[:, None], keep.shape).copy(),
                                     ref_exp, ref_man)
    fixed = arith.log_alpha(term_exp, term_man << 8)
    exact = (np.log2(np.asarray(pt, dtype=np.float64) ** 2)[None, :] - np.log2(dr2)[:, None]
             + LOG_UNIT_FLOAT)
    return fixed, exact


def sweep_alpha(rng, trials):
    sweep = AlphaSweep()

    # every dr2 and so every reciprocal interval, against pt at both ends and between
    dr2 = np.arange(1, MAX_DR2 + 1)
    fixed, exact = single_terms([1, 2, 3, 5, 181, 255, 4097, 40000, 65535], dr2)
    sweep.add(fixed.ravel(), exact.ravel(), "one pair")

    # every pt at a few distances
    pts = np.arange(1, 65536)
    fixed, exact = single_terms(pts, [1, 2, 3, 97, 4726, 33613, MAX_DR2])
    sweep.add(fixed.ravel(), exact.ravel(), "one pair, every pt")

    # random pair sets over the retuning range of the cone
    for trial in range(trials):
        radius = rng.uniform(0.1, 0.8)
        minimum = rng.uniform(0.01, radius / 2)
        r0_sq = r_squared(radius)
        rmin_sq = r_squared(minimum)
        refs = int(rng.choice([1, 2, 3, 4, 8, 16, 33, 64]))
        style = trial % 4
        if style == 0:
            pt = np.exp(rng.uniform(0, math.log(65535), refs)).astype(np.int64)
        elif style == 1:
            pt = np.full(refs, 65535)
        elif style == 2:
            pt = rng.integers(1, 4, refs)
        else:
            pt = rng.integers(1, 65536, refs)
        pt = np.maximum(pt, 1)
        reach = int(min(255, math.isqrt(r0_sq)))
        if style == 1:
            reach = max(1, int(math.isqrt(rmin_sq)) + 2)
        r_eta = rng.integers(-reach, reach + 1, 64)
        r_phi = rng.integers(-reach, reach + 1, 64)
        t_eta = rng.integers(-reach // 2, reach // 2 + 1, 64)
        t_phi = rng.integers(-reach // 2, reach // 2 + 1, 64)
        if style == 2:
            t_eta = t_eta * 0
            t_phi = t_phi * 0
            r_eta = np.full(64, min(255, math.isqrt(max(r0_sq - 1, 1))))
            r_phi = np.zeros(64, dtype=np.int64)
        r_pt = np.zeros(64, dtype=np.int64)
        r_pt[:refs] = pt
        r_use = np.arange(64) < refs
        args = (t_eta, t_phi, r_eta, r_phi, r_pt, r_use, r0_sq, rmin_sq)
        fixed = arith.alpha_fixed(*args)
        exact = arith.alpha_float(*args)
        sweep.add(fixed, exact, "R0 %.3f Rmin %.3f, %d references" % (radius, minimum, refs))
    return sweep


def sweep_log(rng):
    """the logarithm alone for accumulator values from 2^-8 to 2^40 GeV^2"""
    worst = 0.0
    low = int(math.floor(-8 - LOG_UNIT_FLOAT)) + 128
    high = int(math.ceil(40 - LOG_UNIT_FLOAT)) + 128
    exp = np.repeat(np.arange(low, high + 1), 4096)
    man = rng.integers(0, 1 << 24, len(exp))
    fixed = arith.log_alpha(exp, man) / 512
    exact = (exp - 128) + np.log2(1 + man / 2**24) + LOG_UNIT_FLOAT
    inside = (exact >= -8) & (exact <= 40)
    worst = float(np.abs(fixed - exact)[inside].max())
    return worst, float(exact[inside].min()), float(exact[inside].max())


def sweep_weighted_pt(pileup, neutrals_wanted, seed, cone=None):
    rng = np.random.default_rng(seed)
    block = Block()
    if cone is not None:
        radius, minimum, width_shift = cone
        block.apb_write(0x010, r_squared(radius))
        block.apb_write(0x014, r_squared(minimum))
        block.apb_write(0x040, (-2048 & 0xFFFF) | width_shift << 16)
        block.apb_write(0x004, 1)
    within = 0
    total = 0
    weighted = 0
    weighted_within = 0
    worst = (0.0, None)
    events = 0
    while total < neutrals_wanted:
        result = block.event(ev.pack(ev.physics_event(rng, pileup)))
        events += 1
        for neutral in result["neutrals"]:
            fixed = 0.25 * neutral["pt_out"]
            exact = neutral["pt_out_float"]
            miss = abs(fixed - exact)
            total += 1
            weighted += int(exact > 0)
            if miss <= PT_ABSOLUTE or miss <= PT_RELATIVE * abs(exact):
                within += 1
                weighted_within += int(exact > 0)
            elif miss > worst[0]:
                worst = (miss, "%.3f GeV against %.3f" % (fixed, exact))
    return {"pileup": pileup, "events": events, "neutrals": total,
            "fraction": within / total, "weighted": weighted,
            "weighted_fraction": weighted_within / max(weighted, 1), "worst": worst}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--trials", type=int, default=600)
    parser.add_argument("--neutrals", type=int, default=6000)
    parser.add_argument("--seed", type=int, default=2027)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    failed = False

    sweep = sweep_alpha(rng, args.trials)
    log_worst, log_low, log_high = sweep_log(rng)
    print("alpha against float64, log2 units (target %.3f)" % ALPHA_TARGET)
    print("  %-34s %10s %22s" % ("sweep", "worst", "log2 sum covered"))
    print("  %-34s %10.5f %10.2f to %8.2f" % ("pairs (%d alphas)" % sweep.count, sweep.worst,
                                               sweep.low, sweep.high))
    print("  %-34s %10.5f %10.2f to %8.2f" % ("logarithm alone", log_worst, log_low, log_high))
    print("  worst pair case: %s" % sweep.worst_case)
    print("  one pair of 0.25 GeV at the largest dR reaches only log2 sum %.2f"
          % (math.log2(1 / MAX_DR2) + LOG_UNIT_FLOAT))
    if max(sweep.worst, log_worst) > ALPHA_TARGET:
        failed = True

    print("weighted pt within 1%% or 0.25 GeV of float64 (target %.1f%%)"
          % (100 * PT_FRACTION_TARGET))
    print("  %-26s %7s %9s %9s %9s %9s  %s" % ("pile-up", "events", "neutrals", "within",
                                               "nonzero", "within", "worst miss"))
    rows = [(60, None), (140, None), (200, None), (140, (0.8, 0.01, 6)), (140, (0.1, 0.01, 5)),
            (140, (0.4, 0.05, 4))]
    for number, (pileup, cone) in enumerate(rows):
        row = sweep_weighted_pt(pileup, args.neutrals, args.seed + number, cone)
        label = "%d" % pileup
        if cone is not None:
            label += ", R0 %.2f Rmin %.2f s %d" % cone
        print("  %-26s %7d %9d %8.3f%% %9d %8.3f%%  %s" % (
            label, row["events"], row["neutrals"], 100 * row["fraction"], row["weighted"],
            100 * row["weighted_fraction"], row["worst"][1] or "none"))
        if row["fraction"] < PT_FRACTION_TARGET:
            failed = True
    print("result: %s" % ("FAIL" if failed else "pass"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
