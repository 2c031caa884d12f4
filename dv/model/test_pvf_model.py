#!/usr/bin/env python3
import os
import re
import sys
import tempfile

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import lpw_pvf_cases as cases  # noqa: E402
import lpw_pvf_events as ev  # noqa: E402
from lpw_model_common import AmbiguousAccess  # noqa: E402
from lpw_pvf_model import Block, TIME_CLOSE, make_track, split_track  # noqa: E402
from lpw_self_test import committed_cases_current, run_tests  # noqa: E402


def one_event(block, words):
    return block.event(ev.pack(words))


def pv_of(word):
    return (word >> 42) & 1


def test_all_tracks_in_one_bin():
    # z0 100 is bin (100 + 2048) >> 4 = 134, so windows 132 to 134 tie at 120 and 132 wins
    # S 120, N 240, e 6, f 224, R 1091, m min((240 * 1091 + 256) >> 9, 512) = 511
    # p 132 * 256 + 128 + 511 = 34431, z0 -16384 + ((34431 << 4) + 16 >> 5) = 832
    block = Block()
    words = [make_track(40, 0, 100, 7, pv=i % 2) for i in range(3)]
    result = one_event(block, words)
    vertex = result["vertex"]
    assert result["hist"][134] == 120 and sum(result["hist"]) == 120
    assert (vertex["valid"], vertex["peak_bin"], vertex["sum"]) == (True, 132, 120)
    assert (vertex["moment"], vertex["mean"], vertex["z0"]) == (240, 511, 832)
    assert result["z_float"] == -2048 + (132 + 0.5 + 2) * 16
    assert (result["filled"], result["outside"], result["flagged"]) == (3, 0, 3)
    assert all(pv_of(word) == 1 for word in result["words"])
    low = 832 << 16 | 132 << 32 | 1 << 40
    high = 120 << 16 | 3 << 40 | 3 << 48
    assert result["beats"][0] == (low | high << 64, 1 << 18)
    assert result["beats"][1][0] == result["words"][0] | result["words"][1] << 64
    assert result["beats"][2] == (result["words"][2], 0)


def test_mean_limited_in_last_bin():
    # window 8 and every track in bin 255, so the window starts at 248 with S 1027, N 7189
    # e 10, f 0, R 2044, and (7189 * 2044 + 4096) >> 13 = 1794 is limited to 7 bins
    block = Block()
    block.apb_write(0x014, 8)
    block.apb_write(0x004, 1)
    result = one_event(block, [make_track(pt, 0, 2047, 7) for pt in (400, 400, 227)])
    vertex = result["vertex"]
    assert (vertex["peak_bin"], vertex["sum"], vertex["mean"]) == (248, 1027, 7 << 8)
    assert vertex["z0"] == (-2048 + 255 * 16 + 8) * 8


def test_track_at_dz_cut():
    # the vertex is 832 eighths, so z0 114 and 94 are 80 away and 115 and 93 are 88 away
    block = Block()
    block.apb_write(0x024, 1)
    block.apb_write(0x004, 1)
    core = [make_track(40, 0, 100, 7)] * 3
    probes = [(114, 0, 7), (115, 0, 7), (94, 0, 7), (93, 0, 7), (104, 0, 0),
              (119, 343, 7), (119, 344, 7), (119, -344, 7), (119, -2048, 7), (120, 2047, 7)]
    words = core + [make_track(1, eta, z0, quality) for z0, eta, quality in probes]
    result = one_event(block, words)
    assert result["vertex"]["z0"] == 832 and result["filled"] == 3
    expected = [1, 1, 1] + [1, 0, 1, 0, 0, 0, 1, 1, 1, 0]
    assert [pv_of(word) for word in result["words"]] == expected
    assert result["flagged"] == sum(expected)


def test_sum_at_min_sum():
    block = Block()
    at = one_event(block, [make_track(40, 0, -300, 7)])
    below = one_event(block, [make_track(39, 0, -300, 7)])
    assert at["vertex"]["valid"] and at["vertex"]["sum"] == 40 and at["flagged"] == 1
    assert not below["vertex"]["valid"] and below["vertex"]["sum"] == 39
    assert below["flagged"] == 0 and below["retire"]["EVENTS_NO_VERTEX"] == 1
    assert all(pv_of(word) == 0 for word in below["words"])
    block.apb_write(0x020, 0)
    block.apb_write(0x004, 1)
    empty = one_event(block, [])
    assert not empty["vertex"]["valid"] and empty["vertex"]["z0"] == -16384 + 64


