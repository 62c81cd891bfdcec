"""Jacobi array, bit-true

Models sdw_jac as the Jacobi array specification states it (sections Word
formats, Rounding, Load, Step, Outputs).  The array state is kept as full
N x N integer matrices by position, A symmetric, so the Brent-Luk exchange is
a plain permutation.  The off-diagonal blocks are computed for every block
pair at once; the update of block (c, r) is the exact transpose of block
(r, c), so the result equals the upper-triangle OPEs of the array.

Every gain constant is derived here from the exact product
P = prod(1 + 2^-2i), i = 1 to 22, with rational arithmetic.
"""

import functools
import math
from fractions import Fraction

import numpy as np

N_ITER = 22
G_F = 3
W_V = 25
F_V = 22
EIGVAL_W = 32
EIGVEC_W = 24
MANT_W = 24
SWEEP_MIN = 4
SWEEP_MAX = 8


# Gain constants

def step_gain():
    """Exact P = prod(1 + 2^-2i) for i = 1 to 22."""
    product = Fraction(1)
    for i in range(1, N_ITER + 1):
        product *= 1 + Fraction(1, 4 ** i)
    return product


P_EXACT = step_gain()


@functools.lru_cache(maxsize=None)
def matrix_shift_total(k):
    """M(k): largest integer with 2^M <= P^k, exactly."""
    power = P_EXACT ** k
    total = power.numerator.bit_length() - power.denominator.bit_length()
    while Fraction(2) ** (total + 1) <= power:
        total += 1
    while Fraction(2) ** total > power:
        total -= 1
    return total


def vector_shift_total(k):
    """Mv(k): largest integer with 4^Mv <= P^k, exactly."""
    return matrix_shift_total(k) // 2


@functools.lru_cache(maxsize=None)
def shift_schedule(steps):
    """Per-step matrix and vector shifts (tuples, entry k - 1 for step k)."""
    matrix = tuple(matrix_shift_total(k) - matrix_shift_total(k - 1) for k in range(1, steps + 1))
    vector = tuple(vector_shift_total(k) - vector_shift_total(k - 1) for k in range(1, steps + 1))
    return matrix, vector


def residual_matrix_gain(sweeps, n=16):
    """Gm(s) = P^K / 2^M(K) as an exact fraction."""
    steps = sweeps * (n - 1)
    return P_EXACT ** steps / Fraction(2) ** matrix_shift_total(steps)


def residual_vector_gain(sweeps, n=16):
    """G(s) = sqrt(P^K) / 2^Mv(K) as a float (the square root is irrational)."""
    steps = sweeps * (n - 1)
    return math.sqrt(float(P_EXACT ** steps / Fraction(4) ** vector_shift_total(steps)))


def inverse_gain(sweeps, frac, n=16):
    """round(2^frac / G(s)) computed from the exact product.

    The square is compared exactly, so the rounding is decided without float
    error: the result r satisfies (r - 1/2)^2 <= 4^frac / G^2 < (r + 1/2)^2.
    """
    steps = sweeps * (n - 1)
    square = Fraction(4) ** frac * Fraction(4) ** vector_shift_total(steps) / P_EXACT ** steps
    guess = int(math.floor(math.sqrt(float(square)) + 0.5))
    for candidate in (guess - 1, guess, guess + 1):
        if (Fraction(2 * candidate - 1, 2)) ** 2 <= square < (Fraction(2 * candidate + 1, 2)) ** 2:
            return candidate
    raise ArithmeticError("inverse gain rounding not found")


# Integer helpers (numpy int64, values stay far below 2^62)

def wrap(value, bits):
    half = np.int64(1) << np.int64(bits - 1)
    return ((value + half) & ((half << np.int64(1)) - 1)) - half


def rnd(value, shift):
    if shift == 0:
        return value
    if shift >= 62:
        return np.zeros_like(value)
    return (value + (np.int64(1) << np.int64(shift - 1))) >> np.int64(shift)


