"""Angle tracks of sdw_track"""

import copy
import math

from . import pack

P = pack.param
ITERS = P("TRACK_CORDIC_ITERS")
CORDIC_W = P("TRACK_CORDIC_W")
ANGLE_W = P("TRACK_ANGLE_W")
ANGLE_FRAC = P("TRACK_ANGLE_FRAC")
VEC_W = P("TRACK_VEC_W")
RATE_W = P("TRACK_RATE_W")
AXES = P("TRACK_AXES")
N_TRACKS = P("N_TRACKS")
DIST_W = P("TRACK_DIST_W")
RECIP_INDEX_W = P("TRACK_RECIP_INDEX_W")
UPDATES_MAX = (1 << P("TRACK_UPDATES_W")) - 1
RESIDUAL_MAX = (1 << P("TRACK_RESIDUAL_W")) - 1
STAMP_MOD = 1 << P("TS_W")
STATE = dict(pack.ENUM_MEMBERS["sdw_track_state_e"])
NONE, NEW, UPDATED, COASTED = (STATE[name] for name in
                               ("TRACK_NONE", "TRACK_NEW", "TRACK_UPDATED", "TRACK_COASTED"))

# Angles in 0.1 degree, z with 10 fraction bits
FULL_TURN = 3600
HALF_TURN_Z = 1800 << ANGLE_FRAC
EL_MAX = 900


def round_half_up(value):
    return math.floor(value + 0.5)


# CORDIC constants
ATAN = [round_half_up(math.atan(2.0 ** -i) * 1800 / math.pi * (1 << ANGLE_FRAC)) for i in range(ITERS)]
K = math.prod(math.sqrt(1 + 2.0 ** (-2 * i)) for i in range(ITERS))
C_INV_K2 = round_half_up((1 << 20) / K ** 2)
C_K = round_half_up(K * (1 << 16))

