import copy
from collections import deque

import lpw_arith as arith
from lpw_tables import CDF_DEFAULT

SLOT_CYCLES = 86
TIME_CLOSE = 85
TIME_STATS = 190
TIME_CDF_LAST_USE = 212
REGIONS = 4
WORD_MASK = (1 << 64) - 1
COUNTER_MASK = 0xFFFFFFFF

ID_VALUE = 0x4C500100

ADDR_ID = 0x000
ADDR_CONTROL = 0x004
ADDR_STATUS = 0x008
ADDR_APPLY_EVENT = 0x00C
ADDR_R0_SQ = 0x010
ADDR_RMIN_SQ = 0x014
ADDR_REGIONS = 0x018
ADDR_ETA_BOUND01 = 0x01C
ADDR_ETA_BOUND2 = 0x020
ADDR_WINDOW = 0x024
ADDR_CHI_SCALE = 0x028
ADDR_CDF_SELECT = 0x02C
ADDR_STAT_EVENT = 0x030
ADDR_REGION_BASE = 0x040
REGION_STRIDE = 0x20
REG_HIST = 0x0
REG_MIN_ENTRIES = 0x4
REG_FALLBACK = 0x8
REG_RMS_FLOOR = 0xC
REG_CUTS = 0x10
REG_STAT_TOTAL = 0x14
REG_STAT_MEDIAN = 0x18
ADDR_CDF = (0x400, 0x800)
ADDR_SNAPSHOT_SEQ = 0x118
SNAPSHOT_SEQ_MASK = 0xFFFF

COUNTERS = {
    "EVENTS_IN": 0x100,
    "EVENTS_OUT": 0x104,
    "EVENTS_DROPPED": 0x108,
    "EVENTS_OVERLONG": 0x10C,
    "EVENTS_TRUNCATED": 0x110,
    "BAD_TYPE": 0x114,
    "CH_IN": 0x120,
    "CH_DISCARD": 0x124,
    "CH_TRUNCATED": 0x128,
    "CH_BAD_PHI": 0x12C,
    "CH_PILEUP": 0x130,
    "CH_DROPPED": 0x134,
    "CH_SENT": 0x138,
    "NE_IN": 0x140,
    "NE_DISCARD": 0x144,
    "NE_TRUNCATED": 0x148,
    "NE_BAD_PHI": 0x14C,
    "NE_CUT": 0x150,
    "NE_DROPPED": 0x154,
    "NE_SENT": 0x158,
}
COUNTER_AT = {address: name for name, address in COUNTERS.items()}
DROP_DEPENDENT = {"EVENTS_OUT", "EVENTS_DROPPED", "CH_DROPPED", "CH_SENT", "NE_DROPPED",
                  "NE_SENT"}
SNAPSHOT_MODES = ("snap", "clear", "zero", "hold")

CHARGED_TYPES = (1, 2, 3)
NEUTRAL_TYPES = (4, 5)


class AmbiguousAccess(Exception):
    """the outcome of an access depends on timing that the stimulus does not fix"""


def default_region():
    return {"offset": -2048, "width_shift": 6, "min_entries": 16, "fallback_median": 2048,
            "fallback_rms": 512, "rms_floor": 64, "weight_cut": 0, "pt_cut": 0}


def default_config():
    return {"r0_sq": 4727, "rmin_sq": 5, "region_last": 0, "eta_bound": [344, 573, 688],
            "window": 16, "chi_scale": 4096, "cdf_bank": 0,
            "region": [default_region() for _ in range(REGIONS)]}


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def make_word(pt, eta, phi, ptype, pv=0, reserved=0, upper=0):
    return ((pt & 0xFFFF) | (eta & 0xFFF) << 16 | (phi & 0x7FF) << 28 | (ptype & 7) << 39
            | (pv & 1) << 42 | (reserved & 0x1F) << 43 | (upper & 0xFFFF) << 48)


def split_word(word):
    return {"pt": word & 0xFFFF, "eta": signed(word >> 16, 12), "phi": signed(word >> 28, 11),
            "type": (word >> 39) & 7, "pv": (word >> 42) & 1, "word": word}


