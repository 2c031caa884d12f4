#!/usr/bin/env python3
import argparse
import os
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import lpw_tau_events as ev  # noqa: E402
from lpw_tau_cases import Case  # noqa: E402
from lpw_tau_model import (ELECTRON, GEV_PER_UNIT, MUON, PHOTON, PT_MAX, Block,  # noqa: E402
                           split_tau_word, split_target_word)

PILEUPS = (60, 140, 200)
SEEDS = {60: 9101, 140: 9102, 200: 9103}
LIST = 16
MATCH_RADIUS = 0.2
TAU_GEV = 20.0
KINDS = ((ELECTRON, "electron"), (MUON, "muon"), (PHOTON, "photon"))
SEEDS_TRUNCATED_BIT = 18
TARGETS_TRUNCATED_BIT = 19


def generate(pileup, events):
    rng = np.random.default_rng(SEEDS[pileup])
    return [ev.physics_event(rng, pileup) for _ in range(events)]


def field_errors(words, tuser, answer):
    """every field of the tau and target words and the list flags of tuser that differ from
    the float64 answer, as text"""
    errors = []
    taus = answer["taus"]
    targets = answer["targets"]
    for rank, word in enumerate(words[:LIST]):
        if rank >= len(taus):
            if word:
                errors.append("rank %d: tau word %016x past the %d float64 taus" % (
                    rank, word, len(taus)))
            continue
        tau = taus[rank]
        pt = tau["pt"] / GEV_PER_UNIT
        isolation = tau["isolation"] / GEV_PER_UNIT
        wanted = {"pt": min(pt, PT_MAX), "eta": tau["eta"], "phi": tau["phi"],
                  "prongs": tau["prongs"], "isolated": int(tau["isolated"]),
                  "pt_saturated": int(pt > PT_MAX),
                  "isolation_saturated": int(isolation > PT_MAX), "zero": 0,
                  "isolation": min(isolation, PT_MAX)}
        fields = split_tau_word(word)
        errors += ["rank %d: tau %s %d, float64 %s" % (rank, name, fields[name], value)
                   for name, value in wanted.items() if fields[name] != value]
    for entry, word in enumerate(words[LIST:]):
        if entry >= len(targets):
            if word:
                errors.append("entry %d: target word %016x past the %d float64 targets" % (
                    entry, word, len(targets)))
            continue
        target = targets[entry]
        isolation = target["isolation"] / GEV_PER_UNIT
        wanted = {"bits": target["bits"], "isolated": int(target["isolated"]),
                  "isolation_saturated": int(isolation > PT_MAX), "zero": 0,
                  "isolation": min(isolation, PT_MAX)}
        fields = split_target_word(word)
        errors += ["entry %d: target %s %d, float64 %s" % (entry, name, fields[name], value)
                   for name, value in wanted.items() if fields[name] != value]
    for name, bit, value in (("seeds_truncated", SEEDS_TRUNCATED_BIT, answer["seeds_truncated"]),
                             ("targets_truncated", TARGETS_TRUNCATED_BIT,
                              answer["targets_truncated"])):
        if (tuser >> bit) & 1 != int(value):
            errors.append("%s %d, float64 %d" % (name, (tuser >> bit) & 1, int(value)))
    return errors