# Reciprocal seeds, 2^23 / (129 + 2i) rounded half up in integers
RECIP = [((1 << 24) + (129 + 2 * i)) // (2 * (129 + 2 * i)) for i in range(1 << RECIP_INDEX_W)]


def rnd(a, s):
    return (a + (1 << (s - 1))) >> s


def sat(a):
    return max(-(1 << (VEC_W - 1)), min((1 << (VEC_W - 1)) - 1, a))


def _check(x, y, z):
    limit = 1 << (CORDIC_W - 1)
    if not (-limit <= x < limit and -limit <= y < limit):
        raise AssertionError("CORDIC x, y = %d, %d leave %d bits" % (x, y, CORDIC_W))
    if not -(1 << (ANGLE_W - 1)) <= z < (1 << (ANGLE_W - 1)):
        raise AssertionError("CORDIC z = %d leaves %d bits" % (z, ANGLE_W))


def rotate(x, y, z):
    _check(x, y, z)
    for i in range(ITERS):
        if z >= 0:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
        else:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
        _check(x, y, z)
    return x, y


def vector(x, y):
    z = 0
    _check(x, y, z)
    for i in range(ITERS):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
        _check(x, y, z)
    return x, z


def unit_vector(az, el):
    """Direction of a peak with 16 fraction bits."""
    xe, ye = rotate(C_INV_K2, 0, el << ANGLE_FRAC)

    # Split the azimuth into a quadrant and a rest of -45 to 45 degrees
    turned = az - FULL_TURN if az >= 3150 else az
    quadrant = 0 if turned < 450 else 1 if turned < 1350 else 2 if turned < 2250 else 3
    rest = turned - 900 * quadrant
    start = ((ye, 0), (0, ye), (-ye, 0), (0, -ye))[quadrant]
    u20, v20 = rotate(start[0], start[1], rest << ANGLE_FRAC)

    w20 = rnd(xe * C_K, 16)
    return rnd(u20, 4), rnd(v20, 4), rnd(w20, 4)


def angles(u, v, w):
    """(azimuth, elevation from zenith) in 0.1 degree of a direction estimate."""
    x0, y0 = 16 * u, 16 * v
    base = 0
    if x0 < 0:
        x0, y0, base = -x0, -y0, HALF_TURN_Z
    rho, za = vector(x0, y0)
    az = rnd(base + za, ANGLE_FRAC)
    if az < 0:
        az += FULL_TURN
    elif az >= FULL_TURN:
        az -= FULL_TURN

    # Clamp w at the horizon and scale it by K to match the CORDIC gain in rho
    x1 = rnd(max(w, 0) * C_K, 12)
    _, ze = vector(x1, rho)
    el = max(0, min(EL_MAX, rnd(ze, ANGLE_FRAC)))
    return az, el


def reciprocal(dt):
    """(y1, e) with 1 / dt close to y1 * 2^-(16 + e), for dt >= 1."""
    if dt < 1 or dt >= STAMP_MOD:
        raise ValueError("dt %d outside 1 to 2^32 - 1" % dt)
    e = dt.bit_length() - 1
    n = dt << (31 - e)
    d = n >> 16
    seed = RECIP[(n >> 25) % (1 << RECIP_INDEX_W)]
    return rnd(seed * ((1 << 32) - d * seed), 31), e


def distance(m, p):
    return sum(abs(a - b) for a, b in zip(m, p))


def empty_word():
    return pack.zero("sdw_track_word_t")


def fields_of(state, peak, updates, residual, direction):
    if state == NONE:
        return pack.zero("sdw_track_fields_t")
    az, el = angles(*direction)
    return {"residual": min(residual, RESIDUAL_MAX), "updates": updates, "peak": peak, "state": state,
            "el": el, "az": az}


def step(word, fresh, dt, peaks, param):
    """Filter one record into a track: returns (state, peak, residual, new word without owner fields)."""
    if not fresh:
        # Predict over at most the horizon
        h = min(dt, param["horizon"])
        predicted = [sat(x + rnd(rate * h, 16)) for x, rate in zip(word["dir"], word["rate"])]

        # Take the nearest peak, the lower index on a tie
        distances = [distance(m, predicted) for m in peaks]
        best = min(range(len(peaks)), key=lambda k: (distances[k], k))
        nearest = distances[best]
        if nearest >= 1 << DIST_W:
            raise AssertionError("distance %d leaves %d bits" % (nearest, DIST_W))

        if nearest <= param["gate"]:
            residual = [m - p for m, p in zip(peaks[best], predicted)]
            direction = [sat(p + rnd(param["alpha"] * r, 8)) for p, r in zip(predicted, residual)]
            rate = list(word["rate"])
            if dt >= 1 and dt >= param["dt_min"]:
                y1, e = reciprocal(dt)
                rate = [sat(v + rnd(param["beta"] * r * y1, 8 + e)) for v, r in zip(rate, residual)]
            new = {"misses": 0, "updates": min(word["updates"] + 1, UPDATES_MAX), "rate": rate,
                   "dir": direction}
            return UPDATED, best, nearest, new

        if word["misses"] < param["misses"]:
            new = {"misses": word["misses"] + 1, "updates": word["updates"], "rate": list(word["rate"]),
                   "dir": predicted}
            return COASTED, 0, nearest, new

    new = {"misses": 0, "updates": 0, "rate": [0] * AXES, "dir": list(peaks[0])}
    return NEW, 0, 0, new


class TrackStore:
    def __init__(self):
        self.words = [empty_word() for _ in range(N_TRACKS)]
        self.valid_bits = [False] * N_TRACKS
        self.used_bits = [False] * N_TRACKS
        self.zero_epoch_bits = [False] * N_TRACKS

    # Read access

    def word(self, index):
        return copy.deepcopy(self.words[index])

    def valid(self, index):
        return self.valid_bits[index]

    def used(self, index):
        return self.used_bits[index]

    def zero_epoch(self, index):
        return self.zero_epoch_bits[index]

    # Records

    def on_update_path(self, result, job):
        return bool(job["param"]["enable"]) and result["n_src"] >= 1

    def owned(self, index, desc, job):
        """(fresh, dt): fresh when the record restarts the track regardless of its peaks."""
        word = self.words[index]
        dt = (desc["hdr"]["timestamp"] - word["stamp"]) % STAMP_MOD
        fresh = (not self.valid_bits[index] or word["dev_addr"] != desc["hdr"]["dev_addr"]
                 or word["epoch"] != desc["epoch"] or dt > job["param"]["timeout"])
        return fresh, dt

    def process(self, result, desc, job):
        if not self.on_update_path(result, job):
            return pack.zero("sdw_track_fields_t")
        index = job["index"]
        peaks = [unit_vector(peak["az"], peak["el"]) for peak in result["peak"][:result["n_src"]]]
        fresh, dt = self.owned(index, desc, job)
        state, best, residual, new = step(self.words[index], fresh, dt, peaks, job["param"])

        # Write the word with the job's owner fields and set its bits
        new.update({"stamp": desc["hdr"]["timestamp"], "epoch": desc["epoch"],
                    "dev_addr": desc["hdr"]["dev_addr"]})
        self.words[index] = new
        self.valid_bits[index] = True
        self.used_bits[index] = True

        # Write the zero-epoch bit from the job's epoch, so a slot taken over in another epoch survives a wrap
        self.zero_epoch_bits[index] = desc["epoch"] == 0
        return fields_of(state, best, new["updates"], residual, new["dir"])

    # Store maintenance

    def abort_clear(self, indices):
        for index in indices:
            self.valid_bits[index] = False

    def epoch_wrap(self):
        for index in range(N_TRACKS):
            if self.zero_epoch_bits[index]:
                self.valid_bits[index] = False

    def sweep(self):
        for index in range(N_TRACKS):
            if not self.used_bits[index]:
                self.valid_bits[index] = False
        self.used_bits = [False] * N_TRACKS

    def idle_sweeps(self, k):
        # One sweep period leaves the outcome to where the counter stood, so it has no model
        if k == 1:
            raise ValueError("an idle of one sweep period depends on timing")
        if k < 0:
            raise ValueError("negative idle %d" % k)
        if k >= 2:
            self.sweep()
            self.sweep()

    def reset(self):
        # Clear the flops only, because reset does not reach the macro
        self.valid_bits = [False] * N_TRACKS
        self.used_bits = [False] * N_TRACKS
        self.zero_epoch_bits = [False] * N_TRACKS
