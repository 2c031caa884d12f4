import argparse
import copy
import os
from collections import namedtuple

import numpy as np

from lpw_model_common import ADDR_ID, ADDR_STATUS

APPLY = 1
CLEAR = 2
SNAPSHOT = 4

# bounds on the replay's own delays, in clk cycles, for deciding which events a core reset
# cuts off before their retire edge
RECORD_SLACK = 4
RESET_SLACK = 40
RETIRE_MARGIN = 8

SWEEP_LEAD = range(11, 0, -1)

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES_DIR = os.path.join(ROOT, "dv", "tests", "cases")

Registers = namedtuple("Registers", "control snapshot_seq apply_event counters drop_dependent")


def write_case(directory, name, stim, expect):
    path = os.path.join(directory, name)
    os.makedirs(path, exist_ok=True)
    with open(os.path.join(path, "stim.txt"), "w") as handle:
        handle.write("\n".join(stim) + "\n")
    with open(os.path.join(path, "expect.txt"), "w") as handle:
        handle.write("\n".join(expect) + "\n")


class RegisterAccess:
    """APB writes and reads, and the counter records, shared by every block's case"""

    regs = None
    drop_hint = ""

    def comment(self, text):
        self.stim.append("# " + text)

    def _apb_record(self, line):
        self.stim.append(line)

    def write(self, address, data, expect_err=None):
        err = self.block.apb_write(address, data)
        if expect_err is not None and err != expect_err:
            raise AssertionError("%s: write %03x expected err %d" % (self.name, address,
                                                                       expect_err))
        self._apb_record("W %03x %08x %d" % (address, data & 0xFFFFFFFF, err))
        return err

    def read(self, address, allow_drop_dependent=False):
        if address == self.regs.apply_event and not self.apply_event_known:
            raise AssertionError("%s: APPLY_EVENT depends on the timing of an apply" % self.name)
        counters = self.regs.counters
        name = next((n for n, a in counters.items() if a == address), None)
        if name in self.regs.drop_dependent and not allow_drop_dependent:
            raise AssertionError("%s depends on drops%s" % (name, self.drop_hint))
        data, err = self.block.apb_read(address)
        self._apb_record("R %03x %08x %d" % (address, data, err))
        return data

    def apply(self, expect_err=0):
        return self.write(self.regs.control, APPLY, expect_err)

    def apply_at(self, idle):
        return self.timed_write(self.regs.control, APPLY, idle)

    def snapshot(self, clear=False):
        return self.write(self.regs.control, SNAPSHOT | (CLEAR if clear else 0), 0)

    def counters_in_traffic(self, mode, idle=0, apb_reset=None):
        """a snapshot, clear or register read that the testbench checks against its own count,
        optionally met by an APB reset (pclk edges into the write, pclk cycles held)"""
        self.block.snapshot_in_traffic(mode)
        if apb_reset is None:
            self._apb_record("K %s %d" % (mode, idle))
        else:
            if mode not in ("snap", "clear"):
                raise ValueError("only a snapshot tells whether a reset write was performed")
            self._apb_record("K %s %d apb %d %d" % (mode, idle, apb_reset[0], apb_reset[1]))