class Figures:
    """words compared with float64, and the physics figures of the output words"""

    def __init__(self):
        self.events = 0
        self.taus = 0
        self.targets = 0
        self.errors = []
        self.hard_taus = 0
        self.found_taus = 0
        # (alone, kind): generated, targets, isolated
        self.leptons = {(alone, kind): [0, 0, 0] for alone in (True, False) for kind, _ in KINDS}

    def add(self, label, words, tuser, answer, truth):
        self.events += 1
        self.taus += len(answer["taus"])
        self.targets += len(answer["targets"])
        self.errors += ["%s %s" % (label, text) for text in field_errors(words, tuser, answer)]

        outputs = [(split_tau_word(word)["eta"], split_tau_word(word)["phi"])
                   for word in words[:LIST] if word]
        hard = [tau for tau in truth["taus"] if tau["gev"] > TAU_GEV]
        self.hard_taus += len(hard)
        self.found_taus += sum(1 for tau in hard if ev.matched(tau, outputs, MATCH_RADIUS))

        targets = [split_target_word(word) for word in words[LIST:] if word]
        for lepton in truth["leptons"]:
            counts = self.leptons[(lepton["alone"], lepton["kind"])]
            counts[0] += 1
            # a lepton's own word sits at its generated position, rounded
            eta = ev.clamp_eta(lepton["eta"])
            target = next((t for t in targets if t["kind"] == lepton["kind"]
                           and t["eta"] == eta and t["phi"] == lepton["phi"]), None)
            if target is not None:
                counts[1] += 1
                counts[2] += target["isolated"]


def model_figures(events):
    block = Block(128, LIST)
    figures = Figures()
    for number, (words, truth) in enumerate(events):
        result = block.event(ev.pack(words))
        figures.add("event %d" % number, result["words"], result["tuser"], result["float"], truth)
    return figures


def percent(part, whole):
    return "%5.1f %%" % (100.0 * part / whole) if whole else "    -  "


def report_physics(rows):
    """rows of (label, figures); prints the tau efficiency and the lepton isolation"""
    print("  %-22s %7s %11s" % ("", "taus", "efficiency"))
    for label, figures in rows:
        print("  %-22s %7d %11s" % (label, figures.hard_taus,
                                    percent(figures.found_taus, figures.hard_taus)))
    print("  %-22s %-9s %9s %8s %9s  %9s %8s %9s" % (
        "", "", "alone", "targets", "isolated", "in jets", "targets", "isolated"))
    for label, figures in rows:
        for kind, name in KINDS + ((None, "all"),):
            cells = []
            for alone in (True, False):
                if kind is None:
                    counts = [sum(figures.leptons[(alone, k)][i] for k, _ in KINDS)
                              for i in range(3)]
                else:
                    counts = figures.leptons[(alone, kind)]
                if not alone and kind == PHOTON:
                    cells.append("%9s %8s %9s" % ("-", "-", "-"))
                else:
                    cells.append("%9d %8d %9s" % (counts[0], counts[1],
                                                  percent(counts[2], counts[1])))
            print("  %-22s %-9s %s  %s" % (label if name == "electron" else "", name, *cells))


def read_beats(path):
    """events of a beats file as {seq: (words, tuser)}, and the count of beats"""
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
                tuser = int(tuser, 16)
                seq = tuser & 0xFFFF
                if seq in events:
                    raise ValueError("%s: event %d appears twice" % (path, seq))
                events[seq] = (words, tuser)
                words = []
    if words:
        raise ValueError("%s: the last event has no tlast beat" % path)
    return events, count


def replay_case(pileup, events, seed):
    """a replay case of the generated events of one pile-up, with the model's answer"""
    case = Case("tau_accuracy_pu%d" % pileup, seed, 128, LIST)
    case.stim[0] = case.expect[0] = "# generated by dv/model/lpw_tau_accuracy.py"
    reference = {}
    for words, truth in events:
        result = case.event(words)
        reference[result["seq"]] = {"words": result["words"], "tuser": result["tuser"],
                                    "answer": result["float"], "truth": truth}
    return {"pileup": pileup, "seed": seed, "case": case, "reference": reference}


def rtl_figures(row, events):
    figures = Figures()
    differ = 0
    for seq, reference in sorted(row["reference"].items()):
        if seq not in events:
            raise ValueError("event %d is missing from the output" % seq)
        words, tuser = events[seq]
        if len(words) != 2 * LIST:
            raise ValueError("event %d: %d words, expected %d" % (seq, len(words), 2 * LIST))
        differ += sum(1 for a, b in zip(words, reference["words"]) if a != b)
        figures.add("event %d" % seq, words, tuser, reference["answer"], reference["truth"])
    figures.differ = differ
    return figures


