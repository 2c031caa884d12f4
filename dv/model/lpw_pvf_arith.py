import numpy as np

SUM_WIDTH = 23
MAX_WINDOW = 8
Z_WIDTH = 16
RECIP_BITS = 11

CFG_DEFAULT = {
    "offset": -2048,
    "width_shift": 4,
    "window": 3,
    "quality_cut": 1,
    "pt_cut": 8,
    "pt_saturation": 400,
    "min_sum": 40,
    "region_last": 0,
    "eta_bound": [344, 573, 688],
    "dz_cut": [80, 120, 160, 200],
}

RECIP = [((1 << 21) + (513 + 2 * f)) // (2 * (513 + 2 * f)) for f in range(256)]


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def bin_index(z0, offset, width_shift):
    return (z0 - offset) >> width_shift


def passes(pt, quality, cfg):
    return quality >= cfg["quality_cut"] and pt >= cfg["pt_cut"]


def weight(pt, cfg):
    return min(pt, cfg["pt_saturation"])


def peak(hist, window):
    bins = np.asarray(hist, dtype=np.int64)
    sums = np.convolve(bins, np.ones(window, dtype=np.int64), mode="valid")
    start = int(np.argmax(sums))
    captured = [int(bins[start + i]) if i < window else 0 for i in range(MAX_WINDOW)]
    return start, int(sums[start]), captured


def mean_unlimited(total, moment):
    if total == 0:
        return 0
    exponent = total.bit_length() - 1
    fraction = ((total << (22 - exponent)) >> 14) - 256
    return (moment * RECIP[fraction] + (1 << (exponent + 2))) >> (exponent + 3)


def mean(total, moment, window):
    return min(mean_unlimited(total, moment), (window - 1) << 8)


def vertex(start, captured, cfg):
    total = sum(captured)
    moment = sum(i * c for i, c in enumerate(captured))
    m = mean(total, moment, cfg["window"])
    position = (start << 8) + 128 + m
    z0 = (cfg["offset"] << 3) + (((position << cfg["width_shift"]) + 16) >> 5)
    return {
        "valid": total > 0 and total >= cfg["min_sum"],
        "z0": signed(z0, Z_WIDTH),
        "peak_bin": start,
        "sum": total,
        "moment": moment,
        "mean": m,
    }


def vertex_float(start, captured, cfg):
    total = sum(captured)
    if total == 0:
        return None
    moment = sum(i * c for i, c in enumerate(captured))
    return cfg["offset"] + (start + 0.5 + moment / total) * 2.0 ** cfg["width_shift"]


def region(eta, cfg):
    magnitude = abs(eta)
    return sum(1 for i in range(cfg["region_last"]) if magnitude >= cfg["eta_bound"][i])


def flag(z0, quality, eta, vertex, cfg):
    dz = abs((z0 << 3) - vertex["z0"])
    return bool(vertex["valid"] and quality >= cfg["quality_cut"]
                and dz <= cfg["dz_cut"][region(eta, cfg)])


def max_width_shift(bins):
    return 12 - (bins.bit_length() - 1)
