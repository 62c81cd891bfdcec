#!/usr/bin/env python3
"""Merged wavelength scale against a channel hop

A context settled at 2402 MHz takes one packet at 2480 MHz with forget shift
3, so the merged matrix is 7/8 of the old context plus the new packet. A
noise-free MUSIC search over it must find the true elevation with the
trace-weighted scale that ctx sends, and misses it with the new channel's
scale.
"""

import sys

import numpy as np

REFERENCE_MHZ = 2440.0
ELEVATION = 60.0
AZIMUTH = 30.0
TOLERANCE = 0.05


def steering(x, y, elevation, azimuth, scale):
    u = np.sin(elevation) * np.cos(azimuth)
    v = np.sin(elevation) * np.sin(azimuth)
    return np.exp(1j * np.pi * scale * (x * u + y * v))


def search_elevation(noise, x, y, scale):
    grid = np.radians(np.arange(40.0, 80.0, 0.01))
    costs = [np.linalg.norm(noise.conj().T @ steering(x, y, el, np.radians(AZIMUTH), scale)) ** 2
             for el in grid]
    return float(np.degrees(grid[int(np.argmin(costs))]))


def main():
    positions = np.array([-1.5, -0.5, 0.5, 1.5])
    x, y = (grid.ravel() for grid in np.meshgrid(positions, positions))
    scale_old = 2402.0 / REFERENCE_MHZ
    scale_new = 2480.0 / REFERENCE_MHZ
    el, az = np.radians(ELEVATION), np.radians(AZIMUTH)
    a_old = steering(x, y, el, az, scale_old)
    a_new = steering(x, y, el, az, scale_new)

    # Settled context holds 8 packets' weight, so 7/8 of it is 7 packets
    merged = 7 * np.outer(a_old, a_old.conj()) + np.outer(a_new, a_new.conj())
    _, vectors = np.linalg.eigh(merged)
    noise = vectors[:, :-1]

    failed = 0
    merged_scale = (7 * scale_old + scale_new) / 8
    for name, scale, should_hit in (("merged scale", merged_scale, True),
                                    ("new channel scale", scale_new, False)):
        found = search_elevation(noise, x, y, scale)
        hit = abs(found - ELEVATION) <= TOLERANCE
        ok = hit == should_hit
        failed += not ok
        print(f"{'PASS' if ok else 'FAIL'} {name}: elevation {found:.2f} degrees "
              f"(true {ELEVATION:.1f})", flush=True)
    print(f"{2 - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
