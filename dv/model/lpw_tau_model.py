import math

import numpy as np

from lpw_model_common import (ADDR_APPLY_EVENT, ADDR_ID, ADDR_STATUS, COUNTER_MASK,
                              RegisterBlock, beat_cycles, check_close, ingest_particles,
                              output_beats)
from lpw_model_common import egress as shared_egress

SLOT_CYCLES = 86
TIME_CLOSE = 85
TIME_SWAP = 90
TIME_CLAIM = 172
TIME_RETIRE = 173
TIME_FIRST_OUT = 174
LATENCY_LIMIT = 180
PARTICLE_MASK = (1 << 43) - 1
PHI_HALF_TURN = 720
PHI_TURN = 1440
ETA_MIN = -2048
ETA_MAX = 2047
PT_MAX = 0xFFFF
PHI_UNIT = math.pi / 720
GEV_PER_UNIT = 0.25
PRONGS_MAX = 7
FRACTION_SCALE = 256

# particle types of the candidate word
CHARGED_HADRON = 1
ELECTRON = 2
MUON = 3
NEUTRAL_HADRON = 4
PHOTON = 5
CHARGED_TYPES = (CHARGED_HADRON, ELECTRON, MUON)
LEGAL_TYPES = (CHARGED_HADRON, ELECTRON, MUON, NEUTRAL_HADRON, PHOTON)
GROUPS = ("electron", "muon", "photon")
GROUP_OF_TYPE = {ELECTRON: "electron", MUON: "muon", PHOTON: "photon"}

ID_VALUE = 0x4C540100

ADDR_PARTICLE_PT = 0x010
ADDR_SEED_TYPES = 0x014
ADDR_SEED_PT = 0x018
ADDR_TAU_INNER = 0x01C
ADDR_TAU_OUTER = 0x020
ADDR_TAU_FRACTION = 0x024
GROUP_BASE = {"electron": 0x030, "muon": 0x040, "photon": 0x050}
ADDR_SNAPSHOT_SEQ = 0x114

PT_MASK = 0xFFFF
RADIUS_MASK = 0x1FFFF
FRACTION_MASK = 0xFF
SEED_TYPES_MASK = 0x3E
ENABLE_BIT = 16


def staged_layout():
    """fields of every staged register, as (name, shift, mask)"""
    layout = {
        ADDR_PARTICLE_PT: (("particle_pt", 0, PT_MASK),),
        ADDR_SEED_TYPES: (("seed_types", 0, SEED_TYPES_MASK),),
        ADDR_SEED_PT: (("seed_pt", 0, PT_MASK),),
        ADDR_TAU_INNER: (("tau_inner", 0, RADIUS_MASK),),
        ADDR_TAU_OUTER: (("tau_outer", 0, RADIUS_MASK),),
        ADDR_TAU_FRACTION: (("tau_fraction", 0, FRACTION_MASK),),
    }
    for group, base in GROUP_BASE.items():
        layout[base] = ((group + "_pt", 0, PT_MASK), (group + "_enable", ENABLE_BIT, 1))
        layout[base + 0x4] = ((group + "_inner", 0, RADIUS_MASK),)
        layout[base + 0x8] = ((group + "_outer", 0, RADIUS_MASK),)
        layout[base + 0xC] = ((group + "_fraction", 0, FRACTION_MASK),)
    return layout


STAGED_LAYOUT = staged_layout()
STAGED = tuple(sorted(STAGED_LAYOUT))
FIELD_ADDRESS = {field: address for address, fields in STAGED_LAYOUT.items()
                 for field, _, _ in fields}
READ_ONLY = (ADDR_ID, ADDR_STATUS, ADDR_APPLY_EVENT, ADDR_SNAPSHOT_SEQ)

# counter slots from 0x100, slot 5 holding SNAPSHOT_SEQ
SLOT_NAMES = (
    "EVENTS_IN", "EVENTS_OUT", "EVENTS_DROPPED", "EVENTS_OVERLONG", "EVENTS_TRUNCATED",
    "SNAPSHOT_SEQ", "PARTICLES_IN", "PARTICLES_BELOW_CUT", "PARTICLES_TRUNCATED",
    "PARTICLES_DISCARDED", "PARTICLES_STORED", "SEEDS_IN", "SEEDS_TRUNCATED", "TAUS",
    "SEEDS_CLEANED", "TAUS_SENT", "TAUS_DROPPED", "TAUS_ISOLATED", "TARGETS_IN",
    "TARGETS_TRUNCATED", "TARGETS_SENT", "TARGETS_DROPPED", "TARGETS_ISOLATED")