def test_cuts_and_saturation():
    block = Block()
    words = [make_track(7, 0, 0, 7), make_track(8, 0, 0, 0), make_track(8, 0, 0, 1),
             make_track(1000, 0, 0, 7)]
    result = one_event(block, words)
    assert result["filled"] == 2 and result["vertex"]["sum"] == 8 + 400
    assert [pv_of(word) for word in result["words"]] == [1, 0, 1, 1]


def test_outside_histogram():
    block = Block()
    block.apb_write(0x010, (-1024 & 0xFFF) | 2 << 16)
    block.apb_write(0x004, 1)
    words = [make_track(50, 0, z0, 7) for z0 in (-1025, -1024, -1, 0, 2047)]
    result = one_event(block, words)
    assert (result["filled"], result["outside"]) == (2, 3)
    assert result["hist"][0] == 50 and result["hist"][255] == 50


def test_truncation():
    block = Block()
    words = [make_track(10 + i, 0, i, 7) for i in range(131)]
    result = one_event(block, words)
    assert len(result["words"]) == 128 and result["tracks_truncated"] == 3
    assert result["truncated"] and result["tracks_in"] == 131
    assert [w & 0xFFFF for w in result["words"]] == [10 + i for i in range(128)]
    assert all(tuser >> 16 == 1 for _, tuser in result["beats"][1:])
    assert len(result["beats"]) == 65
    small = Block(32, 64)
    result = one_event(small, ev.null_words(np.random.default_rng(1), 5) + words[:40])
    assert len(result["words"]) == 32 and result["tracks_truncated"] == 8


def test_null_words_and_empty_event():
    block = Block()
    result = one_event(block, ev.null_words(np.random.default_rng(2), 9))
    assert result["words"] == [] and result["tracks_in"] == 0 and len(result["beats"]) == 1
    assert result["beats"][0][1] == 1 << 18


def test_forced_close():
    block = Block()
    track = make_track(30, 0, 0, 7)
    at_close = [(0, 0, track), (TIME_CLOSE - 1, 1, track | track << 64)]
    result = block.event(at_close)
    assert not result["overlong"] and result["tracks_in"] == 3
    past = [(0, 0, track), (TIME_CLOSE - 1, 0, track), (0, 0, track | track << 64),
            (40, 1, track)]
    result = block.event(past)
    assert result["overlong"] and result["tracks_in"] == 2
    assert result["discarded"] == [(2, 2), (3, 1)]
    assert block.counters["TRACKS_DISCARDED"] == 3
    assert block.counters["TRACKS_IN"] == 3 + 2 + 3
    assert result["beats"][0][1] == 1 | 1 << 17 | 1 << 18


def test_sequence_wraps():
    block = Block()
    block.seq = 0xFFFF
    assert one_event(block, [])["seq"] == 0xFFFF
    assert one_event(block, [])["seq"] == 0


def test_apply_at_next_first_beat():
    block = Block()
    one_event(block, [])
    assert block.apb_read(0x00C) == (0, 0)
    assert block.apb_write(0x014, 5) == 0
    assert block.apb_read(0x014) == (5, 0)
    assert block.apb_write(0x004, 1) == 0
    assert block.apb_read(0x008) == (1, 0)
    assert block.active["window"] == 3
    result = one_event(block, [make_track(50, 0, 0, 7)])
    assert result["cfg"]["window"] == 5 and block.apb_read(0x008) == (0, 0)
    assert block.apb_read(0x00C) == (1 | 1 << 16, 0)


