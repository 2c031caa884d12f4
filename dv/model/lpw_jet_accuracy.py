#!/usr/bin/env python3
import argparse
import os
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import lpw_jet_events as ev  # noqa: E402
from lpw_jet_cases import Case  # noqa: E402
from lpw_jet_model import (PT_MAX, Block, cluster_event, cone_r2_of, default_config,  # noqa: E402
                           ingest, split_jet_word, wrap_difference)

TARGET_UNITS = 1.0
MATCH_RADIUS = 0.2
HARD_JET_GEV = 30.0
PILEUPS = (60, 140, 200)
SEEDS = {60: 7001, 140: 7002, 200: 7003}
RADII = tuple(round(0.1 * step, 1) for step in range(1, 11))
RESET_CONE_R2 = default_config()["cone_r2"]

# the largest value of the register, which lies past the target's range
EXTRA_CONE_R2 = (0x1FFFF,)
OUTSIDE_TARGET = EXTRA_CONE_R2

# rows replayed through the testbench: pile-up, radius
REPLAY_ROWS = ((60, 0.4), (140, 0.1), (140, 1.0), (200, 0.4))


class Sweep:
    """worst axis errors and exact-field mismatches of the jets of one cone_r2"""

    def __init__(self):
        self.jets = 0
        self.eta = 0.0
        self.phi = 0.0
        self.worst = None
        self.mismatches = []
        self.outside = []

    def add(self, label, fixed, answer):
        """fixed: the jet word's fields and full pt; answer: the float64 jet"""
        self.jets += 1
        eta = abs(fixed["eta"] - answer["eta"])
        phi = abs(wrap_difference(fixed["phi"] - answer["phi"]))
        if max(eta, phi) > max(self.eta, self.phi):
            self.worst = "%s: eta %d against %.3f, phi %d against %.3f" % (
                label, fixed["eta"], answer["eta"], fixed["phi"], wrap_difference(answer["phi"]))
        self.eta = max(self.eta, eta)
        self.phi = max(self.phi, phi)
        if (fixed["full_pt"] != answer["pt"] or fixed["pt"] != min(answer["pt"], PT_MAX)
                or fixed["count"] != answer["count"]
                or fixed["saturated"] != int(answer["pt"] > PT_MAX)):
            self.mismatches.append("%s: pt %d (%d) count %d against pt %.0f count %d" % (
                label, fixed["pt"], fixed["full_pt"], fixed["count"], answer["pt"],
                answer["count"]))


def model_jets(done, sweep=None, label=""):
    """word fields and float64 answer of every found jet in rank order, and in the sweep any
    mean offset that leaves the range of its jet's offsets"""
    jets = []
    for jet in done["ranked"]:
        fields = split_jet_word(jet["axis"]["word"])
        fields["full_pt"] = jet["sums"]["S"]
        answer = jet["float"]
        if answer is None or answer["members"] != jet["members"]:
            raise ValueError("float64 membership differs from the bit-exact loop")
        axis = jet["axis"]
        if sweep is not None and not (min(jet["deta"]) <= axis["d_eta"] <= max(jet["deta"])
                                      and min(jet["dphi"]) <= axis["d_phi"] <= max(jet["dphi"])):
            sweep.outside.append("%s: d_eta %d, d_phi %d" % (label, axis["d_eta"],
                                                              axis["d_phi"]))
        jets.append((fields, answer))
    return jets


def efficiency_count(truth, outputs):
    """generated hard jets above HARD_JET_GEV, and those matched by an output jet"""
    hard = [jet for jet in truth if jet["gev"] > HARD_JET_GEV]
    return len(hard), sum(1 for jet in hard if ev.matched(jet, outputs, MATCH_RADIUS))


def sweep_model(events):
    cones = [(cone_r2_of(radius), "R %.1f" % radius) for radius in RADII]
    cones += [(value, "cone_r2 %d" % value) for value in EXTRA_CONE_R2]
    sweeps = {value: Sweep() for value, _ in cones}
    efficiency = {}
    checked = 0
    for pileup in PILEUPS:
        rng = np.random.default_rng(SEEDS[pileup])
        block = Block()
        counts = {value: [0, 0] for value, _ in cones}
        for number in range(events):
            words, truth = ev.physics_event(rng, pileup)
            beats = ev.pack(words)
            reference = block.event(beats)
            particles = ingest(beats)["particles"]
            for value, _ in cones:
                cfg = default_config()
                cfg["cone_r2"] = value
                done = cluster_event(particles, cfg, block.candidates, block.jets)
                if value == RESET_CONE_R2:
                    checked += 1
                    if done["words"] != reference["words"]:
                        raise SystemExit("the sweep's jets differ from the model's")
                label = "pile-up %d event %d" % (pileup, number)
                outputs = []
                for fields, answer in model_jets(done, sweeps[value], label):
                    sweeps[value].add(label, fields, answer)
                    outputs.append((fields["eta"], fields["phi"]))
                hard, found = efficiency_count(truth, outputs)
                counts[value][0] += hard
                counts[value][1] += found
        efficiency[pileup] = counts
    return cones, sweeps, efficiency, checked


