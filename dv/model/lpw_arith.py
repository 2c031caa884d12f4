import math

import numpy as np

from lpw_tables import LOG9, LOG_UNIT, LOG_UNIT_FLOAT, RECIP10, RECIP7

SENTINEL = -32768
DELTA_LIMIT = 256
BINS = 128
ACC_ONE = 1 << 24
ACC_MASK = ACC_ONE - 1

_RECIP7 = np.array(RECIP7, dtype=np.int64)
_LOG9 = np.array(LOG9, dtype=np.int64)
_LEADING = np.zeros(1 << 17, dtype=np.int64)
_LEADING[1:] = np.floor(np.log2(np.arange(1, 1 << 17))).astype(np.int64)


def pt_squared(pt):
    power = pt * pt
    k = power.bit_length() - 1
    if k < 16:
        mantissa = (power << (16 - k)) & 0xFFFF
    else:
        mantissa = (power >> (k - 16)) & 0xFFFF
    return 128 + k, mantissa


def wrap_dphi(dphi):
    dphi = np.where(dphi >= 720, dphi - 1440, dphi)
    return np.where(dphi < -720, dphi + 1440, dphi)


def pair_window(t_eta, t_phi, r_eta, r_phi, r_use, r0_sq, rmin_sq):
    deta = t_eta[:, None] - r_eta[None, :]
    dphi = wrap_dphi(t_phi[:, None] - r_phi[None, :])
    dr2 = deta * deta + dphi * dphi
    keep = (r_use[None, :] & (np.abs(deta) < DELTA_LIMIT) & (np.abs(dphi) < DELTA_LIMIT)
            & (dr2 > rmin_sq) & (dr2 < r0_sq))
    return keep, np.where(keep, dr2, 1)


def terms(keep, dr2, ref_exp, ref_man):
    k = _LEADING[dr2]
    index = ((dr2 << 7) >> k) & 0x7F
    product = (ref_man[None, :] + (1 << 16)) * (_RECIP7[index] + (1 << 16))
    big = product >= (1 << 33)
    man = np.where(big, (product >> 17) & 0xFFFF, (product >> 16) & 0xFFFF)
    exp = np.where(big, ref_exp[None, :] - k, ref_exp[None, :] - k - 1)
    return np.where(keep, exp, 0), np.where(keep, man, 0)


def acc_add(exp_a, man_a, exp_b, man_b):
    swap = exp_b > exp_a
    exp_x = np.where(swap, exp_b, exp_a)
    man_x = np.where(swap, man_b, man_a)
    exp_y = np.where(swap, exp_a, exp_b)
    man_y = np.where(swap, man_a, man_b)
    shift = exp_x - exp_y
    aligned = np.where(shift >= 25, 0, (man_y + ACC_ONE) >> np.minimum(shift, 25))
    total = man_x + ACC_ONE + aligned
    carry = total >= (1 << 25)
    exp_s = np.where(carry, exp_x + 1, exp_x)
    man_s = np.where(carry, (total >> 1) & ACC_MASK, total & ACC_MASK)
    a_zero = exp_a == 0
    b_zero = exp_b == 0
    exp_r = np.where(a_zero, exp_b, np.where(b_zero, exp_a, exp_s))
    man_r = np.where(a_zero, man_b, np.where(b_zero, man_a, man_s))
    return exp_r, man_r