def word_class(ptype):
    if ptype in CHARGED_TYPES:
        return "ch"
    if ptype in NEUTRAL_TYPES:
        return "ne"
    return None


def region_of(eta, cfg):
    magnitude = abs(eta)
    return sum(1 for i in range(cfg["region_last"]) if magnitude >= cfg["eta_bound"][i])


def cdf_valid(table):
    return all(v <= 0x8000 for v in table) and all(
        table[j] >= table[j - 1] for j in range(1, len(table)))


def ingest(beats, lanes, cfg):
    """slot assignment, flags and ingest counts of one event's beats"""
    counts = dict.fromkeys(("BAD_TYPE", "CH_IN", "CH_DISCARD", "CH_TRUNCATED", "CH_BAD_PHI",
                            "NE_IN", "NE_DISCARD", "NE_TRUNCATED", "NE_BAD_PHI"), 0)
    beat_counts = []
    slots = {"ch": [], "ne": []}
    truncated = False
    cycle = 0
    last_cycle = 0
    closed = False
    for number, (idle, last, data) in enumerate(beats):
        if number > 0:
            cycle += idle + 1
        last_cycle = cycle
        discard = cycle > TIME_CLOSE
        at_accept = {"BAD_TYPE": 0, "ch": 0, "ne": 0}
        for word in (data & WORD_MASK, data >> 64):
            fields = split_word(word)
            if fields["pt"] == 0:
                continue
            kind = word_class(fields["type"])
            if kind is None:
                counts["BAD_TYPE"] += 1
                at_accept["BAD_TYPE"] += 1
                continue
            prefix = kind.upper()
            counts[prefix + "_IN"] += 1
            if discard:
                counts[prefix + "_DISCARD"] += 1
                at_accept[kind] += 1
            elif not -720 <= fields["phi"] <= 719:
                counts[prefix + "_BAD_PHI"] += 1
            elif len(slots[kind]) >= lanes:
                counts[prefix + "_TRUNCATED"] += 1
                truncated = True
            else:
                fields["region"] = region_of(fields["eta"], cfg)
                slots[kind].append(fields)
        beat_counts.append(at_accept)
        if last:
            closed = True
            break
    return {"slots": slots, "counts": counts, "beat_counts": beat_counts, "truncated": truncated,
            "overlong": last_cycle > TIME_CLOSE, "last_cycle": last_cycle, "closed": closed}


def event_alphas(slots, lanes, cfg):
    charged = slots["ch"]
    r_eta = [c["eta"] for c in charged] + [0] * (lanes - len(charged))
    r_phi = [c["phi"] for c in charged] + [0] * (lanes - len(charged))
    r_pt = [c["pt"] for c in charged] + [0] * (lanes - len(charged))
    r_use = [c["pv"] == 1 for c in charged] + [False] * (lanes - len(charged))
    result = {}
    for kind in ("ch", "ne"):
        t_eta = [c["eta"] for c in slots[kind]]
        t_phi = [c["phi"] for c in slots[kind]]
        args = (t_eta, t_phi, r_eta, r_phi, r_pt, r_use, cfg["r0_sq"], cfg["rmin_sq"])
        result[kind] = (arith.alpha_fixed(*args), arith.alpha_float(*args))
    return result


