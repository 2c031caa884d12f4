#!/usr/bin/env python3
import os
import re
import sys
import tempfile

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import lpw_tau_cases as cases  # noqa: E402
import lpw_tau_events as ev  # noqa: E402
from lpw_case_io import SWEEP_LEAD  # noqa: E402
from lpw_model_common import AmbiguousAccess  # noqa: E402
from lpw_tau_model import (COUNTERS, ELECTRON, LATENCY_LIMIT, MUON, NEUTRAL_HADRON,  # noqa: E402
                           PHI_UNIT, PHOTON, SLOT_CYCLES, TIME_CLOSE, TIME_FIRST_OUT, Block,
                           balance_errors, default_config, dr2_of, egress, event_starts,
                           make_word, split_target_word, split_tau_word, tau_word, wrap_dphi)
from lpw_self_test import committed_cases_current, run_tests  # noqa: E402

CHARGED = 1


def one_event(block, words):
    return block.event(ev.pack(words))


def configure(block, address, value):
    assert block.apb_write(address, value) == 0
    assert block.apb_write(0x004, 1) == 0


def hand_event():
    # seed 100 at (10, 700) with: a charged 40 at dr2 200, b photon 45 at (10, -715) whose
    # raw difference -1415 wraps to 25 (dr2 625), c neutral 25 at dr2 250, d electron 12 at
    # dr2 200, e charged 50 at deta 90 (dr2 8100), f charged 7 at (10, -640), dphi 100
    return [make_word(100, 10, 700), make_word(40, 20, 710), make_word(45, 10, -715, PHOTON),
            make_word(25, -5, 695, NEUTRAL_HADRON), make_word(12, 0, 690, ELECTRON),
            make_word(50, 100, 700), make_word(7, 10, -640)]


def test_tau_by_hand():
    # tau 0: inner 100 + 40 + 25 + 12 = 177, charged seed, a and d so 3 prongs, annulus
    # b + e = 95, and 95 * 256 = 24320 > 64 * 177 = 11328, so not isolated
    # tau 1 (seed e): inner 50 alone, annulus seed 0 at 8100 and a at 6400, 140
    result = one_event(Block(), hand_event())
    first, second = result["ranked"]
    assert (first["pt_full"], first["prongs"], first["iso_full"]) == (177, 3, 95)
    assert (second["pt_full"], second["prongs"], second["iso_full"]) == (50, 1, 140)
    assert not first["isolated"] and not second["isolated"]
    assert first["word"] == 0x005F01ABC00A00B1
    assert second["word"] == 0x008C00ABC0640032
    # a (charged, pt 40) is a seed too, cleaned by the first
    assert result["cleaned"] == 1 and result["seed_candidates"] == 3
    # photon b: annulus 47 < dr2 <= 8404 holds the seed (625), a (325), c (1125), d (1325)
    # and f (dphi 75, 5625), 184 in all; e lies at 8725
    (target,) = result["targets"]
    assert target["iso_full"] == 184 and not target["isolated"]
    assert target["word"] == make_word(45, 10, -715, PHOTON) | 184 << 48
    assert result["words"][:2] == [first["word"], second["word"]]
    assert result["words"][16] == target["word"]
    assert result["beats"][0] == (first["word"] | second["word"] << 64, 0)
    assert result["beats"][8] == (target["word"], 0)
    assert len(result["beats"]) == 16 and not result["float_errors"]


def test_cleaning_in_seed_order():
    # seeds 20 apart in phi: seed 1 lies in seed 0's cone and is cleaned, seed 2 lies only in
    # the cone of the cleaned seed 1, so it is a tau and cleans seed 3
    block = Block()
    words = [make_word(300 - 50 * n, 0, 20 * n) for n in range(5)]
    result = one_event(block, words)
    assert [entry["tau"] for entry in result["loop"]] == [True, False, True, False, True]
    assert [entry["cleaned_by"] for entry in result["loop"]] == [None, 0, None, 2, None]
    assert (result["cleaned"], len(result["found"])) == (2, 3)
    # tau 2 takes in the cleaned seeds 1 and 3 (dr2 400 each), so particles count in two taus
    assert [tau["pt_full"] for tau in result["ranked"]] == [200 + 250 + 150, 300 + 250, 100 + 150]
    counters = block.counters
    assert (counters["SEEDS_IN"], counters["TAUS"], counters["SEEDS_CLEANED"]) == (5, 3, 2)