class StreamCase(RegisterAccess):
    """stimulus and expected response of one case, with the model answering every record

    A subclass gives regs, pack and beat_cycles as static methods, the timing constants, stage,
    and _group, which turns one model result into its expect records."""

    pack = None
    slot_cycles = None
    time_retire = None
    seq_mask = None
    beat_cycles = None
    # the number of leading records of a group left out when the two outcomes of a timed
    # apply are compared
    either_skip = 0

    def __init__(self, name, seed, block, header):
        self.name = name
        self.rng = np.random.default_rng(seed)
        self.block = block
        self.stim = [self.generated_by, header]
        self.expect = [self.generated_by, header]
        self.events = 0
        self.results = []
        self.flight = []
        self.apb_since_beat = False
        self.apply_event_known = True

    def _apb_record(self, line):
        self.stim.append(line)
        self.apb_since_beat = True

    def configure(self, **fields):
        """stage the named configuration fields and apply them"""
        self.stage(**fields)
        self.apply()

    def _timing(self, beats, idle, group):
        last = self.beat_cycles(beats)[-1]
        self.flight.append({"group": group, "idle": idle + beats[0][0], "last_cycle": last,
                            "apb_before": self.apb_since_beat, "index": self.events})
        self.apb_since_beat = False

    def _beats(self, beats):
        lines = []
        for idle, last, data in beats:
            lines.append(len(self.stim) + 1)
            self.stim.append("B %d %d %032x" % (idle, last, data))
        return lines

    def event(self, words_or_beats, idle=0, beats=False):
        event_beats = words_or_beats if beats else self.pack(words_or_beats)
        result = self.block.event(event_beats)
        self.stim.append("E %d %d" % (self.events, idle))
        lines = self._beats(event_beats)
        group = self._group(result, lines)
        self.expect.append(group)
        self._timing(event_beats, idle, group)
        self.events += 1
        self.results.append(result)
        return result

    def timed_write(self, address, data, idle):
        """a write that starts idle cycles after the first beat of the event before it; the
        caller brings the model up to date, because only it knows which event meets the write"""
        line = len(self.stim) + 1
        self.stim.append("W %03x %08x 0 at %d" % (address, data & 0xFFFFFFFF, idle))
        self.apb_since_beat = True
        return line

    def event_either(self, line, words):
        """the first event after the timed apply of stim line line, which takes it if the core
        performs it before the event's first beat, and else leaves it to the next event"""
        control = self.regs.control
        event_beats = self.pack(words)
        taken = copy.deepcopy(self.block)
        if taken.apb_write(control, APPLY):
            raise AssertionError("%s: timed apply refused" % self.name)
        early = taken.event(event_beats)
        late = self.block.event(event_beats)
        if self.block.apb_write(control, APPLY):
            raise AssertionError("%s: timed apply refused" % self.name)
        self.stim.append("E %d 0" % self.events)
        lines = self._beats(event_beats)
        early_group = self._group(early, lines)
        late_group = self._group(late, lines)
        skip = self.either_skip
        if early_group[skip:] == late_group[skip:]:
            raise AssertionError("%s: event %d leaves the same output under both configurations"
                                 % (self.name, self.events))
        group = ["Y %d %d" % (line, early["seq"])] + early_group
        group += ["Y %d %d" % (line, (late["seq"] + 1) & self.seq_mask)] + late_group
        self.expect.append(group)
        self._timing(event_beats, 0, group)
        self.events += 1
        self.results.append(late)
        # which of the two the block gives is known only at run time
        self.block.counters_known = False
        self.apply_event_known = False
        return late

    def event_taking(self, line, words):
        """an event that must take the timed apply of stim line line"""
        if self.block.apb_write(self.regs.control, APPLY):
            raise AssertionError("%s: timed apply refused" % self.name)
        seq = self.block.seq
        result = self.event(words)
        self.expect[-1][:0] = ["Y %d %d" % (line, seq)]
        self.apply_event_known = False
        return result

    def partial_event(self, words, idle=0):
        """an event whose tlast never comes, cut off by the core reset that follows"""
        event_beats = [(idle_beat, 0, data) for idle_beat, _, data in self.pack(words)]
        self.block.event(event_beats, complete=False)
        self.stim.append("E %d %d" % (self.events, idle))
        self._beats(event_beats)
        self._timing(event_beats, idle, None)
        self.events += 1

    def repeat_event(self, count, words):
        """count copies of one event, written once between L records; the model runs every
        copy, and each must leave the same records but for its event and sequence numbers"""
        event_beats = self.pack(words)
        if len(event_beats) > 1:
            raise ValueError("a repeated event must be one beat")
        first = self.events
        template = None
        for number in range(count):
            result = self.block.event(event_beats)
            group = self._group(result, [len(self.stim) + 3])
            if template is None:
                template = group
            elif group[1:] != template[1:] or group[0].split()[3:] != template[0].split()[3:]:
                raise AssertionError("%s: repeated event %d differs from the first"
                                     % (self.name, number))
            self._timing(event_beats, 0, None)
            self.events += 1
            self.results.append(result)
        self.stim.append("L %d" % count)
        self.stim.append("E %d 0" % first)
        self._beats(event_beats)
        self.stim.append("L end")
        self.expect.append(["L %d" % count] + template + ["L end"])

    def drain(self):
        self.block.drain()
        self.stim.append("D")
        self.flight = []

    def _cut_off(self):
        """drop the records of events that a core reset now meets before their retire edge"""
        if not self.flight:
            return
        newest = self.flight[-1]
        low = newest["last_cycle"] + 1
        high = newest["last_cycle"] + RESET_SLACK if not self.apb_since_beat else None
        for position in range(len(self.flight) - 1, -1, -1):
            item = self.flight[position]
            if position < len(self.flight) - 1:
                after = self.flight[position + 1]
                gap = item["last_cycle"] + 1 + after["idle"]
                low += max(self.slot_cycles, gap)
                if high is not None and not after["apb_before"]:
                    high += max(self.slot_cycles, gap + RECORD_SLACK)
                else:
                    high = None
            if item["group"] is None:
                continue
            if high is not None and high < self.time_retire - RETIRE_MARGIN:
                item["group"][:] = []
            elif low <= self.time_retire + RETIRE_MARGIN:
                raise ValueError("%s: a core reset may meet event %d at its retire edge"
                                 % (self.name, item["index"]))

    def reset_core(self, cycles, with_apb=False):
        """a core reset, or both resets together, which behave as one"""
        self._cut_off()
        self.block.reset_core()
        self.stim.append("X %s %d" % ("both" if with_apb else "core", cycles))
        self.expect.append("X")
        self.flight = []
        self.apb_since_beat = False
        self.apply_event_known = True

    def reset_apb(self, cycles):
        self.block.reset_apb()
        self._apb_record("X apb %d" % cycles)

    def finish(self, directory):
        self.drain()
        lines = []
        for item in self.expect:
            lines += item if isinstance(item, list) else [item]
        write_case(directory, self.name, self.stim, lines)


