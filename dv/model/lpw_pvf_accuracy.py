#!/usr/bin/env python3
import argparse
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import lpw_pvf_arith as arith  # noqa: E402
import lpw_pvf_events as ev  # noqa: E402
from lpw_pvf_model import Block, default_config  # noqa: E402

Z0_TARGET_MM = 0.1
MATCH_MM = 1.5
PILEUPS = (60, 140, 200)
SEEDS = {60: 6001, 140: 6002, 200: 6003}
WINDOWS = range(1, 9)


def decode(words, tracks):
    """pt, quality and z0 of the stored tracks of one event"""
    values = np.array(words[:tracks], dtype=np.uint64)
    pt = (values & np.uint64(0xFFFF)).astype(np.int64)
    quality = ((values >> np.uint64(43)) & np.uint64(7)).astype(np.int64)
    z0 = ((values >> np.uint64(48)) & np.uint64(0xFFF)).astype(np.int64)
    return pt, quality, np.where(z0 >= 2048, z0 - 4096, z0)


def histogram(pt, quality, z0, cfg, bins):
    passing = (quality >= cfg["quality_cut"]) & (pt >= cfg["pt_cut"])
    index = (z0 - cfg["offset"]) >> cfg["width_shift"]
    inside = passing & (index >= 0) & (index < bins)
    weights = np.minimum(pt, cfg["pt_saturation"])
    filled = np.bincount(index[inside], weights=weights[inside], minlength=bins)
    return filled.astype(np.int64)


def sweep_configs(bins):
    configs = []
    for shift in range(arith.max_width_shift(bins) + 1):
        for window in WINDOWS:
            cfg = default_config()
            cfg.update(offset=max(-2048, -(bins << shift) // 2), width_shift=shift,
                       window=window)
            configs.append(cfg)
    return configs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--events", type=int, default=3000)
    args = parser.parse_args()
    started = time.time()
    block_size = Block()
    tracks, bins = block_size.tracks, block_size.bins
    configs = sweep_configs(bins)
    worst = {(cfg["window"], cfg["width_shift"]): [0.0, 0] for cfg in configs}
    efficiency = {}
    checked = 0

    for pileup in PILEUPS:
        rng = np.random.default_rng(SEEDS[pileup])
        block = Block()
        found = 0
        for _ in range(args.events):
            words, hard_z = ev.physics_event(rng, pileup)
            result = block.event(ev.pack(words))
            vertex = result["vertex"]
            if vertex["valid"] and abs(vertex["z0"] / 8 * ev.Z0_UNIT_MM - hard_z) <= MATCH_MM:
                found += 1

            pt, quality, z0 = decode(words, tracks)
            filled = {}
            for cfg in configs:
                shift = cfg["width_shift"]
                if shift not in filled:
                    filled[shift] = histogram(pt, quality, z0, cfg, bins)
                start, _, captured = arith.peak(filled[shift], cfg["window"])
                fixed = arith.vertex(start, captured, cfg)
                if cfg == result["cfg"]:
                    checked += 1
                    if fixed != vertex:
                        raise SystemExit("the sweep's vertex differs from the model's")
                if not fixed["valid"]:
                    continue
                error = abs(fixed["z0"] / 8 - arith.vertex_float(start, captured, cfg))
                entry = worst[(cfg["window"], cfg["width_shift"])]
                entry[0] = max(entry[0], error * ev.Z0_UNIT_MM)
                entry[1] += 1
        efficiency[pileup] = found

    print("largest |z0 - z_float| in mm over events with a vertex, %d events at each of pile-up %s"
          % (args.events, ", ".join(str(p) for p in PILEUPS)))
    shifts = sorted({shift for _, shift in worst})
    print("window " + " ".join("shift %d" % shift for shift in shifts))
    for window in WINDOWS:
        print("%6d " % window + " ".join("%7.4f" % worst[(window, shift)][0] for shift in shifts))
    largest = max(value for value, _ in worst.values())
    empty = [key for key, (_, count) in worst.items() if count == 0]
    print("z0 accuracy: largest %.4f mm, target %.1f mm, %d vertices"
          % (largest, Z0_TARGET_MM, sum(count for _, count in worst.values())))
    for pileup in PILEUPS:
        print("hard-scatter efficiency at pile-up %d: %d of %d events, %.1f %%"
              % (pileup, efficiency[pileup], args.events, 100.0 * efficiency[pileup] / args.events))
    print("run time %.0f s" % (time.time() - started))
    if checked != len(PILEUPS) * args.events:
        print("z0 accuracy: fail, the sweep met the reset configuration in %d events" % checked)
        return 1
    if empty:
        print("z0 accuracy: fail, no vertex for window and shift %s" % empty)
        return 1
    if largest > Z0_TARGET_MM:
        print("z0 accuracy: fail")
        return 1
    print("z0 accuracy: pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
