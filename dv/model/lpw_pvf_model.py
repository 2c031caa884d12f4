import lpw_pvf_arith as arith
from lpw_model_common import (ADDR_APPLY_EVENT, ADDR_ID, ADDR_STATUS, RegisterBlock,
                              beat_cycles, beat_words, check_close)

SLOT_CYCLES = 86
TIME_CLOSE = 85
TIME_RETIRE = 166
PV_BIT = 42

ID_VALUE = 0x4C560100

ADDR_HIST = 0x010
ADDR_WINDOW = 0x014
ADDR_TRACK_CUT = 0x018
ADDR_PT_SATURATION = 0x01C
ADDR_MIN_SUM = 0x020
ADDR_REGIONS = 0x024
ADDR_ETA_BOUND01 = 0x028
ADDR_ETA_BOUND2 = 0x02C
ADDR_DZ_CUT01 = 0x030
ADDR_DZ_CUT23 = 0x034
ADDR_VERTEX_EVENT = 0x040
ADDR_VERTEX = 0x044
ADDR_VERTEX_SUM = 0x048
ADDR_SNAPSHOT_SEQ = 0x118

STAGED = (ADDR_HIST, ADDR_WINDOW, ADDR_TRACK_CUT, ADDR_PT_SATURATION, ADDR_MIN_SUM,
          ADDR_REGIONS, ADDR_ETA_BOUND01, ADDR_ETA_BOUND2, ADDR_DZ_CUT01, ADDR_DZ_CUT23)
READ_ONLY = (ADDR_ID, ADDR_STATUS, ADDR_APPLY_EVENT, ADDR_VERTEX_EVENT, ADDR_VERTEX,
             ADDR_VERTEX_SUM, ADDR_SNAPSHOT_SEQ)

COUNTERS = {
    "EVENTS_IN": 0x100,
    "EVENTS_OUT": 0x104,
    "EVENTS_DROPPED": 0x108,
    "EVENTS_OVERLONG": 0x10C,
    "EVENTS_TRUNCATED": 0x110,
    "EVENTS_NO_VERTEX": 0x114,
    "TRACKS_IN": 0x120,
    "TRACKS_TRUNCATED": 0x124,
    "TRACKS_DISCARDED": 0x128,
    "TRACKS_FILLED": 0x12C,
    "TRACKS_OUTSIDE": 0x130,
    "TRACKS_FLAGGED": 0x134,
    "TRACKS_SENT": 0x138,
    "TRACKS_DROPPED": 0x13C,
}
COUNTER_AT = {address: name for name, address in COUNTERS.items()}
DROP_DEPENDENT = {"EVENTS_OUT", "EVENTS_DROPPED", "TRACKS_SENT", "TRACKS_DROPPED"}


def default_config():
    return {"offset": -2048, "width_shift": 4, "window": 3, "quality_cut": 1, "pt_cut": 8,
            "pt_saturation": 400, "min_sum": 40, "region_last": 0,
            "eta_bound": [344, 573, 688], "dz_cut": [80, 120, 160, 200]}


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def make_track(pt, eta, z0, quality=7, phi=0, ptype=1, pv=0, reserved=0, top=0):
    return ((pt & 0xFFFF) | (eta & 0xFFF) << 16 | (phi & 0x7FF) << 28 | (ptype & 7) << 39
            | (pv & 1) << 42 | (quality & 7) << 43 | (reserved & 3) << 46 | (z0 & 0xFFF) << 48
            | (top & 0xF) << 60)


def split_track(word):
    return {"pt": word & 0xFFFF, "eta": signed(word >> 16, 12), "phi": signed(word >> 28, 11),
            "type": (word >> 39) & 7, "pv": (word >> PV_BIT) & 1, "quality": (word >> 43) & 7,
            "z0": signed(word >> 48, 12), "word": word}


