#!/usr/bin/env python3
import os
import re
import sys
import tempfile

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import lpw_jet_cases as cases  # noqa: E402
from lpw_case_io import SWEEP_LEAD  # noqa: E402
import lpw_jet_events as ev  # noqa: E402
from lpw_jet_model import (RECIP, TIME_CLOSE, Block, egress, jet_word, make_word,  # noqa: E402
                           split_jet_word, wrap_difference)
from lpw_model_common import AmbiguousAccess  # noqa: E402
from lpw_self_test import committed_cases_current, run_tests  # noqa: E402


def one_event(block, words):
    return block.event(ev.pack(words))


def configure(block, address, value):
    assert block.apb_write(address, value) == 0
    assert block.apb_write(0x004, 1) == 0


def test_reciprocal_table_ends():
    # 2^26 / 1025 = 65472.06, 2^26 / 1027 = 65344.56, 2^26 / 2045 = 32816.07 and
    # 2^26 / 2047 = 32784.03, each rounded to the nearest
    assert len(RECIP) == 512
    assert (RECIP[0], RECIP[1]) == (65472, 65345)
    assert (RECIP[510], RECIP[511]) == (32816, 32784)
    assert all(RECIP[f] > RECIP[f + 1] for f in range(511))


def test_two_particle_jet():
    # seed pt 100 at (10, 700), member pt 60 at (12, -715): raw -1415 wraps up to dphi 25
    # S 160, E 1720, F 27100, U 60, so M_eta 120 and M_phi 27100 - 112000 + 86400 = 1500
    # e 7, f (160 << 15 >> 13) - 512 = 128, R = 2^26 / 1281 rounded = 52388
    # d_eta (120 * 52388 + 2^22) >> 23 = 1, d_phi (1500 * 52388 + 2^22) >> 23 = 9
    block = Block()
    result = one_event(block, [make_word(60, 12, -715), make_word(100, 10, 700)])
    assert len(result["found"]) == 1
    jet = result["found"][0]
    assert jet["members"] == [0, 1] and jet["wrap"] == [0, 1] and jet["dphi"] == [0, 25]
    assert jet["sums"] == {"S": 160, "E": 1720, "F": 27100, "U": 60, "D": 0, "count": 2}
    axis = jet["axis"]
    assert (axis["moment_eta"], axis["moment_phi"]) == (120, 1500)
    assert (axis["exponent"], axis["recip_index"], axis["recip"]) == (7, 128, 52388)
    assert (axis["d_eta"], axis["d_phi"], axis["eta"], axis["phi"]) == (1, 9, 11, 709)
    word = 160 | 11 << 16 | 709 << 28 | 2 << 39
    assert axis["word"] == word and result["words"] == [word] + [0] * 15
    assert result["beats"][0] == (word, 0)
    assert all(data == 0 for data, _ in result["beats"][1:]) and len(result["beats"]) == 8
    assert (jet["float"]["eta"], jet["float"]["phi"]) == (10.75, 709.375)


def test_phi_wrap_of_axis():
    # 40 at 719 and 40 at -711: dphi 10 up, M_phi 400, S 80, e 6, R 52388
    # d_phi (400 * 52388 + 2^21) >> 22 = 5, v 724, phi 724 - 1440 = -716
    block = Block()
    jet = one_event(block, [make_word(40, 0, 719), make_word(40, 0, -711)])["found"][0]
    assert jet["wrap"] == [0, 1] and jet["sums"]["U"] == 40
    assert (jet["axis"]["d_phi"], jet["axis"]["v"], jet["axis"]["phi"]) == (5, 724, -716)
    assert wrap_difference(jet["axis"]["phi"] - jet["float"]["phi"]) == 0
    # the mirror image: 40 at -720 and 40 at 710 wrap down, M_phi -400
    # d_phi (-400 * 52388 + 2^21) >> 22 = floor(-4.496) = -5, v -725, phi 715
    jet = one_event(block, [make_word(40, 0, -720), make_word(40, 0, 710)])["found"][0]
    assert jet["wrap"] == [0, -1] and jet["sums"]["D"] == 40
    assert jet["axis"]["moment_phi"] == -400
    assert (jet["axis"]["d_phi"], jet["axis"]["v"], jet["axis"]["phi"]) == (-5, -725, 715)
    # a difference of exactly 720 wraps down, one of -720 does not
    block.active["cone_r2"] = 0x1FFFF
    result = one_event(block, [make_word(90, 0, -360), make_word(30, 0, 360),
                               make_word(30, 0, 359)])
    first = result["found"][0]
    assert first["members"] == [0] and len(result["found"]) == 2
    assert result["found"][1]["seed"] == 1 and result["found"][1]["members"] == [1, 2]