def test_cleaning_at_the_inner_radius():
    block = Block()
    result = one_event(block, [make_word(100, 0, 0), make_word(90, 21, 10)])
    assert dr2_of({"eta": 0, "phi": 0}, {"eta": 21, "phi": 10}) == 541
    assert result["cleaned"] == 0
    # 525 is no sum of two squares: 522 (21, 9) is the last dr2 inside, 529 (0, 23) the first
    # outside, and the seed at 522 cleans nothing because it is cleaned itself
    result = one_event(block, [make_word(100, 0, 0), make_word(90, 21, 9), make_word(80, 0, -23)])
    assert [entry["tau"] for entry in result["loop"]] == [True, False, True]
    configure(block, 0x01C, 0)
    result = one_event(block, [make_word(100, 0, 0), make_word(90, 0, 0), make_word(80, 0, 1)])
    assert [entry["tau"] for entry in result["loop"]] == [True, False, True]


def test_cone_edges():
    block = Block()
    for address, value in ((0x01C, 25), (0x020, 100), (0x010, 0)):
        assert block.apb_write(address, value) == 0
    assert block.apb_write(0x004, 1) == 0
    # at dr2 25 inside, 26 in the annulus, 100 in the annulus, 101 outside
    words = [make_word(100, 0, 0), make_word(1, 3, 4, NEUTRAL_HADRON),
             make_word(2, 1, 5, NEUTRAL_HADRON), make_word(4, 6, 8, NEUTRAL_HADRON),
             make_word(8, 10, 1, NEUTRAL_HADRON)]
    (tau,) = one_event(block, words)["ranked"]
    assert (tau["pt_full"], tau["iso_full"]) == (101, 6)


def test_radian_edge_finding():
    # outer 8281 and a particle at deta 0, dphi 91: inside in integers, outside when the same
    # distance is taken in radians, so both answers decide every cone on the integer dr2
    assert (91 * PHI_UNIT) ** 2 > 8281 * PHI_UNIT * PHI_UNIT
    block = Block()
    configure(block, 0x020, 8281)
    words = [make_word(100, 0, 0), make_word(10, 0, 91, NEUTRAL_HADRON),
             make_word(20, 0, -92, NEUTRAL_HADRON), make_word(40, 35, 84, NEUTRAL_HADRON)]
    result = one_event(block, words)
    assert result["ranked"][0]["iso_full"] == 50 and not result["float_errors"]
    assert result["float"]["taus"][0]["isolation"] == 12.5


def test_phi_wrap_rule():
    assert [wrap_dphi(raw) for raw in (720, 719, -720, -721, 1439, -1439, 2047, -2047)] == [
        -720, 719, -720, 719, -1, 1, 607, -607]
    block = Block()
    words = [make_word(100, 0, 719), make_word(10, 0, -720, NEUTRAL_HADRON),
             make_word(20, 0, -700, NEUTRAL_HADRON), make_word(30, 0, 690, MUON)]
    result = one_event(block, words)
    (tau,) = result["ranked"]
    # -720 is one unit from 719 and -700 is 21, both inside; the muon at 29 is too (dr2 841
    # is past 525, so it is in the annulus)
    assert (tau["pt_full"], tau["iso_full"]) == (130, 30)
    # an illegal phi of 1000 lies 1440 units from -440, so the two are at dphi 0
    words = [make_word(100, 0, 1000), make_word(50, 0, -440, NEUTRAL_HADRON)]
    assert one_event(block, words)["ranked"][0]["pt_full"] == 150


def test_isolation_compare_at_full_width():
    block = Block()
    # pt 256 at fraction 64: isolation 64 is isolated, 65 is not
    for isolation, isolated in ((64, True), (65, False)):
        words = [make_word(256, 0, 0), make_word(isolation, 0, 50, NEUTRAL_HADRON)]
        assert one_event(block, words)["ranked"][0]["isolated"] == isolated
    # fraction 200: pt 196605 and isolation 147454 are isolated although both saturate,
    # 147454 * 256 = 37748224 <= 200 * 196605 = 39321000
    configure(block, 0x024, 200)
    words = [make_word(0xFFFF, 0, 0), make_word(0xFFFF, 3, 3), make_word(0xFFFF, -3, 3),
             make_word(0xFFFF, 0, 40, NEUTRAL_HADRON), make_word(0xFFFF, 40, 0, PHOTON),
             make_word(0x4000, 40, 40, NEUTRAL_HADRON)]
    (tau,) = one_event(block, words)["ranked"]
    assert (tau["pt_full"], tau["iso_full"], tau["isolated"]) == (196605, 147454, True)
    fields = split_tau_word(tau["word"])
    assert (fields["pt"], fields["pt_saturated"], fields["isolation"],
            fields["isolation_saturated"], fields["prongs"]) == (65535, 1, 65535, 1, 3)
    # fraction 0: isolated only with nothing in the annulus
    configure(block, 0x024, 0)
    assert one_event(block, [make_word(50, 0, 0)])["ranked"][0]["isolated"]
    words = [make_word(50, 0, 0), make_word(4, 0, 50, NEUTRAL_HADRON)]
    assert not one_event(block, words)["ranked"][0]["isolated"]