COUNTERS = {name: 0x100 + 4 * slot for slot, name in enumerate(SLOT_NAMES)
            if name != "SNAPSHOT_SEQ"}
COUNTER_AT = {address: name for name, address in COUNTERS.items()}
DROP_DEPENDENT = {"EVENTS_OUT", "EVENTS_DROPPED", "TAUS_SENT", "TAUS_DROPPED", "TARGETS_SENT",
                  "TARGETS_DROPPED"}

# every snapshot holds these, modulo 2^32
BALANCES = (
    ("EVENTS_IN", ("EVENTS_OUT", "EVENTS_DROPPED")),
    ("PARTICLES_IN", ("PARTICLES_BELOW_CUT", "PARTICLES_TRUNCATED", "PARTICLES_DISCARDED",
                      "PARTICLES_STORED")),
    ("SEEDS_IN", ("SEEDS_TRUNCATED", "TAUS", "SEEDS_CLEANED")),
    ("TAUS", ("TAUS_SENT", "TAUS_DROPPED")),
    ("TARGETS_IN", ("TARGETS_TRUNCATED", "TARGETS_SENT", "TARGETS_DROPPED")),
)


def default_config():
    cfg = {"particle_pt": 4, "seed_types": 0x02, "seed_pt": 20, "tau_inner": 525,
           "tau_outer": 8404, "tau_fraction": 64}
    for group, pt, inner, fraction in (("electron", 40, 47, 26), ("muon", 20, 5, 51),
                                       ("photon", 40, 47, 26)):
        cfg.update({group + "_enable": 1, group + "_pt": pt, group + "_inner": inner,
                    group + "_outer": 8404, group + "_fraction": fraction})
    return cfg


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def radius_of(radius):
    """a cone radius in eta and phi as a squared radius in (pi/720)^2 units"""
    return int(round((radius / PHI_UNIT) ** 2))


def make_word(pt, eta, phi, kind=CHARGED_HADRON, pv=0, upper=0):
    """candidate word, with upper filling the ignored bits 63:43"""
    return ((pt & 0xFFFF) | (eta & 0xFFF) << 16 | (phi & 0x7FF) << 28 | (kind & 7) << 39
            | (pv & 1) << 42 | (upper & 0x1FFFFF) << 43)


def split_word(word):
    return {"pt": word & 0xFFFF, "eta": signed(word >> 16, 12), "phi": signed(word >> 28, 11),
            "kind": (word >> 39) & 7, "pv": (word >> 42) & 1, "bits": word & PARTICLE_MASK}


def tau_word(pt_full, eta, phi, prongs, isolated, iso_full):
    return (min(pt_full, PT_MAX) | (eta & 0xFFF) << 16 | (phi & 0x7FF) << 28 | prongs << 39
            | int(isolated) << 42 | int(pt_full > PT_MAX) << 43 | int(iso_full > PT_MAX) << 44
            | min(iso_full, PT_MAX) << 48)


def split_tau_word(word):
    return {"pt": word & 0xFFFF, "eta": signed(word >> 16, 12), "phi": signed(word >> 28, 11),
            "prongs": (word >> 39) & 7, "isolated": (word >> 42) & 1,
            "pt_saturated": (word >> 43) & 1, "isolation_saturated": (word >> 44) & 1,
            "zero": (word >> 45) & 7, "isolation": word >> 48}


def target_word(bits, isolated, iso_full):
    return ((bits & PARTICLE_MASK) | int(isolated) << 43 | int(iso_full > PT_MAX) << 44
            | min(iso_full, PT_MAX) << 48)


def split_target_word(word):
    fields = split_word(word & PARTICLE_MASK)
    fields.update({"isolated": (word >> 43) & 1, "isolation_saturated": (word >> 44) & 1,
                   "zero": (word >> 45) & 7, "isolation": word >> 48})
    return fields