def test_rank_tie():
    # jets found in the order A (100 + 20), B (90 + 60 + 60), C (80 + 40)
    # A and C both sum to 120, so B leads and A stays ahead of C
    block = Block()
    words = [make_word(20, -1000, 3), make_word(100, -1000, 0), make_word(60, 0, 2),
             make_word(90, 0, 0), make_word(60, 0, 4), make_word(80, 1000, 0),
             make_word(40, 1000, 1)]
    result = one_event(block, words)
    assert [jet["sums"]["S"] for jet in result["found"]] == [120, 210, 120]
    assert [jet["index"] for jet in result["ranked"]] == [1, 0, 2]
    words = result["words"]
    assert [split_jet_word(w)["pt"] for w in words[:4]] == [210, 120, 120, 0]
    assert split_jet_word(words[1])["eta"] == -1000 and split_jet_word(words[2])["eta"] == 1000
    assert result["beats"][0][0] == words[0] | words[1] << 64
    assert result["beats"][1][0] == words[2]


def test_rank_by_full_pt():
    # both jets read 65535, the one found second has the larger full sum, and a sum of
    # exactly 65535 is not saturated
    block = Block()
    words = [make_word(0xFFFF, 0, 0), make_word(4, 0, 1), make_word(0xFFFE, 1000, 0),
             make_word(0xFFFE, 1000, 1)]
    result = one_event(block, words)
    assert [jet["index"] for jet in result["ranked"]] == [1, 0]
    low, high = (split_jet_word(w) for w in result["words"][:2])
    assert (low["pt"], low["saturated"], high["pt"], high["saturated"]) == (65535, 1, 65535, 1)
    assert result["ranked"][0]["sums"]["S"] == 131068
    exact = one_event(block, [make_word(0xFFFB, 0, 0), make_word(4, 0, 0)])
    assert split_jet_word(exact["words"][0])["saturated"] == 0
    assert split_jet_word(exact["words"][0])["pt"] == 0xFFFF


def test_truncation_at_129():
    block = Block()
    words = [make_word(10 + i, 0, 0) for i in range(129)]
    result = one_event(block, words)
    assert result["truncated"] == 1 and len(result["kept"]) == 128
    assert [p["pt"] for p in result["kept"]] == list(range(138, 10, -1))
    assert result["tuser"] == 1 << 16 and block.counters["PARTICLES_TRUNCATED"] == 1
    assert block.counters["EVENTS_TRUNCATED"] == 1
    equal = one_event(block, [make_word(50, i, 0) for i in range(129)])
    assert [p["arrival"] for p in equal["kept"]] == list(range(128))
    assert equal["truncated"] == 1 and equal["tuser"] == 1 | 1 << 16
    small = Block(32, 4)
    result = one_event(small, ev.null_words(np.random.default_rng(1), 5) + words[:40])
    assert len(result["kept"]) == 32 and result["truncated"] == 8
    assert len(result["beats"]) == 2


