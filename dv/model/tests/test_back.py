"""Self-tests of the back-end models and the truth"""

import math
import os
import sys

import numpy as np
import pytest

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))

import music  # noqa: E402
import scenario  # noqa: E402


# Scenario and truth

def test_mirror_and_real_steering():
    pos_x, pos_y = scenario.element_positions()
    assert np.allclose(pos_x[::-1], -pos_x) and np.allclose(pos_y[::-1], -pos_y)
    q = music.unitary_q()
    a = scenario.steering(37.0, 211.0, 1.01)
    real = q.conj().T @ a
    assert np.max(np.abs(real.imag)) < 1e-12
    expected = math.sqrt(2.0) * music.real_steering(37.0, 211.0, 1.01)
    assert np.allclose(real.real, expected)


def test_real_transform_is_real_and_unitary():
    generator = np.random.default_rng(1)
    x = generator.standard_normal((16, 5)) + 1j * generator.standard_normal((16, 5))
    r = music.covariance(x)
    t = music.real_transform(r)
    assert np.allclose(t, t.T)
    assert np.allclose(np.sort(np.linalg.eigvalsh(t)), np.sort(np.linalg.eigvalsh(music.forward_backward(r))))


def test_header_and_timing():
    cte = scenario.random_cte("header_fields", cte_len=20, slot_us=2)
    assert cte.n_switched == 37 and cte.n_snap == 2
    assert len(cte.beats) == 11 + 37
    assert [beat[2] for beat in cte.beats].count(1) == 1 and cte.beats[-1][2] == 1
    word = cte.beats[1][0]
    assert (word >> 16) & 0x3F == cte.channel and (word >> 22) & 0x1F == 20 and (word >> 27) & 1 == 1
    assert scenario.switched_time_us(0, 1) == 9.0 and scenario.switched_time_us(2, 2) == 18.0
    print("PASS header and timing")


@pytest.mark.parametrize("name,el,az", [
    ("truth_mid", 40.0, 123.0),
    ("truth_near_zenith", 1.2, 300.0),
    ("truth_wrap", 80.0, 359.9),
    ("truth_horizon", 89.0, 17.0),
])
def test_music_recovers_noiseless(name, el, az):
    cte = scenario.random_cte(name, noiseless=True, sources=[scenario.Source(el, az)])
    peaks = music.music_truth(cte)
    el_error, az_error = music.angle_errors(peaks[0][0], peaks[0][1], el, az)
    print("%s el %.4f az %.4f errors %.5f %.5f" % (name, peaks[0][0], peaks[0][1], el_error, az_error))
    assert el_error < 0.01 and az_error < 0.01


def test_music_full_grid_matches_fast():
    cte = scenario.random_cte("truth_full_grid", noiseless=False, snr_db=15.0,
                              sources=[scenario.Source(55.0, 200.0), scenario.Source(30.0, 20.0)])
    fast = music.music_truth(cte, grid="fast")
    full = music.music_truth(cte, grid="full")
    for a, b in zip(fast, full):
        assert music.angular_distance(a[0], a[1], b[0], b[1]) < 1e-3


def test_music_truth_ignores_offset_estimate():
    base = dict(sources=[scenario.Source(30.0, 60.0)], noiseless=True)
    slow = music.music_truth(scenario.random_cte("truth_offset", step=0.05, **base))
    fast = music.music_truth(scenario.random_cte("truth_offset", step=0.45, **base))
    assert music.angular_distance(slow[0][0], slow[0][1], fast[0][0], fast[0][1]) < 0.01


# Jacobi array

from fractions import Fraction  # noqa: E402

from sdw_model import jac, order, search, steer  # noqa: E402
from sdw_model import rng as named_rng  # noqa: E402
from sdw_model import vectors_jac  # noqa: E402

RELATIVE_LIMIT = 2.0 ** -14
ORTHO_LIMIT = 2.0 ** -12
OFFDIAG_FLOOR = 1024.0