def rne(value, shift):
    if shift == 0:
        return value
    quotient = value >> np.int64(shift)
    remainder = value - (quotient << np.int64(shift))
    half = np.int64(1) << np.int64(shift - 1)
    up = (remainder > half) | ((remainder == half) & ((quotient & 1) == 1))
    return quotient + up.astype(np.int64)


def zero_block_signs():
    """Signs the DPE rule gives for (X, Y) = (1, 0) in exact arithmetic."""
    x_val, y_val = Fraction(1), Fraction(0)
    signs = []
    for i in range(1, N_ITER + 1):
        g = 1 if (x_val < 0) != (y_val < 0) else -1
        signs.append(g)
        t = Fraction(1, 2 ** i)
        x_val, y_val = x_val * (1 - t * t) - g * y_val * 2 * t, y_val * (1 - t * t) + g * x_val * 2 * t
    return signs


# Zero-block signs; the specification lists them as the mask 0x3E57C1 (bit i-1 set where g_i = -1)
ZERO_SIGNS = np.array(zero_block_signs(), dtype=np.int64)
ZERO_MASK = sum(1 << (i - 1) for i in range(1, N_ITER + 1) if ZERO_SIGNS[i - 1] < 0)


def exchange_source(n):
    """src(u) of the Brent-Luk exchange."""
    m = n // 2
    src = [0] * n
    src[0] = 0
    if m >= 2:
        src[2] = 1
    for k in range(2, m):
        src[2 * k] = 2 * k - 2
    for k in range(0, m - 1):
        src[2 * k + 1] = 2 * k + 3
    src[2 * m - 1] = 2 * m - 2
    return src


def clamp_sweeps(sweeps):
    return min(SWEEP_MAX, max(SWEEP_MIN, int(sweeps)))


class Trace:
    """Per-step norms (gain removed, register units) and signs for the self-tests."""

    def __init__(self):
        self.offdiag = []
        self.frobenius = []
        self.trace = []
        self.signs = []


def dpe_signs(s_val, x_val, y_val, width):
    """Run the DPE iteration on arrays of S, X, Y; returns signs (..., 22) and final S, X, Y."""
    zero = (x_val == 0) & (y_val == 0)
    signs = np.empty(s_val.shape + (N_ITER,), dtype=np.int64)
    for i in range(1, N_ITER + 1):
        g = np.where((x_val < 0) != (y_val < 0), 1, -1).astype(np.int64)
        g = np.where(zero, ZERO_SIGNS[i - 1], g)
        signs[..., i - 1] = g
        x_new = x_val - rnd(x_val, 2 * i) - g * rnd(y_val, i - 1)
        y_new = y_val - rnd(y_val, 2 * i) + g * rnd(x_val, i - 1)
        s_new = s_val + rnd(s_val, 2 * i)
        x_val, y_val, s_val = wrap(x_new, width), wrap(y_new, width), wrap(s_new, width)
    return signs, s_val, x_val, y_val