def test_saturation_edges():
    block = Block()
    exact = one_event(block, [make_word(0xFFFB, 0, 0), make_word(4, 0, 1, NEUTRAL_HADRON)])
    fields = split_tau_word(exact["ranked"][0]["word"])
    assert (fields["pt"], fields["pt_saturated"]) == (0xFFFF, 0)
    above = one_event(block, [make_word(0xFFFB, 0, 0), make_word(5, 0, 1, NEUTRAL_HADRON)])
    fields = split_tau_word(above["ranked"][0]["word"])
    assert (fields["pt"], fields["pt_saturated"]) == (0xFFFF, 1)
    words = [make_word(0xFFFF, 0, 0, MUON), make_word(0xFFFF, 0, 50, NEUTRAL_HADRON),
             make_word(4, 0, 60, NEUTRAL_HADRON)]
    (target,) = one_event(block, words)["targets"]
    fields = split_target_word(target["word"])
    assert target["iso_full"] == 0x10003
    assert (fields["isolation"], fields["isolation_saturated"], fields["isolated"]) == (
        0xFFFF, 1, 0)


def test_rank_ties_and_full_width():
    # seeds 100, 90, 80 found in that order; the first and third sum to 120, the second to
    # 210, so the second leads and the first stays ahead of the third
    block = Block()
    words = [make_word(20, -1000, 3, NEUTRAL_HADRON), make_word(100, -1000, 0),
             make_word(60, 0, 2, NEUTRAL_HADRON), make_word(90, 0, 0),
             make_word(60, 0, 4, NEUTRAL_HADRON), make_word(80, 1000, 0),
             make_word(40, 1000, 1, NEUTRAL_HADRON)]
    result = one_event(block, words)
    assert [tau["pt_full"] for tau in result["found"]] == [120, 210, 120]
    assert [tau["index"] for tau in result["ranked"]] == [1, 0, 2]
    assert [split_tau_word(w)["eta"] for w in result["words"][:3]] == [0, -1000, 1000]
    # both read 65535, the one found second has the larger full sum
    words = [make_word(0xFFFF, 0, 0), make_word(4, 0, 1, NEUTRAL_HADRON),
             make_word(0xFFFE, 1000, 0), make_word(0xFFFE, 1000, 1, NEUTRAL_HADRON)]
    result = one_event(block, words)
    assert [tau["index"] for tau in result["ranked"]] == [1, 0]
    assert result["ranked"][0]["pt_full"] == 131068


def test_lists_stable_and_truncated():
    block = Block()
    # 17 seeds of pt 50 and 17 muons of pt 30: the last arrival of each is left out
    words = [make_word(50, -1800 + 200 * n, 0) for n in range(17)]
    words += [make_word(30, -1800 + 200 * n, 400, MUON) for n in range(17)]
    result = one_event(block, words)
    assert [seed["arrival"] for seed in result["seeds"]] == list(range(16))
    assert [t["target"]["arrival"] for t in result["targets"]] == list(range(17, 33))
    assert (result["seeds_truncated"], result["targets_truncated"]) == (1, 1)
    assert result["tuser"] == 3 << 18
    # pt order wins over arrival, the lower word first on a tie
    words = [make_word(30, 0, 0), make_word(60, 500, 0), make_word(60, 1000, 0)]
    assert [seed["arrival"] for seed in one_event(block, words)["seeds"]] == [1, 2, 0]
    # thresholds: pt equal to the threshold passes, one below fails, a disabled group none
    words = [make_word(20, 0, 0), make_word(19, 300, 0), make_word(40, 600, 0, ELECTRON),
             make_word(39, 900, 0, PHOTON), make_word(20, 1200, 0, MUON)]
    result = one_event(block, words)
    assert (result["seed_candidates"], result["target_candidates"]) == (1, 2)
    configure(block, 0x040, 20)
    result = one_event(block, words)
    assert result["target_candidates"] == 1 and block.apb_read(0x040) == (20, 0)


