import numpy as np

from lpw_jet_model import ETA_MAX, ETA_MIN, PHI_UNIT, PT_MAX, TIME_CLOSE, make_word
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
HARD_SOFT_PARTICLES = 6
JETS_MEAN = 1.6
JET_PT_MIN_GEV = 20.0
JET_PT_MAX_GEV = 300.0
JET_PT_INDEX = 2.0
JET_PARTICLE_GEV = 6.0
JET_PARTICLES_MAX_MEAN = 24
JET_CORE_UNITS = 6.0
JET_CORE_GEV_UNITS = 300.0
JET_HALO_SHARE = 0.15
JET_HALO_SCALE = 3.0


def clamp_eta(eta):
    return min(max(int(round(eta)), ETA_MIN), ETA_MAX)


def wrap_phi(phi):
    return (int(round(phi)) - PHI_MIN) % 1440 + PHI_MIN


def pt_units(gev):
    return min(max(int(round(gev * GEV)), 1), PT_MAX)


def particle(rng, pt, eta, phi):
    """a particle word with eta clamped, phi wrapped and random ignored bits"""
    return make_word(pt, clamp_eta(eta), wrap_phi(phi), int(rng.integers(0, 1 << 25)))


def jet_pt_gev(rng):
    """a power-law pt from JET_PT_MIN_GEV to JET_PT_MAX_GEV"""
    low = JET_PT_MIN_GEV ** (1 - JET_PT_INDEX)
    high = JET_PT_MAX_GEV ** (1 - JET_PT_INDEX)
    return (low + rng.random() * (high - low)) ** (1 / (1 - JET_PT_INDEX))


def jet_particles(rng, gev, eta, phi, count=None):
    """particles that share gev around an axis, a narrow core and a wider halo"""
    if count is None:
        count = 2 + int(rng.poisson(min(gev / JET_PARTICLE_GEV, JET_PARTICLES_MAX_MEAN)))
    width = JET_CORE_UNITS + JET_CORE_GEV_UNITS / gev
    words = []
    for share in rng.dirichlet(np.ones(count)):
        spread = width * (JET_HALO_SCALE if rng.random() < JET_HALO_SHARE else 1.0)
        words.append(particle(rng, pt_units(share * gev), eta + rng.normal(0, spread),
                              phi + rng.normal(0, spread)))
    return words


def soft_pt(rng):
    return pt_units(SOFT_PT_MIN_GEV + rng.exponential(SOFT_PT_MEAN_GEV))


def physics_event(rng, pileup):
    """particle words of one region event in random order, and its generated hard jets"""
    if rng.random() < EDGE_EVENT_SHARE:
        eta_centre = EDGE_CENTRE * int(rng.choice([-1, 1]))
    else:
        eta_centre = int(rng.integers(-REGION_ETA_CENTRE, REGION_ETA_CENTRE + 1))
    phi_centre = int(rng.integers(PHI_MIN, PHI_MAX + 1))

    def position():
        return (eta_centre + rng.uniform(-REGION_HALF_WIDTH, REGION_HALF_WIDTH),
                phi_centre + rng.uniform(-REGION_HALF_WIDTH, REGION_HALF_WIDTH))

    soft = [particle(rng, soft_pt(rng), *position())
            for _ in range(rng.poisson(PILEUP_PARTICLES_PER_VERTEX * pileup))]
    hard = [particle(rng, soft_pt(rng), *position())
            for _ in range(rng.poisson(HARD_SOFT_PARTICLES))]
    jets = []
    for _ in range(1 + rng.poisson(JETS_MEAN - 1)):
        gev = jet_pt_gev(rng)
        eta, phi = position()
        eta = min(max(eta, ETA_MIN), ETA_MAX)
        hard += jet_particles(rng, gev, eta, phi)
        jets.append({"gev": gev, "eta": eta, "phi": (phi - PHI_MIN) % 1440 + PHI_MIN})

    # keep the event inside one input window by leaving out pile-up particles
    while soft and len(soft) + len(hard) > WINDOW_WORDS:
        soft.pop(int(rng.integers(0, len(soft))))
    words = soft + hard
    order = rng.permutation(len(words))
    return [words[i] for i in order], jets


def uniform_particles(rng, count, pt_range=(1, 400), eta_range=(ETA_MIN, ETA_MAX + 1),
                      phi_range=(PHI_MIN, PHI_MAX + 1)):
    return [particle(rng, int(rng.integers(*pt_range)), int(rng.integers(*eta_range)),
                     int(rng.integers(*phi_range))) for _ in range(count)]


def edge_particles(rng, pt_range=(20, 400)):
    """particles on both eta edges, on both phi edges, and pairs across phi = +-pi"""
    words = []
    for eta in (ETA_MIN, ETA_MAX, ETA_MIN + 1, ETA_MAX - 1):
        words.append(particle(rng, int(rng.integers(*pt_range)), eta,
                              int(rng.integers(PHI_MIN, PHI_MAX + 1))))
    for eta, phi in ((ETA_MIN, PHI_MIN), (ETA_MAX, PHI_MAX), (ETA_MIN, PHI_MAX),
                     (ETA_MAX, PHI_MIN)):
        words.append(particle(rng, int(rng.integers(*pt_range)), eta, phi))
    for _ in range(3):
        eta = int(rng.integers(-1500, 1500))
        offset = int(rng.integers(1, 40))
        words.append(particle(rng, int(rng.integers(*pt_range)), eta, PHI_MAX - offset // 2))
        words.append(particle(rng, int(rng.integers(*pt_range)), eta + 3, PHI_MIN + offset))
    return words


def illegal_phi_words(rng, count, pt_range=(4, 400)):
    """particles with phi outside [-720, 719], which the block takes as they are"""
    words = []
    for _ in range(count):
        phi = int(rng.choice([720, 721, 900, 1023, -721, -900, -1024]))
        eta = int(rng.integers(-1000, 1000))
        words.append(make_word(int(rng.integers(*pt_range)), eta, phi,
                               int(rng.integers(0, 1 << 25))))
    return words


def overlong_beats(rng, words, extra_beats=3):
    return shared_overlong_beats(rng, words, uniform_particles, TIME_CLOSE, extra_beats)


def match_radius_units(radius):
    return radius / PHI_UNIT


def matched(jet, outputs, radius):
    """whether any output jet (eta, phi) lies within radius of a generated jet"""
    limit = match_radius_units(radius) ** 2
    for eta, phi in outputs:
        dphi = (phi - jet["phi"] + 720.0) % 1440.0 - 720.0
        if (eta - jet["eta"]) ** 2 + dphi ** 2 <= limit:
            return True
    return False
