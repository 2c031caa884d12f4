import numpy as np

from lpw_tau_model import (CHARGED_HADRON, ELECTRON, ETA_MAX, ETA_MIN, MUON, NEUTRAL_HADRON,
                           PHI_UNIT, PHOTON, PT_MAX, TIME_CLOSE, make_word)
from lpw_stream_events import null_words, pack, sprinkle  # noqa: F401
from lpw_stream_events import overlong_beats as shared_overlong_beats

GEV = 4
PHI_MIN = -720
PHI_MAX = 719
WINDOW_WORDS = 2 * (TIME_CLOSE + 1)

# figures of the generated region events, in pi/720 units where not in GeV
REGION_HALF_WIDTH = 300
REGION_ETA_CENTRE = 1100
EDGE_EVENT_SHARE = 0.1
EDGE_CENTRE = 1900
PILEUP_PARTICLES_PER_VERTEX = 0.5
SOFT_PT_MIN_GEV = 0.3
SOFT_PT_MEAN_GEV = 0.9
# pile-up particles by type: charged hadrons, photons, neutral hadrons, electrons, muons
SOFT_TYPES = (CHARGED_HADRON, PHOTON, NEUTRAL_HADRON, ELECTRON, MUON)
SOFT_TYPE_SHARES = (0.6, 0.26, 0.12, 0.015, 0.005)

# hadronic taus: visible pt, prong mix and the spread of the decay products, about 1.2/pt rad
TAU_PT_MIN_GEV = 20.0
TAU_PT_MAX_GEV = 150.0
TAUS_MEAN = 0.8
THREE_PRONG_SHARE = 0.25
TAU_SPREAD_GEV_UNITS = 275.0
TAU_SPREAD_MIN_UNITS = 1.0
PI0_MEAN = 0.8
# isolated leptons and photons, leptons inside jets, and QCD jets
LEPTONS_MEAN = 0.6
LEPTON_PT_MIN_GEV = 5.0
LEPTON_PT_MAX_GEV = 100.0
BREM_SHARE = 0.3
LEPTONS_IN_JETS_MEAN = 0.3
JETS_MEAN = 0.8
JET_PT_MIN_GEV = 20.0
JET_PT_MAX_GEV = 300.0
JET_PT_INDEX = 2.0
JET_PARTICLE_GEV = 6.0
JET_PARTICLES_MAX_MEAN = 24
JET_CORE_UNITS = 6.0
JET_CORE_GEV_UNITS = 300.0
JET_TYPES = (CHARGED_HADRON, PHOTON, NEUTRAL_HADRON)
JET_TYPE_SHARES = (0.6, 0.28, 0.12)
LEPTON_IN_JET_UNITS = 20.0


def clamp_eta(eta):
    return min(max(int(round(eta)), ETA_MIN), ETA_MAX)


def wrap_phi(phi):
    return (int(round(phi)) - PHI_MIN) % 1440 + PHI_MIN


def pt_units(gev):
    return min(max(int(round(gev * GEV)), 1), PT_MAX)


def particle(rng, pt, eta, phi, kind=CHARGED_HADRON, pv=0):
    """a particle word with eta clamped, phi wrapped and random ignored bits"""
    return make_word(pt, clamp_eta(eta), wrap_phi(phi), kind, pv, int(rng.integers(0, 1 << 21)))


def power_law_gev(rng, low, high, index=JET_PT_INDEX):
    low_term = low ** (1 - index)
    high_term = high ** (1 - index)
    return (low_term + rng.random() * (high_term - low_term)) ** (1 / (1 - index))


def soft_pt(rng):
    return pt_units(SOFT_PT_MIN_GEV + rng.exponential(SOFT_PT_MEAN_GEV))


def soft_type(rng):
    return int(rng.choice(SOFT_TYPES, p=SOFT_TYPE_SHARES))