def test_particles_stored_in_arrival_order():
    block = Block()
    words = [make_word(10 + n, 0, 0, NEUTRAL_HADRON) for n in range(128)]
    words += [make_word(3000, 500, 0), make_word(3, 0, 0), make_word(200, 900, 0, MUON)]
    result = one_event(block, words)
    assert (len(result["stored"]), result["truncated"], result["below_cut"]) == (128, 2, 1)
    assert result["seed_candidates"] == 0 and result["target_candidates"] == 0
    assert result["tuser"] == 1 << 17 and block.counters["EVENTS_TRUNCATED"] == 1
    small = Block(32, 4)
    result = one_event(small, ev.null_words(np.random.default_rng(1), 5) + words[:40])
    assert len(result["stored"]) == 32 and result["truncated"] == 8
    assert len(result["beats"]) == 4


def test_illegal_types_and_seed_mask():
    block = Block()
    words = [make_word(100, 0, 0)] + [make_word(200, 0, kind, kind) for kind in (0, 6, 7)]
    result = one_event(block, words)
    (tau,) = result["ranked"]
    assert (tau["pt_full"], tau["prongs"], result["seed_candidates"]) == (700, 1, 1)
    assert block.apb_write(0x014, 0xFF) == 0 and block.apb_read(0x014) == (0x3E, 0)
    block.apb_write(0x004, 1)
    words = [make_word(100 + kind, 300 * kind - 1000, 0, kind) for kind in range(8)]
    result = one_event(block, words)
    assert sorted(seed["kind"] for seed in result["seeds"]) == [1, 2, 3, 4, 5]
    assert result["target_candidates"] == 3
    configure(block, 0x014, 0xC1)
    assert one_event(block, words)["seed_candidates"] == 0


def test_target_word_keeps_input_bits():
    # a muon with pv set and the ignored bits 63:43 all ones keeps bits 42:0 as they came
    block = Block()
    muon = make_word(80, -100, 50, MUON, 1, 0x1FFFFF)
    (target,) = one_event(block, [muon])["targets"]
    fields = split_target_word(target["word"])
    assert (fields["pv"], fields["kind"], fields["isolation"], fields["zero"]) == (1, 3, 0, 0)
    assert target["word"] == (muon & ((1 << 43) - 1)) | 1 << 43


def test_inner_above_outer():
    block = Block()
    assert block.apb_write(0x01C, 8404) == 0 and block.apb_write(0x020, 525) == 0
    assert block.apb_write(0x004, 1) == 0
    words = [make_word(100, 0, 0), make_word(50, 0, 40, NEUTRAL_HADRON),
             make_word(60, 0, 95, NEUTRAL_HADRON)]
    (tau,) = one_event(block, words)["ranked"]
    assert (tau["pt_full"], tau["iso_full"], tau["isolated"]) == (150, 0, True)


def test_event_without_seeds_after_taus():
    block = Block()
    first = one_event(block, hand_event())
    second = one_event(block, [make_word(300, 0, 0, NEUTRAL_HADRON), make_word(10, 5, 5)])
    assert len(first["found"]) == 2 and second["words"] == [0] * 32
    assert second["beats"] == [(0, 1)] * 16


def test_forced_close():
    block = Block()
    word = make_word(30, 0, 0)
    at_close = [(0, 0, word), (TIME_CLOSE - 1, 1, word | word << 64)]
    result = block.event(at_close)
    assert not result["overlong"] and result["particles_in"] == 3
    past = [(0, 0, word), (TIME_CLOSE - 1, 0, word), (0, 0, word | word << 64), (40, 1, word)]
    result = block.event(past)
    assert result["overlong"] and result["particles_in"] == 2
    assert result["discarded"] == [(2, 2), (3, 1)]
    assert block.counters["PARTICLES_DISCARDED"] == 3
    assert block.counters["PARTICLES_IN"] == 3 + 2 + 3
    assert result["tuser"] == 1 | 1 << 16


