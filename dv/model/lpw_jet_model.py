import math

import numpy as np

from lpw_model_common import (ADDR_APPLY_EVENT, ADDR_ID, ADDR_STATUS, RegisterBlock,
                              check_close, ingest_particles, output_beats)
from lpw_model_common import egress as shared_egress

SLOT_CYCLES = 86
TIME_CLOSE = 85
TIME_CLAIM = 180
TIME_RETIRE = 181
TIME_FIRST_OUT = 182
PHI_HALF_TURN = 720
PHI_TURN = 1440
ETA_MIN = -2048
ETA_MAX = 2047
PT_MAX = 0xFFFF
PHI_UNIT = math.pi / 720

ID_VALUE = 0x4C4A0100

ADDR_CONE_R2 = 0x010
ADDR_SEED_PT = 0x014
ADDR_CONSTITUENT_PT = 0x018
ADDR_SNAPSHOT_SEQ = 0x118
CONE_R2_MASK = 0x1FFFF

STAGED = (ADDR_CONE_R2, ADDR_SEED_PT, ADDR_CONSTITUENT_PT)
READ_ONLY = (ADDR_ID, ADDR_STATUS, ADDR_APPLY_EVENT, ADDR_SNAPSHOT_SEQ)

COUNTERS = {
    "EVENTS_IN": 0x100,
    "EVENTS_OUT": 0x104,
    "EVENTS_DROPPED": 0x108,
    "EVENTS_OVERLONG": 0x10C,
    "EVENTS_TRUNCATED": 0x110,
    "EVENTS_SEEDS_LEFT": 0x114,
    "JETS_FOUND": 0x11C,
    "PARTICLES_IN": 0x120,
    "PARTICLES_BELOW_CUT": 0x124,
    "PARTICLES_TRUNCATED": 0x128,
    "PARTICLES_DISCARDED": 0x12C,
    "PARTICLES_CLUSTERED": 0x130,
    "PARTICLES_UNCLUSTERED": 0x134,
    "JETS_SENT": 0x138,
    "JETS_DROPPED": 0x13C,
}
COUNTER_AT = {address: name for name, address in COUNTERS.items()}
DROP_DEPENDENT = {"EVENTS_OUT", "EVENTS_DROPPED", "JETS_SENT", "JETS_DROPPED"}

# wrap direction of a particle's dphi to its seed
WRAP_NONE = 0
WRAP_UP = 1
WRAP_DOWN = -1