def ingest(beats, tracks):
    """stored tracks, flags, counts and discarded beats of one event's beats"""
    stored = []
    tracks_in = 0
    truncated = 0
    discarded = []
    closed = False
    last_cycle = 0
    for number, (cycle, (_, last, data)) in enumerate(zip(beat_cycles(beats), beats)):
        last_cycle = cycle
        words = beat_words(data)
        if cycle > TIME_CLOSE:
            discarded.append((number, len(words)))
        else:
            for word in words:
                tracks_in += 1
                if len(stored) < tracks:
                    stored.append(word)
                else:
                    truncated += 1
        if last:
            closed = number == len(beats) - 1
            break
    return {"stored": stored, "tracks_in": tracks_in, "truncated": truncated,
            "discarded": discarded, "closed": closed, "last_cycle": last_cycle,
            "overlong": last_cycle > TIME_CLOSE}


def vertex_beat(vertex, filled, flagged):
    low = (vertex["z0"] & 0xFFFF) << 16 | (vertex["peak_bin"] & 0xFF) << 32 | int(
        vertex["valid"]) << 40
    high = (vertex["sum"] & 0x7FFFFF) << 16 | (filled & 0xFF) << 40 | (flagged & 0xFF) << 48
    return low | high << 64


def find_vertex(stored, cfg, bins):
    """histogram, peak, vertex and pv flags of one event's stored tracks"""
    hist = [0] * bins
    filled = 0
    outside = 0
    fields = [split_track(word) for word in stored]
    for track in fields:
        if not arith.passes(track["pt"], track["quality"], cfg):
            continue
        index = arith.bin_index(track["z0"], cfg["offset"], cfg["width_shift"])
        if 0 <= index < bins:
            hist[index] += arith.weight(track["pt"], cfg)
            filled += 1
        else:
            outside += 1
    start, _, captured = arith.peak(hist, cfg["window"])
    vertex = arith.vertex(start, captured, cfg)
    z_float = arith.vertex_float(start, captured, cfg)
    flags = [bool(arith.flag(t["z0"], t["quality"], t["eta"], vertex, cfg)) for t in fields]
    return {"hist": hist, "filled": filled, "outside": outside, "vertex": vertex,
            "z_float": z_float, "flags": flags}