def test_balances_with_drops():
    rng = np.random.default_rng(5)
    block = Block()
    for n in range(120):
        kind = n % 4
        if kind == 0:
            words, _ = ev.physics_event(rng, 200)
            beats = ev.pack(words)
        elif kind == 1:
            beats = ev.overlong_beats(rng, ev.uniform_particles(rng, 40), 4)
        elif kind == 2:
            beats = ev.pack(cases.full_event(rng, 16, 128))
        else:
            beats = ev.pack(ev.uniform_particles(rng, 150, pt_range=(1, 600)))
        block.event(beats, dropped=bool(rng.random() < 0.3))
        assert not balance_errors(block.counters), balance_errors(block.counters)
    counters = block.counters
    assert counters["EVENTS_DROPPED"] > 0 and counters["TAUS_DROPPED"] > 0
    assert counters["TARGETS_DROPPED"] > 0 and counters["SEEDS_CLEANED"] > 0
    assert counters["PARTICLES_DISCARDED"] > 0 and counters["SEEDS_TRUNCATED"] > 0
    # each balance also holds across the wrap at 2^32
    counters = dict(counters)
    counters["TAUS"] = (counters["TAUS"] + 5) & 0xFFFFFFFF
    counters["TAUS_SENT"] = (counters["TAUS_SENT"] + 0xFFFFFFFF) & 0xFFFFFFFF
    counters["TAUS_DROPPED"] = (counters["TAUS_DROPPED"] + 6) & 0xFFFFFFFF
    counters["SEEDS_IN"] = (counters["SEEDS_IN"] + 5) & 0xFFFFFFFF
    assert not balance_errors(counters)
    counters["TARGETS_IN"] += 1
    assert balance_errors(counters) == ["TARGETS_IN != TARGETS_TRUNCATED + TARGETS_SENT + "
                                        "TARGETS_DROPPED"]


def test_drop_moves_counts():
    block = Block()
    one_event(block, hand_event())
    block.event(ev.pack(hand_event()), dropped=True)
    counters = block.counters
    assert (counters["EVENTS_OUT"], counters["EVENTS_DROPPED"]) == (1, 1)
    assert (counters["TAUS_SENT"], counters["TAUS_DROPPED"], counters["TAUS"]) == (2, 2, 4)
    assert (counters["TARGETS_SENT"], counters["TARGETS_DROPPED"]) == (1, 1)
    assert counters["TAUS_ISOLATED"] == 0 and counters["TARGETS_IN"] == 2


def test_egress_claims():
    starts = [0, 86, 172, 258]
    always = egress(starts, 16, lambda cycle: True)
    assert always[0] == list(range(174, 190)) and always[3] == list(range(432, 448))
    late = egress(starts, 16, lambda cycle: cycle >= 1000)
    assert late[2] is None and late[3] is None
    assert late[0] == list(range(1000, 1016)) and late[1] == list(range(1016, 1032))
    # event 2 claims at 344: a slot whose last beat is taken at 344 is free for it
    freed = egress(starts[:3], 16, lambda cycle: cycle >= 329)
    assert freed[0][-1] == 344 and freed[1][0] == 345 and freed[2] is not None
    missed = egress(starts[:3], 16, lambda cycle: cycle >= 330)
    assert missed[0][-1] == 345 and missed[2] is None
    stall = egress([0, 86], 16, lambda cycle: cycle != 176)
    assert stall[0] == [174, 175] + list(range(177, 191))


def test_full_rate_without_drops():
    rng = np.random.default_rng(7)
    events = []
    block = Block()
    for _ in range(30):
        beats = ev.pack(cases.full_event(rng, 16, 128))
        result = block.event(beats)
        assert (len(result["stored"]), result["seed_candidates"]) == (128, 16)
        assert (result["target_candidates"], len(result["found"])) == (16, 16)
        events.append((0, beats))
    starts = event_starts(events)
    assert starts == [SLOT_CYCLES * n for n in range(30)]
    taken = egress(starts, 16, lambda cycle: True)
    assert all(beats is not None for beats in taken)
    assert all(beats[0] - start == TIME_FIRST_OUT for beats, start in zip(taken, starts))
    assert TIME_FIRST_OUT <= LATENCY_LIMIT


def test_sequence_wraps():
    block = Block()
    block.seq = 0xFFFF
    assert one_event(block, [])["seq"] == 0xFFFF
    assert one_event(block, [])["seq"] == 0