def test_cone_edge_and_thresholds():
    block = Block()
    configure(block, 0x010, 25)
    words = [make_word(100, 0, 0), make_word(20, 3, 4), make_word(20, 0, -5),
             make_word(19, 5, 1), make_word(18, -4, -4)]
    result = one_event(block, words)
    assert result["found"][0]["members"] == [0, 1, 2]
    assert len(result["found"]) == 1 and not result["seeds_left"]
    assert (result["clustered"], result["unclustered"]) == (3, 2)
    words = [make_word(20, 0, 0), make_word(19, 100, 0), make_word(4, 200, 0),
             make_word(3, 300, 0)]
    result = one_event(block, words)
    assert len(result["found"]) == 1 and result["below_cut"] == 1
    assert (len(result["kept"]), result["unclustered"]) == (3, 2)
    configure(block, 0x014, 19)
    result = one_event(block, words)
    assert len(result["found"]) == 2 and not result["seeds_left"]


def test_seeds_left():
    block = Block()
    words = cases.isolated_jets(np.random.default_rng(3), 17, per_jet=1)
    result = one_event(block, words)
    assert len(result["found"]) == 16 and result["seeds_left"] and result["unclustered"] == 1
    assert result["tuser"] >> 18 == 1 and block.counters["EVENTS_SEEDS_LEFT"] == 1
    result = one_event(block, words[:16] + [make_word(19, 1900, 600)])
    assert len(result["found"]) == 16 and not result["seeds_left"]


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
    assert result["tuser"] == 1 | 1 << 17


def test_empty_and_null_words():
    block = Block()
    result = one_event(block, ev.null_words(np.random.default_rng(2), 9))
    assert result["particles_in"] == 0 and result["words"] == [0] * 16
    assert result["beats"] == [(0, 0)] * 8
    result = one_event(block, [make_word(19, 0, 0), make_word(3, 0, 0)])
    assert result["found"] == [] and result["below_cut"] == 1 and result["unclustered"] == 1


def test_sequence_wraps():
    block = Block()
    block.seq = 0xFFFF
    assert one_event(block, [])["seq"] == 0xFFFF
    assert one_event(block, [])["seq"] == 0


def test_apply_at_next_first_beat():
    block = Block()
    one_event(block, [])
    assert block.apb_read(0x00C) == (0, 0)
    assert block.apb_write(0x010, 525) == 0 and block.apb_read(0x010) == (525, 0)
    assert block.apb_write(0x004, 1) == 0
    assert block.apb_read(0x008) == (1, 0) and block.active["cone_r2"] == 8404
    result = one_event(block, [make_word(50, 0, 0)])
    assert result["cfg"]["cone_r2"] == 525 and block.apb_read(0x008) == (0, 0)
    assert block.apb_read(0x00C) == (1 | 1 << 16, 0)


def test_refusals():
    block = Block()
    assert block.apb_read(0x000) == (0x4C4A0100, 0)
    assert [block.apb_read(a)[0] for a in (0x010, 0x014, 0x018)] == [8404, 20, 4]
    for address in (0x01C, 0x020, 0x0FC, 0x140, 0x002, 0x013, 0x101, 0xFFC):
        assert block.apb_read(address) == (0, 1)
        assert block.apb_write(address, 1) == 1
    assert block.apb_read(0x004) == (0, 1)
    for address in (0x000, 0x008, 0x00C, 0x118, 0x100, 0x11C, 0x13C):
        assert block.apb_write(address, 1) == 1
    for value in (0, 0x20000, 0xFFFE0000):
        assert block.apb_write(0x010, value) == 1
    for value in (0, 0x10000):
        assert block.apb_write(0x014, value) == 1
    assert block.apb_write(0x018, 0) == 0 and block.apb_read(0x018) == (0, 0)
    assert block.apb_write(0x010, 0xFFFFFFFF) == 0 and block.apb_read(0x010) == (0x1FFFF, 0)
    assert block.apb_write(0x014, 0x10001) == 0 and block.apb_read(0x014) == (1, 0)
    assert block.apb_write(0x004, 1) == 0
    assert block.apb_write(0x018, 5) == 1 and block.apb_write(0x004, 1) == 1
    assert block.apb_write(0x004, 1 | 2 | 4) == 1 and block.snapshot_seq == 0
    assert block.apb_write(0x004, 2) == 0 and block.apb_write(0x004, 4) == 0
    assert block.snapshot_seq == 1 and block.apb_read(0x018) == (0, 0)