def replay(rows, folder, command, jobs):
    """runs every case through the testbench, returns the RTL figures or a reason"""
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
            summary = [text for text in handle if text.startswith("tb_tau_top: ") and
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
            expected = len(row["reference"])
            if count != expected * LIST or len(events) != expected:
                return "%d beats in %d events written, %d in %d expected" % (
                    count, len(events), expected * LIST, expected)
            return rtl_figures(row, events)
        except ValueError as error:
            return str(error)

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        return list(pool.map(simulate, rows))


def report_compare(label, figures):
    """prints one row of words compared with float64, returns whether any field differs"""
    print("  %-22s %7d %7d %8d  %s" % (
        label, figures.events, figures.taus, figures.targets,
        "exact" if not figures.errors else "%d fields differ" % len(figures.errors)))
    for text in figures.errors[:5]:
        print("    " + text)
    return bool(figures.errors) or figures.events == 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--events", type=int, default=8000, help="events at each pile-up")
    parser.add_argument("--replay", help="folder for the replay cases, their logs and beats")
    parser.add_argument("--simulator", help="testbench command with {case}, {seed} and {beats}")
    parser.add_argument("--replay-events", type=int, default=8000,
                        help="events of each pile-up replayed, the first of the model's")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    started = time.time()
    failed = False

    events = {pileup: generate(pileup, args.events) for pileup in PILEUPS}
    model = {pileup: model_figures(events[pileup]) for pileup in PILEUPS}
    print("tau and target words of the bit-exact model against float64 (target: every field "
          "exact), %d events at each of pile-up %s" % (
              args.events, ", ".join(str(p) for p in PILEUPS)))
    print("  %-22s %7s %7s %8s  %s" % ("", "events", "taus", "targets", "fields"))
    for pileup in PILEUPS:
        failed |= report_compare("pile-up %d" % pileup, model[pileup])

    print("generated taus above %.0f GeV matched by an output tau within dR %.1f, and generated "
          "leptons and photons that are targets, with the share flagged isolated at the reset "
          "fractions, on the model, no target" % (TAU_GEV, MATCH_RADIUS))
    report_physics([("pile-up %d" % pileup, model[pileup]) for pileup in PILEUPS])

    if args.replay:
        if not args.simulator:
            print("replay: no simulator command given")
            return 1
        os.makedirs(args.replay, exist_ok=True)
        count = min(args.replay_events, args.events)
        start = time.monotonic()
        rows = []
        results = []
        for number, pileup in enumerate(PILEUPS):
            try:
                rows.append(replay_case(pileup, events[pileup][:count], 9200 + number))
            except AssertionError as error:
                failed = True
                print("replay of pile-up %d not written: %s" % (pileup, error))
        if rows:
            results = replay(rows, args.replay, args.simulator, args.jobs)
        print("replay: %d cases, %d events, %.0f s with %d jobs, cases and logs in %s" % (
            len(rows), sum(len(row["reference"]) for row in rows), time.monotonic() - start,
            args.jobs, args.replay))
        print("tau and target words of the RTL against float64 (target: every field exact)")
        print("  %-22s %7s %7s %8s  %s" % ("", "events", "taus", "targets", "fields"))
        measured = []
        for row, figures in zip(rows, results):
            label = "pile-up %d" % row["pileup"]
            if isinstance(figures, str):
                failed = True
                print("  %-22s FAIL: %s" % (label, figures))
                continue
            failed |= report_compare(label, figures)
            if figures.differ:
                failed = True
                print("    %d words differ from the bit-exact model" % figures.differ)
            measured.append(("pile-up %d" % row["pileup"], figures))
        if measured:
            print("the same figures of the taus and leptons on the RTL's output words, no target")
            report_physics(measured)
    else:
        failed = True
        print("RTL figures not measured: no --replay folder and simulator command given")
    print("run time %.0f s" % (time.time() - started))
    print("result: %s" % ("FAIL" if failed else "pass"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