# scenarios every block shares

def snapshot_scenario(case, traffic, idle_limit, retune, second_counter, retire_idles,
                      long_event):
    """counter snapshots and clears in traffic; retune is the (address, value) write applied
    before the refused write, and long_event(rng) gives the beats of an event with discarded
    beats"""
    rng = case.rng
    regs = case.regs

    # four events or more between counter records leave the host time to read
    def counters(mode):
        case.counters_in_traffic(mode, int(rng.integers(0, idle_limit)))

    case.comment("counter registers read zero until the first snapshot")
    case.read(regs.snapshot_seq)
    traffic(4)
    counters("hold")
    for _ in range(8):
        traffic(int(rng.integers(4, 6)))
        counters("snap")
    traffic(4)
    counters("hold")

    case.comment("exact values once drained, and a refused write snapshots nothing")
    case.drain()
    case.snapshot()
    for name in regs.counters:
        if name not in regs.drop_dependent:
            case.read(regs.counters[name])
    case.read(regs.snapshot_seq)
    traffic(1)
    case.drain()
    case.write(*retune)
    case.apply()
    case.write(regs.control, APPLY | CLEAR | SNAPSHOT, expect_err=1)
    case.read(regs.counters["EVENTS_IN"])
    case.read(regs.counters[second_counter])
    case.read(regs.snapshot_seq)

    case.comment("clear with snapshot, and clear alone, in traffic")
    for _ in range(3):
        traffic(int(rng.integers(4, 6)))
        counters("snap")
    traffic(4)
    counters("clear")
    for _ in range(3):
        traffic(int(rng.integers(4, 6)))
        counters("snap")
    traffic(4)
    counters("zero")
    traffic(4)
    counters("hold")
    for _ in range(3):
        traffic(int(rng.integers(4, 6)))
        counters("snap")

    case.comment("snapshots and clears at the retire edge of the event before them")
    traffic(4)
    for mode, idle in zip(("snap", "snap", "clear", "snap", "zero", "snap"), retire_idles):
        traffic(1)
        case.counters_in_traffic(mode, idle)
        traffic(4)

    case.comment("snapshots and clears among the discarded beats of long events")
    for mode, idle in (("snap", 90), ("clear", 96), ("snap", 100), ("zero", 93), ("snap", 88)):
        words, beats = long_event(rng)
        case.event(words, beats=beats)
        case.counters_in_traffic(mode, idle)
        traffic(4)


def snapshot_reset_scenario(case, traffic, idle_limit, sequence_name="SNAPSHOT_SEQ"):
    rng = case.rng
    regs = case.regs

    def idle():
        return int(rng.integers(0, idle_limit))

    case.comment("a core reset returns %s and the counter registers to zero" % sequence_name)
    traffic(3)
    case.counters_in_traffic("snap", idle())
    traffic(4)
    case.counters_in_traffic("clear", idle())
    case.drain()
    case.read(regs.snapshot_seq)
    case.reset_core(8)
    case.read(regs.snapshot_seq)
    for address in regs.counters.values():
        case.read(address, allow_drop_dependent=True)

    case.comment("an APB reset at each phase of a snapshot and clear write, in traffic")
    traffic(4)
    case.counters_in_traffic("snap", idle())
    for phase in (0, 1, 2, 3, 4, 5, 6, 7, 8, 10, 13):
        traffic(int(rng.integers(3, 6)))
        case.counters_in_traffic("clear", idle(), apb_reset=(phase, int(rng.integers(2, 7))))
    traffic(4)
    case.counters_in_traffic("snap", idle())
    case.drain()
    case.read(regs.snapshot_seq)