def test_refusals():
    block = Block()
    for address in (0x038, 0x03C, 0x04C, 0x0FC, 0x11C, 0x140, 0x002, 0x013, 0x101):
        assert block.apb_read(address) == (0, 1)
        assert block.apb_write(address, 0) == 1
    assert block.apb_read(0x004) == (0, 1)
    for address in (0x000, 0x008, 0x00C, 0x040, 0x044, 0x048, 0x118, 0x100, 0x13C):
        assert block.apb_write(address, 1) == 1
    for value in (0, 9, 0xF, 0x10):
        assert block.apb_write(0x014, value) == 1
    assert block.apb_write(0x014, 0x18) == 0 and block.apb_read(0x014) == (8, 0)
    assert block.apb_write(0x010, 5 << 16) == 1 and block.apb_write(0x010, 4 << 16) == 0
    assert Block(32, 64).apb_write(0x010, 6 << 16) == 0
    assert Block(32, 64).apb_write(0x010, 7 << 16) == 1
    assert Block(128, 128).apb_write(0x010, 6 << 16) == 1
    assert block.apb_write(0x004, 1) == 0
    assert block.apb_write(0x018, 0) == 1
    assert block.apb_write(0x004, 1) == 1
    assert block.apb_write(0x004, 1 | 2 | 4) == 1 and block.snapshot_seq == 0
    assert block.apb_write(0x004, 2) == 0
    assert block.apb_read(0x018) == (1 | 8 << 16, 0)


def test_staged_read_back():
    block = Block()
    values = {0x010: (0x80000FFF, 0xFFF), 0x018: (0xFFFFFFFF, 0xFFFF0007),
              0x01C: (0xFFFFFFFF, 0xFFFF), 0x020: (0xFFFFFFFF, 0x7FFFFF),
              0x024: (0xFFFFFFFF, 3), 0x028: (0xFFFFFFFF, 0x0FFF0FFF),
              0x02C: (0xFFFFFFFF, 0xFFF), 0x030: (0xFFFFFFFF, 0xFFFFFFFF)}
    for address, (written, read) in values.items():
        assert block.apb_write(address, written) == 0
        assert block.apb_read(address) == (read, 0), hex(address)
    assert block.staged["offset"] == -1
    reset = Block()
    expected = {0x000: 0x4C560100, 0x010: 0x800 | 4 << 16, 0x014: 3, 0x018: 1 | 8 << 16,
                0x01C: 400, 0x020: 40, 0x024: 0, 0x028: 344 | 573 << 16, 0x02C: 688,
                0x030: 80 | 120 << 16, 0x034: 160 | 200 << 16}
    for address, value in expected.items():
        assert reset.apb_read(address) == (value, 0), hex(address)


def test_vertex_registers_and_counters():
    block = Block()
    assert block.apb_read(0x040) == (0, 0)
    result = one_event(block, [make_track(40, 0, 100, 7)] * 3 + [make_track(2, 0, -900, 0)])
    try:
        block.apb_read(0x044)
        raise AssertionError("vertex read in traffic was answered")
    except AmbiguousAccess:
        pass
    block.drain()
    assert block.apb_read(0x040) == (result["seq"] | 1 << 16, 0)
    assert block.apb_read(0x044) == (832 | 132 << 16 | 1 << 24, 0)
    assert block.apb_read(0x048) == (120 | 3 << 24, 0)
    assert block.apb_read(0x100) == (0, 0)
    assert block.apb_write(0x004, 4) == 0
    counts = {0x100: 1, 0x104: 1, 0x120: 4, 0x12C: 3, 0x130: 0, 0x134: 3, 0x138: 4, 0x118: 1}
    for address, value in counts.items():
        assert block.apb_read(address) == (value, 0), hex(address)


def test_balance_over_mixed():
    case = cases.Case("pvf_mixed", 3)
    cases.case_mixed(case)
    counters = case.block.counters
    assert counters["TRACKS_IN"] == (counters["TRACKS_TRUNCATED"] + counters["TRACKS_DISCARDED"]
                                     + counters["TRACKS_SENT"])
    assert counters["EVENTS_IN"] == counters["EVENTS_OUT"] == case.events
    assert counters["EVENTS_TRUNCATED"] > 0 and counters["EVENTS_OVERLONG"] > 0


