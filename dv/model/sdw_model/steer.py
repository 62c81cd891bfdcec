"""Steering vectors, bit-true

Models sdw_steer as the steering vector specification states it (sections
Job constants, Sine lookup, Direction to phase).  The sine table and the
angle constant are built here from their definitions.
"""

import math

PHASE_BITS = 22
OCTANT_BITS = PHASE_BITS - 3
TABLE_BITS = 6
GUARD_BITS = 2
STEP_SHIFT = 23
TWO_PI = 25736
TWO_PI_SHIFT = 12
BEND_BITS = 6
STEER_FRAC = 17
ANGLE_TURN = (2 ** 35 // 3600 + 1) // 2


def _round_away(value):
    return int(math.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1)


def octant_tables(index_bits=TABLE_BITS, guard=GUARD_BITS, order=2):
    """SIN_TAB and COS_TAB at the centres of the first octant's cells, and BEND_TAB.

    ``order`` 2 adds the bend term d^2 / 2 from BEND_TAB.  ``order`` 1 has no
    bend term and scales both columns by (1 + cos(h/2)) / 2, h the cell width,
    which centres the error of the first-order step; ``order`` 0 is order 1
    without that gain.
    """
    half_cell = math.pi / (8 << index_bits)
    gain = (1.0 + math.cos(half_cell)) / 2.0 if order == 1 else 1.0
    one = 1 << (STEER_FRAC + guard)
    centres = [(2 * i + 1) * half_cell for i in range(1 << index_bits)]
    bend = None
    if order == 2:
        width = 1 << (OCTANT_BITS - index_bits - BEND_BITS)
        bend = [_round_away((2 * math.pi * (j + 0.5) * width / 2 ** STEP_SHIFT) ** 2 / 2 * 2 ** STEP_SHIFT)
                for j in range(1 << BEND_BITS)]
    return ([_round_away(one * gain * math.sin(x)) for x in centres],
            [_round_away(one * gain * math.cos(x)) for x in centres], bend)


def octant_pair(phi, tables, index_bits=TABLE_BITS, guard=GUARD_BITS):
    """(SIN(phi), COS(phi)) for a 22-bit phase, 17 fraction bits."""
    sin_tab, cos_tab, bend_tab = tables
    octant = phi >> OCTANT_BITS
    rest = phi % (1 << OCTANT_BITS)
    if octant & 1:
        rest ^= (1 << OCTANT_BITS) - 1
    shift = OCTANT_BITS - index_bits
    index = rest >> shift
    offset = 2 * (rest % (1 << shift)) + 1 - (1 << shift)
    step = (offset * TWO_PI) >> TWO_PI_SHIFT
    bend = 0 if bend_tab is None else bend_tab[abs(offset) >> (shift - BEND_BITS)]
    s, c = sin_tab[index], cos_tab[index]
    forward = (s << STEP_SHIFT) + c * step - s * bend
    backward = (c << STEP_SHIFT) - s * step - c * bend
    swap = (octant ^ (octant >> 1)) & 1
    sin_sum, cos_sum = (backward, forward) if swap else (forward, backward)
    if octant & 4:
        sin_sum = -sin_sum
    if ((octant >> 1) ^ (octant >> 2)) & 1:
        cos_sum = -cos_sum
    shift_out = STEP_SHIFT + guard
    return (sin_sum + (1 << (shift_out - 1))) >> shift_out, (cos_sum + (1 << (shift_out - 1))) >> shift_out


SIN_TAB, COS_TAB, BEND_TAB = octant_tables()


def pair_fixed(phi):
    """(SIN(phi), COS(phi)) from one lookup."""
    return octant_pair(phi, (SIN_TAB, COS_TAB, BEND_TAB))


def sin_fixed(phi):
    return pair_fixed(phi)[0]


def cos_fixed(phi):
    return pair_fixed(phi)[1]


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