def test_apply_at_next_first_beat():
    block = Block()
    one_event(block, [])
    assert block.apb_read(0x00C) == (0, 0)
    assert block.apb_write(0x01C, 47) == 0 and block.apb_read(0x01C) == (47, 0)
    assert block.apb_write(0x004, 1) == 0
    assert block.apb_read(0x008) == (1, 0) and block.active["tau_inner"] == 525
    result = one_event(block, [make_word(50, 0, 0)])
    assert result["cfg"]["tau_inner"] == 47 and block.apb_read(0x008) == (0, 0)
    assert block.apb_read(0x00C) == (1 | 1 << 16, 0)


def test_reset_values_and_refusals():
    block = Block()
    resets = {0x000: 0x4C540100, 0x008: 0, 0x00C: 0, 0x010: 4, 0x014: 0x02, 0x018: 20,
              0x01C: 525, 0x020: 8404, 0x024: 64, 0x030: 0x10028, 0x034: 47, 0x038: 8404,
              0x03C: 26, 0x040: 0x10014, 0x044: 5, 0x048: 8404, 0x04C: 51, 0x050: 0x10028,
              0x054: 47, 0x058: 8404, 0x05C: 26, 0x114: 0}
    for address, value in resets.items():
        assert block.apb_read(address) == (value, 0), hex(address)
    for address in (0x028, 0x02C, 0x060, 0x0FC, 0x15C, 0x002, 0x013, 0x101, 0xFFC):
        assert block.apb_read(address) == (0, 1)
        assert block.apb_write(address, 1) == 1
    assert block.apb_read(0x004) == (0, 1)
    for address in (0x000, 0x008, 0x00C, 0x114, 0x100, 0x158):
        assert block.apb_write(address, 1) == 1
    # no value is refused
    for address in (0x010, 0x014, 0x018, 0x01C, 0x020, 0x024, 0x030, 0x044, 0x05C):
        assert block.apb_write(address, 0) == 0 and block.apb_read(address) == (0, 0)
    assert block.apb_write(0x030, 0xFFFFFFFF) == 0 and block.apb_read(0x030) == (0x1FFFF, 0)
    assert block.apb_write(0x020, 0xFFFFFFFF) == 0 and block.apb_read(0x020) == (0x1FFFF, 0)
    assert block.apb_write(0x024, 0xFFFFFFFF) == 0 and block.apb_read(0x024) == (0xFF, 0)
    assert block.apb_write(0x004, 1) == 0
    assert block.apb_write(0x018, 5) == 1 and block.apb_write(0x004, 1) == 1
    assert block.apb_write(0x004, 1 | 2 | 4) == 1 and block.snapshot_seq == 0
    assert block.apb_write(0x004, 2) == 0 and block.apb_write(0x004, 4) == 0
    assert block.snapshot_seq == 1 and block.apb_read(0x018) == (0, 0)
    assert default_config()["muon_inner"] == 5


def test_counter_slots_and_snapshot():
    assert len(COUNTERS) == 22 and COUNTERS["EVENTS_IN"] == 0x100
    assert COUNTERS["PARTICLES_IN"] == 0x118 and COUNTERS["TARGETS_ISOLATED"] == 0x158
    assert 0x114 not in COUNTERS.values()
    block = Block()
    one_event(block, hand_event() + [make_word(2, 0, 0)])
    try:
        block.apb_write(0x004, 4)
        raise AssertionError("a snapshot in traffic was answered")
    except AmbiguousAccess:
        pass
    block.drain()
    assert block.apb_read(0x100) == (0, 0)
    assert block.apb_write(0x004, 4 | 2) == 0
    counts = {0x100: 1, 0x104: 1, 0x118: 8, 0x11C: 1, 0x128: 7, 0x12C: 3, 0x134: 2, 0x138: 1,
              0x13C: 2, 0x148: 1, 0x150: 1, 0x158: 0, 0x114: 1}
    for address, value in counts.items():
        assert block.apb_read(address) == (value, 0), hex(address)
    assert block.counters["PARTICLES_IN"] == 0


