"""Independent track reference"""

import math
from dataclasses import dataclass, field

VEC_W = 18
VEC_FRAC = 16
RATE_W = 18
CORDIC_ITERS = 16
CORDIC_W = 26
CORDIC_FRAC = 20
ANGLE_W = 24
ANGLE_FRAC = 10
SLOTS = 256

STATE_NONE = 0
STATE_NEW = 1
STATE_UPDATED = 2
STATE_COASTED = 3

HALF_TURN = 1800 << ANGLE_FRAC
FULL_CIRCLE = 3600


def rnd(value, shift):
    assert shift >= 1
    return (value + (1 << (shift - 1))) >> shift


def sat(value, width=VEC_W):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, value))


def round_half_up(value):
    return math.floor(value + 0.5)


# CORDIC constants
ATAN = [round_half_up(math.atan(2.0 ** -i) * 1800 / math.pi * (1 << ANGLE_FRAC))
        for i in range(CORDIC_ITERS)]
GAIN = math.prod(math.sqrt(1 + 2.0 ** (-2 * i)) for i in range(CORDIC_ITERS))
C_INV_K2 = round_half_up((1 << CORDIC_FRAC) / GAIN ** 2)
C_K = round_half_up(GAIN * (1 << 16))


def note_extent(extent, x, y, z):
    if extent is not None:
        extent["xy"] = max(extent.get("xy", 0), abs(x), abs(y))
        extent["z"] = max(extent.get("z", 0), abs(z))


def rot(x, y, z, extent=None):
    note_extent(extent, x, y, z)
    for i in range(CORDIC_ITERS):
        if z >= 0:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
        else:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
        note_extent(extent, x, y, z)
    return x, y


def vec(x, y, extent=None):
    z = 0
    note_extent(extent, x, y, z)
    for i in range(CORDIC_ITERS):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
        note_extent(extent, x, y, z)
    return x, z


def peak_vector(azimuth, elevation, extent=None):
    # Elevation pair, scaled by 1/K
    xe, ye = rot(C_INV_K2, 0, elevation << ANGLE_FRAC, extent)

    # Fold the azimuth to a quadrant and a remainder
    folded = azimuth - FULL_CIRCLE if azimuth >= 3150 else azimuth
    if folded < 450:
        quadrant = 0
    elif folded < 1350:
        quadrant = 1
    elif folded < 2250:
        quadrant = 2
    else:
        quadrant = 3
    remainder = folded - 900 * quadrant

    # Rotate the quadrant start by the remainder
    start = [(ye, 0), (0, ye), (-ye, 0), (0, -ye)][quadrant]
    u20, v20 = rot(start[0], start[1], remainder << ANGLE_FRAC, extent)
    w20 = rnd(xe * C_K, 16)
    return (rnd(u20, 4), rnd(v20, 4), rnd(w20, 4))


def angles(vector, extent=None):
    u, v, w = vector

    # Azimuth from the horizontal pair
    x0, y0 = u << 4, v << 4
    base = 0
    if x0 < 0:
        x0, y0 = -x0, -y0
        base = HALF_TURN
    rho, za = vec(x0, y0, extent)
    azimuth = rnd(base + za, ANGLE_FRAC)
    if azimuth < 0:
        azimuth += FULL_CIRCLE
    elif azimuth >= FULL_CIRCLE:
        azimuth -= FULL_CIRCLE

    # Elevation against the gain-matched vertical
    x1 = rnd(max(w, 0) * C_K, 12)
    _, ze = vec(x1, rho, extent)
    elevation = min(max(rnd(ze, ANGLE_FRAC), 0), 900)
    return azimuth, elevation


def recip_seed(index):
    divisor = 129 + 2 * index
    return ((1 << 24) + divisor) // (2 * divisor)


RECIP = [recip_seed(i) for i in range(64)]


def reciprocal(dt):
    """Return (y1, e) with 1/dt close to y1 x 2^-(16 + e), for 1 <= dt < 2^32."""
    assert 1 <= dt < 1 << 32
    exponent = dt.bit_length() - 1
    normal = dt << (31 - exponent)
    mantissa = normal >> 16
    index = (normal >> 25) & 63
    seed = RECIP[index]
    y1 = rnd(seed * ((1 << 32) - mantissa * seed), 31)
    return y1, exponent


@dataclass
class Params:
    ctrl: int = 0x0010_4000
    gate: int = 0x1000
    misses: int = 3
    timeout: int = 0x001E_8480
    dt_min: int = 0x2710
    horizon: int = 0x0F_4240

    @property
    def enable(self):
        return self.ctrl & 1

    @property
    def alpha(self):
        return (self.ctrl >> 8) & 0xFF

    @property
    def beta(self):
        return (self.ctrl >> 16) & 0xFF

    @property
    def gate_field(self):
        return self.gate & 0xFFFF

    @property
    def misses_field(self):
        return self.misses & 0xF

    @property
    def timeout_field(self):
        return self.timeout & 0xFFFF_FFFF

    @property
    def dt_min_field(self):
        return self.dt_min & 0xFF_FFFF

    @property
    def horizon_field(self):
        return self.horizon & 0xFF_FFFF


