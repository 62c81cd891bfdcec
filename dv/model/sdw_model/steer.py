"""Steering vectors, bit-true

Models sdw_steer as the steering vector specification states it (sections
Job constants, Sine lookup, Direction to phase).  The sine table and the
angle constant are built here from their definitions.
"""

import math

PHASE_BITS = 22
QUARTER_BITS = PHASE_BITS - 2
TABLE_BITS = 9
STEER_FRAC = 17
ANGLE_TURN = (2 ** 35 // 3600 + 1) // 2


def _round_away(value):
    return int(math.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1)


TAB = [_round_away((1 << STEER_FRAC) * math.sin(math.pi * i / (2 << TABLE_BITS)))
       for i in range((1 << TABLE_BITS) + 1)]
DEL = [TAB[i + 1] - TAB[i] for i in range(1 << TABLE_BITS)] + [0]


def sin_fixed(phi):
    """SIN(phi) for a 22-bit phase, 17 fraction bits."""
    quadrant = phi >> QUARTER_BITS
    rest = phi % (1 << QUARTER_BITS)
    folded = (1 << QUARTER_BITS) - rest if quadrant in (1, 3) else rest
    shift = QUARTER_BITS - TABLE_BITS
    index = folded >> shift
    frac = folded % (1 << shift)
    magnitude = TAB[index] + ((DEL[index] * frac + (1 << (shift - 1))) >> shift)
    return -magnitude if quadrant in (2, 3) else magnitude


def cos_fixed(phi):
    return sin_fixed((phi + (1 << QUARTER_BITS)) % (1 << PHASE_BITS))


def angle_phase(angle):
    """0.1 degree units to a 22-bit phase."""
    return ((angle * ANGLE_TURN + (1 << 11)) >> 12) % (1 << PHASE_BITS)


def job_constants(scale, pos_x, pos_y):
    """GX(k), GY(k) from the Q2.14 scale and the Q4.12 positions of elements 0 to 7."""
    gx = [(scale * x + (1 << 8)) >> 9 for x in pos_x]
    gy = [(scale * y + (1 << 8)) >> 9 for y in pos_y]
    return gx, gy


def vector(el, az, constants):
    """(cos_psi[8], sin_psi[8]) of the point (el, az) in 0.1 degree."""
    gx, gy = constants
    se = sin_fixed(angle_phase(el))
    ca = cos_fixed(angle_phase(az))
    sa = sin_fixed(angle_phase(az))
    u = (se * ca + (1 << 15)) >> 16
    v = (se * sa + (1 << 15)) >> 16
    cos_psi, sin_psi = [], []
    for k in range(len(gx)):
        phi = ((gx[k] * u + gy[k] * v + (1 << 13)) >> 14) % (1 << PHASE_BITS)
        cos_psi.append(cos_fixed(phi))
        sin_psi.append(sin_fixed(phi))
    return cos_psi, sin_psi


CENTRE_LANE = 4
CENTRE_VALUE = 92682


def smooth_vector(el, az, constants):
    """(cos_psi[8], sin_psi[8]) of the nine-element subarray vector in steering lane order."""
    cos_sub, sin_sub = vector(el, az, constants)
    cos_psi = list(cos_sub) + [0] * (8 - len(cos_sub))
    sin_psi = list(sin_sub) + [0] * (8 - len(sin_sub))
    cos_psi[CENTRE_LANE] = CENTRE_VALUE
    return cos_psi, sin_psi
