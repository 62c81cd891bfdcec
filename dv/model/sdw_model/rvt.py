"""Unitary real transform

T = Re(Q^H R Q) with Q = (1/sqrt 2) [[I, iI], [J, -iJ]].  Every entry of T is
half a signed sum S of four real or imaginary parts of R, read from the upper
triangle only (R(a, b) = conj R(b, a) below the diagonal).  The mantissa is
S / 4 rounded, with the exponent raised by one, so the rounding carry of cov
stays inside 24 bits.
"""

from . import cov, pack

N = pack.param("N_ELEM")
H = pack.param("N_HALF")
MANT_W = pack.param("MANT_W")


def entry(mant, a, b):
    """R(a, b) as (re, im) from the upper triangle."""
    if a <= b:
        return mant[(a, b)]
    re, im = mant[(b, a)]
    return re, -im


def terms(i, j):
    """The four (part, sign, row, col) terms of T(i, j) before the halving, i <= j."""
    m = N - 1
    if j < H:
        return [("re", 1, i, j), ("re", 1, j, m - i), ("re", 1, i, m - j), ("re", 1, m - i, m - j)]
    if i < H:
        c = j - H
        # T12 = -1/2 Im(A + J B^H - B J - J D J)
        return [("im", -1, i, c), ("im", 1, c, m - i), ("im", 1, i, m - c), ("im", 1, m - i, m - c)]
    r, c = i - H, j - H
    return [("re", 1, r, c), ("re", -1, c, m - r), ("re", -1, r, m - c), ("re", 1, m - r, m - c)]


def full_sums(mant):
    """Unhalved four-term sums S(i, j) = 2 T(i, j) over the upper triangle."""
    sums = {}
    for i, j in cov.UPPER:
        total = 0
        for part, sign, a, b in terms(i, j):
            re, im = entry(mant, a, b)
            total += sign * (re if part == "re" else im)
        sums[(i, j)] = total
    return sums


def quarter(total):
    """floor((S + 2) / 4): T rounded to a multiple of 2**(e + 1), halves up."""
    return (total + 2) >> 2


SUB_SIDE = 3
SUB_N = pack.param("SUB_N")
SUB_HALF = pack.param("SUB_HALF")
SUB_CENTRE = pack.param("SUB_CENTRE")
ROOT_TWO = 23726566


def sub_element(k, m):
    """Array element of subarray element m (row-major 3x3) in subarray k (row offset k // 2, column k % 2)."""
    return 4 * (m // SUB_SIDE + k // 2) + (m % SUB_SIDE + k % 2)


def subarray_sums(mant):
    """U(a, b): exact complex sum of the four subarray covariances, as (re, im), for a, b in 0 to 8."""
    sums = {}
    for a in range(SUB_N):
        for b in range(SUB_N):
            re_total = im_total = 0
            for k in range(4):
                re, im = entry(mant, sub_element(k, a), sub_element(k, b))
                re_total += re
                im_total += im
            sums[(a, b)] = (re_total, im_total)
    return sums


def smooth_entry(sums, r, c):
    """t(r, c) of the smoothed 9x9 matrix for r <= c <= 8."""
    m = SUB_N - 1

    def re(a, b):
        return sums[(a, b)][0]

    def im(a, b):
        return sums[(a, b)][1]

    centre = SUB_CENTRE
    if r == centre and c == centre:
        return (2 * re(centre, centre) + 8) >> 4
    if c == centre:
        w = re(r, centre) + re(m - r, centre)
        return (w * ROOT_TWO + (1 << 27)) >> 28
    if r == centre:
        q = c - centre - 1
        w = im(centre, m - q) - im(centre, q)
        return (w * ROOT_TWO + (1 << 27)) >> 28
    if c < centre:
        p, q = r, c
        v = re(p, q) + re(p, m - q) + re(m - p, q) + re(m - p, m - q)
    elif r < centre:
        p, q = r, c - centre - 1
        v = -im(p, q) + im(p, m - q) - im(m - p, q) + im(m - p, m - q)
    else:
        p, q = r - centre - 1, c - centre - 1
        v = re(p, q) - re(p, m - q) - re(m - p, q) + re(m - p, m - q)
    return (v + 8) >> 4


def smooth_transform(mant):
    """Smoothed real matrix in the 16x16 frame, rows and columns 9 to 15 zero."""
    sums = subarray_sums(mant)
    values = {}
    for r, c in cov.UPPER:
        values[(r, c)] = cov.wrap(smooth_entry(sums, r, c), MANT_W) if c < SUB_N else 0
    return values


def transform(mant, exponent, smooth=0):
    """Return (T upper-triangle mantissas, exponent + 1); smooth selects the subarray-averaged 9x9 form."""
    if smooth:
        return smooth_transform(mant), exponent + 1
    return {key: cov.wrap(quarter(total), MANT_W) for key, total in full_sums(mant).items()}, exponent + 1


def beats(values, exponent, tag, n_snap):
    out = []
    for beat in range(cov.BEATS):
        keys = cov.UPPER[beat * cov.LANES:(beat + 1) * cov.LANES]
        out.append({"tag": dict(tag), "beat": beat, "last": int(beat == cov.BEATS - 1), "exponent": exponent,
                    "n_snap": n_snap, "val": [values[k] for k in keys]})
    return out


def from_beats(beat_list):
    values = {}
    for beat in beat_list:
        keys = cov.UPPER[beat["beat"] * cov.LANES:(beat["beat"] + 1) * cov.LANES]
        for lane, key in enumerate(keys):
            values[key] = beat["val"][lane]
    return values, beat_list[0]["exponent"]


def run(cov_beats, smooth=0):
    """Seventeen cov beats in, seventeen real matrix beats out (tag and n_snap of beat 16)."""
    mant, exponent = cov.from_beats(cov_beats)
    values, exponent = transform(mant, cov_beats[-1]["exponent"], smooth)
    return beats(values, exponent, cov_beats[-1]["tag"], cov_beats[-1]["n_snap"])