def test_case_records():
    patterns = {
        "E": r"E \d+ \d+", "B": r"B \d+ [01] [0-9a-f]{32}",
        "W": r"W [0-9a-f]{3} [0-9a-f]{8} [01]( at \d+)?", "Y": r"Y \d+ \d+", "L": r"L (\d+|end)",
        "R": r"R [0-9a-f]{3} [0-9a-f]{8} [01]", "D": r"D", "X": r"X|X (core|apb) \d+",
        "K": r"K (snap|clear|zero|hold) \d+( apb \d+ \d+)?", "O": r"O \d+ \d+ [01] [01] \d+",
        "V": r"V [01] -?\d+ \d+ \d+ \d+ \d+", "T": r"T [0-9a-f]{16}",
        "C": r"C \d+ \d+ \d+ \d+ \d+ [01]", "A": r"A \d+ \d+"}
    with tempfile.TemporaryDirectory() as directory:
        for name, seed, build, size in cases.CASES:
            if name not in ("mixed", "resets", "reduced", "apply_timing"):
                continue
            case = cases.Case("pvf_" + name, seed, **size)
            build(case)
            case.finish(directory)
            for kind in ("stim", "expect"):
                with open(os.path.join(directory, case.name, kind + ".txt")) as handle:
                    lines = handle.read().splitlines()
                assert lines[0] == cases.GENERATED_BY
                assert lines[1].startswith("# case %s, seed %d, tracks" % (case.name, seed))
                for line in lines[2:]:
                    if not line.startswith("#"):
                        assert re.fullmatch(patterns[line[0]], line), line
            stim = open(os.path.join(directory, case.name, "stim.txt")).read().splitlines()
            expect = open(os.path.join(directory, case.name, "expect.txt")).read().splitlines()
            for line in expect:
                if line.startswith("A "):
                    assert stim[int(line.split()[1]) - 1].startswith("B ")


def test_sequence_wrap():
    block = Block()
    block.seq = 0xFFFF
    first = one_event(block, [make_track(40, 0, 100, 7)])
    second = one_event(block, [make_track(40, 0, 100, 7)])
    assert (first["seq"], second["seq"]) == (0xFFFF, 0)
    assert first["beats"][0][1] == 0xFFFF | 1 << 18 and second["beats"][0][1] == 1 << 18


def test_repeated_event_records():
    case = cases.Case("pvf_repeat", 1)
    case.event([make_track(40, 0, 100, 7)])
    case.repeat_event(5, [make_track(30, 0, 90, 7), make_track(20, 0, 95, 7)])
    assert case.stim[-4:-2] == ["L 5", "E 1 0"] and case.stim[-1] == "L end"
    assert case.stim[-2].startswith("B 0 1 ")
    group = case.expect[-1]
    assert group[0] == "L 5" and group[1].startswith("O 1 1 ") and group[-1] == "L end"
    assert case.events == 6 and case.block.seq == 6


def test_timed_apply_groups():
    case = cases.Case("pvf_apply_timing", 29)
    case.event(cases.timing_tracks(case, 2))
    case.stage(**cases.TIMING_CHANGES[0])
    line = case.apply_at(80)
    late = case.event_either(line, cases.timing_tracks(case, 16))
    assert case.stim[line - 1] == "W 004 00000001 0 at 80"
    group = case.expect[-1]
    assert [text for text in group if text[0] in "YO"] == [
        "Y %d 1" % line, group[1], "Y %d 2" % line, group[1]]
    assert late["cfg"]["pt_cut"] == 8 and case.block.pending
    following = case.event(cases.timing_tracks(case, 2))
    assert following["cfg"]["pt_cut"] == 30
    try:
        case.read(0x00C)
    except AssertionError:
        pass
    else:
        raise AssertionError("APPLY_EVENT read after a timed apply")


def test_reset_cuts_off_events():
    case = cases.Case("pvf_resets", 24)
    cases.case_resets(case)
    events = [line.split() for line in case.stim if line.startswith("E ")]
    expect = []
    for item in case.expect:
        expect += item if isinstance(item, list) else [item]
    outputs = [int(line.split()[1]) for line in expect if line.startswith("O ")]
    assert 4 not in outputs and 5 not in outputs and 3 in outputs
    assert len(outputs) == len(events) - 2


def test_committed_cases_current():
    committed_cases_current(cases, "pvf_")


def test_split_track_round_trip():
    word = make_track(0xFFFF, -2048, 2047, 5, -1024, 6, 1, 3, 0xA)
    fields = split_track(word)
    assert (fields["pt"], fields["eta"], fields["z0"], fields["quality"]) == (0xFFFF, -2048,
                                                                             2047, 5)
    assert (fields["phi"], fields["type"], fields["pv"]) == (-1024, 6, 1)
    assert word >> 60 == 0xA and (word >> 46) & 3 == 3


if __name__ == "__main__":
    sys.exit(run_tests(globals()))
