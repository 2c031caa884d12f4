#!/usr/bin/env python3
import math
import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import lpw_arith as arith  # noqa: E402
import lpw_events as ev  # noqa: E402
import lpw_tables as tables  # noqa: E402
import write_cases  # noqa: E402
from lpw_model import Block, make_word  # noqa: E402
from lpw_self_test import run_tests  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def test_table_formulas():
    assert tables.RECIP7[0] == 65026 and tables.RECIP7[127] == round(2**25 / 511) - 2**16
    assert tables.RECIP10[0] == 65472
    assert tables.LOG9[0] == 92 and tables.LOG9[511] == round(2**16 * math.log2(2047 / 1024))
    assert tables.LOG_UNIT == 765507
    assert tables.CDF_DEFAULT[0] == 0 and tables.CDF_DEFAULT[32] == round(32768 * math.erf(1))
    assert all(0 <= v < 2**16 for v in tables.RECIP7 + tables.RECIP10 + tables.LOG9)
    assert all(b >= a for a, b in zip(tables.CDF_DEFAULT, tables.CDF_DEFAULT[1:]))


def test_tables_package_agrees():
    path = os.path.join(ROOT, "rtl", "lpw_tables_pkg.sv")
    if not os.path.exists(path):
        return
    found = {"recip7": {}, "recip10": {}, "log9": {}, "cdf_default": {}}
    pattern = re.compile(r"(\d+)'d(\d+)\s*:\s*(\w+)\s*=\s*\d+'d(\d+)")
    with open(path) as handle:
        for line in handle:
            match = pattern.search(line)
            if match and match.group(3) in found:
                found[match.group(3)][int(match.group(2))] = int(match.group(4))
    expected = {"recip7": tables.RECIP7, "recip10": tables.RECIP10, "log9": tables.LOG9,
                "cdf_default": tables.CDF_DEFAULT}
    for name, table in expected.items():
        assert [found[name][i] for i in range(len(table))] == table, name


def test_add_commutes():
    rng = np.random.default_rng(1)
    exp_a = rng.integers(0, 200, 5000)
    exp_b = np.where(rng.random(5000) < 0.5, exp_a + rng.integers(-30, 30, 5000), 0)
    exp_b = np.clip(exp_b, 0, 255)
    man_a = np.where(exp_a == 0, 0, rng.integers(0, 1 << 24, 5000))
    man_b = np.where(exp_b == 0, 0, rng.integers(0, 1 << 24, 5000))
    ab = arith.acc_add(exp_a, man_a, exp_b, man_b)
    ba = arith.acc_add(exp_b, man_b, exp_a, man_a)
    assert (ab[0] == ba[0]).all() and (ab[1] == ba[1]).all()


def test_one_pair_by_hand():
    # pt 4 gives P = 16, e = 132, m = 0; dr2 100 gives k 6, index 72
    assert arith.pt_squared(4) == (132, 0)
    assert tables.RECIP7[72] == 18141
    fixed = arith.alpha_fixed([10], [0], [0], [0], [4], [True], 4727, 5)
    exponent = 132 - 6 - 1
    mantissa = (((1 << 16) * ((1 << 16) + 18141)) >> 16) & 0xFFFF
    index = (mantissa << 8) >> 15
    expected = ((exponent - 128) * 65536 + tables.LOG9[index] + 765507 + 64) >> 7
    assert fixed[0] == expected
    exact = math.log2(16 / 100) + tables.LOG_UNIT_FLOAT
    assert abs(fixed[0] / 512 - exact) < 0.01