def run_array(matrix, sweeps, trace=None):
    """Run the array on integer matrices already in register format.

    matrix: (N, N) or (B, N, N) int64 symmetric, entries v * 2^G_F; a batch
    runs B independent jobs with one sweep count.  Returns (A, V) by position
    after K = sweeps * (N - 1) steps, with the shape of the input.
    """
    a_mat = np.array(matrix, dtype=np.int64)
    single = a_mat.ndim == 2
    if single:
        a_mat = a_mat[None]
    n = a_mat.shape[-1]
    m = n // 2
    width = 28 + int(math.log2(n))
    steps = sweeps * (n - 1)
    shifts, vshifts = shift_schedule(steps)
    src = exchange_source(n)
    v_mat = np.broadcast_to(np.eye(n, dtype=np.int64) << np.int64(F_V), a_mat.shape).copy()
    diag = np.arange(m)
    one = np.int64(1)
    for k in range(steps):
        sh, shv = shifts[k], vshifts[k]

        # Choose signs in the DPEs
        a_d = a_mat[:, 2 * diag, 2 * diag]
        b_d = a_mat[:, 2 * diag, 2 * diag + 1]
        d_d = a_mat[:, 2 * diag + 1, 2 * diag + 1]
        s_val = wrap(a_d + d_d, width)
        x_val = wrap(a_d - d_d, width)
        y_val = wrap(2 * b_d, width)
        signs, s_val, x_val, y_val = dpe_signs(s_val, x_val, y_val, width)
        if trace is not None:
            trace.signs.append(signs[0].copy())

        # Rotate every block on both sides
        blk_a = a_mat[:, 0::2, 0::2].copy()
        blk_b = a_mat[:, 0::2, 1::2].copy()
        blk_c = a_mat[:, 1::2, 0::2].copy()
        blk_d = a_mat[:, 1::2, 1::2].copy()
        vec_a = v_mat[:, 0::2, 0::2].copy()
        vec_b = v_mat[:, 0::2, 1::2].copy()
        vec_c = v_mat[:, 1::2, 0::2].copy()
        vec_d = v_mat[:, 1::2, 1::2].copy()
        for i in range(1, N_ITER + 1):
            gr = signs[:, :, i - 1][:, :, None]
            gc = signs[:, :, i - 1][:, None, :]
            grc = gr * gc
            new_a = blk_a - gr * rnd(blk_c, i) - gc * rnd(blk_b, i) + grc * rnd(blk_d, 2 * i)
            new_b = blk_b + gc * rnd(blk_a, i) - gr * rnd(blk_d, i) - grc * rnd(blk_c, 2 * i)
            new_c = blk_c + gr * rnd(blk_a, i) - gc * rnd(blk_d, i) - grc * rnd(blk_b, 2 * i)
            new_d = blk_d + gc * rnd(blk_c, i) + gr * rnd(blk_b, i) + grc * rnd(blk_a, 2 * i)
            blk_a, blk_b = wrap(new_a, width), wrap(new_b, width)
            blk_c, blk_d = wrap(new_c, width), wrap(new_d, width)
            new_va = vec_a - gc * rnd(vec_b, i)
            new_vb = vec_b + gc * rnd(vec_a, i)
            new_vc = vec_c - gc * rnd(vec_d, i)
            new_vd = vec_d + gc * rnd(vec_c, i)
            vec_a, vec_b = wrap(new_va, W_V), wrap(new_vb, W_V)
            vec_c, vec_d = wrap(new_vc, W_V), wrap(new_vd, W_V)

        # Convert and shift
        a_mat[:, 0::2, 0::2] = wrap(rne(blk_a, sh), width)
        a_mat[:, 0::2, 1::2] = wrap(rne(blk_b, sh), width)
        a_mat[:, 1::2, 0::2] = wrap(rne(blk_c, sh), width)
        a_mat[:, 1::2, 1::2] = wrap(rne(blk_d, sh), width)
        a_new = wrap((s_val + x_val + (one << np.int64(sh))) >> np.int64(1 + sh), width)
        d_new = wrap((s_val - x_val + (one << np.int64(sh)) - 1) >> np.int64(1 + sh), width)
        b_new = wrap(rne(y_val, 1 + sh), width)
        a_mat[:, 2 * diag, 2 * diag] = a_new
        a_mat[:, 2 * diag + 1, 2 * diag + 1] = d_new
        a_mat[:, 2 * diag, 2 * diag + 1] = b_new
        a_mat[:, 2 * diag + 1, 2 * diag] = b_new
        v_mat[:, 0::2, 0::2] = wrap(rne(vec_a, shv), W_V)
        v_mat[:, 0::2, 1::2] = wrap(rne(vec_b, shv), W_V)
        v_mat[:, 1::2, 0::2] = wrap(rne(vec_c, shv), W_V)
        v_mat[:, 1::2, 1::2] = wrap(rne(vec_d, shv), W_V)

        # Exchange positions
        a_mat = a_mat[:, src][:, :, src]
        v_mat = v_mat[:, :, src]
        if trace is not None:
            off = a_mat[0].astype(float)
            gain = float(P_EXACT ** (k + 1) / Fraction(2) ** matrix_shift_total(k + 1))
            trace.offdiag.append(math.sqrt(max(0.0, float(np.sum(off ** 2) - np.sum(np.diag(off) ** 2)))) / gain)
            trace.frobenius.append(math.sqrt(float(np.sum(off ** 2))) / gain)
            trace.trace.append(float(np.trace(off)) / gain)
    if single:
        return a_mat[0], v_mat[0]
    return a_mat, v_mat


