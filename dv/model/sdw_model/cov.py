"""Covariance accumulation and block-floating normalization

A matrix is a dict {(i, j): (re, im)} over the upper triangle i <= j.  The
normalized mantissas are 24-bit signed and the true value of an entry is
mantissa * 2**exponent.
"""

from . import pack

N = pack.param("N_ELEM")
N_POL = pack.param("N_POL")
ACC_W = pack.param("COV_ACC_W")
MANT_W = pack.param("MANT_W")
LEAD_BIT = pack.param("MANT_LEAD_BIT")
LANES = pack.param("MAT_LANES")
BEATS = pack.param("MAT_BEATS")
EXP_W = pack.param("EXP_W")


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def upper_index():
    """Upper-triangle (i, j) pairs in stream order, k = 16i - i(i-1)/2 + (j - i)."""
    return [(i, j) for i in range(N) for j in range(i, N)]


UPPER = upper_index()


def accumulate(snapshots):
    """Sum x(i) * conj(x(j)) over snapshots; each snapshot is 16 (i, q) pairs by element."""
    matrix = {key: (0, 0) for key in UPPER}
    for snap in snapshots:
        for i, j in UPPER:
            ai, aq = snap[i]
            bi, bq = snap[j]
            re, im = matrix[(i, j)]
            re = wrap(re + ai * bi + aq * bq, ACC_W)
            im = wrap(im + aq * bi - ai * bq, ACC_W)
            matrix[(i, j)] = (re, im)
    return matrix


def shift_round(value, shift):
    """value * 2**-shift, rounded half up (toward plus infinity) when shift > 0."""
    if shift <= 0:
        return value << -shift
    return (value + (1 << (shift - 1))) >> shift


def normalize(matrix):
    """Return (mantissas, exponent): the largest diagonal's leading one lands on bit 21."""
    peak = max(matrix[(i, i)][0] for i in range(N))
    if peak <= 0:
        exponent = -LEAD_BIT
    else:
        exponent = peak.bit_length() - 1 - LEAD_BIT
    mant = {}
    for key, (re, im) in matrix.items():
        mant[key] = (wrap(shift_round(re, exponent), MANT_W), wrap(shift_round(im, exponent), MANT_W))
    return mant, exponent


def beats(mant, exponent, tag, n_snap):
    """Seventeen sdw_cov_beat_t values of a normalized matrix."""
    out = []
    for beat in range(BEATS):
        keys = UPPER[beat * LANES:(beat + 1) * LANES]
        out.append({
            "tag": dict(tag), "beat": beat, "last": int(beat == BEATS - 1), "exponent": exponent,
            "n_snap": n_snap, "re": [mant[k][0] for k in keys], "im": [mant[k][1] for k in keys]})
    return out


def from_beats(beat_list):
    """Mantissa dict and exponent back from seventeen cov beats."""
    mant = {}
    for beat in beat_list:
        keys = UPPER[beat["beat"] * LANES:(beat["beat"] + 1) * LANES]
        for lane, key in enumerate(keys):
            mant[key] = (beat["re"][lane], beat["im"][lane])
    return mant, beat_list[0]["exponent"]


class Cov:
    """Sample stream in (sdw_cal_smp_t), matrix beats and end events out.

    Each polarization fills its own snapshot register, and every completed
    snapshot of either polarization is added to the one covariance.
    """

    def __init__(self):
        self.clear()

    def clear(self):
        self.snap = [[None] * N for _ in range(N_POL)]
        self.count = [0] * N_POL
        self.snapshots = []

    def push(self, smp):
        """Take one drift-to-cov beat; return (beats, end_event or None)."""
        if not smp["eop"]:
            pol = smp.get("pol", 0)
            self.snap[pol][smp["elem"]] = (smp["i"], smp["q"])
            self.count[pol] += 1
            if self.count[pol] == N:
                self.snapshots.append(list(self.snap[pol]))
                self.snap[pol] = [None] * N
                self.count[pol] = 0
            return [], None
        snapshots = self.snapshots
        self.clear()
        status = smp["err"]
        event = {"slot": smp["tag"]["slot"], "status": status, "n_snap": smp["n_snap"]}
        if status != pack.STATUS["ST_OK"]:
            return [], event
        mant, exponent = normalize(accumulate(snapshots))
        return beats(mant, exponent, smp["tag"], smp["n_snap"]), event