def test_float_agreement():
    rng = np.random.default_rng(13)
    block = Block()
    checked = 0
    for n in range(300):
        cfg = block.active
        cfg["tau_inner"] = int(rng.choice([0, 1, 47, 525, 8281, int(rng.integers(0, 1 << 17))]))
        cfg["tau_outer"] = int(rng.choice([0, 2, 8404, 0x1FFFF, int(rng.integers(0, 1 << 17))]))
        cfg["tau_fraction"] = int(rng.integers(0, 256))
        cfg["seed_types"] = int(rng.integers(0, 64)) & 0x3E
        for group in ("electron", "muon", "photon"):
            cfg[group + "_inner"] = int(rng.integers(0, 1 << 17) if n % 5 == 0 else 47)
            cfg[group + "_outer"] = int(rng.choice([8404, 8281, int(rng.integers(0, 1 << 17))]))
            cfg[group + "_fraction"] = int(rng.integers(0, 256))
        if n % 3 == 0:
            words, _ = ev.physics_event(rng, int(rng.choice([60, 140, 200])))
        elif n % 3 == 1:
            words = ev.uniform_particles(rng, int(rng.integers(1, 172)), pt_range=(1, 0x10000),
                                         eta_range=(-300, 300), phi_range=(-720, 720),
                                         kinds=(0, 1, 2, 3, 4, 5, 6, 7))
        else:
            words = ev.edge_particles(rng) + ev.illegal_phi_words(rng, 10)
        result = block.event(ev.pack(words))
        assert not result["float_errors"], result["float_errors"]
        checked += len(result["found"]) + len(result["targets"])
    assert checked > 1000, checked


def test_generator():
    rng = np.random.default_rng(3)
    prongs = set()
    pts = []
    kinds = set()
    edges = wraps = 0
    for pileup in (60, 140, 200):
        for _ in range(60):
            words, truth = ev.physics_event(rng, pileup)
            assert len(words) <= ev.WINDOW_WORDS
            prongs |= {tau["prongs"] for tau in truth["taus"]}
            pts += [tau["gev"] for tau in truth["taus"]]
            kinds |= {lepton["kind"] for lepton in truth["leptons"]}
            etas = [(w >> 16) & 0xFFF for w in words]
            phis = [(w >> 28) & 0x7FF for w in words]
            edges += sum(1 for e in etas if e in (0x800, 0x7FF))
            wraps += int(any(p >= 0x400 + 0x200 for p in phis) and any(0x200 <= p < 0x400
                                                                       for p in phis))
    assert prongs == {1, 3} and kinds == {ELECTRON, MUON, PHOTON}
    assert 20.0 <= min(pts) and max(pts) <= 150.0
    assert edges > 0 and wraps > 0


def test_word_fields():
    word = tau_word(0x10000, -2048, -720, 7, True, 70000)
    fields = split_tau_word(word)
    assert (fields["pt"], fields["eta"], fields["phi"], fields["prongs"]) == (0xFFFF, -2048,
                                                                              -720, 7)
    assert (fields["isolated"], fields["pt_saturated"], fields["isolation_saturated"],
            fields["zero"], fields["isolation"]) == (1, 1, 1, 0, 0xFFFF)
    assert tau_word(1, 0, 0, 0, False, 0) == 1
    fields = split_target_word(make_word(5, 2047, 719, 7, 1, 0x1FFFFF) | 1 << 44)
    assert (fields["eta"], fields["phi"], fields["kind"], fields["pv"]) == (2047, 719, 7, 1)
    assert (fields["isolation_saturated"], fields["zero"], fields["isolation"]) == (
        1, 0x1FFFFF >> 2 & 7, 0x1FFFFF >> 5)


def test_case_records():
    patterns = {
        "E": r"E \d+ \d+", "B": r"B \d+ [01] [0-9a-f]{32}",
        "W": r"W [0-9a-f]{3} [0-9a-f]{8} [01]( at \d+)?", "Y": r"Y \d+ \d+", "L": r"L (\d+|end)",
        "R": r"R [0-9a-f]{3} [0-9a-f]{8} [01]", "D": r"D", "X": r"X|X (core|apb|both) \d+",
        "K": r"K (snap|clear|zero|hold) \d+( apb \d+ \d+)?",
        "O": r"O \d+ \d+ [01] [01] [01] [01] \d+", "T": r"T [0-9a-f]{16} \d+ \d+",
        "G": r"G [0-9a-f]{16} \d+", "C": r"C \d+( \d+){12}", "A": r"A \d+ \d+"}
    with tempfile.TemporaryDirectory() as directory:
        for name, seed, build, size in cases.CASES:
            if name not in ("smoke", "overlong", "resets", "reduced", "radius_apply"):
                continue
            case = cases.Case("tau_" + name, seed, **size)
            build(case)
            case.finish(directory)
            for kind in ("stim", "expect"):
                with open(os.path.join(directory, case.name, kind + ".txt")) as handle:
                    lines = handle.read().splitlines()
                assert lines[0] == cases.GENERATED_BY
                assert lines[1] == "# case %s, seed %d, particles %d, list %d" % (
                    case.name, seed, case.particles, case.list_size)
                for line in lines[2:]:
                    if not line.startswith("#"):
                        assert re.fullmatch(patterns[line[0]], line), line
            stim = open(os.path.join(directory, case.name, "stim.txt")).read().splitlines()
            expect = open(os.path.join(directory, case.name, "expect.txt")).read().splitlines()
            for line in expect:
                if line.startswith("A "):
                    assert stim[int(line.split()[1]) - 1].startswith("B ")
            groups = [line for line in expect if line.startswith("O ")]
            assert len([line for line in expect if line.startswith("T ")]) == \
                case.list_size * len(groups)
            assert len([line for line in expect if line.startswith("G ")]) == \
                case.list_size * len(groups)