def stress_jet(rng, cone_r2):
    """one jet of 1 to 128 particles inside the cone of its seed, pt over the full range, half
    of them on one side of the seed so that the mean offset reaches towards the cone's edge"""
    reach = int(cone_r2 ** 0.5)
    count = int(rng.integers(1, 129))
    seed_eta = int(rng.integers(-2048 + reach, 2048 - reach))
    seed_phi = int(rng.integers(-720, 720))
    pts = np.exp(rng.uniform(np.log(4), np.log(65536), count)).astype(int)
    if rng.random() < 0.3:
        pts[:] = int(pts[0])
    pts = np.sort(pts)[::-1]
    low = 0 if rng.random() < 0.5 else -reach
    particles = [{"pt": int(pts[0]), "eta": seed_eta, "phi": seed_phi, "arrival": 0}]
    while len(particles) < count:
        deta = int(rng.integers(low, reach + 1))
        dphi = int(rng.integers(low, reach + 1))
        if deta * deta + dphi * dphi <= cone_r2:
            phi = (seed_phi + dphi + 720) % 1440 - 720
            particles.append({"pt": int(pts[len(particles)]), "eta": seed_eta + deta,
                              "phi": phi, "arrival": len(particles)})
    return particles


def sweep_stress(jets, cones):
    """single dense jets at every cone, with pt from 1 GeV to full scale"""
    rng = np.random.default_rng(7777)
    sweeps = {value: Sweep() for value, _ in cones}
    for value, _ in cones:
        cfg = {"cone_r2": value, "seed_pt": 1, "constituent_pt": 4}
        for number in range(jets):
            done = cluster_event(stress_jet(rng, value), cfg, 128, 2)
            label = "dense jet %d at cone_r2 %d" % (number, value)
            for fields, answer in model_jets(done, sweeps[value], label)[:1]:
                sweeps[value].add(label, fields, answer)
    return sweeps


def report_sweeps(cones, sweeps):
    """prints one row a cone, returns whether any target or exact field failed"""
    failed = False
    print("  %-16s %8s %7s %10s %10s  %s" % ("cone", "cone_r2", "jets", "worst eta",
                                            "worst phi", "pt and count"))
    for value, label in cones:
        sweep = sweeps[value]
        inside = value not in OUTSIDE_TARGET
        print("  %-16s %8d %7d %10.3f %10.3f  %s%s" % (
            label, value, sweep.jets, sweep.eta, sweep.phi,
            "exact" if not sweep.mismatches else "%d differ" % len(sweep.mismatches),
            "" if inside else ", outside the target range"))
        for text in sweep.mismatches[:5]:
            print("    " + text)
        for text in sweep.outside[:5]:
            print("    mean offset outside the jet's offsets, " + text)
        if sweep.mismatches or sweep.outside:
            failed = True
        if inside and (max(sweep.eta, sweep.phi) > TARGET_UNITS or sweep.jets == 0):
            failed = True
    worst = max((sweeps[value] for value, _ in cones if value not in OUTSIDE_TARGET),
                key=lambda s: max(s.eta, s.phi))
    print("  worst jet: %s" % worst.worst)
    return failed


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


def replay_row(pileup, radius, events, seed):
    """a replay case of one row, with the float64 answer and generated jets of every event"""
    name = "jet_accuracy_pu%d_r%02d" % (pileup, round(10 * radius))
    case = Case(name, seed)
    case.stim[0] = case.expect[0] = "# generated by dv/model/lpw_jet_accuracy.py"
    if cone_r2_of(radius) != RESET_CONE_R2:
        case.configure(cone_r2=cone_r2_of(radius))
    reference = {}
    for _ in range(events):
        words, truth = ev.physics_event(case.rng, pileup)
        result = case.event(words)
        reference[result["seq"]] = {"jets": model_jets(result), "truth": truth,
                                    "words": result["words"]}
    return {"pileup": pileup, "radius": radius, "seed": seed, "case": case,
            "reference": reference, "beats": sum(len(r["beats"]) for r in case.results)}