# reciprocal of the centre of each of the 512 intervals of a leading-one normalization
RECIP = [(2**27 + 1025 + 2 * f) // (2 * (1025 + 2 * f)) for f in range(512)]


def default_config():
    return {"cone_r2": 8404, "seed_pt": 20, "constituent_pt": 4}


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def cone_r2_of(radius):
    """cone_r2 of a radius in eta and phi, in (pi/720)^2 units"""
    return int(round((radius / PHI_UNIT) ** 2))


def make_word(pt, eta, phi, upper=0):
    """candidate word, with upper filling the ignored bits 63:39"""
    return (pt & 0xFFFF) | (eta & 0xFFF) << 16 | (phi & 0x7FF) << 28 | (upper & 0x1FFFFFF) << 39


def split_word(word):
    return {"pt": word & 0xFFFF, "eta": signed(word >> 16, 12), "phi": signed(word >> 28, 11)}


def jet_word(pt, eta, phi, count, saturated):
    return ((pt & 0xFFFF) | (eta & 0xFFF) << 16 | (phi & 0x7FF) << 28 | (count & 0xFF) << 39
            | int(saturated) << 47)


def split_jet_word(word):
    return {"pt": word & 0xFFFF, "eta": signed(word >> 16, 12), "phi": signed(word >> 28, 11),
            "count": (word >> 39) & 0xFF, "saturated": (word >> 47) & 1, "zero": word >> 48}


def wrap_difference(value):
    """a phi difference wrapped into [-720, 720)"""
    return (value + PHI_HALF_TURN) % PHI_TURN - PHI_HALF_TURN


def ingest(beats):
    return ingest_particles(beats, split_word, TIME_CLOSE)


def keep(particles, cfg, candidates):
    """the kept list in pt order, and the counts below the cut and truncated"""
    passing = [p for p in particles if p["pt"] >= cfg["constituent_pt"]]
    ordered = sorted(passing, key=lambda p: (-p["pt"], p["arrival"]))
    kept = []
    for p in ordered[:candidates]:
        item = dict(p)
        item["pt_eta"] = p["pt"] * p["eta"]
        item["pt_phi"] = p["pt"] * p["phi"]
        kept.append(item)
    return kept, len(particles) - len(passing), len(passing) - len(kept)


def cone_loop(kept, cfg, jets):
    """seed, members and wrap directions of every iteration, and the flags after the last"""
    pt = np.array([p["pt"] for p in kept], dtype=np.int64)
    eta = np.array([p["eta"] for p in kept], dtype=np.int64)
    phi = np.array([p["phi"] for p in kept], dtype=np.int64)
    unused = np.ones(len(kept), dtype=bool)
    found_jets = []
    for k in range(jets):
        free = np.flatnonzero(unused)
        if len(free) == 0 or pt[free[0]] < cfg["seed_pt"]:
            found_jets.append({"found": False, "index": k})
            continue
        seed = int(free[0])
        deta = eta - eta[seed]
        raw = phi - phi[seed]
        wrap = np.where(raw >= PHI_HALF_TURN, WRAP_DOWN,
                        np.where(raw < -PHI_HALF_TURN, WRAP_UP, WRAP_NONE))
        dphi = raw + PHI_TURN * wrap
        dr2 = deta * deta + dphi * dphi
        inside = unused & (dr2 <= cfg["cone_r2"])
        unused &= ~inside
        members = np.flatnonzero(inside)
        found_jets.append({"found": True, "index": k, "seed": seed,
                           "members": [int(i) for i in members],
                           "wrap": [int(wrap[i]) for i in members],
                           "dphi": [int(dphi[i]) for i in members],
                           "deta": [int(deta[i]) for i in members]})
    free = np.flatnonzero(unused)
    seeds_left = bool(len(free)) and bool(pt[free[0]] >= cfg["seed_pt"])
    clustered = len(kept) - len(free)
    return found_jets, seeds_left, clustered


def jet_sums(kept, jet):
    members = [kept[i] for i in jet["members"]]
    return {"S": sum(p["pt"] for p in members),
            "E": sum(p["pt_eta"] for p in members),
            "F": sum(p["pt_phi"] for p in members),
            "U": sum(p["pt"] for p, w in zip(members, jet["wrap"]) if w == WRAP_UP),
            "D": sum(p["pt"] for p, w in zip(members, jet["wrap"]) if w == WRAP_DOWN),
            "count": len(members)}


def reciprocal_index(total):
    exponent = total.bit_length() - 1
    return exponent, ((total << (22 - exponent)) >> 13) - 512


def jet_axis(sums, seed_eta, seed_phi):
    """the bit-exact jet of one found jet's sums, with every intermediate value"""
    total = sums["S"]
    moment_eta = sums["E"] - seed_eta * total
    moment_phi = sums["F"] - seed_phi * total + PHI_TURN * (sums["U"] - sums["D"])
    exponent, index = reciprocal_index(total)
    recip = RECIP[index]
    half = 1 << (exponent + 15)
    d_eta = (moment_eta * recip + half) >> (exponent + 16)
    d_phi = (moment_phi * recip + half) >> (exponent + 16)
    eta = seed_eta + d_eta
    if not ETA_MIN <= eta <= ETA_MAX:
        raise ValueError("jet eta %d leaves 12 bits" % eta)
    v = seed_phi + d_phi
    if v >= PHI_HALF_TURN:
        phi = v - PHI_TURN
    elif v < -PHI_HALF_TURN:
        phi = v + PHI_TURN
    else:
        phi = v
    if not -PHI_HALF_TURN <= phi < PHI_HALF_TURN:
        raise ValueError("jet phi %d leaves [-720, 719]" % phi)
    pt = min(total, PT_MAX)
    saturated = total > PT_MAX
    return {"moment_eta": moment_eta, "moment_phi": moment_phi, "exponent": exponent,
            "recip_index": index, "recip": recip, "d_eta": d_eta, "d_phi": d_phi, "v": v,
            "eta": eta, "phi": phi, "pt": pt, "saturated": saturated, "count": sums["count"],
            "word": jet_word(pt, eta, phi, sums["count"], saturated)}


def cluster_float(kept, cfg, jets):
    """float64 answer: the same loop in float64 arithmetic, and the weighted means of each jet"""
    pt = np.array([p["pt"] for p in kept], dtype=np.float64)
    eta = np.array([p["eta"] for p in kept], dtype=np.float64)
    phi = np.array([p["phi"] for p in kept], dtype=np.float64)
    unused = np.ones(len(kept), dtype=bool)
    result = []
    for _ in range(jets):
        free = np.flatnonzero(unused)
        if len(free) == 0 or pt[free[0]] < cfg["seed_pt"]:
            result.append(None)
            continue
        seed = free[0]
        deta = eta - eta[seed]
        dphi = np.mod(phi - phi[seed] + 720.0, 1440.0) - 720.0
        inside = unused & (deta * deta + dphi * dphi <= float(cfg["cone_r2"]))
        unused &= ~inside
        total = float(pt[inside].sum())
        result.append({"seed": int(seed), "members": [int(i) for i in np.flatnonzero(inside)],
                       "pt": total, "count": int(inside.sum()),
                       "eta": float((pt[inside] * eta[inside]).sum()) / total,
                       "phi": float(phi[seed]) + float((pt[inside] * dphi[inside]).sum()) / total})
    return result


def rank(found):
    """found jets ordered by full-width pt, highest first, the earlier jet first on a tie"""
    return sorted(found, key=lambda jet: (-jet["sums"]["S"], jet["index"]))


def cluster_event(particles, cfg, candidates, jets):
    """kept list, jets, ranks and counts of one event's particles under one configuration"""
    kept, below_cut, truncated = keep(particles, cfg, candidates)
    loop, seeds_left, clustered = cone_loop(kept, cfg, jets)
    floats = cluster_float(kept, cfg, jets)
    for jet, answer in zip(loop, floats):
        jet["float"] = answer
        if not jet["found"]:
            continue
        seed = kept[jet["seed"]]
        jet["sums"] = jet_sums(kept, jet)
        jet["axis"] = jet_axis(jet["sums"], seed["eta"], seed["phi"])
    found = [jet for jet in loop if jet["found"]]
    ranked = rank(found)
    words = [jet["axis"]["word"] for jet in ranked] + [0] * (jets - len(ranked))
    return {"kept": kept, "below_cut": below_cut, "truncated": truncated, "loop": loop,
            "found": found, "ranked": ranked, "words": words, "seeds_left": seeds_left,
            "clustered": clustered, "unclustered": len(kept) - clustered}


def egress(starts, beats, ready, limit=1000000):
    return shared_egress(starts, beats, ready, TIME_CLAIM, TIME_FIRST_OUT, limit)


class Block(RegisterBlock):
    """transaction model of the seeded-cone jet finder, one call per stimulus record"""

    default_config = staticmethod(default_config)
    counter_names = COUNTERS
    counter_at = COUNTER_AT
    staged_addresses = STAGED
    read_only = READ_ONLY
    id_value = ID_VALUE
    snapshot_seq_address = ADDR_SNAPSHOT_SEQ

    def __init__(self, candidates=128, jets=16):
        if candidates not in (32, 64, 128):
            raise ValueError("CANDIDATES must be 32, 64 or 128")
        if jets % 2 or not 2 <= jets <= 16:
            raise ValueError("JETS must be an even number from 2 to 16")
        self.candidates = candidates
        self.jets = jets
        self.reset_core()

    def _staged_read(self, address):
        if address == ADDR_CONE_R2:
            return self.staged["cone_r2"]
        if address == ADDR_SEED_PT:
            return self.staged["seed_pt"]
        return self.staged["constituent_pt"]

    def _staged_refused(self, address, data):
        if address == ADDR_CONE_R2:
            return not data & CONE_R2_MASK
        if address == ADDR_SEED_PT:
            return not data & 0xFFFF
        return False

    def _staged_write(self, address, data):
        if address == ADDR_CONE_R2:
            self.staged["cone_r2"] = data & CONE_R2_MASK
        elif address == ADDR_SEED_PT:
            self.staged["seed_pt"] = data & 0xFFFF
        else:
            self.staged["constituent_pt"] = data & 0xFFFF

    # events

    def event(self, beats, complete=True, dropped=False):
        """one input event; returns its result, or None for an event cut off by a reset"""
        seq, cfg = self._start_event()
        parsed = ingest(beats)
        if not check_close(parsed, beats, complete, TIME_CLOSE):
            return None

        done = cluster_event(parsed["particles"], cfg, self.candidates, self.jets)
        for _, amount in parsed["discarded"]:
            self.count("PARTICLES_IN", amount)
            self.count("PARTICLES_DISCARDED", amount)

        found = len(done["found"])
        retire = dict.fromkeys(COUNTERS, 0)
        retire["EVENTS_IN"] = 1
        retire["EVENTS_DROPPED" if dropped else "EVENTS_OUT"] = 1
        retire["EVENTS_OVERLONG"] = int(parsed["overlong"])
        retire["EVENTS_TRUNCATED"] = int(done["truncated"] > 0)
        retire["EVENTS_SEEDS_LEFT"] = int(done["seeds_left"])
        retire["JETS_FOUND"] = found
        retire["PARTICLES_IN"] = len(parsed["particles"])
        retire["PARTICLES_BELOW_CUT"] = done["below_cut"]
        retire["PARTICLES_TRUNCATED"] = done["truncated"]
        retire["PARTICLES_CLUSTERED"] = done["clustered"]
        retire["PARTICLES_UNCLUSTERED"] = done["unclustered"]
        retire["JETS_DROPPED" if dropped else "JETS_SENT"] = found
        for name, amount in retire.items():
            self.count(name, amount)

        tuser = (seq | int(done["truncated"] > 0) << 16 | int(parsed["overlong"]) << 17
                 | int(done["seeds_left"]) << 18)
        result = dict(done)
        result.update({"seq": seq, "cfg": cfg, "overlong": parsed["overlong"],
                       "particles_in": len(parsed["particles"]),
                       "discarded": parsed["discarded"], "last_cycle": parsed["last_cycle"],
                       "tuser": tuser, "beats": output_beats(done["words"], tuser),
                       "retire": retire, "dropped": dropped})
        return result
