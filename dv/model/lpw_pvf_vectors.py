#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import lpw_pvf_arith as pa  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
OUTPUT = os.path.join("dv", "tests", "cases", "pvf_peak_vertex", "vectors.txt")
BINS = 256
FULL_SCALE = 128 * 65535
SLOT = 86


class Writer:
    def __init__(self, bins, seed):
        self.bins = bins
        self.widest = pa.max_width_shift(bins)
        self.rng = np.random.default_rng(seed)
        self.lines = [f"# written by dv/model/{os.path.basename(__file__)} from the arithmetic model, "
                      "do not edit", f"bins {bins}"]
        self.events = 0
        self.limited = 0

    def group(self, label):
        self.lines.append(f"# {label}")

    def reset(self):
        self.lines.append("reset")

    def reach(self, offset, width_shift):
        return min(self.bins - 1, (2047 - offset) >> width_shift)

    def event(self, hist, window, offset=-2048, width_shift=4, min_sum=40, gap=SLOT):
        hist = [int(v) for v in hist]
        assert len(hist) == self.bins and 1 <= window <= 8 and 0 <= width_shift <= self.widest
        assert min(hist) >= 0 and sum(hist) <= FULL_SCALE, "histogram past full scale"
        last = self.reach(offset, width_shift)
        assert all(v == 0 for v in hist[last + 1:]), "weight in a bin that no z0 reaches"
        cfg = dict(pa.CFG_DEFAULT, window=window, offset=offset, width_shift=width_shift,
                   min_sum=min_sum)
        start, total, captured = pa.peak(hist, window)
        v = pa.vertex(start, captured, cfg)
        if pa.mean_unlimited(total, v["moment"]) > v["mean"]:
            self.limited += 1
        self.lines.append(f"event {gap} {window} {offset} {width_shift} {min_sum}")
        self.lines += [f"bin {b} {value}" for b, value in enumerate(hist) if value]
        self.lines.append(f"peak {start} {total} " + " ".join(str(c) for c in captured))
        self.lines.append(f"vertex {int(v['valid'])} {v['z0']} {v['peak_bin']} {v['sum']}")
        self.events += 1
        return v

    def empty(self):
        return [0] * self.bins

    def integer(self, low, high):
        return int(self.rng.integers(low, high + 1))

    def split(self, total, parts):
        cuts = sorted(self.integer(0, total) for _ in range(parts - 1))
        return [b - a for a, b in zip([0] + cuts, cuts + [total])]

    def from_tracks(self, tracks, vertex_z0, spread, pileup, offset, width_shift, saturation):
        hist = self.empty()
        for index in range(tracks):
            if self.rng.random() < pileup:
                z0 = self.integer(-2048, 2047)
            else:
                z0 = int(np.clip(np.rint(self.rng.normal(vertex_z0, spread)), -2048, 2047))
            pt = int(min(65535, self.rng.exponential(40) + 1)) if self.rng.random() < 0.97 \
                else self.integer(1, 65535)
            b = pa.bin_index(z0, offset, width_shift)
            if 0 <= b < self.bins:
                hist[b] += min(pt, saturation)
        return hist

    def random_cfg(self):
        width_shift = self.integer(0, self.widest)
        low = -2048
        high = 2047 - (self.bins - 1 << width_shift) if self.rng.random() < 0.7 else 2047
        return self.integer(1, 8), self.integer(low, max(low, high)), width_shift


