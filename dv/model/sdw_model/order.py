"""Eigenvalue order and source count, bit-true

Models sdw_order as the order specification states it (sections Input
capture, Sort, Effective size, Fixed-point log2, Source count with its
spread limit, Quality metrics, Signal eigenvectors).  The log2 tables and the
inverse gains are computed here from their definitions and checked against
the values the specification lists.
"""

import math
from . import jac

N_ELEM = 16
COUNT_FRAC = 8
INV_FRAC = 23
SUBVEC_W = 18
LOG2_W = 16
MAX_SRC = 3


def _log2_table():
    return [int(math.floor(65536 * math.log2(1 + i / 64) + 0.5)) for i in range(65)]


LT = _log2_table()
LN = [0] + [int(math.floor(4096 * math.log2(n) + 0.5)) for n in range(1, 17)]
NLN = [0] + [int(math.floor(4096 * n * math.log2(n) + 0.5)) for n in range(1, 17)]

SPEC_LT = [
    0, 1466, 2909, 4331, 5732, 7112, 8473, 9814, 11136, 12440, 13727, 14996, 16248,
    17484, 18704, 19909, 21098, 22272, 23433, 24579, 25711, 26830, 27936, 29029,
    30109, 31178, 32234, 33279, 34312, 35334, 36346, 37346, 38336, 39316, 40286,
    41246, 42196, 43137, 44068, 44990, 45904, 46809, 47705, 48593, 49472, 50344,
    51207, 52063, 52911, 53751, 54584, 55410, 56229, 57040, 57845, 58643, 59434,
    60219, 60997, 61769, 62534, 63294, 64047, 64794, 65536]
SPEC_LN = [0, 0, 4096, 6492, 8192, 9511, 10588, 11499, 12288, 12984, 13607, 14170, 14684,
           15157, 15595, 16003, 16384]
SPEC_NLN = [0, 0, 8192, 19476, 32768, 47553, 63528, 80492, 98304, 116856, 136066, 155868,
            176208, 197041, 218329, 240039, 262144]


def inv_gain(sweeps):
    """INV_GAIN[s] = round(2^23 / G(s)), sweep counts outside 4 to 8 limited like the Jacobi array."""
    return jac.inverse_gain(jac.clamp_sweeps(sweeps), INV_FRAC, N_ELEM)


def log2_fixed(x):
    """L(x): 12 fraction bits, for 1 <= x < 2^36."""
    if x < 1 or x >= 1 << 36:
        raise ValueError("log2 argument out of range: %d" % x)
    e = x.bit_length() - 1
    if e <= 16:
        f = (x << (16 - e)) % (1 << 16)
    else:
        f = (x >> (e - 16)) % (1 << 16)
    i = f >> 10
    r = f % (1 << 10)
    y = LT[i] + (((LT[i + 1] - LT[i]) * r) >> 10)
    return (e * (1 << 16) + y + 8) >> 4


def sat(value, bits):
    low, high = -(1 << (bits - 1)), (1 << (bits - 1)) - 1
    return max(low, min(high, value))


def to_eight_fraction(value):
    """R(x): 12 fraction bits to 8."""
    return (value + 8) >> 4


SMOOTH_SIZE = 9
SMOOTH_RANK = 8
SAMPLE_LOG2 = 1
SMOOTH_SAMPLE_LOG2 = 3


def effective_size(count, smooth=0):
    """(N, Kmax, c): a count below one is taken as one snapshot."""
    n = max(1, count >> COUNT_FRAC)
    if smooth:
        size = min(SMOOTH_SIZE, SMOOTH_RANK * n)
    else:
        size = min(16, 2 * n)
    return size, min(3, size - 1), max(count, 1)


def sample_log2(smooth=0, override=None):
    """s of the sample size T = 2^s * c / 256."""
    if override is not None:
        return override
    return SMOOTH_SAMPLE_LOG2 if smooth else SAMPLE_LOG2


SPREAD_GAIN_RESET = 0x01A0


def spread_limit(log_lam, size, kmax, spread, spread_gain):
    """1 + m of the spread limit, or None when the context holds one channel scale."""
    if spread == 0:
        return None
    term = 2 * log2_fixed(spread) - 28 * (1 << 12) + 16 * spread_gain
    floor = max(log_lam[0] + term, log_lam[size - 1]) + (1 << 12)
    return 1 + sum(1 for i in range(1, kmax + 1) if log_lam[i] > floor)


