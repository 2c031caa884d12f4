#!/usr/bin/env python3
import argparse
import math
import os
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import lpw_arith as arith  # noqa: E402
import lpw_events as ev  # noqa: E402
from lpw_tables import LOG_UNIT_FLOAT  # noqa: E402
from write_cases import Case  # noqa: E402

ALPHA_TARGET = 0.01
PT_FRACTION_TARGET = 0.999
PT_RELATIVE = 0.01
PT_ABSOLUTE = 0.25
UNIT = math.pi / 720
MAX_DR2 = 2 * 255 * 255
NEUTRAL_TYPES = (4, 5)
WEIGHTED_ROWS = [(60, None), (140, None), (200, None), (140, (0.8, 0.01, 6)),
                 (140, (0.1, 0.01, 5)), (140, (0.4, 0.05, 4))]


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


def within(fixed, exact):
    miss = abs(fixed - exact)
    return miss <= PT_ABSOLUTE or miss <= PT_RELATIVE * abs(exact)


def row_name(pileup, cone):
    if cone is None:
        return "pu%d" % pileup
    return "pu%d_r%02d_m%02d_s%d" % (pileup, round(100 * cone[0]), round(100 * cone[1]), cone[2])


def sweep_weighted_pt(pileup, neutrals_wanted, seed, cone=None):
    """model figures of one row, with the row recorded as a replay case"""
    case = Case(row_name(pileup, cone), seed)
    case.stim[0] = case.expect[0] = "# generated by dv/model/accuracy.py"
    rng = case.rng
    if cone is not None:
        radius, minimum, width_shift = cone
        case.write(0x010, r_squared(radius))
        case.write(0x014, r_squared(minimum))
        case.write(0x040, (-2048 & 0xFFFF) | width_shift << 16)
        case.write(0x004, 1)
    within_count = 0
    total = 0
    weighted = 0
    weighted_within = 0
    worst = (0.0, None)
    reference = {}
    while total < neutrals_wanted:
        result = case.event(ev.physics_event(rng, pileup))
        slots = result["parsed"]["slots"]["ne"]
        reference[result["seq"]] = [(slots[n["slot"]]["word"] >> 16 & 0xFFFFFFFF,
                                     n["pt_out_float"]) for n in result["neutrals"]]
        for neutral in result["neutrals"]:
            fixed = 0.25 * neutral["pt_out"]
            exact = neutral["pt_out_float"]
            total += 1
            weighted += int(exact > 0)
            if within(fixed, exact):
                within_count += 1
                weighted_within += int(exact > 0)
            elif abs(fixed - exact) > worst[0]:
                worst = (abs(fixed - exact), "%.3f GeV against %.3f" % (fixed, exact))
    return {"pileup": pileup, "cone": cone, "seed": seed, "case": case,
            "reference": reference, "beats": sum(len(r["beats"]) for r in case.results),
            "events": len(case.results), "neutrals": total, "fraction": within_count / total,
            "weighted": weighted, "weighted_fraction": weighted_within / max(weighted, 1),
            "worst": worst}


def read_beats(path):
    """events of a beats file as {seq: [64-bit words]}, and the count of beats"""
    events = {}
    words = []
    count = 0
    with open(path) as handle:
        for line in handle:
            last, tuser, data = line.split()
            data = int(data, 16)
            words += [data & 0xFFFFFFFFFFFFFFFF, data >> 64]
            count += 1
            if last == "1":
                seq = int(tuser, 16) & 0xFFFF
                if seq in events:
                    raise ValueError("%s: event %d appears twice" % (path, seq))
                events[seq] = words
                words = []
    if words:
        raise ValueError("%s: the last event has no tlast beat" % path)
    return events, count


def rtl_figures(row, events):
    """weighted pt of every neutral from the RTL's output words against float64"""
    within_count = 0
    total = 0
    sent = 0
    sent_within = 0
    worst = (0.0, None)
    for seq, reference in row["reference"].items():
        if seq not in events:
            raise ValueError("event %d is missing from the output" % seq)
        output = [w for w in events[seq] if (w >> 39) & 7 in NEUTRAL_TYPES]
        position = 0
        for identity, exact in reference:
            # A neutral that is not in the output was cut, and with both cuts at zero
            # only a weighted pt of zero is cut.
            fixed = 0.0
            if position < len(output) and (output[position] >> 16) & 0xFFFFFFFF == identity:
                fixed = 0.25 * (output[position] & 0xFFFF)
                position += 1
                sent += 1
                sent_within += int(within(fixed, exact))
            total += 1
            if within(fixed, exact):
                within_count += 1
            elif abs(fixed - exact) > worst[0]:
                worst = (abs(fixed - exact), "%.3f GeV against %.3f" % (fixed, exact))
        if position != len(output):
            raise ValueError("event %d: output neutral %d matches no input neutral"
                             % (seq, position))
    return {"neutrals": total, "fraction": within_count / total, "sent": sent,
            "sent_fraction": sent_within / max(sent, 1), "worst": worst}