def wrap_dphi(raw):
    """the phi difference rule of the specification, for any 12-bit raw difference"""
    if raw >= PHI_HALF_TURN:
        return raw - PHI_TURN
    if raw < -PHI_HALF_TURN:
        return raw + PHI_TURN
    return raw


def dr2_of(centre, particle):
    deta = particle["eta"] - centre["eta"]
    dphi = wrap_dphi(particle["phi"] - centre["phi"])
    return deta * deta + dphi * dphi


def ingest(beats):
    return ingest_particles(beats, split_word, TIME_CLOSE)


def store(particles, cfg, capacity):
    """the stored particles by slot, and the counts below the cut and truncated"""
    passing = [p for p in particles if p["pt"] >= cfg["particle_pt"]]
    stored = []
    for slot, p in enumerate(passing[:capacity]):
        item = dict(p)
        item["slot"] = slot
        stored.append(item)
    return stored, len(particles) - len(passing), len(passing) - len(stored)


def is_seed(p, cfg):
    return bool((cfg["seed_types"] & SEED_TYPES_MASK) >> p["kind"] & 1) and \
        p["pt"] >= cfg["seed_pt"]


def target_group(p, cfg):
    """the target group of a stored particle, or None when it is no target candidate"""
    group = GROUP_OF_TYPE.get(p["kind"])
    if group is None or not cfg[group + "_enable"] or p["pt"] < cfg[group + "_pt"]:
        return None
    return group


def first_by_pt(candidates, size):
    """the first size candidates by pt, highest first, equal pt in slot order"""
    ordered = sorted(candidates, key=lambda p: (-p["pt"], p["slot"]))
    return ordered[:size], len(ordered) - min(len(ordered), size)


def dr2_row(centre, eta, phi):
    """dr2 from one centre to every stored particle, with the wrapped phi difference"""
    deta = eta - centre["eta"]
    raw = phi - centre["phi"]
    dphi = np.where(raw >= PHI_HALF_TURN, raw - PHI_TURN,
                    np.where(raw < -PHI_HALF_TURN, raw + PHI_TURN, raw))
    return deta * deta + dphi * dphi


def cone_sums(dr2, inner, outer, pt, charged):
    inside = dr2 <= inner
    annulus = (dr2 > inner) & (dr2 <= outer)
    return {"inner_pt": int(pt[inside].sum()), "charged": int(charged[inside].sum()),
            "annulus_pt": int(pt[annulus].sum()),
            "inner": [int(i) for i in np.flatnonzero(inside)],
            "annulus": [int(i) for i in np.flatnonzero(annulus)]}


def find_taus(stored, seeds, cfg):
    """every seed of the seed list, cleaned or a tau, with its sums and tau word"""
    eta = np.array([p["eta"] for p in stored], dtype=np.int64)
    phi = np.array([p["phi"] for p in stored], dtype=np.int64)
    pt = np.array([p["pt"] for p in stored], dtype=np.int64)
    charged = np.array([p["kind"] in CHARGED_TYPES for p in stored], dtype=np.int64)
    inner = cfg["tau_inner"]
    result = []
    for k, seed in enumerate(seeds):
        cleaner = next((t["index"] for t in result if t["tau"]
                        and dr2_of(t["seed"], seed) <= inner), None)
        entry = {"index": k, "seed": seed, "tau": cleaner is None, "cleaned_by": cleaner}
        if cleaner is None:
            sums = cone_sums(dr2_row(seed, eta, phi), inner, cfg["tau_outer"], pt, charged)
            pt_full = sums["inner_pt"]
            iso_full = sums["annulus_pt"]
            prongs = min(PRONGS_MAX, sums["charged"])
            isolated = iso_full * FRACTION_SCALE <= cfg["tau_fraction"] * pt_full
            entry.update({"sums": sums, "pt_full": pt_full, "iso_full": iso_full,
                          "prongs": prongs, "isolated": isolated,
                          "word": tau_word(pt_full, seed["eta"], seed["phi"], prongs, isolated,
                                           iso_full)})
        result.append(entry)
    return result