def test_counters_and_snapshot():
    block = Block()
    one_event(block, [make_word(40, 0, 0), make_word(10, 0, 5), make_word(2, 0, 0)])
    try:
        block.apb_write(0x004, 4)
        raise AssertionError("a snapshot in traffic was answered")
    except AmbiguousAccess:
        pass
    block.drain()
    assert block.apb_read(0x100) == (0, 0)
    assert block.apb_write(0x004, 4 | 2) == 0
    counts = {0x100: 1, 0x104: 1, 0x11C: 1, 0x120: 3, 0x124: 1, 0x130: 2, 0x134: 0,
              0x138: 1, 0x118: 1}
    for address, value in counts.items():
        assert block.apb_read(address) == (value, 0), hex(address)
    assert block.counters["PARTICLES_IN"] == 0


def test_drop_moves_counts():
    block = Block()
    one_event(block, [make_word(40, 0, 0)])
    block.event(ev.pack([make_word(40, 0, 0), make_word(30, 900, 0)]), dropped=True)
    counters = block.counters
    assert (counters["EVENTS_OUT"], counters["EVENTS_DROPPED"]) == (1, 1)
    assert (counters["JETS_SENT"], counters["JETS_DROPPED"], counters["JETS_FOUND"]) == (1, 2, 3)


def test_egress_claims():
    starts = [0, 86, 172, 258]
    always = egress(starts, 8, lambda cycle: True)
    assert always[0] == list(range(182, 190)) and always[3] == list(range(440, 448))
    late = egress(starts, 8, lambda cycle: cycle >= 1000)
    assert late[2] is None and late[3] is None
    assert late[0] == list(range(1000, 1008)) and late[1] == list(range(1008, 1016))
    # event 2 claims at 352: a slot whose last beat is taken at 352 is free for it
    freed = egress(starts[:3], 8, lambda cycle: cycle >= 345)
    assert freed[0][-1] == 352 and freed[1][0] == 353 and freed[2] is not None
    missed = egress(starts[:3], 8, lambda cycle: cycle >= 346)
    assert missed[0][-1] == 353 and missed[2] is None
    stall = egress([0, 86], 8, lambda cycle: cycle != 184)
    assert stall[0] == [182, 183, 185, 186, 187, 188, 189, 190]


def test_balance_over_mixed():
    case = cases.Case("jet_mixed", 15)
    cases.case_mixed(case)
    counters = case.block.counters
    assert counters["PARTICLES_IN"] == sum(counters[name] for name in (
        "PARTICLES_BELOW_CUT", "PARTICLES_TRUNCATED", "PARTICLES_DISCARDED",
        "PARTICLES_CLUSTERED", "PARTICLES_UNCLUSTERED"))
    assert counters["EVENTS_IN"] == counters["EVENTS_OUT"] == case.events
    assert counters["JETS_FOUND"] == counters["JETS_SENT"]
    assert counters["EVENTS_TRUNCATED"] > 0 and counters["EVENTS_OVERLONG"] > 0
    assert counters["EVENTS_SEEDS_LEFT"] > 0


def test_axis_within_one_unit():
    rng = np.random.default_rng(11)
    block = Block()
    worst = 0.0
    for n in range(200):
        block.active["cone_r2"] = int(rng.integers(1, 0x20000))
        words = ev.uniform_particles(rng, int(rng.integers(1, 172)), pt_range=(1, 0x10000))
        for jet in one_event(block, words)["found"]:
            answer = jet["float"]
            assert answer["members"] == jet["members"] and answer["pt"] == jet["sums"]["S"]
            worst = max(worst, abs(jet["axis"]["eta"] - answer["eta"]),
                        abs(wrap_difference(jet["axis"]["phi"] - answer["phi"])))
    assert worst <= 1.0, worst


def test_jet_word_fields():
    word = jet_word(0xFFFF, -2048, -720, 128, True)
    fields = split_jet_word(word)
    assert (fields["pt"], fields["eta"], fields["phi"]) == (0xFFFF, -2048, -720)
    assert (fields["count"], fields["saturated"], fields["zero"]) == (128, 1, 0)