def replay(rows, folder, command, jobs):
    """runs every row's case through the testbench, returns the RTL figures or a reason"""
    for row in rows:
        row["case"].finish(folder)

    def simulate(row):
        path = os.path.join(folder, row["case"].name)
        beats = os.path.join(path, "beats.txt")
        log = os.path.join(path, "sim.log")
        if os.path.exists(beats):
            os.remove(beats)
        line = command.format(case=path, seed=row["seed"], beats=beats)
        with open(log, "w") as handle:
            code = subprocess.call(line, shell=True, stdout=handle, stderr=subprocess.STDOUT)
        with open(log) as handle:
            summary = [text for text in handle if text.startswith("tb_top: ") and
                       " passed, " in text]
        if code != 0:
            return "simulator exit %d (log %s)" % (code, log)
        if not summary:
            return "no summary line (log %s)" % log
        passed, failed = summary[-1].split(":")[1].split(",")
        if int(failed.split()[0]) != 0 or int(passed.split()[0]) == 0:
            return "%s (log %s)" % (summary[-1].strip(), log)
        if not os.path.exists(beats):
            return "no beats file %s" % beats
        try:
            events, count = read_beats(beats)
            if count != row["beats"] or len(events) != row["events"]:
                return "%d beats in %d events written, %d in %d expected" % (
                    count, len(events), row["beats"], row["events"])
            return rtl_figures(row, events)
        except ValueError as error:
            return str(error)

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        return list(pool.map(simulate, rows))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--trials", type=int, default=600)
    parser.add_argument("--neutrals", type=int, default=6000)
    parser.add_argument("--seed", type=int, default=2027)
    parser.add_argument("--replay", help="folder for the replay cases, their logs and beats")
    parser.add_argument("--simulator", help="testbench command with {case}, {seed} and {beats}")
    parser.add_argument("--jobs", type=int, default=2)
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

    rows = [sweep_weighted_pt(pileup, args.neutrals, args.seed + number, cone)
            for number, (pileup, cone) in enumerate(WEIGHTED_ROWS)]
    rtl = [None] * len(rows)
    if args.replay:
        if not args.simulator:
            print("replay: no simulator command given")
            return 1
        os.makedirs(args.replay, exist_ok=True)
        start = time.monotonic()
        rtl = replay(rows, args.replay, args.simulator, args.jobs)
        print("replay: %d cases, %d events, %.0f s with %d jobs, cases and logs in %s" % (
            len(rows), sum(row["events"] for row in rows), time.monotonic() - start, args.jobs,
            args.replay))

    print("weighted pt within 1%% or 0.25 GeV of float64 (target %.1f%%), on the model and on"
          " the RTL's output" % (100 * PT_FRACTION_TARGET))
    print("  %-26s %6s %8s %9s %8s %9s %9s %8s %9s  %s" % (
        "pile-up", "events", "neutrals", "model", "nonzero", "within", "RTL", "sent", "within",
        "worst miss"))
    for row, figures in zip(rows, rtl):
        label = "%d" % row["pileup"]
        if row["cone"] is not None:
            label += ", R0 %.2f Rmin %.2f s %d" % row["cone"]
        if row["fraction"] < PT_FRACTION_TARGET:
            failed = True
        worst = "model " + (row["worst"][1] or "none")
        if figures is None:
            rtl_text = "%9s %8s %9s" % ("not run", "-", "-")
        elif isinstance(figures, str):
            failed = True
            rtl_text = "%9s %8s %9s" % ("FAIL", "-", "-")
            worst += ", RTL replay: " + figures
        else:
            if figures["fraction"] < PT_FRACTION_TARGET:
                failed = True
            rtl_text = "%8.3f%% %8d %8.3f%%" % (100 * figures["fraction"], figures["sent"],
                                                100 * figures["sent_fraction"])
            worst += ", RTL " + (figures["worst"][1] or "none")
        print("  %-26s %6d %8d %8.3f%% %8d %8.3f%% %s  %s" % (
            label, row["events"], row["neutrals"], 100 * row["fraction"], row["weighted"],
            100 * row["weighted_fraction"], rtl_text, worst))
    if not args.replay:
        print("RTL figures not measured: no --replay folder given")
    print("result: %s" % ("FAIL" if failed else "pass"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