def find_targets(stored, targets, cfg):
    """isolation of every target of the target list, with its target word"""
    eta = np.array([p["eta"] for p in stored], dtype=np.int64)
    phi = np.array([p["phi"] for p in stored], dtype=np.int64)
    pt = np.array([p["pt"] for p in stored], dtype=np.int64)
    charged = np.zeros(len(stored), dtype=np.int64)
    result = []
    for m, target in enumerate(targets):
        group = target["group"]
        sums = cone_sums(dr2_row(target, eta, phi), cfg[group + "_inner"], cfg[group + "_outer"],
                         pt, charged)
        iso_full = sums["annulus_pt"]
        isolated = iso_full * FRACTION_SCALE <= cfg[group + "_fraction"] * target["pt"]
        result.append({"index": m, "target": target, "group": group, "sums": sums,
                       "iso_full": iso_full, "isolated": isolated,
                       "word": target_word(target["bits"], isolated, iso_full)})
    return result


def rank(taus):
    """taus by full-width pt, highest first, the earlier seed first on a tie"""
    return sorted(taus, key=lambda tau: (-tau["pt_full"], tau["index"]))


def float_event(particles, cfg, capacity, list_size):
    """float64 answer from the particles of an event's window: pt, sums and isolation ratios
    in GeV, every cone decided on dr2 in (pi/720)^2 units, which float64 holds exactly"""
    gev = np.array([p["pt"] for p in particles], dtype=np.float64) * GEV_PER_UNIT
    keep = np.flatnonzero(gev >= cfg["particle_pt"] * GEV_PER_UNIT)[:capacity]
    gev = gev[keep]
    eta = np.array([particles[i]["eta"] for i in keep], dtype=np.float64)
    phi = np.array([particles[i]["phi"] for i in keep], dtype=np.float64)
    kind = np.array([particles[i]["kind"] for i in keep], dtype=np.int64)
    bits = [particles[i]["bits"] for i in keep]

    def dr2(c):
        dphi = np.mod(phi - phi[c] + 720.0, 1440.0) - 720.0
        return (eta - eta[c]) ** 2 + dphi ** 2

    def first(mask):
        order = sorted(np.flatnonzero(mask), key=lambda i: (-gev[i], i))
        return order[:list_size], len(order) > list_size

    seed_ok = ((cfg["seed_types"] & SEED_TYPES_MASK) >> kind) & 1 == 1
    seeds, seeds_truncated = first(seed_ok & (gev >= cfg["seed_pt"] * GEV_PER_UNIT))
    inner = float(cfg["tau_inner"])
    outer = float(cfg["tau_outer"])
    charged = np.array([k in CHARGED_TYPES for k in kind], dtype=bool)
    taus = []
    for k, s in enumerate(seeds):
        if any(dr2(t["centre"])[s] <= inner for t in taus):
            continue
        distance = dr2(s)
        inside = distance <= inner
        annulus = (distance > inner) & (distance <= outer)
        pt = float(gev[inside].sum())
        iso = float(gev[annulus].sum())
        taus.append({"index": k, "centre": s, "pt": pt, "isolation": iso,
                     "ratio": iso / pt, "prongs": min(int(charged[inside].sum()), PRONGS_MAX),
                     "eta": int(eta[s]), "phi": int(phi[s])})
    for tau in taus:
        tau["isolated"] = tau["ratio"] <= cfg["tau_fraction"] / FRACTION_SCALE
    taus.sort(key=lambda tau: (-tau["pt"], tau["index"]))

    target_ok = np.zeros(len(keep), dtype=bool)
    for kind_value, group in GROUP_OF_TYPE.items():
        if cfg[group + "_enable"]:
            target_ok |= (kind == kind_value) & (gev >= cfg[group + "_pt"] * GEV_PER_UNIT)
    chosen, targets_truncated = first(target_ok)
    targets = []
    for c in chosen:
        group = GROUP_OF_TYPE[int(kind[c])]
        distance = dr2(c)
        annulus = (distance > cfg[group + "_inner"]) & (distance <= cfg[group + "_outer"])
        iso = float(gev[annulus].sum())
        ratio = iso / float(gev[c])
        targets.append({"bits": bits[c], "isolation": iso, "ratio": ratio,
                        "isolated": ratio <= cfg[group + "_fraction"] / FRACTION_SCALE})
    return {"stored": len(keep), "taus": taus, "targets": targets,
            "seeds_truncated": seeds_truncated, "targets_truncated": targets_truncated}