# apply and snapshot timing sweeps of the streaming blocks: words(case, count) gives an event
# that both settings of changes tell apart

def stream_event(case, words, idle=0):
    """an event sent back to back or, half the time, with a few input gaps"""
    rng = case.rng
    if rng.random() < 0.5:
        beats = case.pack(words, rng, gap_percent=int(rng.integers(3, 15)), max_gap=3)
        return case.event(beats, idle, beats=True)
    return case.event(words, idle)


def pending_apply_scenario(case, staged, traffic, readback, retune):
    """staged writes and a second apply refused while an apply waits for its event; readback
    is a staged register read after the control writes, and retune the (address, value) write
    applied after the traffic"""
    regs = case.regs
    case.read(ADDR_STATUS)
    case.read(regs.apply_event)
    for address in staged:
        case.write(address, 0x3, 1)
    case.apply(1)
    case.write(regs.control, APPLY | CLEAR | SNAPSHOT, 1)
    case.read(regs.snapshot_seq)
    case.write(regs.control, 0, 0)
    case.write(regs.control, CLEAR, 0)
    case.write(regs.control, 0xFFFFFFF8, 0)
    case.read(readback)
    case.read(ADDR_STATUS)
    for _ in range(3):
        traffic()
    case.read(ADDR_STATUS)
    case.read(regs.apply_event)
    address, value = retune
    case.write(address, value, 0)
    case.apply()
    traffic()
    case.read(regs.apply_event)
    case.read(address)


def counter_readback(case, traffic, input_counter, drain_first=True):
    """every counter through a snapshot and a clear, with SNAPSHOT_SEQ and ID read back"""
    regs = case.regs
    case.comment("counters through a snapshot, a clear, and SNAPSHOT_SEQ")
    if drain_first:
        case.drain()
    case.snapshot()
    for address in regs.counters.values():
        case.read(address, allow_drop_dependent=True)
    case.read(regs.snapshot_seq)
    case.write(regs.control, CLEAR, 0)
    case.read(regs.counters["EVENTS_IN"])
    case.snapshot()
    case.read(regs.counters["EVENTS_IN"])
    case.read(regs.snapshot_seq)
    traffic()
    case.drain()
    case.snapshot(clear=True)
    for address in regs.counters.values():
        case.read(address, allow_drop_dependent=True)
    case.snapshot()
    case.read(regs.counters[input_counter])
    case.read(regs.snapshot_seq)
    case.read(ADDR_ID)


def first_beat_sweep(case, words, changes):
    case.comment("applies from before to after the first beat of the event after them")
    case.event(words(case, 2))
    for number, lead in enumerate(SWEEP_LEAD):
        case.stage(**changes[number % 2])
        line = case.apply_at(case.slot_cycles - lead)
        case.event_either(line, words(case, 16))
        case.event(words(case, 2))


def last_beat_sweep(case, words, changes, long_event):
    case.comment("applies from before to after the last beat of the event before them")
    last = long_event // 2 - 1
    for number, lead in enumerate(SWEEP_LEAD):
        case.stage(**changes[number % 2])
        case.event(words(case, long_event))
        line = case.apply_at(last - lead)
        case.event_taking(line, words(case, 16))


def retire_edge_sweep(case, words):
    case.comment("snapshots from before to after the retire edge of the event before them")
    for lead in SWEEP_LEAD:
        case.event(words(case, 12))
        case.block.snapshot_in_traffic("snap")
        case.timed_write(case.regs.control, SNAPSHOT, case.time_retire - lead)
        case.event(words(case, 2))
        case.event(words(case, 2))
    case.drain()
    case.read(case.regs.snapshot_seq)


def run_cases(cases, make_case, width):
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=CASES_DIR)
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()
    for name, seed, build, size in cases:
        if args.names and name not in args.names:
            continue
        case = make_case(name, seed, **size)
        build(case)
        case.finish(args.out)
        print("%-*s %3d events, %5d stimulus lines" % (width, case.name, case.events,
                                                       len(case.stim)))