def test_timed_apply_groups():
    case = cases.Case("tau_apply_timing", 17)
    cases.case_apply_timing(case)
    stim = case.stim
    either = [group for group in case.expect if isinstance(group, list)
              and sum(1 for line in group if line.startswith("Y ")) == 2]
    assert len(either) == len(SWEEP_LEAD)
    for group in either:
        marks = [n for n, line in enumerate(group) if line.startswith("Y ")]
        early, late = group[marks[0] + 1:marks[1]], group[marks[1] + 1:]
        line, seq = (int(v) for v in group[marks[0]].split()[1:])
        assert stim[line - 1].startswith("W 004 00000001 0 at ")
        assert int(group[marks[1]].split()[2]) == seq + 1
        assert early[0].split()[:3] == late[0].split()[:3] and early != late
    try:
        case.read(0x00C)
        raise AssertionError("APPLY_EVENT was read after a timed apply")
    except AssertionError as error:
        assert "timing of an apply" in str(error)


def test_radius_applied_between_back_to_back_events():
    case = cases.Case("tau_radius_apply", 16)
    cases.case_radius_apply(case)
    # the first-beat sweep that fixes the perform delay comes first
    first = 1 + 2 * len(SWEEP_LEAD)
    results = case.results
    assert len(results) == first + 24
    for n in range(9):
        late, taking = results[first + 2 * n], results[first + 2 * n + 1]
        step = cases.RADIUS_STEPS[n % len(cases.RADIUS_STEPS)]
        assert all(taking["cfg"][name] == value for name, value in step.items())
        assert late["cfg"] != taking["cfg"] and late["last_cycle"] >= 59
        assert taking["seq"] == first + 2 * n + 1
    taken = [group for group in case.expect if isinstance(group, list)
             and sum(1 for line in group if line.startswith("Y ")) == 1]
    assert len(taken) == 9


def test_repeated_events():
    case = cases.Case("tau_repeat", 1)
    case.event([make_word(40, 0, 0)])
    case.block.seq = 0xFFFE
    case.repeat_event(4, [make_word(120, 40, 310), make_word(90, 700, -305, MUON, 1)])
    case.event([make_word(50, 0, 0)])
    assert case.events == 6 and case.block.seq == 3
    assert [line for line in case.stim if line[0] in "LE"] == ["E 0 0", "L 4", "E 1 0", "L end",
                                                               "E 5 0"]
    block = case.expect[3]
    assert block[0] == "L 4" and block[-1] == "L end" and block[1] == "O 1 65534 0 0 0 0 2"
    assert case.expect[4][0] == "O 5 2 0 0 0 0 1"
    counters = case.block.counters
    assert (counters["EVENTS_IN"], counters["TAUS"], counters["TARGETS_IN"]) == (6, 6, 4)


def test_reset_cuts_off_events():
    case = cases.Case("tau_resets", 23)
    cases.case_resets(case)
    events = [line.split() for line in case.stim if line.startswith("E ")]
    expect = []
    for item in case.expect:
        expect += item if isinstance(item, list) else [item]
    outputs = [int(line.split()[1]) for line in expect if line.startswith("O ")]
    assert 4 not in outputs and 5 not in outputs and 3 in outputs
    assert expect.count("X") == 3 and len(outputs) < len(events)


def test_committed_cases_current():
    committed_cases_current(cases, "tau_")


if __name__ == "__main__":
    sys.exit(run_tests(globals()))
