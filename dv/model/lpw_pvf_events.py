import math

import numpy as np

from lpw_pvf_model import TIME_CLOSE, make_track
from lpw_stream_events import null_words, pack, sprinkle  # noqa: F401
from lpw_stream_events import overlong_beats as shared_overlong_beats

ETA_UNIT = math.pi / 720
Z0_UNIT_MM = 0.1
Z0_MIN = -2048
Z0_MAX = 2047
ETA_MIN = -2048
ETA_MAX = 2047
PT_MAX = 0xFFFF
GEV = 4

# figures of the generated events
BEAM_SPOT_MM = 50.0
VERTEX_Z_LIMIT_MM = 150.0
TRACKER_ETA = 2.4
REGION_HALF_ETA = 0.5
PILEUP_TRACKS_PER_VERTEX = 0.55
SOFT_PT_MIN_GEV = 1.8
SOFT_PT_INDEX = 4.0
HARD_SOFT_TRACKS = 4
JETS_MEAN = 1.5
JET_PT_MIN_GEV = 15.0
JET_PT_INDEX = 3.0
JET_CHARGED_SHARE = 0.65
JET_TRACK_GEV = 8.0
JET_TRACKS_MAX_MEAN = 20
JET_WIDTH_ETA = 0.08
Z0_RESOLUTION_MM = 0.8
Z0_RESOLUTION_ETA2 = 0.6
QUALITY_BAD = 0.05
QUALITY_FAIR = 0.15


def clamp(value, low, high):
    return min(max(int(value), low), high)


def pt_units(gev):
    return clamp(round(gev * GEV), 1, PT_MAX)


def eta_units(eta):
    return clamp(round(eta / ETA_UNIT), ETA_MIN, ETA_MAX)


def quality(rng):
    draw = rng.random()
    if draw < QUALITY_BAD:
        return 0
    if draw < QUALITY_BAD + QUALITY_FAIR:
        return int(rng.integers(1, 4))
    return int(rng.integers(4, 8))


def track(rng, pt, eta, z0, quality_value=None):
    """a track word with random phi, type, input pv and reserved bits"""
    if quality_value is None:
        quality_value = quality(rng)
    return make_track(pt, clamp(eta, ETA_MIN, ETA_MAX), clamp(z0, Z0_MIN, Z0_MAX),
                      quality_value, int(rng.integers(-1024, 1024)), int(rng.integers(0, 8)),
                      int(rng.integers(0, 2)), int(rng.integers(0, 4)), int(rng.integers(0, 16)))


def vertex_z(rng):
    while True:
        z = rng.normal(0.0, BEAM_SPOT_MM)
        if abs(z) <= VERTEX_Z_LIMIT_MM:
            return z


def measured_z0(rng, z_mm, eta):
    sigma = Z0_RESOLUTION_MM * (1 + Z0_RESOLUTION_ETA2 * eta * eta)
    return clamp(round(rng.normal(z_mm, sigma) / Z0_UNIT_MM), Z0_MIN, Z0_MAX)


def soft_pt(rng):
    return SOFT_PT_MIN_GEV * (1 - rng.random()) ** (-1 / SOFT_PT_INDEX)


def physics_event(rng, pileup):
    """tracks of one region event, in random order, and the generated hard-scatter z in mm"""
    centre = rng.uniform(-TRACKER_ETA + REGION_HALF_ETA, TRACKER_ETA - REGION_HALF_ETA)
    words = []

    def add(pt_gev, eta, z_mm):
        words.append(track(rng, pt_units(pt_gev), eta_units(eta), measured_z0(rng, z_mm, eta)))

    def region_eta():
        return centre + rng.uniform(-REGION_HALF_ETA, REGION_HALF_ETA)

    for count in rng.poisson(PILEUP_TRACKS_PER_VERTEX, pileup):
        if count:
            z = vertex_z(rng)
            for _ in range(count):
                add(soft_pt(rng), region_eta(), z)

    hard_z = vertex_z(rng)
    for _ in range(rng.poisson(HARD_SOFT_TRACKS)):
        add(soft_pt(rng), region_eta(), hard_z)
    for _ in range(1 + rng.poisson(JETS_MEAN - 1)):
        jet_gev = JET_PT_MIN_GEV * (1 - rng.random()) ** (-1 / JET_PT_INDEX)
        axis = region_eta()
        count = 2 + rng.poisson(min(jet_gev / JET_TRACK_GEV, JET_TRACKS_MAX_MEAN))
        for share in rng.dirichlet(np.ones(count)):
            add(share * jet_gev * JET_CHARGED_SHARE, axis + rng.normal(0, JET_WIDTH_ETA), hard_z)

    order = rng.permutation(len(words))
    return [words[i] for i in order], hard_z


def edge_tracks(rng, pt_range=(8, 400)):
    """tracks at both z0 edges and both eta edges, and at both together"""
    words = []
    for z0 in (Z0_MIN, Z0_MAX, Z0_MIN + 1, Z0_MAX - 1):
        words.append(track(rng, int(rng.integers(*pt_range)), int(rng.integers(-500, 500)), z0))
    for eta in (ETA_MIN, ETA_MAX, ETA_MIN + 1, ETA_MAX - 1):
        words.append(track(rng, int(rng.integers(*pt_range)), eta, int(rng.integers(-600, 600))))
    for eta, z0 in ((ETA_MIN, Z0_MIN), (ETA_MAX, Z0_MAX), (ETA_MIN, Z0_MAX), (ETA_MAX, Z0_MIN)):
        words.append(track(rng, int(rng.integers(*pt_range)), eta, z0))
    return words


def uniform_tracks(rng, count, z0_range=(Z0_MIN, Z0_MAX + 1), pt_range=(1, 600),
                   eta_range=(-700, 700)):
    return [track(rng, int(rng.integers(*pt_range)), int(rng.integers(*eta_range)),
                  int(rng.integers(*z0_range))) for _ in range(count)]


def overlong_beats(rng, words, extra_beats=3):
    return shared_overlong_beats(rng, words, uniform_tracks, TIME_CLOSE, extra_beats)
