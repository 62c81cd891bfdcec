#!/usr/bin/env python3
"""Accuracy of the drift step estimate, in floating point.

Draws single-source packets with the CTE tone plus a carrier offset, applies
the reference estimate and the refined rule of the drift specification
(pairs one snapshot apart, whole turns chosen by the weighted misfit of the
reference estimate and the bridge), and prints the share of packets whose
residual phase tilt between array rows, read near zenith, stays within 1
degree.
"""

import argparse

import numpy as np

TONE = 0.25
N_REF = 8
N_ELEM = 16


def run(generator, snr_db, slot_us, snaps, p0, trials, refine=True):
    """Step error (turns per us) of each trial."""
    ls = 32 * slot_us
    sigma = 10 ** (-snr_db / 20) / np.sqrt(2)
    step = TONE + generator.uniform(-0.15, 0.15, trials)
    phase0 = generator.uniform(0, 1, (trials, 1))
    spatial = generator.uniform(0, 1, (trials, N_ELEM))
    spatial[:, p0] = 0.0

    # Reference and switched samples, row-major switching with the reference element at p0
    k = np.arange(N_REF)
    ref = np.exp(2j * np.pi * (phase0 + step[:, None] * k))
    ref += sigma * (generator.standard_normal(ref.shape) + 1j * generator.standard_normal(ref.shape))
    n = np.arange(N_ELEM * snaps)
    t = 8 + (2 * n + 1) * slot_us
    sw = np.exp(2j * np.pi * (phase0 + spatial[:, n % N_ELEM] + step[:, None] * t))
    sw += sigma * (generator.standard_normal(sw.shape) + 1j * generator.standard_normal(sw.shape))

    # Reference estimate
    z = (ref[:, 1:] * np.conj(ref[:, :-1])).sum(1)
    d1 = np.angle(z) / (2 * np.pi)
    if snaps < 2:
        return d1 - step

    # Phase over one snapshot period, bridge and whole-turn choice
    w = (sw[:, N_ELEM:] * np.conj(sw[:, :-N_ELEM])).sum(1)
    rho = np.angle(w) / (2 * np.pi)
    centre = (ref * np.exp(-2j * np.pi * d1[:, None] * (k - 3.5))).sum(1)
    s = np.arange(snaps)
    bridge = (sw[:, N_ELEM * s + p0] * np.exp(-2j * np.pi * rho[:, None] * s)).sum(1)
    beta = np.angle(bridge * np.conj(centre)) / (2 * np.pi)
    ratio = (4.5 + (2 * p0 + 1) * slot_us) / ls
    weight = ls * ls * (2 / 49) / (1 / snaps + 1 / 8) if refine else 0.0
    m0 = np.round(d1 * ls - rho)
    best_cost = np.full(trials, np.inf)
    best_m = m0.copy()
    for c in (0, -1, 1, -2, 2):
        m = m0 + c
        e1 = d1 * ls - rho - m
        e2 = beta - (rho + m) * ratio
        e2 -= np.round(e2)
        cost = e1 ** 2 + weight * e2 ** 2
        better = cost < best_cost
        best_cost[better] = cost[better]
        best_m[better] = m[better]
    return (rho + best_m) / ls - step


def within_one_degree(error, slot_us):
    """Share of packets whose row tilt reads as under 1 degree near zenith."""
    tilt = np.abs(error) * 2 * np.pi * 8 * slot_us
    degrees = np.degrees(np.arcsin(np.minimum(tilt / np.pi, 1.0)))
    return 100.0 * np.mean(degrees < 1.0)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--trials", type=int, default=10000)
    args = parser.parse_args()
    generator = np.random.default_rng(20)
    print("Share of packets within 1 degree, reference term only / with bridge")
    for slot_us in (1, 2):
        for snr_db in (10, 15, 20, 30):
            for snaps in (1, 2):
                plain = within_one_degree(run(generator, snr_db, slot_us, snaps, 0, args.trials, False), slot_us)
                full = within_one_degree(run(generator, snr_db, slot_us, snaps, 0, args.trials), slot_us)
                print(f"{slot_us} us {snr_db:2d} dB, {snaps} snapshots, p0 = 0: {plain:5.1f} % / {full:5.1f} %",
                      flush=True)
            shares = [within_one_degree(run(generator, snr_db, slot_us, 4, p0, args.trials), slot_us)
                      for p0 in range(N_ELEM)]
            text = " ".join(f"{share:5.1f}" for share in shares)
            print(f"{slot_us} us {snr_db:2d} dB, 4 snapshots with bridge, p0 = 0 to 15: {text}", flush=True)


if __name__ == "__main__":
    main()
