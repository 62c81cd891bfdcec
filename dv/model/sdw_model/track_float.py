"""Angle tracks in double precision"""

import numpy as np

from . import pack
from .track import AXES, COASTED, N_TRACKS, NEW, NONE, STAMP_MOD, UPDATED, UPDATES_MAX

P = pack.param
VEC_FRAC = P("TRACK_VEC_FRAC")
RATE_FRAC = P("TRACK_RATE_FRAC")

# Saturation limits of the fixed-point words, in unit-vector units and per microsecond
DIR_LIMITS = (-(1 << (P("TRACK_VEC_W") - 1)) / 2.0 ** VEC_FRAC, ((1 << (P("TRACK_VEC_W") - 1)) - 1) / 2.0 ** VEC_FRAC)
RATE_LIMITS = (-(1 << (P("TRACK_RATE_W") - 1)) / 2.0 ** RATE_FRAC,
               ((1 << (P("TRACK_RATE_W") - 1)) - 1) / 2.0 ** RATE_FRAC)


def unit_vector(az, el):
    """Direction of azimuth and elevation from zenith, both in 0.1 degree."""
    a = np.radians(az / 10.0)
    e = np.radians(el / 10.0)
    return np.array([np.sin(e) * np.cos(a), np.sin(e) * np.sin(a), np.cos(e)])


def angles(direction):
    """(azimuth, elevation) in 0.1 degree, unrounded, with the horizon clamp."""
    u, v, w = direction
    az = np.degrees(np.arctan2(v, u)) * 10.0 % 3600.0
    el = np.degrees(np.arctan2(np.hypot(u, v), max(w, 0.0))) * 10.0
    return float(az), float(min(max(el, 0.0), 900.0))


class TrackStore:
    """Same ownership, association and maintenance as track.TrackStore, filter in floats.

    ``process`` returns state, peak, updates, residual (units of 2^-16, not
    capped), az and el (0.1 degree, unrounded) and the direction after the
    record.
    """

    def __init__(self):
        self.words = [self._empty() for _ in range(N_TRACKS)]
        self.valid_bits = [False] * N_TRACKS
        self.used_bits = [False] * N_TRACKS
        self.zero_epoch_bits = [False] * N_TRACKS

    @staticmethod
    def _empty():
        return {"misses": 0, "updates": 0, "rate": np.zeros(AXES), "dir": np.zeros(AXES), "stamp": 0, "epoch": 0,
                "dev_addr": 0}

    def word(self, index):
        word = dict(self.words[index])
        word["rate"] = word["rate"].copy()
        word["dir"] = word["dir"].copy()
        return word

    def valid(self, index):
        return self.valid_bits[index]

    def process(self, result, desc, job):
        param = job["param"]
        if not param["enable"] or result["n_src"] < 1:
            return {"state": NONE, "peak": 0, "updates": 0, "residual": 0.0, "az": 0.0, "el": 0.0,
                    "direction": np.zeros(AXES)}
        index = job["index"]
        word = self.words[index]
        peaks = [unit_vector(peak["az"], peak["el"]) for peak in result["peak"][:result["n_src"]]]
        dt = (desc["hdr"]["timestamp"] - word["stamp"]) % STAMP_MOD
        fresh = (not self.valid_bits[index] or word["dev_addr"] != desc["hdr"]["dev_addr"]
                 or word["epoch"] != desc["epoch"] or dt > param["timeout"])

        state, best, residual = NEW, 0, 0.0
        new = {"misses": 0, "updates": 0, "rate": np.zeros(AXES), "dir": peaks[0].copy()}
        if not fresh:
            h = min(dt, param["horizon"])
            predicted = np.clip(word["dir"] + word["rate"] * h, *DIR_LIMITS)
            distances = [float(np.abs(m - predicted).sum()) for m in peaks]
            best = int(np.argmin(distances))
            residual = distances[best] * 2.0 ** VEC_FRAC
            if distances[best] <= param["gate"] / 2.0 ** VEC_FRAC:
                error = peaks[best] - predicted
                rate = word["rate"].copy()
                if dt >= 1 and dt >= param["dt_min"]:
                    rate = np.clip(rate + param["beta"] / 256.0 * error / dt, *RATE_LIMITS)
                state = UPDATED
                new = {"misses": 0, "updates": min(word["updates"] + 1, UPDATES_MAX), "rate": rate,
                       "dir": np.clip(predicted + param["alpha"] / 256.0 * error, *DIR_LIMITS)}
            elif word["misses"] < param["misses"]:
                state, best = COASTED, 0
                new = {"misses": word["misses"] + 1, "updates": word["updates"], "rate": word["rate"].copy(),
                       "dir": predicted}
            else:
                best, residual = 0, 0.0

        new.update({"stamp": desc["hdr"]["timestamp"], "epoch": desc["epoch"], "dev_addr": desc["hdr"]["dev_addr"]})
        self.words[index] = new
        self.valid_bits[index] = True
        self.used_bits[index] = True
        self.zero_epoch_bits[index] = desc["epoch"] == 0
        az, el = angles(new["dir"])
        return {"state": state, "peak": best, "updates": new["updates"], "residual": residual, "az": az, "el": el,
                "direction": new["dir"].copy()}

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
        if k == 1:
            raise ValueError("an idle of one sweep period depends on timing")
        if k >= 2:
            self.sweep()
            self.sweep()

    def reset(self):
        self.valid_bits = [False] * N_TRACKS
        self.used_bits = [False] * N_TRACKS
        self.zero_epoch_bits = [False] * N_TRACKS
