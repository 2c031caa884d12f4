import math

import numpy as np

from lpw_model import make_word

PHI_TURN = 1440
ETA_MIN = -2048
ETA_MAX = 2047
GEV = 4


def wrap_phi(phi):
    return ((int(phi) + 720) % PHI_TURN) - 720


def clamp_eta(eta):
    return min(max(int(eta), ETA_MIN), ETA_MAX)


def pt_units(gev):
    return min(max(int(round(gev * GEV)), 1), 0xFFFF)


class Word:
    """one candidate with helpers for the fields that the generators vary"""

    def __init__(self, rng, pt, eta, phi, ptype, pv=0):
        self.pt = pt
        self.eta = eta
        self.phi = phi
        self.ptype = ptype
        self.pv = pv
        self.reserved = int(rng.integers(0, 32))
        self.upper = int(rng.integers(0, 1 << 16))

    def value(self):
        return make_word(self.pt, self.eta, self.phi, self.ptype, self.pv, self.reserved,
                         self.upper)


def charged(rng, pt, eta, phi, pv):
    return Word(rng, pt, clamp_eta(eta), wrap_phi(phi), int(rng.choice([1, 1, 1, 2, 3])), pv)


def neutral(rng, pt, eta, phi):
    return Word(rng, pt, clamp_eta(eta), wrap_phi(phi), int(rng.choice([4, 5])))


def pack(words, rng=None, gap_percent=0, max_gap=0, idles=None):
    """beats of (idle, last, data) from candidate words, two a beat"""
    values = [w if isinstance(w, int) else w.value() for w in words]
    if not values:
        values = [0]
    if len(values) % 2:
        values.append(0)
    beats = []
    count = len(values) // 2
    for i in range(count):
        if idles is not None:
            idle = idles[i] if i < len(idles) else 0
        elif rng is not None and i > 0 and rng.integers(0, 100) < gap_percent:
            idle = int(rng.integers(1, max_gap + 1))
        else:
            idle = 0
        beats.append((idle if i > 0 else 0, int(i == count - 1),
                      values[2 * i] | values[2 * i + 1] << 64))
    return beats


def physics_event(rng, pileup, half_width=300, eta_centre=None, phi_centre=None):
    """hard-scatter jets and soft primary-vertex tracks over uniform pile-up in one patch"""
    if eta_centre is None:
        eta_centre = int(rng.integers(-700, 701))
    if phi_centre is None:
        phi_centre = int(rng.integers(-720, 720))
    words = []

    def uniform_position():
        return (eta_centre + int(rng.integers(-half_width, half_width + 1)),
                phi_centre + int(rng.integers(-half_width, half_width + 1)))

    def soft_pt():
        return pt_units(0.3 + rng.exponential(0.9))

    for _ in range(rng.poisson(0.30 * pileup)):
        words.append(charged(rng, soft_pt(), *uniform_position(), pv=0))
    for _ in range(rng.poisson(0.28 * pileup)):
        words.append(neutral(rng, soft_pt(), *uniform_position()))
    for _ in range(rng.poisson(6)):
        words.append(charged(rng, soft_pt(), *uniform_position(), pv=1))

    for _ in range(1 + rng.poisson(0.8)):
        jet_gev = math.exp(rng.uniform(math.log(5), math.log(80)))
        axis_eta, axis_phi = uniform_position()
        parts = 2 + rng.poisson(jet_gev / 6)
        shares = rng.dirichlet(np.ones(parts))
        for share in shares:
            eta = axis_eta + rng.normal(0, 12)
            phi = axis_phi + rng.normal(0, 12)
            if rng.random() < 0.65:
                words.append(charged(rng, pt_units(share * jet_gev), eta, phi, pv=1))
            else:
                words.append(neutral(rng, pt_units(share * jet_gev), eta, phi))
    order = rng.permutation(len(words))
    return [words[i] for i in order]