def _jacobi_cases():
    generator = named_rng("selftest", "jacobi_invariants")
    cases = []
    for sweeps in (4, 8):
        cases.append(("random_psd_s%d" % sweeps, vectors_jac.random_psd(generator, 16), sweeps, 16))
        cases.append(("single_source_s%d" % sweeps, vectors_jac.scenario_matrix(generator, 1, 4)[0], sweeps, 16))
        cases.append(("two_source_s%d" % sweeps, vectors_jac.scenario_matrix(generator, 2, 2)[0], sweeps, 16))
    cases.append(("random_psd_n8", vectors_jac.random_psd(generator, 8), 8, 8))
    cases.append(("repeated_eigs", np.diag(np.repeat([3 << 20, 1 << 20, 5, 0], 4)).astype(np.int64), 8, 16))
    return cases


JACOBI_CASES = _jacobi_cases()
_SOLVED = {}


def _solve_traced(name, matrix, sweeps, n):
    if name not in _SOLVED:
        trace = jac.Trace()
        result = jac.solve(jac.upper_entries(matrix), sweeps, n=n, trace=trace)
        _SOLVED[name] = (result, trace)
    return _SOLVED[name]


@pytest.mark.parametrize("name,matrix,sweeps,n", JACOBI_CASES, ids=[case[0] for case in JACOBI_CASES])
def test_jacobi_invariants(name, matrix, sweeps, n):
    result, trace = _solve_traced(name, matrix, sweeps, n)
    loaded = matrix.astype(float) * 2 ** jac.G_F
    trace_in = float(np.trace(loaded))
    frob_in = float(np.linalg.norm(loaded))

    # Check every step against the loaded matrix
    worst_trace = max(abs(t - trace_in) / trace_in for t in trace.trace) if trace_in else 0.0
    worst_frob = max(abs(f - frob_in) / frob_in for f in trace.frobenius) if frob_in else 0.0
    values, vectors = jac.to_float(result, n)
    ortho = float(np.max(np.abs(vectors.T @ vectors - np.eye(n))))
    print("%s trace %.2e frobenius %.2e orthonormality %.2e" % (name, worst_trace, worst_frob, ortho))
    assert worst_trace <= RELATIVE_LIMIT
    assert worst_frob <= RELATIVE_LIMIT
    assert ortho <= ORTHO_LIMIT

    # Check the eigenpairs against LAPACK and the residual
    reference = np.sort(np.linalg.eigvalsh(matrix.astype(float)))
    scale = max(float(np.max(np.abs(reference))), 1.0)
    assert np.max(np.abs(np.sort(values) - reference)) / scale < 2.0 ** -12
    residual = matrix.astype(float) @ vectors - vectors * values
    assert float(np.max(np.linalg.norm(residual, axis=0))) / scale < 2.0 ** -10


@pytest.mark.parametrize("name,matrix,sweeps,n", JACOBI_CASES, ids=[case[0] for case in JACOBI_CASES])
def test_offdiagonal_falls_every_sweep(name, matrix, sweeps, n):
    _, trace = _solve_traced(name, matrix, sweeps, n)
    per_sweep = [trace.offdiag[k] for k in range(n - 2, len(trace.offdiag), n - 1)]
    start = float(np.sqrt(np.sum(matrix.astype(float) ** 2) - np.sum(np.diag(matrix).astype(float) ** 2)))
    start *= 2 ** jac.G_F
    print("%s off-diagonal by sweep %s" % (name, " ".join("%.0f" % x for x in [start] + per_sweep)))
    previous = start
    for value in per_sweep:
        if previous > OFFDIAG_FLOOR:
            assert value < previous
        else:
            assert value <= OFFDIAG_FLOOR
        previous = value