class Block(RegisterBlock):
    """transaction model of the primary-vertex finder, one call per stimulus record"""

    default_config = staticmethod(default_config)
    counter_names = COUNTERS
    counter_at = COUNTER_AT
    staged_addresses = STAGED
    read_only = READ_ONLY
    id_value = ID_VALUE
    snapshot_seq_address = ADDR_SNAPSHOT_SEQ

    def __init__(self, tracks=128, bins=256):
        if tracks % 8 or not 16 <= tracks <= 128:
            raise ValueError("TRACKS must be a multiple of 8 from 16 to 128")
        if bins & (bins - 1) or not 64 <= bins <= 256:
            raise ValueError("BINS must be a power of two from 64 to 256")
        self.tracks = tracks
        self.bins = bins
        self.reset_core()

    def reset_core(self):
        super().reset_core()
        self.vertex_regs = (0, 0, 0)

    # configuration registers

    def _staged_read(self, address):
        cfg = self.staged
        if address == ADDR_HIST:
            return (cfg["offset"] & 0xFFF) | cfg["width_shift"] << 16
        if address == ADDR_WINDOW:
            return cfg["window"]
        if address == ADDR_TRACK_CUT:
            return cfg["quality_cut"] | cfg["pt_cut"] << 16
        if address == ADDR_PT_SATURATION:
            return cfg["pt_saturation"]
        if address == ADDR_MIN_SUM:
            return cfg["min_sum"]
        if address == ADDR_REGIONS:
            return cfg["region_last"]
        if address == ADDR_ETA_BOUND01:
            return cfg["eta_bound"][0] | cfg["eta_bound"][1] << 16
        if address == ADDR_ETA_BOUND2:
            return cfg["eta_bound"][2]
        if address == ADDR_DZ_CUT01:
            return cfg["dz_cut"][0] | cfg["dz_cut"][1] << 16
        return cfg["dz_cut"][2] | cfg["dz_cut"][3] << 16

    def _staged_refused(self, address, data):
        if address == ADDR_WINDOW:
            return not 1 <= data & 0xF <= 8
        if address == ADDR_HIST:
            return (data >> 16) & 7 > arith.max_width_shift(self.bins)
        return False

    def _staged_write(self, address, data):
        cfg = self.staged
        if address == ADDR_HIST:
            cfg["offset"] = signed(data, 12)
            cfg["width_shift"] = (data >> 16) & 7
        elif address == ADDR_WINDOW:
            cfg["window"] = data & 0xF
        elif address == ADDR_TRACK_CUT:
            cfg["quality_cut"] = data & 7
            cfg["pt_cut"] = (data >> 16) & 0xFFFF
        elif address == ADDR_PT_SATURATION:
            cfg["pt_saturation"] = data & 0xFFFF
        elif address == ADDR_MIN_SUM:
            cfg["min_sum"] = data & 0x7FFFFF
        elif address == ADDR_REGIONS:
            cfg["region_last"] = data & 3
        elif address == ADDR_ETA_BOUND01:
            cfg["eta_bound"][0] = data & 0xFFF
            cfg["eta_bound"][1] = (data >> 16) & 0xFFF
        elif address == ADDR_ETA_BOUND2:
            cfg["eta_bound"][2] = data & 0xFFF
        elif address == ADDR_DZ_CUT01:
            cfg["dz_cut"][0] = data & 0xFFFF
            cfg["dz_cut"][1] = (data >> 16) & 0xFFFF
        else:
            cfg["dz_cut"][2] = data & 0xFFFF
            cfg["dz_cut"][3] = (data >> 16) & 0xFFFF

    def _status_read(self, address):
        self._require_drained("a vertex register read")
        return self.vertex_regs[(address - ADDR_VERTEX_EVENT) >> 2]

    # events

    def event(self, beats, complete=True):
        """one input event; returns its result, or None for an event cut off by a reset"""
        seq, cfg = self._start_event()
        parsed = ingest(beats, self.tracks)
        if not check_close(parsed, beats, complete, TIME_CLOSE):
            return None

        found = find_vertex(parsed["stored"], cfg, self.bins)
        vertex = found["vertex"]
        words = [(word & ~(1 << PV_BIT)) | int(flag) << PV_BIT
                 for word, flag in zip(parsed["stored"], found["flags"])]
        flagged = sum(found["flags"])
        for _, amount in parsed["discarded"]:
            self.count("TRACKS_IN", amount)
            self.count("TRACKS_DISCARDED", amount)

        # every count but the discards lands at the retire edge, as if sent
        retire = dict.fromkeys(COUNTERS, 0)
        retire["EVENTS_IN"] = 1
        retire["EVENTS_OUT"] = 1
        retire["EVENTS_OVERLONG"] = int(parsed["overlong"])
        retire["EVENTS_TRUNCATED"] = int(parsed["truncated"] > 0)
        retire["EVENTS_NO_VERTEX"] = int(not vertex["valid"])
        retire["TRACKS_IN"] = parsed["tracks_in"]
        retire["TRACKS_TRUNCATED"] = parsed["truncated"]
        retire["TRACKS_FILLED"] = found["filled"]
        retire["TRACKS_OUTSIDE"] = found["outside"]
        retire["TRACKS_FLAGGED"] = flagged
        retire["TRACKS_SENT"] = len(words)
        for name, amount in retire.items():
            self.count(name, amount)
        self.vertex_regs = (seq | 1 << 16,
                            (vertex["z0"] & 0xFFFF) | vertex["peak_bin"] << 16
                            | int(vertex["valid"]) << 24,
                            vertex["sum"] | flagged << 24)

        tuser = seq | int(parsed["truncated"] > 0) << 16 | int(parsed["overlong"]) << 17
        out_beats = [(vertex_beat(vertex, found["filled"], flagged), tuser | 1 << 18)]
        for i in range(0, len(words), 2):
            high = words[i + 1] if i + 1 < len(words) else 0
            out_beats.append((words[i] | high << 64, tuser))
        return {"seq": seq, "cfg": cfg, "truncated": parsed["truncated"] > 0,
                "overlong": parsed["overlong"], "tracks_in": parsed["tracks_in"],
                "tracks_truncated": parsed["truncated"], "filled": found["filled"],
                "outside": found["outside"], "flagged": flagged, "vertex": vertex,
                "z_float": found["z_float"], "hist": found["hist"], "words": words,
                "beats": out_beats, "discarded": parsed["discarded"],
                "last_cycle": parsed["last_cycle"], "retire": retire}