def write(bins, seed):
    out = Writer(bins, seed)
    last = bins - 1
    middle = sorted({1, 7, 8, 9, 15, 16, bins // 3, bins // 2 - 1, bins // 2, last - 8, last - 7, last - 1})

    out.group("empty histogram")
    for window in range(1, 9):
        out.event(out.empty(), window, offset=out.integer(-2048, 2047), width_shift=(window - 1) % 5,
                  min_sum=out.integer(0, 1) * out.integer(0, 100))

    out.group("one filled bin at 0, at the last bin and in between")
    for window in (1, 2, 3, 5, 8):
        for b in [0, last] + middle:
            hist = out.empty()
            hist[b] = out.integer(1, 65535)
            out.event(hist, window, min_sum=0)

    out.group("all weight in one bin")
    for window in range(1, 9):
        for b in (0, window - 1, out.integer(0, last), last):
            hist = out.empty()
            hist[b] = FULL_SCALE
            out.event(hist, window, min_sum=out.integer(0, FULL_SCALE))

    out.group("winning window at bin 0 and at the last start")
    for window in range(1, 9):
        for start in (0, bins - window):
            hist = [out.integer(0, 30) for _ in range(bins)]
            for i in range(window):
                hist[start + i] += out.integer(200, 5000)
            out.event(hist, window, min_sum=out.integer(0, 20000))
        hist = out.empty()
        hist[last] = 50
        hist[last - window] = 49
        out.event(hist, window, min_sum=0)

    out.group("weight at both ends, so that a window wrapped past the last bin would win")
    for window in range(2, 9):
        for _ in range(3):
            hist = out.empty()
            hist[out.integer(0, window - 2)] = out.integer(1000, 60000)
            hist[out.integer(bins - window + 1, last)] = out.integer(1000, 60000)
            out.event(hist, window, min_sum=0)

    out.group("two equal windows")
    for window in range(1, 9):
        for _ in range(6):
            hist = [out.integer(0, 5) for _ in range(bins)]
            first = out.integer(0, bins - 2 * window)
            second = out.integer(first + window, bins - window)
            weight = out.integer(500, 50000)
            for start in (first, second):
                for i, part in enumerate(out.split(weight, window)):
                    hist[start + i] = part + 1
            out.event(hist, window, min_sum=0)

    out.group("three equal windows")
    for window in range(1, 9):
        for _ in range(4):
            hist = out.empty()
            starts = sorted(out.rng.choice(np.arange(0, bins - window + 1, window), 3, replace=False))
            weight = out.integer(100, 100000)
            for start in starts:
                for i, part in enumerate(out.split(weight, window)):
                    hist[int(start) + i] = part
            out.event(hist, window, min_sum=weight)

    out.group("equal windows in one scan group, and a later window larger by one")
    for window in (1, 2, 4, 8):
        for first in (0, 3, 7, 8, 14):
            hist = out.empty()
            second = first + window + out.integer(0, 3)
            hist[first] = 300
            hist[second] = 300
            out.event(hist, window, min_sum=0)
            hist[second + window - 1] += 1
            out.event(hist, window, min_sum=0)

    out.group("window of one and of eight bins")
    for window in (1, 8):
        for _ in range(12):
            hist = out.from_tracks(out.integer(1, 128), out.integer(-1500, 1500), out.integer(1, 40),
                                   0.6, -2048, 4, 65535)
            out.event(hist, window, min_sum=out.integer(0, 2000))

    out.group("every bin width")
    for width_shift in range(out.widest + 1):
        for _ in range(10):
            offset = out.integer(-2048, 2047 - (last << width_shift))
            centre = offset + out.integer(0, last << width_shift)
            hist = out.from_tracks(out.integer(1, 128), centre, out.integer(1, 60), 0.5, offset,
                                   width_shift, out.integer(50, 65535))
            out.event(hist, out.integer(1, 8), offset=offset, width_shift=width_shift,
                      min_sum=out.integer(0, 3000))

    out.group("offsets at both ends")
    for width_shift in range(out.widest + 1):
        for offset in (-2048, 2047, 2047 - (last << width_shift), 2047 - (7 << width_shift)):
            hist = out.empty()
            reach = out.reach(offset, width_shift)
            for b in range(max(0, reach - 6), reach + 1):
                hist[b] = out.integer(0, 65535)
            hist[reach] += 1
            out.event(hist, out.integer(1, 8), offset=offset, width_shift=width_shift, min_sum=0)

    out.group("window sum at the minimum and one below")
    for window in (1, 3, 8):
        for total in (1, 2, 40, 12345, FULL_SCALE):
            hist = out.empty()
            start = out.integer(0, bins - window)
            for i, part in enumerate(out.split(total, window)):
                hist[start + i] = part
            out.event(hist, window, min_sum=total)
            out.event(hist, window, min_sum=total + 1)
    hist = out.empty()
    hist[5] = FULL_SCALE
    out.event(hist, 1, min_sum=(1 << 23) - 1)
    out.event(out.empty(), 4, min_sum=0)

    out.group("full-scale window sums")
    for window in range(1, 9):
        for _ in range(3):
            hist = out.empty()
            start = out.integer(0, bins - window)
            for i, part in enumerate(out.split(FULL_SCALE, window)):
                hist[start + i] = part
            out.event(hist, window, width_shift=out.integer(0, out.widest), offset=-2048, min_sum=0)
        hist = out.empty()
        hist[bins - 1] = FULL_SCALE
        out.event(hist, window, min_sum=0)

    out.group("all weight in the last bin of the window, so the mean meets its limit")
    for window in range(2, 9):
        for _ in range(6):
            hist = out.empty()
            start = out.integer(0, bins - window)
            e = out.integer(8, 22)
            hist[start + window - 1] = min(FULL_SCALE, (1 << e) + out.integer((1 << e) // 2, (1 << e) - 1))
            out.event(hist, window, width_shift=out.integer(0, out.widest), min_sum=0)

    out.group("random sparse histograms")
    for _ in range(60):
        window, offset, width_shift = out.random_cfg()
        centre = offset + out.integer(0, min(4095, last << width_shift))
        hist = out.from_tracks(out.integer(1, 128), centre, out.integer(1, 80), out.rng.random(),
                               offset, width_shift, out.integer(1, 65535))
        out.event(hist, window, offset=offset, width_shift=width_shift, min_sum=out.integer(0, 4000))

    out.group("random dense histograms")
    for _ in range(40):
        window = out.integer(1, 8)
        width_shift = out.integer(0, out.widest)
        offset = out.integer(-2048, 2047 - (last << width_shift))
        ceiling = out.integer(1, FULL_SCALE // bins)
        hist = [out.integer(1 if out.rng.random() < 0.8 else 0, ceiling) for _ in range(bins)]
        out.event(hist, window, offset=offset, width_shift=width_shift,
                  min_sum=out.integer(0, 8 * ceiling))

    out.group("events with gaps between them")
    for _ in range(16):
        window, offset, width_shift = out.random_cfg()
        centre = offset + out.integer(0, min(4095, last << width_shift))
        hist = out.from_tracks(out.integer(1, 128), centre, out.integer(1, 30), 0.4, offset,
                               width_shift, 400)
        out.event(hist, window, offset=offset, width_shift=width_shift,
                  gap=SLOT + out.integer(1, 200) if out.rng.random() < 0.7 else SLOT)

    out.group("reset in the scan of an event")
    for _ in range(3):
        for _ in range(3):
            window, offset, width_shift = out.random_cfg()
            hist = [out.integer(0, 4000) if out.rng.random() < 0.3 else 0 for _ in range(bins)]
            hist[out.reach(offset, width_shift) + 1:] = [0] * (bins - 1 - out.reach(offset, width_shift))
            out.event(hist, window, offset=offset, width_shift=width_shift)
        out.reset()

    out.group("back-to-back random events after the reset")
    for _ in range(10):
        window, offset, width_shift = out.random_cfg()
        centre = offset + out.integer(0, min(4095, last << width_shift))
        hist = out.from_tracks(128, centre, out.integer(1, 30), 0.7, offset, width_shift, 65535)
        out.event(hist, window, offset=offset, width_shift=width_shift)
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--output", default=os.path.join(ROOT, OUTPUT))
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--bins", type=int, default=BINS)
    args = parser.parse_args()
    out = write(args.bins, args.seed)
    os.makedirs(os.path.dirname(args.output), exist_ok=True)
    with open(args.output, "w") as handle:
        handle.write("\n".join(out.lines) + "\n")
    print(f"{args.output}: {out.events} events, {out.limited} with the mean at its limit")


if __name__ == "__main__":
    main()