def test_residual_constants_exact():
    product = Fraction(1)
    for i in range(1, 23):
        product *= Fraction(4 ** i + 1, 4 ** i)
    assert jac.P_EXACT == product
    assert jac.ZERO_MASK == 0x3E57C1
    assert abs(float(product) - 1.3559096738634537) < 1e-15
    spec_matrix = {4: 0x640882, 5: 0x42819E, 6: 0x586EB3, 7: 0x759653, 8: 0x4E2D4C}
    spec_vector = {4: 0x7127E8, 5: 0x5C43CF, 6: 0x4B3B16, 7: 0x7AAEE5, 8: 0x640882}
    for sweeps in range(4, 9):
        steps = 15 * sweeps
        gain = jac.residual_matrix_gain(sweeps)
        assert gain * Fraction(2) ** jac.matrix_shift_total(steps) == product ** steps
        assert 1 <= gain < 2 and 1 <= jac.residual_vector_gain(sweeps) < 2
        assert round(Fraction(1 << 23) / gain) == spec_matrix[sweeps]
        assert jac.inverse_gain(sweeps, 23) == spec_vector[sweeps]
        assert order.inv_gain(sweeps) == spec_vector[sweeps]
    assert order.inv_gain(2) == spec_vector[4] and order.inv_gain(11) == spec_vector[8]
    shifts, vshifts = jac.shift_schedule(400)
    total = 0
    for k in range(1, 400):
        assert (k * 0x707369EC) >> 32 == jac.matrix_shift_total(k)
        assert (k * 0x707369EC) >> 33 == jac.vector_shift_total(k)
        total += shifts[k - 1]
        assert total == jac.matrix_shift_total(k)