def test_case_records():
    patterns = {
        "E": r"E \d+ \d+", "B": r"B \d+ [01] [0-9a-f]{32}",
        "W": r"W [0-9a-f]{3} [0-9a-f]{8} [01]( at \d+)?", "Y": r"Y \d+ \d+", "L": r"L (\d+|end)",
        "R": r"R [0-9a-f]{3} [0-9a-f]{8} [01]", "D": r"D", "X": r"X|X (core|apb|both) \d+",
        "K": r"K (snap|clear|zero|hold) \d+( apb \d+ \d+)?",
        "O": r"O \d+ \d+ [01] [01] [01] \d+", "J": r"J [0-9a-f]{16} \d+",
        "C": r"C \d+ \d+ \d+ \d+ \d+ \d+", "A": r"A \d+ \d+"}
    with tempfile.TemporaryDirectory() as directory:
        for name, seed, build, size in cases.CASES:
            if name not in ("mixed", "resets", "resets_both", "reduced", "snapshot_reset",
                            "apply_timing"):
                continue
            case = cases.Case("jet_" + name, seed, **size)
            build(case)
            case.finish(directory)
            for kind in ("stim", "expect"):
                with open(os.path.join(directory, case.name, kind + ".txt")) as handle:
                    lines = handle.read().splitlines()
                assert lines[0] == cases.GENERATED_BY
                assert lines[1].startswith("# case %s, seed %d, candidates" % (case.name, seed))
                for line in lines[2:]:
                    if not line.startswith("#"):
                        assert re.fullmatch(patterns[line[0]], line), line
            stim = open(os.path.join(directory, case.name, "stim.txt")).read().splitlines()
            expect = open(os.path.join(directory, case.name, "expect.txt")).read().splitlines()
            for line in expect:
                if line.startswith("A "):
                    assert stim[int(line.split()[1]) - 1].startswith("B ")
            groups = [line for line in expect if line.startswith("O ")]
            jets = [line for line in expect if line.startswith("J ")]
            assert len(jets) == case.jets * len(groups)


def test_timed_apply_groups():
    case = cases.Case("jet_apply_timing", 23)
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
        assert early[0] == late[0] or early[0].split()[:3] == late[0].split()[:3]
        assert early != late
    try:
        case.read(0x00C)
        raise AssertionError("APPLY_EVENT was read after a timed apply")
    except AssertionError as error:
        assert "timing of an apply" in str(error)


def test_repeated_events():
    case = cases.Case("jet_repeat", 1)
    case.event([make_word(40, 0, 0)])
    case.block.seq = 0xFFFE
    case.repeat_event(4, [make_word(120, 40, 310), make_word(90, 700, -305)])
    case.event([make_word(50, 0, 0)])
    assert case.events == 6 and case.block.seq == 3
    assert [line for line in case.stim if line[0] in "LE"] == ["E 0 0", "L 4", "E 1 0", "L end",
                                                               "E 5 0"]
    block = case.expect[3]
    assert block[0] == "L 4" and block[-1] == "L end" and block[1] == "O 1 65534 0 0 0 2"
    assert case.expect[4][0] == "O 5 2 0 0 0 1"
    assert case.block.counters["EVENTS_IN"] == 6 and case.block.counters["JETS_FOUND"] == 10


def test_reset_cuts_off_events():
    case = cases.Case("jet_resets", 18)
    cases.case_resets(case)
    events = [line.split() for line in case.stim if line.startswith("E ")]
    expect = []
    for item in case.expect:
        expect += item if isinstance(item, list) else [item]
    outputs = [int(line.split()[1]) for line in expect if line.startswith("O ")]
    assert 4 not in outputs and 5 not in outputs and 3 in outputs
    assert len(outputs) == len(events) - 2


def test_committed_cases_current():
    committed_cases_current(cases, "jet_")


if __name__ == "__main__":
    sys.exit(run_tests(globals()))