def units_of(gev):
    """a float64 pt in GeV as 0.25 GeV units, saturated as a 16-bit field, with its flag"""
    value = gev / GEV_PER_UNIT
    return int(min(value, PT_MAX)), int(value > PT_MAX)


def compare_float(result, answer):
    """fields of the bit-exact result that differ from the float64 answer, as text"""
    errors = []
    if answer["stored"] != len(result["stored"]):
        errors.append("stored %d, float64 %d" % (len(result["stored"]), answer["stored"]))
    if (answer["seeds_truncated"], answer["targets_truncated"]) != (
            result["seeds_truncated"] > 0, result["targets_truncated"] > 0):
        errors.append("truncation flags differ from float64")
    if len(answer["taus"]) != len(result["ranked"]):
        errors.append("%d taus, float64 %d" % (len(result["ranked"]), len(answer["taus"])))
    for position, (tau, expect) in enumerate(zip(result["ranked"], answer["taus"])):
        fields = split_tau_word(tau["word"])
        pt, pt_saturated = units_of(expect["pt"])
        isolation, isolation_saturated = units_of(expect["isolation"])
        wanted = {"pt": pt, "eta": expect["eta"], "phi": expect["phi"],
                  "prongs": expect["prongs"], "isolated": int(expect["isolated"]),
                  "pt_saturated": pt_saturated, "isolation_saturated": isolation_saturated,
                  "zero": 0, "isolation": isolation}
        for name, value in wanted.items():
            if fields[name] != value:
                errors.append("tau %d %s %d, float64 %d" % (position, name, fields[name], value))
    if len(answer["targets"]) != len(result["targets"]):
        errors.append("%d targets, float64 %d" % (len(result["targets"]),
                                                  len(answer["targets"])))
    for position, (target, expect) in enumerate(zip(result["targets"], answer["targets"])):
        fields = split_target_word(target["word"])
        isolation, isolation_saturated = units_of(expect["isolation"])
        wanted = {"bits": expect["bits"], "isolated": int(expect["isolated"]),
                  "isolation_saturated": isolation_saturated, "zero": 0,
                  "isolation": isolation}
        for name, value in wanted.items():
            if fields[name] != value:
                errors.append("target %d %s %d, float64 %d" % (position, name, fields[name],
                                                               value))
    return errors


def find_event(particles, cfg, capacity, list_size):
    """stored particles, lists, taus, targets, output words and counts of one event's
    particles under one configuration"""
    stored, below_cut, truncated = store(particles, cfg, capacity)
    seed_candidates = [p for p in stored if is_seed(p, cfg)]
    target_candidates = []
    for p in stored:
        group = target_group(p, cfg)
        if group is not None:
            item = dict(p)
            item["group"] = group
            target_candidates.append(item)
    seeds, seeds_truncated = first_by_pt(seed_candidates, list_size)
    targets, targets_truncated = first_by_pt(target_candidates, list_size)
    loop = find_taus(stored, seeds, cfg)
    found = [entry for entry in loop if entry["tau"]]
    ranked = rank(found)
    isolation = find_targets(stored, targets, cfg)
    tau_words = [tau["word"] for tau in ranked] + [0] * (list_size - len(ranked))
    target_words = [t["word"] for t in isolation] + [0] * (list_size - len(isolation))
    return {"stored": stored, "below_cut": below_cut, "truncated": truncated,
            "seed_candidates": len(seed_candidates), "seeds": seeds,
            "seeds_truncated": seeds_truncated, "target_candidates": len(target_candidates),
            "target_list": targets, "targets_truncated": targets_truncated, "loop": loop,
            "found": found, "ranked": ranked, "cleaned": len(loop) - len(found),
            "taus_isolated": sum(1 for tau in found if tau["isolated"]),
            "targets": isolation,
            "targets_isolated": sum(1 for t in isolation if t["isolated"]),
            "tau_words": tau_words, "target_words": target_words,
            "words": tau_words + target_words}


def balance_errors(counters):
    """the balances that a set of counter values breaks, as text"""
    errors = []
    for total, parts in BALANCES:
        if counters[total] != sum(counters[name] for name in parts) & COUNTER_MASK:
            errors.append("%s != %s" % (total, " + ".join(parts)))
    return errors