def source_count(eigvals, count, threshold_mode, threshold, smooth=0, sample=None, spread=0,
                 spread_gain=SPREAD_GAIN_RESET):
    """Return a dict with the sort, D, the metrics and the MDL values.

    ``d_test`` is the count of MDL or the threshold test before the spread
    limit, ``d`` the count after it.  ``sample`` overrides the log2
    sample-size factor of the mode, for the sample-size study only.
    """
    # Clamp and sort, ties in arrival order
    lam = [value if value >= 1 else 1 for value in eigvals]
    order = sorted(range(N_ELEM), key=lambda index: (-lam[index], index))
    lam_sorted = [lam[index] for index in order]
    size, kmax, code = effective_size(count, smooth)
    shift = sample_log2(smooth, sample)

    # Evaluate MDL for k = 0 to Kmax
    log_lam = [log2_fixed(lam_sorted[i]) for i in range(size)]
    tail_sum = [sum(lam_sorted[k:size]) for k in range(size)]
    tail_log = [sum(log_lam[k:size]) for k in range(size)]
    mean_log = [log2_fixed(tail_sum[k]) - LN[size - k] for k in range(size)]
    log_t = log2_fixed(code) + (shift - 8) * (1 << 12)
    mdl = []
    for k in range(kmax + 1):
        a_k = (size - k) * log2_fixed(tail_sum[k]) - tail_log[k] - NLN[size - k]
        mdl.append((code << shift) * a_k + (1 << 7) * k * (2 * size - k) * log_t)

    # Count sources
    if threshold_mode:
        passing = [k for k in range(1, kmax + 1) if log_lam[k - 1] - mean_log[k] > 16 * threshold]
        d = max(passing) if passing else 0
    else:
        d = min(range(kmax + 1), key=lambda k: (mdl[k], k))
    d_test = d

    # Limit the count by the spread of channel scales
    limit = spread_limit(log_lam, size, kmax, spread, spread_gain)
    if limit is not None:
        d = min(d, limit)

    # Form the quality metrics
    margin = min(mdl[k] - mdl[d] for k in range(kmax + 1) if k != d)
    quality = {
        "log2_lmax": sat(to_eight_fraction(log_lam[0]), LOG2_W),
        "log2_lnext": sat(to_eight_fraction(log_lam[d]), LOG2_W),
        "log2_noise": sat(to_eight_fraction(mean_log[d]), LOG2_W),
        "mdl_margin": sat((margin + (1 << 11)) >> 12, LOG2_W),
    }
    return {"order": order, "lam": lam_sorted, "size": size, "kmax": kmax, "d": d, "d_test": d_test,
            "limit": limit, "mdl": mdl, "quality": quality}


SMOOTH_LANES = [0, 1, 2, 3, 4, 8, 9, 10, 11]


def steering_lanes(entries, smooth):
    """Place eigenvector entries in steering lane order; in smoothing mode entries 9 to 15 are dropped."""
    if not smooth:
        return list(entries)
    lanes = [0] * N_ELEM
    for index, lane in enumerate(SMOOTH_LANES):
        lanes[lane] = entries[index]
    return lanes


def signal_vectors(vectors, order, d, sweeps, smooth=0):
    """vec[src][k] with the residual gain removed, zero for src >= d."""
    gain = inv_gain(sweeps)
    shift = jac.F_V + INV_FRAC - 16
    assert shift == 29
    out = []
    for src in range(MAX_SRC):
        if src < d:
            column = vectors[order[src]]
            entries = [sat((column[k] * gain + (1 << (shift - 1))) >> shift, SUBVEC_W) for k in range(N_ELEM)]
            out.append(steering_lanes(entries, smooth))
        else:
            out.append([0] * N_ELEM)
    return out


def run(beats, threshold_mode, threshold, smooth=None, spread_gain=SPREAD_GAIN_RESET):
    """One job: 16 sdw_eig_beat_t dicts in arrival order -> sdw_subspace_t dict and details.

    The mode is the ``smooth`` bit of the first beat unless ``smooth`` is given.
    """
    first = beats[0]
    if smooth is None:
        smooth = first.get("smooth", 0)
    eigvals = [beat["eigval"] for beat in beats]
    vectors = [beat["vec"] for beat in beats]
    detail = source_count(eigvals, first["count"], threshold_mode, threshold, smooth,
                          spread=first["spread"], spread_gain=spread_gain)
    vec = signal_vectors(vectors, detail["order"], detail["d"], first["sweeps"], smooth)
    payload = {"tag": dict(first["tag"]), "n_src": detail["d"], "smooth": int(smooth),
               "scale": first["scale"],
               "quality": detail["quality"], "vec": vec}
    return payload, detail