@dataclass
class Track:
    position: tuple = (0, 0, 0)
    rate: tuple = (0, 0, 0)
    address: int = 0
    epoch: int = 0
    stamp: int = 0
    updates: int = 0
    misses: int = 0


@dataclass
class Fields:
    state: int = STATE_NONE
    peak: int = 0
    updates: int = 0
    residual: int = 0
    azimuth: int = 0
    elevation: int = 0

    def beat7(self):
        return (self.azimuth | self.elevation << 16 | self.state << 26 | self.peak << 28
                | self.updates << 32 | self.residual << 48)


def predict(track, dt, params):
    horizon = min(dt, params.horizon_field)
    return tuple(sat(x + rnd(r * horizon, 16)) for x, r in zip(track.position, track.rate))


def associate(vectors, prediction):
    """Return (k*, d_k*, residual vector) of the peak nearest the prediction."""
    best = None
    for k, m in enumerate(vectors):
        residual = tuple(mc - pc for mc, pc in zip(m, prediction))
        distance = sum(abs(rc) for rc in residual)
        if best is None or distance < best[1]:
            best = (k, distance, residual)
    return best


def filter_update(prediction, rate, residual, dt, params):
    position = tuple(sat(pc + rnd(params.alpha * rc, 8)) for pc, rc in zip(prediction, residual))
    if dt >= 1 and dt >= params.dt_min_field:
        y1, exponent = reciprocal(dt)
        rate = tuple(sat(xc + rnd(params.beta * rc * y1, 8 + exponent))
                     for xc, rc in zip(rate, residual))
    return position, rate


def filter_record(old, restart, dt, vectors, params):
    """Return (fields without angles, new track without owner) of one record."""
    if not restart:
        prediction = predict(old, dt, params)
        k, distance, residual = associate(vectors, prediction)
        if distance <= params.gate_field:
            position, rate = filter_update(prediction, old.rate, residual, dt, params)
            new = Track(position, rate, updates=min(old.updates + 1, 255), misses=0)
            return Fields(STATE_UPDATED, k, new.updates, min(distance, 65535)), new
        if old.misses < params.misses_field:
            new = Track(prediction, old.rate, updates=old.updates, misses=old.misses + 1)
            return Fields(STATE_COASTED, 0, new.updates, min(distance, 65535)), new
    return Fields(STATE_NEW), Track(vectors[0], (0, 0, 0))


@dataclass
class Store:
    tracks: list = field(default_factory=lambda: [Track() for _ in range(SLOTS)])
    valid: list = field(default_factory=lambda: [False] * SLOTS)
    used: list = field(default_factory=lambda: [False] * SLOTS)
    zero_epoch: list = field(default_factory=lambda: [False] * SLOTS)

    def owner_check(self, slot, address, epoch, timestamp, params):
        """Return (restart, dt) of a record before its peaks are looked at."""
        old = self.tracks[slot]
        dt = (timestamp - old.stamp) % (1 << 32)
        restart = (not self.valid[slot] or old.address != address or old.epoch != epoch
                   or dt > params.timeout_field)
        return restart, dt

    def update(self, slot, address, epoch, timestamp, peaks, params):
        """Run one record on the update path and return its beat 7 fields.

        peaks holds (azimuth, elevation) of peaks 0 to N_SRC - 1, at least one.
        """
        assert 1 <= len(peaks) <= 3
        vectors = [peak_vector(a, e) for a, e in peaks]
        restart, dt = self.owner_check(slot, address, epoch, timestamp, params)
        fields, new = filter_record(self.tracks[slot], restart, dt, vectors, params)

        # Write the word and its bits
        new.address, new.epoch, new.stamp = address, epoch, timestamp
        self.tracks[slot] = new
        self.valid[slot] = True
        self.used[slot] = True
        self.zero_epoch[slot] = epoch == 0
        fields.azimuth, fields.elevation = angles(new.position)
        return fields

    def clear(self, slots):
        for slot in slots:
            self.valid[slot] = False

    def epoch_wrap(self):
        for slot in range(SLOTS):
            if self.zero_epoch[slot]:
                self.valid[slot] = False

    def sweep(self):
        for slot in range(SLOTS):
            if not self.used[slot]:
                self.valid[slot] = False
            self.used[slot] = False

    def reset(self):
        self.valid = [False] * SLOTS
        self.used = [False] * SLOTS
        self.zero_epoch = [False] * SLOTS