class Block:
    """transaction model of the whole block, one call per stimulus record"""

    def __init__(self, lanes=64):
        self.lanes = lanes
        self.reset_core()

    def reset_core(self):
        self.seq = 0
        self.staged = default_config()
        self.active = default_config()
        self.pending = False
        self.apply_seq = 0
        self.applied = False
        self.banks = [list(CDF_DEFAULT), list(CDF_DEFAULT)]
        self.counters = dict.fromkeys(COUNTERS, 0)
        self.counters_known = True
        self.totals = dict.fromkeys(COUNTERS, 0)
        self.counter_regs = dict.fromkeys(COUNTERS, 0)
        self.counter_regs_known = True
        self.snapshot_seq = 0
        self.previous_cfg = None
        self.history = [deque() for _ in range(REGIONS)]
        self.bins = [[0] * arith.BINS for _ in range(REGIONS)]
        self.bins_float = [[0] * arith.BINS for _ in range(REGIONS)]
        self.stat_seq = 0
        self.stat_valid = False
        self.stat_regs = [{"total": 0, "fallback": 0, "floored": 0, "median": 0}
                          for _ in range(REGIONS)]
        self.recent = []
        self.drained = True

    def reset_apb(self):
        pass

    def drain(self):
        self.recent = []
        self.drained = True

    def count(self, name, amount=1):
        self.counters[name] = (self.counters[name] + amount) & COUNTER_MASK
        self.totals[name] = (self.totals[name] + amount) & COUNTER_MASK

    def snapshot_in_traffic(self, mode):
        """a snapshot, clear or register read whose timing the stimulus does not fix"""
        if mode not in SNAPSHOT_MODES:
            raise ValueError("unknown snapshot mode " + mode)
        if mode in ("snap", "clear"):
            self.counter_regs_known = False
            self.snapshot_seq = (self.snapshot_seq + 1) & SNAPSHOT_SEQ_MASK
        if mode in ("clear", "zero"):
            self.counters_known = False

    # timing bounds used to refuse accesses whose outcome the stimulus does not fix

    def _distances(self):
        """lower bounds of the cycles from each recent event's cycle 0 to an access now"""
        bounds = []
        total = 0
        for position in range(len(self.recent) - 1, -1, -1):
            item = self.recent[position]
            if position == len(self.recent) - 1:
                total = item["last_cycle"]
            else:
                total += max(SLOT_CYCLES, item["last_cycle"] + 1)
            bounds.append((item, total))
        return bounds

    def _bank_maybe_in_flight(self, bank):
        return any(item["bank"] == bank and distance <= TIME_CDF_LAST_USE
                   for item, distance in self._distances())

    def _require_drained(self, what):
        if not self.drained:
            raise AmbiguousAccess(what + " read while events may still be in progress")

    # configuration registers

    def _staged_read(self, address):
        cfg = self.staged
        if address == ADDR_R0_SQ:
            return cfg["r0_sq"]
        if address == ADDR_RMIN_SQ:
            return cfg["rmin_sq"]
        if address == ADDR_REGIONS:
            return cfg["region_last"]
        if address == ADDR_ETA_BOUND01:
            return cfg["eta_bound"][0] | cfg["eta_bound"][1] << 16
        if address == ADDR_ETA_BOUND2:
            return cfg["eta_bound"][2]
        if address == ADDR_WINDOW:
            return cfg["window"]
        if address == ADDR_CHI_SCALE:
            return cfg["chi_scale"]
        if address == ADDR_CDF_SELECT:
            return cfg["cdf_bank"]
        region, register = self._region_register(address)
        rc = cfg["region"][region]
        if register == REG_HIST:
            return (rc["offset"] & 0xFFFF) | rc["width_shift"] << 16
        if register == REG_MIN_ENTRIES:
            return rc["min_entries"]
        if register == REG_FALLBACK:
            return (rc["fallback_median"] & 0xFFFF) | rc["fallback_rms"] << 16
        if register == REG_RMS_FLOOR:
            return rc["rms_floor"]
        return rc["weight_cut"] | rc["pt_cut"] << 16

    def _staged_write(self, address, data):
        cfg = self.staged
        if address == ADDR_R0_SQ:
            cfg["r0_sq"] = data & 0x1FFFF
        elif address == ADDR_RMIN_SQ:
            cfg["rmin_sq"] = data & 0x1FFFF
        elif address == ADDR_REGIONS:
            cfg["region_last"] = data & 3
        elif address == ADDR_ETA_BOUND01:
            cfg["eta_bound"][0] = data & 0xFFF
            cfg["eta_bound"][1] = (data >> 16) & 0xFFF
        elif address == ADDR_ETA_BOUND2:
            cfg["eta_bound"][2] = data & 0xFFF
        elif address == ADDR_WINDOW:
            cfg["window"] = data & 0x7F
        elif address == ADDR_CHI_SCALE:
            cfg["chi_scale"] = data & 0xFFFF
        elif address == ADDR_CDF_SELECT:
            cfg["cdf_bank"] = data & 1
        else:
            region, register = self._region_register(address)
            rc = cfg["region"][region]
            if register == REG_HIST:
                rc["offset"] = signed(data, 16)
                rc["width_shift"] = (data >> 16) & 7
            elif register == REG_MIN_ENTRIES:
                rc["min_entries"] = data & 0x1FFF
            elif register == REG_FALLBACK:
                rc["fallback_median"] = signed(data, 16)
                rc["fallback_rms"] = (data >> 16) & 0xFFFF
            elif register == REG_RMS_FLOOR:
                rc["rms_floor"] = data & 0xFFFF
            else:
                rc["weight_cut"] = data & 0xFFFF
                rc["pt_cut"] = (data >> 16) & 0xFFFF

    @staticmethod
    def _region_register(address):
        if ADDR_REGION_BASE <= address < ADDR_REGION_BASE + REGIONS * REGION_STRIDE:
            offset = address - ADDR_REGION_BASE
            if offset % REGION_STRIDE <= REG_STAT_MEDIAN:
                return offset // REGION_STRIDE, offset % REGION_STRIDE
        return None, None

    def _kind(self, address):
        if address & 3:
            return None
        if address in (ADDR_ID, ADDR_STATUS, ADDR_APPLY_EVENT, ADDR_STAT_EVENT, ADDR_SNAPSHOT_SEQ):
            return "ro"
        if address == ADDR_CONTROL:
            return "control"
        if ADDR_R0_SQ <= address <= ADDR_CDF_SELECT:
            return "staged"
        region, register = self._region_register(address)
        if region is not None:
            return "stat" if register >= REG_STAT_TOTAL else "staged"
        if address in COUNTER_AT:
            return "counter"
        if 0x400 <= address < 0xC00:
            return "cdf"
        return None

    # APB accesses

    def apb_write(self, address, data):
        """returns pslverr"""
        kind = self._kind(address)
        if kind in (None, "ro", "stat", "counter"):
            return 1
        if kind == "control":
            apply = data & 1
            clear = (data >> 1) & 1
            snapshot = (data >> 2) & 1
            if apply and (self.pending or not cdf_valid(self.banks[self.staged["cdf_bank"]])):
                return 1
            if snapshot:
                self._require_drained("a counter snapshot")
                self.counter_regs = dict(self.counters)
                self.counter_regs_known = self.counters_known
                self.snapshot_seq = (self.snapshot_seq + 1) & SNAPSHOT_SEQ_MASK
            if clear:
                self._require_drained("a counter clear")
                self.counters = dict.fromkeys(COUNTERS, 0)
                self.counters_known = True
            if apply:
                self.pending = True
            return 0
        if kind == "staged":
            if self.pending:
                return 1
            if address == ADDR_WINDOW and not 1 <= (data & 0x7F) <= 64:
                return 1
            self._staged_write(address, data)
            return 0
        bank = 0 if address < ADDR_CDF[1] else 1
        if bank == self.active["cdf_bank"]:
            return 1
        if self.pending and self.staged["cdf_bank"] == bank:
            return 1
        if self._bank_maybe_in_flight(bank):
            raise AmbiguousAccess("table write to bank %d while an event may use it" % bank)
        self.banks[bank][(address - ADDR_CDF[bank]) >> 2] = data & 0xFFFF
        return 0

    def apb_read(self, address):
        """returns (prdata, pslverr)"""
        kind = self._kind(address)
        if kind is None or kind == "control":
            return 0, 1
        if address == ADDR_ID:
            return ID_VALUE, 0
        if address == ADDR_STATUS:
            for bank in (0, 1):
                if self._bank_maybe_in_flight(bank):
                    raise AmbiguousAccess("STATUS read while an event may be in flight")
            value = (int(self.pending) | self.active["cdf_bank"] << 1
                     | int(cdf_valid(self.banks[0])) << 2 | int(cdf_valid(self.banks[1])) << 3)
            return value, 0
        if address == ADDR_APPLY_EVENT:
            return self.apply_seq | int(self.applied) << 16, 0
        if address == ADDR_SNAPSHOT_SEQ:
            return self.snapshot_seq, 0
        if kind == "staged":
            return self._staged_read(address), 0
        if address == ADDR_STAT_EVENT or kind == "stat":
            if self.recent and self.recent[-1]["last_cycle"] < TIME_STATS and not self.drained:
                raise AmbiguousAccess("statistics read before the last event stored them")
            if address == ADDR_STAT_EVENT:
                return self.stat_seq | int(self.stat_valid) << 16, 0
            region, register = self._region_register(address)
            stat = self.stat_regs[region]
            if register == REG_STAT_TOTAL:
                return stat["total"] | stat["fallback"] << 16 | stat["floored"] << 17, 0
            return stat["median"] & 0xFFFFFFFF, 0
        if kind == "counter":
            if not self.counter_regs_known:
                raise AmbiguousAccess("counter registers read after a snapshot in traffic")
            return self.counter_regs[COUNTER_AT[address]], 0
        bank = 0 if address < ADDR_CDF[1] else 1
        return self.banks[bank][(address - ADDR_CDF[bank]) >> 2], 0

    # events

    def _restart_flags(self, cfg):
        previous = self.previous_cfg
        if previous is None:
            return True, [True] * REGIONS
        every = any(cfg[key] != previous[key]
                    for key in ("window", "region_last", "eta_bound", "r0_sq", "rmin_sq"))
        each = [cfg["region"][r]["offset"] != previous["region"][r]["offset"]
                or cfg["region"][r]["width_shift"] != previous["region"][r]["width_shift"]
                for r in range(REGIONS)]
        return every, each

    def _update_histograms(self, cfg, entries):
        every, each = self._restart_flags(cfg)
        self.previous_cfg = copy.deepcopy(cfg)
        window = cfg["window"]
        for r in range(REGIONS):
            if every or each[r]:
                self.history[r].clear()
                self.bins[r] = [0] * arith.BINS
                self.bins_float[r] = [0] * arith.BINS
            if len(self.history[r]) == window:
                fixed_old, float_old = self.history[r].popleft()
                for b in fixed_old:
                    self.bins[r][b] -= 1
                for b in float_old:
                    self.bins_float[r][b] -= 1
            fixed_new = [b for b, _ in entries[r]]
            float_new = [b for _, b in entries[r]]
            for b in fixed_new:
                self.bins[r][b] += 1
            for b in float_new:
                self.bins_float[r][b] += 1
            self.history[r].append((fixed_new, float_new))

    def event(self, beats, complete=True):
        """one input event; returns its result, or None for an event cut off by a reset"""
        seq = self.seq
        self.seq = (self.seq + 1) & 0xFFFF
        self.drained = False
        if self.pending:
            self.active = copy.deepcopy(self.staged)
            self.pending = False
            self.apply_seq = seq
            self.applied = True
        cfg = copy.deepcopy(self.active)
        parsed = ingest(beats, self.lanes, cfg)
        if not complete:
            return None
        if not parsed["closed"]:
            raise ValueError("an event must end with a tlast beat")
        self.recent.append({"bank": cfg["cdf_bank"], "last_cycle": parsed["last_cycle"]})
        for beat in parsed["beat_counts"]:
            self.count("BAD_TYPE", beat["BAD_TYPE"])
            for kind in ("ch", "ne"):
                self.count(kind.upper() + "_IN", beat[kind])
                self.count(kind.upper() + "_DISCARD", beat[kind])
        slots = parsed["slots"]
        alphas = event_alphas(slots, self.lanes, cfg)

        # pile-up entries and statistics
        entries = [[] for _ in range(REGIONS)]
        for cand, a_fixed, a_float in zip(slots["ch"], *alphas["ch"]):
            if cand["pv"] == 0 and a_fixed != arith.SENTINEL:
                rc = cfg["region"][cand["region"]]
                entries[cand["region"]].append(
                    (arith.hist_bin(int(a_fixed), rc["offset"], rc["width_shift"]),
                     arith.hist_bin_float(float(a_float), rc["offset"], rc["width_shift"])))
        self._update_histograms(cfg, entries)
        stats = [arith.region_stats(self.bins[r], cfg["region"][r], cfg["chi_scale"])
                 for r in range(REGIONS)]
        stats_float = [arith.region_stats_float(self.bins_float[r], cfg["region"][r],
                                                cfg["chi_scale"]) for r in range(REGIONS)]
        self.stat_seq = seq
        self.stat_valid = True
        for r in range(REGIONS):
            self.stat_regs[r] = {key: stats[r][key]
                                 for key in ("total", "fallback", "floored", "median")}

        # weights and output words
        table = self.banks[cfg["cdf_bank"]]
        words = [c["word"] for c in slots["ch"] if c["pv"] == 1]
        charged_sent = len(words)
        neutrals = []
        cut = 0
        for slot, (cand, a_fixed, a_float) in enumerate(zip(slots["ne"], *alphas["ne"])):
            r = cand["region"]
            rc = cfg["region"][r]
            weight = arith.weight_fixed(int(a_fixed), stats[r], table)
            pt_out = arith.weighted_pt(cand["pt"], weight)
            weight_float = arith.weight_float(float(a_float), stats_float[r], table,
                                              cfg["chi_scale"])
            is_cut = weight < rc["weight_cut"] or pt_out < rc["pt_cut"] or pt_out == 0
            neutrals.append({"slot": slot, "alpha": int(a_fixed), "alpha_float": float(a_float),
                             "region": r, "median": stats[r]["median"], "weight": weight,
                             "pt": cand["pt"], "pt_out": pt_out, "weight_float": weight_float,
                             "pt_out_float": 0.25 * cand["pt"] * weight_float, "cut": is_cut})
            if is_cut:
                cut += 1
            else:
                word = cand["word"] & ~(0xFFFF << 48) & ~0xFFFF
                words.append(word | pt_out | weight << 48)
        neutral_sent = len(words) - charged_sent

        # every count but discards and bad types lands at the retire edge, as if sent
        counts = parsed["counts"]
        retire = dict.fromkeys(COUNTERS, 0)
        retire["EVENTS_IN"] = 1
        retire["EVENTS_OUT"] = 1
        retire["EVENTS_OVERLONG"] = int(parsed["overlong"])
        retire["EVENTS_TRUNCATED"] = int(parsed["truncated"])
        for prefix in ("CH", "NE"):
            retire[prefix + "_IN"] = counts[prefix + "_IN"] - counts[prefix + "_DISCARD"]
            retire[prefix + "_TRUNCATED"] = counts[prefix + "_TRUNCATED"]
            retire[prefix + "_BAD_PHI"] = counts[prefix + "_BAD_PHI"]
        retire["CH_PILEUP"] = sum(1 for c in slots["ch"] if c["pv"] == 0)
        retire["CH_SENT"] = charged_sent
        retire["NE_CUT"] = cut
        retire["NE_SENT"] = neutral_sent
        for name, amount in retire.items():
            self.count(name, amount)

        out_beats = []
        padded = words if words else [0]
        for i in range(0, len(padded), 2):
            low = padded[i]
            high = padded[i + 1] if i + 1 < len(padded) else 0
            out_beats.append(low | high << 64)
        tuser = seq | int(parsed["truncated"]) << 16 | int(parsed["overlong"]) << 17
        return {"seq": seq, "tuser": tuser, "beats": out_beats, "charged_sent": charged_sent,
                "neutral_sent": neutral_sent, "stats": stats, "stats_float": stats_float,
                "neutrals": neutrals, "cfg": cfg, "parsed": parsed, "alphas": alphas,
                "retire": retire, "beat_counts": parsed["beat_counts"]}