def accumulate(term_exp, term_man):
    targets, refs = term_exp.shape
    part_exp = [np.zeros(targets, dtype=np.int64) for _ in range(4)]
    part_man = [np.zeros(targets, dtype=np.int64) for _ in range(4)]
    for r in range(refs):
        p = 2 * (r % 2) + (r // 2) % 2
        part_exp[p], part_man[p] = acc_add(part_exp[p], part_man[p], term_exp[:, r],
                                           term_man[:, r] << 8)
    e01, m01 = acc_add(part_exp[0], part_man[0], part_exp[1], part_man[1])
    e23, m23 = acc_add(part_exp[2], part_man[2], part_exp[3], part_man[3])
    return acc_add(e01, m01, e23, m23)


def log_alpha(exp, man):
    index = man >> 15
    value = (exp - 128) * (1 << 16) + _LOG9[index] + LOG_UNIT
    alpha = np.clip((value + 64) >> 7, -32767, 32767)
    return np.where(exp == 0, SENTINEL, alpha)


def alpha_fixed(t_eta, t_phi, r_eta, r_phi, r_pt, r_use, r0_sq, rmin_sq):
    """alphas of targets against the slot-ordered references, bit exact"""
    t_eta = np.asarray(t_eta, dtype=np.int64)
    t_phi = np.asarray(t_phi, dtype=np.int64)
    r_eta = np.asarray(r_eta, dtype=np.int64)
    r_phi = np.asarray(r_phi, dtype=np.int64)
    r_use = np.asarray(r_use, dtype=bool)
    if len(t_eta) == 0:
        return np.zeros(0, dtype=np.int64)
    pairs = [pt_squared(int(p)) if p > 0 else (0, 0) for p in r_pt]
    ref_exp = np.array([p[0] for p in pairs], dtype=np.int64)
    ref_man = np.array([p[1] for p in pairs], dtype=np.int64)
    keep, dr2 = pair_window(t_eta, t_phi, r_eta, r_phi, r_use, r0_sq, rmin_sq)
    term_exp, term_man = terms(keep, dr2, ref_exp, ref_man)
    return log_alpha(*accumulate(term_exp, term_man))


def alpha_float(t_eta, t_phi, r_eta, r_phi, r_pt, r_use, r0_sq, rmin_sq):
    """alphas in log2 GeV^2 as float64, nan for an empty cone"""
    t_eta = np.asarray(t_eta, dtype=np.int64)
    t_phi = np.asarray(t_phi, dtype=np.int64)
    if len(t_eta) == 0:
        return np.zeros(0)
    keep, dr2 = pair_window(t_eta, t_phi, np.asarray(r_eta, dtype=np.int64),
                            np.asarray(r_phi, dtype=np.int64), np.asarray(r_use, dtype=bool),
                            r0_sq, rmin_sq)
    pt2 = np.asarray(r_pt, dtype=np.float64) ** 2
    total = np.where(keep, pt2[None, :] / dr2, 0.0).sum(axis=1)
    with np.errstate(divide="ignore"):
        alpha = np.log2(total) + LOG_UNIT_FLOAT
    return np.where(keep.any(axis=1), alpha, np.nan)


def hist_bin(alpha, offset, shift):
    return min(max((alpha - offset) >> shift, 0), BINS - 1)


def hist_bin_float(alpha, offset, shift):
    position = math.floor((alpha - offset / 512) / (2**shift / 512))
    return min(max(position, 0), BINS - 1)


def recip_index(value):
    k = value.bit_length() - 1
    return k, ((value << 10) >> k) & 0x3FF


def gain(p, d, e):
    if p == 0:
        return True, 0, 0
    k, x = recip_index(d)
    q = p * ((1 << 16) + RECIP10[x])
    kq = q.bit_length() - 1
    return False, q >> (kq - 16), kq - 16 - 17 - k + e


def region_stats(hist, rc, chi_scale):
    """median, gain and flags of one region from its bins"""
    shift = rc["width_shift"]
    total = sum(hist)
    floor = max(rc["rms_floor"], 1)
    out = {"total": total, "fallback": 0, "floored": 0}
    if total == 0 or total < rc["min_entries"]:
        rms = max(rc["fallback_rms"], floor)
        out.update(median=rc["fallback_median"], fallback=1)
        out["gain_zero"], out["gain_sig"], out["gain_exp"] = gain(chi_scale, rms * rms, 0)
        return out
    running = 0
    for b in range(BINS):
        running += hist[b]
        if 2 * running >= total:
            break
    below = running - hist[b]
    num = total - 2 * below
    k, x = recip_index(hist[b])
    q = min(1024, (num * ((1 << 16) + RECIP10[x])) >> (8 + k))
    out["median"] = rc["offset"] + (((((b << 10) + q) << shift) + 512) >> 10)
    a0 = sum(hist[i] for i in range(b))
    a1 = sum(hist[i] * (2 * i + 1) for i in range(b))
    a2 = sum(hist[i] * (2 * i + 1) ** 2 for i in range(b))
    mq = (b << 11) + 2 * q
    n = a2 * 2**20 - a1 * mq * 2**11 + a0 * mq * mq
    if a0 == 0 or n * 2 ** (2 * shift) < floor * floor * a0 * 2**22:
        out["floored"] = 1
        out["gain_zero"], out["gain_sig"], out["gain_exp"] = gain(chi_scale, floor * floor, 0)
    else:
        out["gain_zero"], out["gain_sig"], out["gain_exp"] = gain(chi_scale * a0, n,
                                                                  22 - 2 * shift)
    return out


def region_stats_float(hist, rc, chi_scale):
    shift = rc["width_shift"]
    width = 2**shift / 512
    offset = rc["offset"] / 512
    total = sum(hist)
    floor = max(rc["rms_floor"], 1) / 512
    if total == 0 or total < rc["min_entries"]:
        return {"median": rc["fallback_median"] / 512,
                "rms": max(rc["fallback_rms"] / 512, floor)}
    running = 0
    for b in range(BINS):
        running += hist[b]
        if 2 * running >= total:
            break
    below = running - hist[b]
    median = offset + (b + (total - 2 * below) / (2 * hist[b])) * width
    a0 = sum(hist[:b])
    if a0 == 0:
        return {"median": median, "rms": floor}
    rms2 = sum(hist[i] * ((i + 0.5) * width + offset - median) ** 2 for i in range(b)) / a0
    rms = math.sqrt(rms2)
    return {"median": median, "rms": max(rms, floor)}


def weight_fixed(alpha, stats, table):
    if alpha == SENTINEL:
        return 0
    d = alpha - stats["median"]
    if d <= 0:
        return 0
    ds = min(d, 65535)
    if stats["gain_zero"]:
        x = 0
    else:
        product = ds * ds * stats["gain_sig"]
        exp = stats["gain_exp"]
        x = product << exp if exp >= 0 else product >> -exp
        x = min(x, 65535)
    j = x >> 8
    f = x & 0xFF
    if j == 255:
        return table[255]
    return table[j] + (((table[j + 1] - table[j]) * f) >> 8)


def weight_float(alpha, stats, table, chi_scale):
    if math.isnan(alpha) or alpha <= stats["median"]:
        return 0.0
    chi2 = (alpha - stats["median"]) ** 2 / stats["rms"] ** 2
    position = chi2 * chi_scale / 256
    j = math.floor(position)
    if j >= 255:
        return table[255] / 32768
    return (table[j] + (table[j + 1] - table[j]) * (position - j)) / 32768


def weighted_pt(pt, weight):
    return (pt * weight + (1 << 14)) >> 15