def scalar_alpha(target, refs, r0_sq, rmin_sq):
    def add(a, b):
        if a[0] == 0:
            return b
        if b[0] == 0:
            return a
        x, y = (a, b) if a[0] >= b[0] else (b, a)
        d = x[0] - y[0]
        s = (2**24 + x[1]) + ((2**24 + y[1]) >> d if d < 25 else 0)
        if s >= 2**25:
            return x[0] + 1, (s >> 1) & (2**24 - 1)
        return x[0], s & (2**24 - 1)

    partial = [(0, 0)] * 4
    for r, (eta, phi, pt, pv) in enumerate(refs):
        deta = target[0] - eta
        dphi = target[1] - phi
        if dphi >= 720:
            dphi -= 1440
        if dphi < -720:
            dphi += 1440
        dr2 = deta * deta + dphi * dphi
        if not (pv and abs(deta) < 256 and abs(dphi) < 256 and rmin_sq < dr2 < r0_sq):
            continue
        power = pt * pt
        kp = power.bit_length() - 1
        mp = ((power << (16 - kp)) if kp < 16 else (power >> (kp - 16))) & 0xFFFF
        k = dr2.bit_length() - 1
        i = ((dr2 << 7) >> k) & 0x7F
        product = (2**16 + mp) * (2**16 + tables.RECIP7[i])
        if product >= 2**33:
            term = (128 + kp - k, ((product >> 17) & 0xFFFF) << 8)
        else:
            term = (128 + kp - k - 1, ((product >> 16) & 0xFFFF) << 8)
        p = 2 * (r % 2) + (r // 2) % 2
        partial[p] = add(partial[p], term)
    e, m = add(add(partial[0], partial[1]), add(partial[2], partial[3]))
    if e == 0:
        return -32768
    value = (e - 128) * 2**16 + tables.LOG9[m >> 15] + 765507
    return min(max((value + 64) >> 7, -32767), 32767)


def test_alpha_against_scalar():
    rng = np.random.default_rng(7)
    for trial in range(12):
        refs = [(int(rng.integers(-200, 200)), int(rng.integers(-720, 720)),
                 int(rng.choice([1, 3, 200, 65535, int(rng.integers(1, 65536))])),
                 int(rng.integers(0, 4) > 0)) for _ in range(64)]
        targets = [(int(rng.integers(-200, 200)), int(rng.integers(-720, 720)))
                   for _ in range(64)]
        targets[:8] = [(r[0] + int(rng.integers(-3, 4)), r[1]) for r in refs[:8]]
        r0_sq = int(rng.choice([4727, 0x1FFFF, int(rng.integers(100, 40000))]))
        rmin_sq = int(rng.choice([0, 5, int(rng.integers(0, 100))]))
        fixed = arith.alpha_fixed([t[0] for t in targets], [t[1] for t in targets],
                                  [r[0] for r in refs], [r[1] for r in refs],
                                  [r[2] for r in refs], [bool(r[3]) for r in refs],
                                  r0_sq, rmin_sq)
        for target, alpha in zip(targets, fixed):
            assert alpha == scalar_alpha(target, refs, r0_sq, rmin_sq), (trial, target)


def test_window_edges():
    t = [68, 0, 5, 0, 5]
    p = [0, 68, 0, 0, 1]
    alpha = arith.alpha_fixed(t, p, [0], [0], [40], [True], 4624, 25)
    assert list(alpha == arith.SENTINEL) == [True, True, True, True, False]
    across = arith.alpha_fixed([0], [719], [0], [-720], [40], [True], 4727, 0)
    assert across[0] != arith.SENTINEL
    far = arith.alpha_fixed([256, 255], [0, 0], [0], [0], [40], [True], 0x1FFFF, 0)
    assert far[0] == arith.SENTINEL and far[1] != arith.SENTINEL


def test_stats_by_hand():
    hist = [0] * 128
    hist[10], hist[20], hist[30] = 2, 1, 1
    rc = dict(offset=-2048, width_shift=6, min_entries=2, fallback_median=2048,
              fallback_rms=512, rms_floor=64, weight_cut=0, pt_cut=0)
    stats = arith.region_stats(hist, rc, 4096)
    # b = 10, num = 4, q = (4 * 131008) >> 9 = 1023, median -2048 + 704
    assert stats["median"] == -1344 and stats["floored"] == 1 and stats["fallback"] == 0
    assert abs(stats["gain_sig"] * 2.0 ** stats["gain_exp"] - 4096 / 64**2) < 0.01
    rc["min_entries"] = 5
    stats = arith.region_stats(hist, rc, 4096)
    assert stats["fallback"] == 1 and stats["median"] == 2048


def test_gain_matches_scale():
    hist = [0] * 128
    for i, count in enumerate((3, 5, 9, 4, 2, 7, 1)):
        hist[40 + 3 * i] = count
    rc = dict(offset=-2048, width_shift=4, min_entries=1, fallback_median=0, fallback_rms=512,
              rms_floor=1, weight_cut=0, pt_cut=0)
    stats = arith.region_stats(hist, rc, 4096)
    exact = arith.region_stats_float(hist, rc, 4096)
    gain = stats["gain_sig"] * 2.0 ** stats["gain_exp"]
    assert abs(gain / (4096 / (exact["rms"] * 512) ** 2) - 1) < 0.01
    assert abs(stats["median"] / 512 - exact["median"]) < 1 / 512


def test_weight_monotone():
    stats = {"median": 1000, "gain_zero": False, "gain_sig": 1 << 16, "gain_exp": -16}
    weights = [arith.weight_fixed(a, stats, tables.CDF_DEFAULT) for a in range(900, 1400)]
    assert weights[0] == 0 and all(b >= a for a, b in zip(weights, weights[1:]))
    assert max(weights) <= 0x8000


def test_counters_balance():
    case = write_cases.Case("mixed", 3)
    write_cases.case_mixed(case)
    c = case.block.counters
    assert c["CH_IN"] == sum(c[n] for n in ("CH_DISCARD", "CH_TRUNCATED", "CH_BAD_PHI",
                                             "CH_PILEUP", "CH_DROPPED", "CH_SENT"))
    assert c["NE_IN"] == sum(c[n] for n in ("NE_DISCARD", "NE_TRUNCATED", "NE_BAD_PHI",
                                             "NE_CUT", "NE_DROPPED", "NE_SENT"))
    assert c["EVENTS_IN"] == c["EVENTS_OUT"] == len(case.results)
    assert c["EVENTS_OVERLONG"] > 0 and c["EVENTS_TRUNCATED"] > 0 and c["BAD_TYPE"] > 0


def test_histogram_counts_window():
    rng = np.random.default_rng(11)
    block = Block()
    entries = []
    for _ in range(24):
        result = block.event(ev.pack(ev.physics_event(rng, 140)))
        alphas = result["alphas"]["ch"][0]
        entries.append(sum(1 for cand, alpha in zip(result["parsed"]["slots"]["ch"], alphas)
                           if cand["pv"] == 0 and alpha != arith.SENTINEL))
        assert result["stats"][0]["total"] == sum(entries[-16:])
        assert all(0 <= n["weight"] <= 0x8000 for n in result["neutrals"])


def test_ingest_rules():
    block = Block(lanes=16)
    words = [make_word(10, 0, 0, 1, 1)] * 18 + [make_word(10, 0, 0, 4)] * 3
    words += [make_word(0, 5, 5, 1, 1), make_word(9, 0, 0, 6), make_word(9, 0, 720, 4)]
    result = block.event(ev.pack(words))
    assert result["charged_sent"] == 16 and result["tuser"] == 1 << 16
    c = block.counters
    assert (c["CH_IN"], c["CH_TRUNCATED"], c["BAD_TYPE"], c["NE_BAD_PHI"]) == (18, 2, 1, 1)
    beats = [(0, 0, make_word(10, 0, 0, 4))] + [(84, 0, make_word(10, 0, 0, 4))]
    beats += [(0, 1, make_word(10, 0, 0, 1) | make_word(10, 0, 0, 7) << 64)]
    result = block.event(beats)
    assert result["tuser"] == 1 | 1 << 17
    assert (c["NE_IN"], c["CH_DISCARD"], c["BAD_TYPE"]) == (6, 1, 2)


def test_empty_event():
    block = Block()
    result = block.event(ev.pack([]))
    assert result["beats"] == [0] and result["tuser"] == 0
    assert block.counters["EVENTS_OUT"] == 1 and sum(block.counters.values()) == 2


def test_apply_at_boundary():
    block = Block()
    assert block.apb_write(0x010, 1000) == 0
    assert block.apb_write(0x004, 1) == 0
    assert block.apb_write(0x010, 2000) == 1
    assert block.apb_write(0x004, 1) == 1
    assert block.apb_read(0x008)[0] & 1 == 1
    block.event(ev.pack([]))
    assert block.apb_read(0x00C) == (0x10000, 0)
    assert block.active["r0_sq"] == 1000


def test_timed_apply_groups():
    case = write_cases.Case("apply_timing", 15)
    case.event(write_cases.timing_words(case, 2))
    case.write(write_cases.region_address(0, 0x10), write_cases.TIMING_CUTS[0])
    line = case.apply_at(80)
    late = case.event_either(line, write_cases.timing_words(case, 20, 3))
    assert case.stim[line - 1] == "W 004 00000001 0 at 80"
    taker = [text for text in case.expect if text.startswith("Y ")]
    assert taker == ["Y %d 2" % line, "Y %d 1" % line]
    groups = [text for text in case.expect if text.startswith("O 1 ")]
    assert len(groups) == 2 and late["cfg"]["region"][0]["pt_cut"] == 0
    following = case.event(write_cases.timing_words(case, 2))
    assert following["cfg"]["region"][0]["pt_cut"] == 16
    try:
        case.read(0x00C)
    except AssertionError:
        pass
    else:
        raise AssertionError("APPLY_EVENT read after a timed apply")


def test_retire_and_beat_counts_add_up():
    case = write_cases.Case("mixed", 3)
    write_cases.case_mixed(case)
    totals = dict.fromkeys(case.block.totals, 0)
    for result in case.results:
        for name, value in result["retire"].items():
            totals[name] += value
        retire = result["retire"]
        assert retire["BAD_TYPE"] == retire["CH_DISCARD"] == retire["NE_DISCARD"] == 0
        assert retire["CH_IN"] == sum(retire[n] for n in ("CH_TRUNCATED", "CH_BAD_PHI",
                                                           "CH_PILEUP", "CH_SENT"))
        assert retire["NE_IN"] == sum(retire[n] for n in ("NE_TRUNCATED", "NE_BAD_PHI",
                                                           "NE_CUT", "NE_SENT"))
        for beat in result["beat_counts"]:
            totals["BAD_TYPE"] += beat["BAD_TYPE"]
            for kind in ("CH", "NE"):
                totals[kind + "_IN"] += beat[kind.lower()]
                totals[kind + "_DISCARD"] += beat[kind.lower()]
    assert totals == case.block.totals


def test_snapshot_and_clear():
    block = Block()
    block.event(ev.pack([make_word(10, 0, 0, 1, 1), make_word(10, 0, 0, 4)]))
    block.drain()
    assert block.apb_read(0x100) == (0, 0)
    assert block.apb_write(0x004, 4) == 0
    assert block.apb_read(0x100) == (1, 0) and block.apb_read(0x120) == (1, 0)
    assert block.apb_write(0x004, 2) == 0
    assert block.apb_read(0x100) == (1, 0)
    block.event(ev.pack([make_word(10, 0, 0, 1, 1)]))
    block.drain()
    assert block.apb_write(0x004, 6) == 0
    assert block.apb_read(0x100) == (1, 0)
    assert block.apb_write(0x004, 4) == 0
    assert block.apb_read(0x100) == (0, 0) and block.totals["EVENTS_IN"] == 2
    block.counters["CH_IN"] = 0xFFFFFFFF
    block.count("CH_IN", 2)
    assert block.counters["CH_IN"] == 1


def test_snapshot_sequence():
    block = Block()
    assert block.apb_read(0x118) == (0, 0)
    assert block.apb_write(0x118, 1) == 1
    block.event(ev.pack([make_word(10, 0, 0, 1, 1)]))
    block.drain()
    assert block.apb_write(0x004, 4) == 0
    assert block.apb_write(0x004, 2) == 0
    assert block.apb_write(0x004, 6) == 0
    assert block.apb_read(0x118) == (2, 0)
    assert block.apb_write(0x004, 1) == 0
    assert block.apb_write(0x004, 5) == 1
    assert block.apb_read(0x118) == (2, 0)
    for mode in ("snap", "clear", "zero", "hold"):
        block.snapshot_in_traffic(mode)
    assert block.apb_read(0x118) == (4, 0)
    block.snapshot_seq = 0xFFFF
    block.snapshot_in_traffic("snap")
    assert block.apb_read(0x118) == (0, 0)
    block.snapshot_in_traffic("clear")
    block.reset_core()
    assert block.apb_read(0x118) == (0, 0) and block.apb_read(0x100) == (0, 0)


def test_apb_reset_records():
    case = write_cases.Case("snapshot_reset", 14)
    write_cases.case_snapshot_reset(case)
    records = [line.split() for line in case.stim if line.startswith("K ")]
    with_reset = [r for r in records if len(r) == 6]
    assert len(with_reset) == 11 and all(r[1] == "clear" and r[3] == "apb" for r in with_reset)
    assert sorted(int(r[4]) for r in with_reset) == [0, 1, 2, 3, 4, 5, 6, 7, 8, 10, 13]
    assert all(len(r) == 3 for r in records if r not in with_reset)
    assert case.block.snapshot_seq == len(records) - 2


if __name__ == "__main__":
    sys.exit(run_tests(globals()))
