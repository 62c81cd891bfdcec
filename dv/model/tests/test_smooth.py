#!/usr/bin/env python3
"""Smoothing-mode model self-tests"""

import math
import os
import sys

import numpy as np
import pytest

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))
sys.path.insert(0, HERE)

import music  # noqa: E402
import scenario  # noqa: E402
from sdw_model import control, cov, order, rng, rvt, search, steer, top  # noqa: E402
from test_front import psd_matrix  # noqa: E402

N = 16


def full_matrix(mant):
    full = np.zeros((N, N), complex)
    for (i, j), (re, im) in mant.items():
        full[i, j] = complex(re, im)
        full[j, i] = complex(re, -im)
    return full


def float_smoothed(full):
    """Re(Q9^H R_ss Q9) straight from the definition, without forward-backward averaging."""
    total = np.zeros((9, 9), complex)
    for k in range(4):
        elements = [4 * (m // 3 + k // 2) + (m % 3 + k % 2) for m in range(9)]
        total += full[np.ix_(elements, elements)]
    q9 = music.unitary_q9()
    return (q9.conj().T @ (total / 4) @ q9).real


# Real transform

def test_subarray_mirror():
    for k in range(4):
        for m in range(9):
            assert rvt.sub_element(3 - k, 8 - m) == 15 - rvt.sub_element(k, m)
    print("PASS subarray mirror")


def test_rvt_smooth_matches_float():
    generator = rng("test", "rvt_smooth")
    for trial in range(12):
        _, matrix = psd_matrix(generator, 1 + trial % 4, int(2 ** generator.uniform(4, 15)))
        mant, exponent = cov.normalize(matrix)
        truth = float_smoothed(full_matrix(mant))
        values, out_exponent = rvt.transform(mant, exponent, smooth=1)
        assert out_exponent == exponent + 1

        # Check rounding to half an output LSB, and the zero padding
        worst = max(abs(2 * values[(r, c)] - truth[r, c]) for r in range(9) for c in range(r, 9))
        assert worst <= 1.0 + 1e-6
        assert all(values[(r, c)] == 0 for r, c in cov.UPPER if c > 8)
        assert all(-(1 << 22) <= value <= (1 << 22) for value in values.values())
        assert all(values[(i, i)] >= 0 for i in range(9))
    print("PASS smoothed transform within rounding of Re(Q9^H R_ss Q9)")


def test_rvt_smooth_equals_forward_backward_truth():
    generator = rng("test", "rvt_smooth_fb")
    _, matrix = psd_matrix(generator, 3, 20000)
    mant, exponent = cov.normalize(matrix)
    values, _ = rvt.transform(mant, exponent, smooth=1)
    truth = music.real_transform(full_matrix(mant), smooth=True)
    real = np.zeros((9, 9))
    for r in range(9):
        for c in range(r, 9):
            real[r, c] = real[c, r] = 2 * values[(r, c)]
    assert np.max(np.abs(real - truth)) <= 1.0 + 1e-6
    print("PASS smoothed transform equals the forward-backward smoothed truth")


def test_rvt_smooth_carry_fits():
    same = [[(32767, 32767)] * N, [(362, 5)] * N]
    values, _ = rvt.transform(*cov.normalize(cov.accumulate(same)), smooth=1)
    assert max(values.values()) <= 1 << 22
    assert values[(4, 4)] == 1 << 21
    print("PASS smoothed carry case, centre diagonal %d" % values[(4, 4)])


def test_rvt_normal_mode_unchanged():
    generator = rng("test", "rvt_mode_zero")
    _, matrix = psd_matrix(generator, 2, 9000)
    mant, exponent = cov.normalize(matrix)
    assert rvt.transform(mant, exponent) == rvt.transform(mant, exponent, smooth=0)


# Steering, order and search

def test_steer_smooth_lanes_and_norm():
    sub_x, sub_y = control.default_sub_positions()
    constants = steer.job_constants(1 << 14, sub_x, sub_y)
    for el, az in ((0, 0), (300, 450), (870, 3310)):
        cos_psi, sin_psi = steer.smooth_vector(el, az, constants)
        assert cos_psi[4] == steer.CENTRE_VALUE and cos_psi[5:] == [0, 0, 0] and sin_psi[4:] == [0] * 4
        u, v = scenario.direction_uv(el / 10.0, az / 10.0)
        psi = math.pi * ((np.arange(4) % 3 - 1) * u + (np.arange(4) // 3 - 1) * v)
        assert np.max(np.abs(np.array(cos_psi[:4]) / 2 ** 17 - np.cos(psi))) < 1e-4
        assert np.max(np.abs(np.array(sin_psi[:4]) / 2 ** 17 - np.sin(psi))) < 1e-4
        norm = sum(x * x for x in cos_psi + sin_psi) / 2.0 ** 34
        assert abs(norm - 4.5) < 1e-4
    print("PASS nine-element steering lanes, norm 4.5")


def test_order_smooth_size_and_lanes():
    assert order.effective_size(4 << 8, 1)[:2] == (9, 3)
    assert order.effective_size(1 << 8, 1)[:2] == (8, 3)
    assert order.effective_size(0x80, 1)[:2] == (8, 3)
    assert order.effective_size(4 << 8, 0)[:2] == (8, 3)
    lanes = order.steering_lanes(list(range(1, 17)), 1)
    assert lanes == [1, 2, 3, 4, 5, 0, 0, 0, 6, 7, 8, 9, 0, 0, 0, 0]
    assert order.steering_lanes(list(range(16)), 0) == list(range(16))


def test_order_smooth_counts_from_nine():
    eigvals = [900000, 700000] + [1000 + 7 * i for i in range(7)] + [0] * 7
    detail = order.source_count(eigvals, 4 << 8, 0, 0, smooth=1)
    assert detail["size"] == 9 and detail["d"] == 2
    print("PASS smoothing-mode count of two strong eigenvalues over seven noise ones")


def test_search_smooth_noiseless_subspace():
    u, v = scenario.direction_uv(35.0, 120.0)
    psi = math.pi * ((np.arange(4) % 3 - 1) * u + (np.arange(4) // 3 - 1) * v)
    real = np.concatenate([np.cos(psi), [1 / math.sqrt(2)], np.sin(psi)])
    real /= np.linalg.norm(real)
    vec = [order.steering_lanes([int(round(x * 2 ** 16)) for x in real] + [0] * 7, 1), [0] * 16, [0] * 16]
    sub = {"tag": {"slot": 0, "seq": 0}, "n_src": 1, "smooth": 1, "scale": 1 << 14, "quality": {}, "vec": vec}
    sub_x, sub_y = control.default_sub_positions()
    result, _ = search.run(sub, 30, None, None, sub_x=sub_x, sub_y=sub_y)
    peak = result["peak"][0]
    assert abs(peak["el"] - 350) <= 1 and abs(peak["az"] - 1200) <= 2
    print("PASS smoothing-mode search: el %d az %d" % (peak["el"], peak["az"]))


# Scenario and truth

def test_coherent_paths_share_the_tone():
    sources = [scenario.Source(30.0, 40.0), scenario.Source(50.0, 200.0, 0.5)]
    cte = scenario.random_cte("coherent_paths", sources=sources, noiseless=True, coherent=True)
    snapshots = scenario.truth_snapshots(cte)

    # Check one fixed field across the snapshots
    assert snapshots.shape[1] == 4
    ratios = snapshots[:, 1:] / snapshots[:, :1]
    assert np.max(np.abs(ratios - 1.0)) < 2e-3
    fixed = scenario.random_cte("coherent_paths", sources=sources, noiseless=True, path_phases=[math.pi])
    expected = (scenario.steering(30.0, 40.0, fixed.scale)
                - math.sqrt(0.5) * scenario.steering(50.0, 200.0, fixed.scale))
    column = scenario.truth_snapshots(fixed)[:, 0]
    gain = (expected.conj() @ column) / (expected.conj() @ expected)
    assert np.max(np.abs(column - gain * expected)) < 2e-3 * abs(gain) * 4
    print("PASS coherent paths keep one relative phase for the packet")


def test_coherent_phase_is_drawn_per_packet():
    sources = [scenario.Source(30.0, 40.0), scenario.Source(50.0, 200.0)]
    drawn = []
    for index in range(40):
        cte = scenario.random_cte("coherent_phase_draw", index, sources=sources, noiseless=True, coherent=True,
                                  snr_db=20.0)
        column = scenario.truth_snapshots(cte)[:, 0]
        a = np.stack([scenario.steering(s.el, s.az, cte.scale) for s in sources], axis=1)
        weights = np.linalg.lstsq(a, column, rcond=None)[0]
        drawn.append(np.angle(weights[1] / weights[0]))
    spread = np.histogram(np.mod(drawn, 2 * math.pi), bins=4, range=(0, 2 * math.pi))[0]
    assert all(count > 0 for count in spread)


@pytest.mark.parametrize("name,phase", [("in_phase", 0.0), ("opposite_phase", math.pi)])
def test_music_smoothing_resolves_coherent_pair(name, phase):
    sources = [scenario.Source(30.0, 40.0), scenario.Source(45.0, 70.0)]
    cte = scenario.random_cte("music_pair_" + name, sources=sources, snr_db=30.0, path_phases=[phase])
    truth = [(s.el, s.az) for s in sources]

    def worst(peaks):
        pairs = music.match_peaks([peak[:2] for peak in peaks], truth)
        return max(music.angular_distance(found[0], found[1], true[0], true[1]) for found, true in pairs)

    smoothed = worst(music.music_truth(cte, 2, smooth=True))
    plain = worst(music.music_truth(cte, 2))
    print("%s: worst path error %.2f degree smoothed, %.2f plain" % (name, smoothed, plain))
    assert smoothed < 1.0
    assert plain > 3.0


def test_engine_smoothing_two_coherent_paths():
    bank_words = scenario.calibration_words(scenario.make_error(rng("test", "smooth_bank")))
    switching = (np.arange(16), 0)
    image = scenario.bank_image(ant_of_elem=switching[0], ref_ant=0, cal_words=bank_words, smooth=True)
    engine = top.Engine()
    engine.set_param(min_count=0x100, threshold=0x352, offset_max=0x2666, power_min=0x100,
                     coherence_min=0x8000, forget_shift=3, age_limit=0xF4240)
    engine.load(0, image)
    engine.commit(0)
    assert engine.banks.tabs[0]["smooth"] == 1
    sources = [scenario.Source(30.0, 40.0), scenario.Source(45.0, 70.0)]
    error = scenario.make_error(rng("test", "smooth_bank"))
    cte = scenario.random_cte("engine_pair", sources=sources, snr_db=25.0, error=error, switching=switching,
                              path_phases=[0.0])
    engine.packet(list(cte.beats))
    result = engine.trace[-1]["result"]
    peaks = [(p["el"] / 10.0, p["az"] / 10.0) for p in result["peak"][:result["n_src"]]]
    print("engine smoothing peaks", peaks)
    assert result["n_src"] == 2
    for found, true in music.match_peaks(peaks, [(s.el, s.az) for s in sources]):
        assert music.angular_distance(found[0], found[1], true[0], true[1]) < 1.0


if __name__ == "__main__":
    sys.exit(pytest.main([__file__, "-q", "-s"]))