def load_matrix(upper, n):
    """Upper-triangle entries (row-major) to the register-format matrix."""
    matrix = np.zeros((n, n), dtype=np.int64)
    index = 0
    for i in range(n):
        for j in range(i, n):
            matrix[i, j] = matrix[j, i] = int(upper[index]) << G_F
            index += 1
    return matrix


def upper_entries(matrix):
    n = matrix.shape[0]
    return [int(matrix[i, j]) for i in range(n) for j in range(i, n)]


def input_beats(n):
    return (n * (n + 1) + 15) // 16


def solve(upper, sweeps, n=16, trace=None):
    """Bit-true job: upper-triangle input integers and the bank sweep count.

    Returns (sweeps used, eigvals[N], vecs[N][N]) with vecs[p][e] = V(e, p),
    the values of the N output beats in position order.
    """
    sweeps = clamp_sweeps(sweeps)
    a_mat, v_mat = run_array(load_matrix(upper, n), sweeps, trace)
    eigvals = [int(wrap(np.int64(a_mat[p, p]), EIGVAL_W)) for p in range(n)]
    limit = 1 << (EIGVEC_W - 1)
    vecs = [[max(-limit, min(limit - 1, int(v_mat[e, p]))) for e in range(n)] for p in range(n)]
    return sweeps, eigvals, vecs


def solve_batch(uppers, sweeps, n=16):
    """solve() for many jobs with one sweep count, run as one batch for speed."""
    sweeps = clamp_sweeps(sweeps)
    a_all, v_all = run_array(np.stack([load_matrix(upper, n) for upper in uppers]), sweeps)
    limit = 1 << (EIGVEC_W - 1)
    results = []
    for a_mat, v_mat in zip(a_all, v_all):
        eigvals = [int(wrap(np.int64(a_mat[p, p]), EIGVAL_W)) for p in range(n)]
        vecs = [[max(-limit, min(limit - 1, int(v_mat[e, p]))) for e in range(n)] for p in range(n)]
        results.append((sweeps, eigvals, vecs))
    return results


def input_payloads(upper, n, tag, count, scale, exponent=0, spread=0):
    """sdw_jac_in_t beats of one job (as dicts for pack.py)."""
    beats = []
    total = input_beats(n)
    for beat in range(total):
        lanes = []
        for lane in range(8):
            index = 8 * beat + lane
            lanes.append(int(upper[index]) if index < len(upper) else 0)
        beats.append({"tag": dict(tag), "beat": beat, "last": int(beat == total - 1), "exponent": exponent,
                      "count": count, "scale": scale, "spread": spread, "val": lanes})
    return beats


def output_payloads(result, n, tag, count, scale, smooth=0, spread=0):
    """sdw_eig_beat_t beats of one job (16 vector lanes, zero past N)."""
    sweeps, eigvals, vecs = result
    beats = []
    for p in range(n):
        vec = list(vecs[p]) + [0] * (16 - n)
        beats.append({"tag": dict(tag), "col": p, "last": int(p == n - 1), "sweeps": sweeps, "smooth": smooth,
                      "count": count, "scale": scale, "spread": spread, "eigval": eigvals[p], "vec": vec})
    return beats


def to_float(result, n=16):
    """Eigenvalues (input units) and orthonormal-scale eigenvectors of a result."""
    sweeps, eigvals, vecs = result
    gain_m = float(residual_matrix_gain(sweeps, n))
    gain_v = residual_vector_gain(sweeps, n)
    values = np.array(eigvals, dtype=float) / (2 ** G_F) / gain_m
    vectors = np.array(vecs, dtype=float).T / (2 ** F_V) / gain_v
    return values, vectors