def tau_particles(rng, gev, eta, phi, prongs):
    """visible decay products of a hadronic tau: prongs charged hadrons from the hard vertex
    and photons of neutral pions, close around the axis"""
    spread = max(TAU_SPREAD_GEV_UNITS / gev, TAU_SPREAD_MIN_UNITS)
    kinds = [CHARGED_HADRON] * prongs
    for _ in range(int(rng.poisson(PI0_MEAN * (1.5 if prongs == 1 else 0.5)))):
        kinds += [PHOTON] * int(rng.integers(1, 3))
    words = []
    for share, kind in zip(rng.dirichlet(np.ones(len(kinds)) * 2.0), kinds):
        words.append(particle(rng, pt_units(share * gev), eta + rng.normal(0, spread),
                              phi + rng.normal(0, spread), kind, int(kind == CHARGED_HADRON)))
    return words


def lepton_particles(rng, gev, eta, phi, kind):
    """an electron, muon or photon, an electron sometimes with a brem photon beside it"""
    pv = int(kind != PHOTON)
    if kind == ELECTRON and rng.random() < BREM_SHARE:
        share = rng.uniform(0.05, 0.3)
        return [particle(rng, pt_units((1 - share) * gev), eta, phi, kind, pv),
                particle(rng, pt_units(share * gev), eta + rng.normal(0, 1.5),
                         phi + rng.normal(0, 4.0), PHOTON)]
    return [particle(rng, pt_units(gev), eta, phi, kind, pv)]


def jet_particles(rng, gev, eta, phi, count=None):
    """particles of a QCD jet that share gev around an axis, with a narrow core"""
    if count is None:
        count = 2 + int(rng.poisson(min(gev / JET_PARTICLE_GEV, JET_PARTICLES_MAX_MEAN)))
    width = JET_CORE_UNITS + JET_CORE_GEV_UNITS / gev
    words = []
    for share in rng.dirichlet(np.ones(count)):
        kind = int(rng.choice(JET_TYPES, p=JET_TYPE_SHARES))
        words.append(particle(rng, pt_units(share * gev), eta + rng.normal(0, width),
                              phi + rng.normal(0, width), kind, int(kind == CHARGED_HADRON)))
    return words


def physics_event(rng, pileup):
    """particle words of one region event in random order, and what was generated in it:
    taus (visible pt, eta, phi, prongs) and leptons and photons (type, pt, eta, phi, and
    whether they were placed alone or inside a jet)"""
    if rng.random() < EDGE_EVENT_SHARE:
        eta_centre = EDGE_CENTRE * int(rng.choice([-1, 1]))
    else:
        eta_centre = int(rng.integers(-REGION_ETA_CENTRE, REGION_ETA_CENTRE + 1))
    phi_centre = int(rng.integers(PHI_MIN, PHI_MAX + 1))

    def position():
        eta = eta_centre + rng.uniform(-REGION_HALF_WIDTH, REGION_HALF_WIDTH)
        phi = phi_centre + rng.uniform(-REGION_HALF_WIDTH, REGION_HALF_WIDTH)
        return min(max(eta, ETA_MIN), ETA_MAX), phi

    soft = [particle(rng, soft_pt(rng), *position(), soft_type(rng))
            for _ in range(rng.poisson(PILEUP_PARTICLES_PER_VERTEX * pileup))]
    hard = []
    truth = {"taus": [], "leptons": []}
    for _ in range(rng.poisson(TAUS_MEAN)):
        gev = float(rng.uniform(TAU_PT_MIN_GEV, TAU_PT_MAX_GEV))
        prongs = 3 if rng.random() < THREE_PRONG_SHARE else 1
        eta, phi = position()
        hard += tau_particles(rng, gev, eta, phi, prongs)
        truth["taus"].append({"gev": gev, "eta": eta, "phi": wrap_phi(phi), "prongs": prongs})
    for _ in range(rng.poisson(LEPTONS_MEAN)):
        kind = int(rng.choice([ELECTRON, MUON, PHOTON]))
        gev = power_law_gev(rng, LEPTON_PT_MIN_GEV, LEPTON_PT_MAX_GEV)
        eta, phi = position()
        hard += lepton_particles(rng, gev, eta, phi, kind)
        truth["leptons"].append({"kind": kind, "gev": gev, "eta": eta, "phi": wrap_phi(phi),
                                 "alone": True})
    for _ in range(rng.poisson(LEPTONS_IN_JETS_MEAN)):
        kind = int(rng.choice([ELECTRON, MUON]))
        gev = float(rng.uniform(LEPTON_PT_MIN_GEV, 30.0))
        eta, phi = position()
        hard += jet_particles(rng, power_law_gev(rng, JET_PT_MIN_GEV, JET_PT_MAX_GEV), eta, phi)
        eta += rng.normal(0, LEPTON_IN_JET_UNITS)
        phi += rng.normal(0, LEPTON_IN_JET_UNITS)
        hard += lepton_particles(rng, gev, eta, phi, kind)
        truth["leptons"].append({"kind": kind, "gev": gev, "eta": eta, "phi": wrap_phi(phi),
                                 "alone": False})
    for _ in range(rng.poisson(JETS_MEAN)):
        eta, phi = position()
        hard += jet_particles(rng, power_law_gev(rng, JET_PT_MIN_GEV, JET_PT_MAX_GEV), eta, phi)

    # keep the event inside one input window by leaving out pile-up particles
    while soft and len(soft) + len(hard) > WINDOW_WORDS:
        soft.pop(int(rng.integers(0, len(soft))))
    words = (soft + hard)[:WINDOW_WORDS]
    order = rng.permutation(len(words))
    return [words[i] for i in order], truth