def egress(starts, beats, ready, limit=1000000):
    return shared_egress(starts, beats, ready, TIME_CLAIM, TIME_FIRST_OUT, limit)


def event_starts(events):
    """cycle 0 of back-to-back events, each given as (idle, beats), with the input always
    taken but for the pacing of first beats"""
    starts = []
    free = 0
    for idle, beats in events:
        start = free + idle
        if starts:
            start = max(start, starts[-1] + SLOT_CYCLES)
        starts.append(start)
        free = start + beat_cycles(beats)[-1] + 1
    return starts


class Block(RegisterBlock):
    """transaction model of the tau and isolation engine, one call per stimulus record"""

    default_config = staticmethod(default_config)
    counter_names = COUNTERS
    counter_at = COUNTER_AT
    staged_addresses = STAGED
    read_only = READ_ONLY
    id_value = ID_VALUE
    snapshot_seq_address = ADDR_SNAPSHOT_SEQ

    def __init__(self, particles=128, list_size=16):
        if particles not in (32, 64, 128):
            raise ValueError("PARTICLES must be 32, 64 or 128")
        if list_size not in (4, 8, 16):
            raise ValueError("LIST must be 4, 8 or 16")
        self.particles = particles
        self.list_size = list_size
        self.reset_core()

    def _staged_read(self, address):
        return sum(self.staged[name] << shift for name, shift, _ in STAGED_LAYOUT[address])

    def _staged_write(self, address, data):
        for name, shift, mask in STAGED_LAYOUT[address]:
            self.staged[name] = (data >> shift) & mask

    # events

    def event(self, beats, complete=True, dropped=False):
        """one input event; returns its result, or None for an event cut off by a reset"""
        seq, cfg = self._start_event()
        parsed = ingest(beats)
        if not check_close(parsed, beats, complete, TIME_CLOSE):
            return None

        done = find_event(parsed["particles"], cfg, self.particles, self.list_size)
        answer = float_event(parsed["particles"], cfg, self.particles, self.list_size)
        for _, amount in parsed["discarded"]:
            self.count("PARTICLES_IN", amount)
            self.count("PARTICLES_DISCARDED", amount)

        taus = len(done["found"])
        kept_targets = len(done["targets"])
        retire = dict.fromkeys(COUNTERS, 0)
        retire["EVENTS_IN"] = 1
        retire["EVENTS_DROPPED" if dropped else "EVENTS_OUT"] = 1
        retire["EVENTS_OVERLONG"] = int(parsed["overlong"])
        retire["EVENTS_TRUNCATED"] = int(done["truncated"] > 0)
        retire["PARTICLES_IN"] = len(parsed["particles"])
        retire["PARTICLES_BELOW_CUT"] = done["below_cut"]
        retire["PARTICLES_TRUNCATED"] = done["truncated"]
        retire["PARTICLES_STORED"] = len(done["stored"])
        retire["SEEDS_IN"] = done["seed_candidates"]
        retire["SEEDS_TRUNCATED"] = done["seeds_truncated"]
        retire["TAUS"] = taus
        retire["SEEDS_CLEANED"] = done["cleaned"]
        retire["TAUS_DROPPED" if dropped else "TAUS_SENT"] = taus
        retire["TAUS_ISOLATED"] = done["taus_isolated"]
        retire["TARGETS_IN"] = done["target_candidates"]
        retire["TARGETS_TRUNCATED"] = done["targets_truncated"]
        retire["TARGETS_DROPPED" if dropped else "TARGETS_SENT"] = kept_targets
        retire["TARGETS_ISOLATED"] = done["targets_isolated"]
        for name, amount in retire.items():
            self.count(name, amount)

        tuser = (seq | int(parsed["overlong"]) << 16 | int(done["truncated"] > 0) << 17
                 | int(done["seeds_truncated"] > 0) << 18
                 | int(done["targets_truncated"] > 0) << 19)
        result = dict(done)
        result.update({"seq": seq, "cfg": cfg, "overlong": parsed["overlong"],
                       "particles_in": len(parsed["particles"]),
                       "discarded": parsed["discarded"], "last_cycle": parsed["last_cycle"],
                       "tuser": tuser, "beats": output_beats(done["words"], tuser),
                       "retire": retire, "dropped": dropped, "float": answer,
                       "float_errors": compare_float(done, answer)})
        return result
