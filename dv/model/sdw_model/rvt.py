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


def transform(mant, exponent):
    """Return (T upper-triangle mantissas, exponent + 1)."""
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


def run(cov_beats):
    """Seventeen cov beats in, seventeen real matrix beats out (tag and n_snap of beat 16)."""
    mant, exponent = cov.from_beats(cov_beats)
    values, exponent = transform(mant, cov_beats[-1]["exponent"])
    return beats(values, exponent, cov_beats[-1]["tag"], cov_beats[-1]["n_snap"])