def uniform_particles(rng, count, pt_range=(1, 400), eta_range=(ETA_MIN, ETA_MAX + 1),
                      phi_range=(PHI_MIN, PHI_MAX + 1), kinds=(1, 2, 3, 4, 5)):
    return [particle(rng, int(rng.integers(*pt_range)), int(rng.integers(*eta_range)),
                     int(rng.integers(*phi_range)), int(rng.choice(kinds)),
                     int(rng.integers(0, 2))) for _ in range(count)]


def edge_particles(rng, pt_range=(20, 400)):
    """particles of every type on both eta edges, on both phi edges, and pairs across
    phi = +-pi"""
    words = []

    def kind():
        return int(rng.integers(1, 6))

    for eta in (ETA_MIN, ETA_MAX, ETA_MIN + 1, ETA_MAX - 1):
        words.append(particle(rng, int(rng.integers(*pt_range)), eta,
                              int(rng.integers(PHI_MIN, PHI_MAX + 1)), kind()))
    for eta, phi in ((ETA_MIN, PHI_MIN), (ETA_MAX, PHI_MAX), (ETA_MIN, PHI_MAX),
                     (ETA_MAX, PHI_MIN)):
        words.append(particle(rng, int(rng.integers(*pt_range)), eta, phi, kind()))
    for _ in range(3):
        eta = int(rng.integers(-1500, 1500))
        offset = int(rng.integers(1, 40))
        words.append(particle(rng, int(rng.integers(*pt_range)), eta, PHI_MAX - offset // 2,
                              kind()))
        words.append(particle(rng, int(rng.integers(*pt_range)), eta + 3, PHI_MIN + offset,
                              kind()))
    return words


def illegal_phi_words(rng, count, pt_range=(4, 400)):
    """particles with phi outside [-720, 719], which the block takes as they are"""
    words = []
    for _ in range(count):
        phi = int(rng.choice([720, 721, 900, 1023, -721, -900, -1024]))
        eta = int(rng.integers(-1000, 1000))
        words.append(make_word(int(rng.integers(*pt_range)), eta, phi, int(rng.integers(1, 6)),
                               int(rng.integers(0, 2)), int(rng.integers(0, 1 << 21))))
    return words


def overlong_beats(rng, words, extra_beats=3):
    return shared_overlong_beats(rng, words, uniform_particles, TIME_CLOSE, extra_beats)


def matched(item, outputs, radius):
    """whether any output (eta, phi) lies within radius of a generated tau or lepton"""
    limit = (radius / PHI_UNIT) ** 2
    for eta, phi in outputs:
        dphi = (phi - item["phi"] + 720.0) % 1440.0 - 720.0
        if (eta - item["eta"]) ** 2 + dphi ** 2 <= limit:
            return True
    return False