def test_exchange_is_one_cycle():
    for n in (4, 8, 16):
        src = jac.exchange_source(n)
        met = set()
        positions = list(range(n))
        for _ in range(n - 1):
            for k in range(n // 2):
                met.add(frozenset((positions[2 * k], positions[2 * k + 1])))
            positions = [positions[src[u]] for u in range(n)]
        assert positions == list(range(n))
        assert len(met) == n * (n - 1) // 2


# Order tables

def test_order_tables_match_definitions():
    assert order.LT == order.SPEC_LT and order.LN == order.SPEC_LN and order.NLN == order.SPEC_NLN
    for x in (1, 2, 3, 1000, 65535, 65536, (1 << 36) - 1):
        assert abs(order.log2_fixed(x) / 4096.0 - math.log2(x)) < 2e-4


# Steer and search

def test_sine_table():
    assert len(steer.SIN_TAB) == len(steer.COS_TAB) == len(steer.BEND_TAB) == 64
    for i in (0, 1, 32, 63):
        x = math.pi * (2 * i + 1) / 512
        assert steer.SIN_TAB[i] == int(math.floor(2 ** 19 * math.sin(x) + 0.5))
        assert steer.COS_TAB[i] == int(math.floor(2 ** 19 * math.cos(x) + 0.5))
        d = 2 * math.pi * (128 * i + 64) / 2 ** 23
        assert steer.BEND_TAB[i] == int(math.floor(2 ** 23 * d * d / 2 + 0.5))
    assert steer.ANGLE_TURN == 4772186
    for phi in list(range(0, 1 << 22, 16411)) + [k << 19 for k in range(8)] + [(k << 19) - 1 for k in range(1, 9)]:
        assert abs(steer.sin_fixed(phi) / 2.0 ** 17 - math.sin(2 * math.pi * phi / (1 << 22))) < 1.0 / 2 ** 17
        assert abs(steer.cos_fixed(phi) / 2.0 ** 17 - math.cos(2 * math.pi * phi / (1 << 22))) < 1.0 / 2 ** 17
        assert steer.cos_fixed(phi) == steer.sin_fixed((phi + (1 << 20)) % (1 << 22))


@pytest.mark.parametrize("el,az", [(40.0, 123.0), (1.2, 300.0), (0.0, 0.0), (2.7, 45.0), (88.0, 359.9),
                                   (60.0, 0.05), (25.3, 180.0)])
def test_search_finds_noiseless_source(el, az):
    pos_x, pos_y = scenario.geometry_words()
    channel = 7
    scale = scenario.scale_words()[channel]
    a = music.real_steering(el, az, scale / 16384.0)
    e = a / np.linalg.norm(a)
    vec = [[int(x) for x in np.round(e * 65536)], [0] * 16, [0] * 16]
    sub = {"tag": {"slot": 0, "seq": 0}, "n_src": 1, "scale": scale,
           "quality": {"log2_lmax": 0, "log2_lnext": 0, "log2_noise": 0, "mdl_margin": 0}, "vec": vec}
    result, _ = search.run(sub, 30, pos_x, pos_y)
    peak = result["peak"][0]
    el_error, az_error = music.angle_errors(peak["el"] / 10.0, peak["az"] / 10.0, el, az)
    print("source (%.2f, %.2f) found (%.1f, %.1f) errors %.3f %.3f" % (el, az, peak["el"] / 10.0,
                                                                        peak["az"] / 10.0, el_error, az_error))
    assert el_error <= 0.1 and az_error <= 0.1


def test_back_end_chain_noiseless():
    generator = named_rng("selftest", "chain_noiseless")
    pos_x, pos_y = scenario.geometry_words()
    for el, az in [(33.0, 71.0), (1.5, 200.0)]:
        cte = scenario.make_cte(generator, [scenario.Source(el, az)], channel=19, noiseless=True)
        real = music.real_transform(music.covariance(scenario.truth_snapshots(cte)))
        matrix, _ = vectors_jac.design_matrix(real)
        result = jac.solve(jac.upper_entries(matrix), 8)
        beats = jac.output_payloads(result, 16, {"slot": 0, "seq": 0}, 0x400, scenario.scale_words()[19])
        sub, detail = order.run(beats, 0, 0x352)
        assert sub["n_src"] == 1
        found, _ = search.run(sub, 30, pos_x, pos_y)
        peak = found["peak"][0]
        el_error, az_error = music.angle_errors(peak["el"] / 10.0, peak["az"] / 10.0, el, az)
        print("chain (%.1f, %.1f) -> (%.1f, %.1f)" % (el, az, peak["el"] / 10.0, peak["az"] / 10.0))
        assert el_error <= 0.1 and az_error <= 0.1


def test_batch_matches_single():
    generator = named_rng("selftest", "batch")
    matrices = [vectors_jac.random_psd(generator, 8) for _ in range(3)]
    batch = jac.solve_batch([jac.upper_entries(m) for m in matrices], 5, n=8)
    for matrix, result in zip(matrices, batch):
        assert jac.solve(jac.upper_entries(matrix), 5, n=8) == result


# Back-end accuracy against the truth

ACCURACY_PACKETS = 50
ACCURACY_LIMIT = 0.25
ACCURACY_SHARE = 0.98


def test_back_end_accuracy_single_source():
    pos_x, pos_y = scenario.geometry_words()
    packets = [scenario.random_cte("back_end_accuracy", index) for index in range(ACCURACY_PACKETS)]
    reals = [music.real_transform(music.covariance(scenario.truth_snapshots(cte))) for cte in packets]
    results = jac.solve_batch([jac.upper_entries(vectors_jac.design_matrix(real)[0]) for real in reals], 8)
    hits = 0
    for index, (cte, real, result) in enumerate(zip(packets, reals, results)):
        truth = music.music_from_real(real, 1, cte.scale)[0]
        beats = jac.output_payloads(result, 16, {"slot": 0, "seq": 0}, 0x100 * cte.n_snap,
                                    scenario.scale_words()[cte.channel])
        sub, detail = order.run(beats, 0, 0x352)
        if sub["n_src"] != 1:
            sub["vec"] = order.signal_vectors([beat["vec"] for beat in beats], detail["order"], 1, 8)
            sub["n_src"] = 1
        peak = search.run(sub, 30, pos_x, pos_y)[0]["peak"][0]
        el_error, az_error = music.angle_errors(peak["el"] / 10.0, peak["az"] / 10.0, truth[0], truth[1])
        if max(el_error, az_error) <= ACCURACY_LIMIT:
            hits += 1
        else:
            print("MISS packet %d: truth (%.2f, %.2f) found (%.1f, %.1f) snr %.1f D %d" % (
                index, truth[0], truth[1], peak["el"] / 10.0, peak["az"] / 10.0, cte.snr_db, detail["d"]))
    print("%d of %d within %.2f degree" % (hits, ACCURACY_PACKETS, ACCURACY_LIMIT))
    assert hits >= ACCURACY_SHARE * ACCURACY_PACKETS