def uniform_event(rng, n_charged, n_neutral, pv_percent=30, eta_range=(-600, 600),
                  phi_range=(-720, 719), pt_range=(1, 400)):
    words = []
    for _ in range(n_charged):
        words.append(charged(rng, int(rng.integers(*pt_range)),
                             int(rng.integers(*eta_range)), int(rng.integers(*phi_range)),
                             int(rng.integers(0, 100) < pv_percent)))
    for _ in range(n_neutral):
        words.append(neutral(rng, int(rng.integers(*pt_range)),
                             int(rng.integers(*eta_range)), int(rng.integers(*phi_range))))
    order = rng.permutation(len(words))
    return [words[i] for i in order]


def edge_event(rng):
    """candidates at both eta edges and both phi edges, with pairs across phi = +-pi"""
    words = []
    for eta in (-2048, 2047, -2040, 2040):
        words.append(charged(rng, int(rng.integers(4, 200)), eta, 0, pv=1))
        words.append(charged(rng, int(rng.integers(4, 200)), eta, 10, pv=0))
        words.append(neutral(rng, int(rng.integers(4, 200)), eta, -8))
    for phi in (-720, 719):
        eta = int(rng.integers(-300, 300))
        words.append(charged(rng, int(rng.integers(20, 400)), eta, phi, pv=1))
        words.append(charged(rng, int(rng.integers(4, 100)), eta + 5, -phi - 1, pv=0))
        words.append(neutral(rng, int(rng.integers(4, 200)), eta - 3, -phi))
        words.append(neutral(rng, int(rng.integers(4, 200)), eta, phi))
    for _ in range(6):
        eta = int(rng.integers(-300, 300))
        offset = int(rng.integers(1, 60))
        words.append(charged(rng, int(rng.integers(20, 400)), eta, 719 - offset // 2, pv=1))
        words.append(neutral(rng, int(rng.integers(4, 200)), eta + 2, -720 + offset // 2))
        words.append(charged(rng, int(rng.integers(4, 100)), eta - 2, -720 + offset, pv=0))
    order = rng.permutation(len(words))
    return [words[i] for i in order]


def illegal_words(rng, count):
    """words with an illegal type or phi, in both classes"""
    words = []
    for _ in range(count):
        choice = int(rng.integers(0, 4))
        eta = int(rng.integers(-500, 500))
        pt = int(rng.integers(1, 300))
        if choice == 0:
            ptype = int(rng.choice([0, 6, 7]))
            word = Word(rng, pt, eta, int(rng.integers(-720, 720)), ptype, int(rng.integers(0, 2)))
        else:
            phi = int(rng.choice([720, 721, 900, 1023, -721, -800, -1024]))
            if choice == 1:
                word = neutral(rng, pt, eta, 0)
            else:
                word = charged(rng, pt, eta, 0, int(rng.integers(0, 2)))
            word.phi = phi
        words.append(word)
    return words


def null_words(rng, count):
    """zero-pt words with random other fields, which the block must ignore"""
    return [make_word(0, int(rng.integers(-2048, 2048)), int(rng.integers(-1024, 1024)),
                      int(rng.integers(0, 8)), int(rng.integers(0, 2)), int(rng.integers(0, 32)),
                      int(rng.integers(0, 1 << 16))) for _ in range(count)]


def overlong_beats(rng, words, extra_beats=3):
    """beats that run past cycle 85, with the tlast beat later still"""
    beats = pack(words)
    data = [b[2] for b in beats]
    for _ in range(extra_beats):
        extra = uniform_event(rng, 1, 1)
        data.append(extra[0].value() | extra[1].value() << 64)
    idles = [0] * len(data)
    cycle = 0
    for i in range(1, len(data)):
        idles[i] = int(rng.integers(0, 4))
        cycle += idles[i] + 1
    if cycle <= 85:
        idles[-1] += 86 - cycle + int(rng.integers(0, 20))
    return [(idles[i], int(i == len(data) - 1), data[i]) for i in range(len(data))]