def rtl_figures(row, events):
    sweep = Sweep()
    hard = found = differ = 0
    for seq, reference in row["reference"].items():
        if seq not in events:
            raise ValueError("event %d is missing from the output" % seq)
        words = events[seq]
        if len(words) != len(reference["words"]):
            raise ValueError("event %d: %d jet words, expected %d" % (seq, len(words),
                                                                     len(reference["words"])))
        differ += sum(1 for a, b in zip(words, reference["words"]) if a != b)
        outputs = []
        for position, (model, answer) in enumerate(reference["jets"]):
            fields = split_jet_word(words[position])
            # the full pt is not on the port, so a saturated RTL jet takes the model's
            fields["full_pt"] = model["full_pt"] if fields["saturated"] else fields["pt"]
            sweep.add("event %d rank %d" % (seq, position), fields, answer)
            outputs.append((fields["eta"], fields["phi"]))
        for word in words[len(reference["jets"]):]:
            if word:
                raise ValueError("event %d: a found jet past the model's %d" % (
                    seq, len(reference["jets"])))
        counts = efficiency_count(reference["truth"], outputs)
        hard += counts[0]
        found += counts[1]
    return {"sweep": sweep, "hard": hard, "found": found, "differ": differ}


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
            summary = [text for text in handle if text.startswith("tb_jet_top: ") and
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
            if count != row["beats"] or len(events) != len(row["reference"]):
                return "%d beats in %d events written, %d in %d expected" % (
                    count, len(events), row["beats"], len(row["reference"]))
            return rtl_figures(row, events)
        except ValueError as error:
            return str(error)

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        return list(pool.map(simulate, rows))


def percent(found, hard):
    return "%5.1f %%" % (100.0 * found / hard) if hard else "    -  "


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--events", type=int, default=2000, help="events at each pile-up")
    parser.add_argument("--dense", type=int, default=3000, help="dense jets at each cone")
    parser.add_argument("--replay", help="folder for the replay cases, their logs and beats")
    parser.add_argument("--simulator", help="testbench command with {case}, {seed} and {beats}")
    parser.add_argument("--replay-events", type=int, default=1000, help="events a replay row")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    started = time.time()
    failed = False

    cones, sweeps, efficiency, checked = sweep_model(args.events)
    print("jet axis of the bit-exact model against float64, pi/720 units (target %.0f), "
          "%d events at each of pile-up %s" % (TARGET_UNITS, args.events,
                                               ", ".join(str(p) for p in PILEUPS)))
    failed |= report_sweeps(cones, sweeps)
    print("the same on %d dense jets a cone, 1 to 128 particles spread over the cone, pt from "
          "1 GeV to full scale" % args.dense)
    failed |= report_sweeps(cones, sweep_stress(args.dense, cones))

    print("hard-jet efficiency: generated jets above %.0f GeV matched by an output jet within "
          "dR %.1f, no target" % (HARD_JET_GEV, MATCH_RADIUS))
    print("  %-9s" % "pile-up" + "".join("%9s" % ("R %.1f" % r) for r in RADII) + "%10s" % "jets")
    for pileup in PILEUPS:
        counts = efficiency[pileup]
        cells = [percent(counts[cone_r2_of(r)][1], counts[cone_r2_of(r)][0]) for r in RADII]
        print("  %-9d" % pileup + "".join("%9s" % cell for cell in cells)
              + "%10d" % counts[RESET_CONE_R2][0])
    if checked != len(PILEUPS) * args.events:
        print("the sweep met the reset configuration in %d events only" % checked)
        failed = True

    if args.replay:
        if not args.simulator:
            print("replay: no simulator command given")
            return 1
        os.makedirs(args.replay, exist_ok=True)
        rows = [replay_row(pileup, radius, args.replay_events, 7100 + number)
                for number, (pileup, radius) in enumerate(REPLAY_ROWS)]
        start = time.monotonic()
        results = replay(rows, args.replay, args.simulator, args.jobs)
        print("replay: %d cases, %d events, %.0f s with %d jobs, cases and logs in %s" % (
            len(rows), sum(len(row["reference"]) for row in rows), time.monotonic() - start,
            args.jobs, args.replay))
        print("jet axis of the RTL's output words against float64")
        print("  %-18s %7s %10s %10s %13s %12s" % ("row", "jets", "worst eta", "worst phi",
                                                   "pt and count", "efficiency"))
        for row, figures in zip(rows, results):
            label = "pile-up %d, R %.1f" % (row["pileup"], row["radius"])
            if isinstance(figures, str):
                failed = True
                print("  %-18s FAIL: %s" % (label, figures))
                continue
            sweep = figures["sweep"]
            exact = "exact" if not sweep.mismatches else "%d differ" % len(sweep.mismatches)
            print("  %-18s %7d %10.3f %10.3f %13s %12s" % (
                label, sweep.jets, sweep.eta, sweep.phi, exact,
                percent(figures["found"], figures["hard"])))
            if figures["differ"]:
                print("    %d jet words differ from the bit-exact model" % figures["differ"])
            if sweep.mismatches or figures["differ"] or max(sweep.eta, sweep.phi) > TARGET_UNITS:
                failed = True
    else:
        print("RTL figures not measured: no --replay folder and simulator command given")
    print("run time %.0f s" % (time.time() - started))
    print("result: %s" % ("FAIL" if failed else "pass"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
