#!/usr/bin/env python3
"""Track model against the independent reference"""

import math
import os
import random
import sys

import pytest

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))
sys.path.insert(0, HERE)

import track_independent_reference as ref  # noqa: E402
from sdw_model import control, pack  # noqa: E402
from sdw_model import track as model  # noqa: E402

VEC_MIN = -(1 << 17)
VEC_MAX = (1 << 17) - 1
STAMP_MOD = 1 << 32
EXHAUSTIVE = os.environ.get("SDW_TRACK_EXHAUSTIVE") == "1"


def seeded(name):
    return random.Random(name)


def registers_of(param):
    return {"ctrl": param["enable"] | param["alpha"] << 8 | param["beta"] << 16,
            "gate": param["gate"], "misses": param["misses"], "timeout": param["timeout"],
            "dt_min": param["dt_min"], "horizon": param["horizon"]}


def params_of(param):
    return ref.Params(**registers_of(param))


LARGEST_PARAM = {"enable": 1, "alpha": 255, "beta": 255, "gate": 0xFFFF, "misses": 15,
                 "timeout": STAMP_MOD - 1, "dt_min": (1 << 24) - 1, "horizon": (1 << 24) - 1}
SMALLEST_PARAM = {"enable": 1, "alpha": 0, "beta": 0, "gate": 0, "misses": 0, "timeout": 0, "dt_min": 0,
                  "horizon": 0}


def random_param(rng, enable=1):
    pick = rng.random()
    if pick < 0.05:
        return dict(LARGEST_PARAM, enable=enable)
    if pick < 0.07:
        return dict(SMALLEST_PARAM, enable=enable)
    param = {"enable": enable, "alpha": rng.randrange(256), "beta": rng.randrange(256),
             "gate": rng.choice([0, 1, 0x1000, 0x2000, 0xFFFF, rng.randrange(1 << 16)]),
             "misses": rng.randrange(16),
             "timeout": rng.choice([0, 1, 2_000_000, STAMP_MOD - 1, rng.randrange(STAMP_MOD)]),
             "dt_min": rng.choice([0, 1, 10_000, (1 << 24) - 1, rng.randrange(1 << 24)]),
             "horizon": rng.choice([0, 1, 1_000_000, (1 << 24) - 1, rng.randrange(1 << 24)])}
    return param


def random_vector(rng):
    pick = rng.random()
    if pick < 0.1:
        return [rng.choice([VEC_MIN, VEC_MAX, 0, 1, -1, 65536, -65536]) for _ in range(3)]
    if pick < 0.5:
        return [rng.randint(VEC_MIN, VEC_MAX) for _ in range(3)]
    return list(ref.peak_vector(rng.randrange(3600), rng.randrange(901)))


def random_rate(rng):
    pick = rng.random()
    if pick < 0.2:
        return [rng.choice([VEC_MIN, VEC_MAX, 0]) for _ in range(3)]
    if pick < 0.6:
        return [rng.randint(-300, 300) for _ in range(3)]
    return [rng.randint(VEC_MIN, VEC_MAX) for _ in range(3)]


def edge_dts(param):
    dts = [0, 1, 2, (1 << 31) - 1, 1 << 31, (1 << 31) + 1, STAMP_MOD - 2, STAMP_MOD - 1]
    for edge in (param["dt_min"], param["horizon"], param["timeout"]):
        dts += [edge - 1, edge, edge + 1]
    return [dt % STAMP_MOD for dt in dts]


# Constants

def clear_of_half(value):
    # A fraction far from one half rounds the same in floating point as exactly
    fraction = value - math.floor(value)
    return abs(fraction - 0.5) > 1e-6


def test_cordic_constants():
    print("CORDIC constants against the model")
    for i in range(16):
        assert clear_of_half(math.atan(2.0 ** -i) * 1800 / math.pi * 1024), i
    assert clear_of_half((1 << 20) / ref.GAIN ** 2)
    assert clear_of_half(ref.GAIN * (1 << 16))
    assert ref.ATAN[0] == 460_800
    assert 1.64676 < ref.GAIN < 1.64677

    assert list(model.ATAN) == ref.ATAN
    assert model.C_INV_K2 == ref.C_INV_K2
    assert model.C_K == ref.C_K
    assert math.isclose(model.K, ref.GAIN, rel_tol=1e-12)


def test_every_reciprocal_table_entry():
    print("64 reciprocal seeds against the model")
    assert ref.RECIP[0] == 65_028
    assert ref.RECIP[63] == 32_897
    for i, seed in enumerate(ref.RECIP):
        # Compare exactly against 2^23 / (129 + 2i), half up
        divisor = 129 + 2 * i
        assert (2 * seed - 1) * divisor <= 1 << 24 < (2 * seed + 1) * divisor
    assert list(model.RECIP) == ref.RECIP


# Helpers

def test_rnd_and_sat():
    rng = seeded("track-independent-rounding")
    print("rnd and sat on edges and random values")
    values = [0, 1, -1, 2, -2, 3, -3, 127, 128, -128, -129, VEC_MIN, VEC_MAX, VEC_MIN - 1, VEC_MAX + 1,
              1 << 40, -(1 << 40)]
    values += [rng.randint(-(1 << 50), 1 << 50) for _ in range(2000)]
    for value in values:
        for shift in (1, 2, 4, 8, 10, 12, 16, 31, 39):
            assert model.rnd(value, shift) == ref.rnd(value, shift), (value, shift)
        assert model.sat(value) == ref.sat(value), value

    # Halves round up, also below zero
    assert ref.rnd(-1, 1) == 0
    assert ref.rnd(-3, 1) == -1
    assert model.rnd(-1, 1) == 0
    assert model.rnd(-3, 1) == -1


def test_register_fields():
    rng = seeded("track-independent-registers")
    print("register field extraction against control.track_param")
    for _ in range(500):
        registers = {name: rng.choice([0, 0xFFFF_FFFF, rng.randrange(STAMP_MOD)])
                     for name in ("ctrl", "gate", "misses", "timeout", "dt_min", "horizon")}
        param = control.track_param(**{"track_" + name: value for name, value in registers.items()})
        mine = ref.Params(**registers)
        assert param == {"enable": mine.enable, "alpha": mine.alpha, "beta": mine.beta,
                         "gate": mine.gate_field, "misses": mine.misses_field,
                         "timeout": mine.timeout_field, "dt_min": mine.dt_min_field,
                         "horizon": mine.horizon_field}
    assert control.RESET_TRACK == {"enable": 0, "alpha": 64, "beta": 16, "gate": 0x1000, "misses": 3,
                                   "timeout": 2_000_000, "dt_min": 10_000, "horizon": 1_000_000}


# CORDIC

def test_rotation_and_vectoring():
    rng = seeded("track-independent-cordic")
    print("rotation and vectoring on random inputs")
    for _ in range(4000):
        x = rng.randint(-(1 << 22), 1 << 22)
        y = rng.randint(-(1 << 22), 1 << 22)
        z = rng.randint(-921_600, 921_600)
        assert tuple(model.rotate(x, y, z)) == ref.rot(x, y, z), (x, y, z)
        assert tuple(model.vector(abs(x), y)) == ref.vec(abs(x), y), (abs(x), y)
    for x, y in [(0, 0), (1, 0), (0, 1), (0, -1), (-1, 0), ((1 << 22), (1 << 22))]:
        assert tuple(model.vector(x, y)) == ref.vec(x, y)
        assert tuple(model.rotate(x, y, 0)) == ref.rot(x, y, 0)


def check_peaks(points, extent):
    for azimuth, elevation in points:
        mine = ref.peak_vector(azimuth, elevation, extent)
        assert tuple(model.unit_vector(azimuth, elevation)) == mine, (azimuth, elevation)


def check_extent(extent):
    assert extent["xy"] < 1 << 25, extent
    assert extent["z"] < 1 << 23, extent


def test_peak_vectors():
    rng = seeded("track-independent-peaks")
    print("unit vectors of every azimuth and every elevation at the edges")
    points = [(a, e) for a in range(3600) for e in (0, 1, 450, 899, 900)]
    points += [(a, e) for a in (0, 1, 449, 450, 1349, 1350, 2249, 2250, 3149, 3150, 3599)
               for e in range(901)]
    points += [(rng.randrange(3600), rng.randrange(901)) for _ in range(3000)]
    extent = {}
    check_peaks(points, extent)
    check_extent(extent)


@pytest.mark.skipif(not EXHAUSTIVE, reason="every peak takes minutes, set SDW_TRACK_EXHAUSTIVE=1")
def test_peak_vectors_exhaustive():
    print("unit vectors of all 3600 x 901 peaks")
    extent = {}
    for elevation in range(901):
        check_peaks([(a, elevation) for a in range(3600)], extent)
    check_extent(extent)


def check_angles(vectors, extent):
    for vector in vectors:
        mine = ref.angles(tuple(vector), extent)
        assert tuple(model.angles(*vector)) == mine, vector


def test_angles_of_peak_vectors():
    rng = seeded("track-independent-round-trip")
    print("angles of peak vectors")
    points = [(a, e) for a in range(0, 3600, 7) for e in (0, 1, 2, 450, 898, 899, 900)]
    points += [(rng.randrange(3600), rng.randrange(901)) for _ in range(3000)]
    extent = {}
    check_angles([ref.peak_vector(a, e) for a, e in points], extent)
    check_extent(extent)


def test_angles_of_any_vector():
    rng = seeded("track-independent-angles")
    print("angles of random, largest and degenerate vectors")
    vectors = [[rng.randint(VEC_MIN, VEC_MAX) for _ in range(3)] for _ in range(3000)]
    corners = [VEC_MIN, VEC_MIN + 1, -1, 0, 1, VEC_MAX]
    vectors += [[u, v, w] for u in corners for v in corners for w in corners]

    # Azimuth wrap, base angle edge and horizon
    vectors += [[65536, -1, 0], [65536, 1, 0], [-1, 0, 0], [-1, -1, 5], [-65536, 0, 0],
                [-65536, 1, 0], [-65536, -1, 0], [0, 0, 65536], [0, 0, -65536], [0, 0, 0],
                [0, 0, VEC_MIN], [0, 0, VEC_MAX], [1, 0, -65536], [0, -1, -1]]
    vectors += [[rng.randint(-40, 40), rng.randint(-40, 40), rng.randint(VEC_MIN, VEC_MAX)]
                for _ in range(500)]
    extent = {}
    check_angles(vectors, extent)
    check_extent(extent)

    # Direction without azimuth
    assert ref.angles((0, 0, 65536)) == (999, 0)
    assert ref.angles((0, 0, -65536)) == (999, 900)


# Reciprocal

def test_reciprocal_every_dt_below_2_to_20():
    print("reciprocal of dt = 1 to 2^20")
    for dt in range(1, 1 << 20):
        assert tuple(model.reciprocal(dt)) == ref.reciprocal(dt), dt


def test_reciprocal_every_mantissa_and_exponent():
    rng = seeded("track-independent-reciprocal")
    print("reciprocal of every mantissa at exponents 20 to 31")
    worst = 0.0
    for exponent in range(20, 32):
        low_bits = exponent - 15
        for mantissa in range(1 << 15, 1 << 16):
            for low in (0, (1 << low_bits) - 1, rng.randrange(1 << low_bits)):
                dt = mantissa << low_bits | low
                mine = ref.reciprocal(dt)
                assert tuple(model.reciprocal(dt)) == mine, dt
                worst = max(worst, abs(mine[0] * dt * 2.0 ** -(16 + exponent) - 1))
    print("largest relative error %.3g" % worst)

    # One Newton step from a 6-bit seed gives about 14 bits
    assert worst < 2.0 ** -13


# Filter step

def test_distance():
    rng = seeded("track-independent-distance")
    print("association distance")
    for _ in range(3000):
        m, p = random_vector(rng), random_vector(rng)
        assert model.distance(m, p) == sum(abs(a - b) for a, b in zip(m, p)), (m, p)

def make_peaks(rng, track, dt, param):
    prediction = ref.predict(track, dt, params_of(param))
    count = rng.randint(1, 3)
    peaks = []
    gate = param["gate"]
    for _ in range(count):
        pick = rng.random()
        if pick < 0.3:
            peaks.append(list(ref.peak_vector(rng.randrange(3600), rng.randrange(901))))
        elif pick < 0.5 and gate:
            # Put a peak exactly on the gate or one past it
            total = gate + rng.choice([-1, 0, 0, 1])
            split = sorted([rng.randint(0, total), rng.randint(0, total)])
            parts = [split[0], split[1] - split[0], total - split[1]]
            peaks.append([ref.sat(p + rng.choice([-1, 1]) * d) for p, d in zip(prediction, parts)])
        else:
            spread = max(1, gate // 2)
            peaks.append([ref.sat(p + rng.randint(-spread, spread)) for p in prediction])
    if count > 1 and rng.random() < 0.2:
        # Equal distances pick the lower peak
        peaks[-1] = list(peaks[rng.randrange(count - 1)])
    elif count > 1 and rng.random() < 0.2:
        # Same distance from different directions
        size = rng.randint(0, max(1, gate))
        axis = rng.randrange(3)
        for k in range(count):
            offset = [0, 0, 0]
            offset[(axis + k) % 3] = rng.choice([-size, size])
            peaks[k] = [ref.sat(p + o) for p, o in zip(prediction, offset)]
    return peaks


def compare_step(word, fresh, dt, peaks, param):
    track = ref.Track(tuple(word["dir"]), tuple(word["rate"]), updates=word["updates"],
                      misses=word["misses"])
    fields, new = ref.filter_record(track, fresh, dt, [tuple(p) for p in peaks], params_of(param))
    state, peak, residual, out = model.step(dict(word), fresh, dt, [list(p) for p in peaks], dict(param))
    context = (word, fresh, dt, peaks, param)
    # The step gives d_k* whole and the record field saturates it
    assert (state, peak, min(residual, 65535)) == (fields.state, fields.peak, fields.residual), context
    assert list(out["dir"]) == list(new.position), context
    assert list(out["rate"]) == list(new.rate), context
    assert (out["updates"], out["misses"]) == (new.updates, new.misses), context
    if state != ref.STATE_NEW:
        assert (out["updates"], out["misses"]) == (fields.updates, new.misses)
    return state


def random_word(rng):
    word = model.empty_word()
    word["dir"] = random_vector(rng)
    word["rate"] = random_rate(rng)
    word["updates"] = rng.choice([0, 1, 254, 255, rng.randrange(256)])
    word["misses"] = rng.randrange(16)
    return word


def test_filter_step_random():
    rng = seeded("track-independent-filter")
    print("filter step on random words, gaps and peaks")
    states = [0] * 4
    for _ in range(6000):
        param = random_param(rng)
        word = random_word(rng)
        dt = rng.choice(edge_dts(param) + [rng.randrange(STAMP_MOD), rng.randrange(1 << 25),
                                            rng.randrange(100, 1000)])
        track = ref.Track(tuple(word["dir"]), tuple(word["rate"]))
        peaks = make_peaks(rng, track, dt, param)
        states[compare_step(word, rng.random() < 0.05, dt, peaks, param)] += 1
    print("new %d, updated %d, coasted %d" % tuple(states[1:]))
    assert min(states[1:]) > 200


def test_filter_rate_saturation():
    rng = seeded("track-independent-saturation")
    print("rate updates that saturate")
    for _ in range(1500):
        param = random_param(rng)
        param.update(alpha=rng.choice([0, 255]), beta=rng.choice([1, 255]), gate=0xFFFF,
                     dt_min=rng.choice([0, 1]))
        word = random_word(rng)
        word["rate"] = [rng.choice([VEC_MIN, VEC_MAX, rng.randint(VEC_MIN, VEC_MAX)]) for _ in range(3)]
        dt = rng.choice([1, 2, 3, 255, 256, rng.randrange(1, 1 << 12)])
        track = ref.Track(tuple(word["dir"]), tuple(word["rate"]))
        prediction = ref.predict(track, dt, params_of(param))
        peaks = [[ref.sat(p + rng.randint(-21_000, 21_000)) for p in prediction]]
        compare_step(word, False, dt, peaks, param)


def test_filter_dt_min_edges():
    rng = seeded("track-independent-dt-min")
    print("rate update around DT_MIN and at dt 0")
    for dt_min in (0, 1, 2, 9_999, 10_000, 10_001, (1 << 23), (1 << 24) - 1):
        for dt in {0, 1, dt_min - 1, dt_min, dt_min + 1}:
            if dt < 0:
                continue
            param = random_param(rng)
            param.update(dt_min=dt_min, gate=0xFFFF, beta=255, timeout=STAMP_MOD - 1)
            word = random_word(rng)
            track = ref.Track(tuple(word["dir"]), tuple(word["rate"]))
            prediction = ref.predict(track, dt, params_of(param))
            peaks = [[ref.sat(p + 3000) for p in prediction]]
            compare_step(word, False, dt, peaks, param)

            # Check the rule itself on the reference
            fields, new = ref.filter_record(track, False, dt, [tuple(peaks[0])], params_of(param))
            assert fields.state == ref.STATE_UPDATED
            moved = new.rate != track.rate
            if dt == 0 or dt < dt_min:
                assert not moved


def test_miss_limit():
    rng = seeded("track-independent-misses")
    print("coasting up to TRACK_MISSES and the restart after it")
    for limit in range(16):
        for misses in range(16):
            param = random_param(rng)
            param.update(misses=limit, gate=0)
            word = random_word(rng)
            word["misses"] = misses
            track = ref.Track(tuple(word["dir"]), tuple(word["rate"]))
            prediction = ref.predict(track, 5, params_of(param))
            peaks = [[p + 1 for p in prediction]]
            state = compare_step(word, False, 5, peaks, param)
            assert state == (ref.STATE_COASTED if misses < limit else ref.STATE_NEW)


def test_fields_and_beat7():
    rng = seeded("track-independent-fields")
    print("record fields and beat 7 packing")
    desc = pack.zero("sdw_job_desc_t")
    stat = pack.zero("sdw_job_stat_t")
    result = pack.zero("sdw_result_t")
    for _ in range(1500):
        state = rng.randrange(1, 4)
        vector = random_vector(rng)
        peak, updates = rng.randrange(3), rng.randrange(256)
        residual = rng.choice([0, 65534, 65535, 65536, 589_824, rng.randrange(65536)])
        got = model.fields_of(state, peak, updates, residual, list(vector))
        azimuth, elevation = ref.angles(tuple(vector))
        mine = ref.Fields(state, peak, updates, min(residual, 65535), azimuth, elevation)
        assert got == {"residual": mine.residual, "updates": updates, "peak": peak, "state": state,
                       "el": elevation, "az": azimuth}, (state, peak, updates, residual, vector)
        words = control.record_words(desc, stat, result, got)
        assert words[7] == mine.beat7(), got

    # A pass-through record has every field zero
    got = model.fields_of(ref.STATE_NONE, 2, 7, 9, [65536, 0, 0])
    assert got == {"residual": 0, "updates": 0, "peak": 0, "state": 0, "el": 0, "az": 0}
    assert control.record_words(desc, stat, result, got)[7] == ref.Fields().beat7() == 0


# Record sequences

def offer(store, mine, rng, slot, address, epoch, stamp, peaks, param, n_src=None, table_slot=0):
    result = pack.zero("sdw_result_t")
    result["tag"]["slot"] = table_slot
    result["n_src"] = len(peaks) if n_src is None else n_src
    for k, (azimuth, elevation) in enumerate(peaks):
        result["peak"][k].update(az=azimuth, el=elevation, cost=rng.randrange(1 << 20))

    # Peaks at or past N_SRC carry values that the unit must not look at
    for k in range(len(peaks), 3):
        result["peak"][k].update(az=rng.randrange(3600), el=rng.randrange(901))
    desc = pack.zero("sdw_job_desc_t")
    desc["epoch"] = epoch
    desc["hdr"]["dev_addr"] = address
    desc["hdr"]["timestamp"] = stamp
    job = {"param": dict(param), "index": slot}
    on_path = result["n_src"] >= 1 and param["enable"] == 1
    assert bool(store.on_update_path(result, job)) == on_path

    params = params_of(param)
    context = (slot, address, epoch, stamp, peaks, param)
    if on_path:
        fresh, dt = store.owned(slot, desc, job)
        assert (bool(fresh), dt) == mine.owner_check(slot, address, epoch, stamp, params), context
        expected = mine.update(slot, address, epoch, stamp, peaks[:result["n_src"]], params)
    else:
        expected = ref.Fields()
    got = store.process(result, desc, job)
    assert got == {"residual": expected.residual, "updates": expected.updates, "peak": expected.peak,
                   "state": expected.state, "el": expected.elevation,
                   "az": expected.azimuth}, context
    compare_slot(store, mine, slot)
    return expected


def compare_slot(store, mine, slot):
    assert bool(store.valid(slot)) == mine.valid[slot], slot
    assert bool(store.used(slot)) == mine.used[slot], slot
    assert bool(store.zero_epoch(slot)) == mine.zero_epoch[slot], slot
    if mine.valid[slot]:
        word = store.word(slot)
        track = mine.tracks[slot]
        assert list(word["dir"]) == list(track.position), slot
        assert list(word["rate"]) == list(track.rate), slot
        assert (word["dev_addr"], word["epoch"], word["stamp"]) == (track.address, track.epoch, track.stamp)
        assert (word["updates"], word["misses"]) == (track.updates, track.misses), slot


def compare_all(store, mine):
    for slot in range(ref.SLOTS):
        compare_slot(store, mine, slot)


class Tag:
    def __init__(self, rng, slot):
        self.slot = slot
        self.address = rng.randrange(1 << 48)
        self.epoch = rng.choice([0, 1, 0xFFFF, rng.randrange(1 << 16)])
        self.stamp = rng.choice([0, (1 << 31) - 50_000, STAMP_MOD - 30_000, rng.randrange(STAMP_MOD)])
        self.azimuth = rng.choice([0.0, 3599.0, 1800.0, rng.uniform(0, 3600)])
        self.elevation = rng.choice([0.0, 2.0, 450.0, 898.0, 900.0, rng.uniform(0, 900)])
        self.azimuth_rate = rng.choice([0.0, rng.uniform(-4e-5, 4e-5)])
        self.elevation_rate = rng.choice([0.0, rng.uniform(-2e-5, 2e-5)])
        self.noise = 15

    def advance(self, rng, calm):
        if calm:
            gap = rng.choice([rng.randint(200, 900), rng.randint(20_000, 120_000)])
        else:
            gap = rng.choice([0, 1, rng.randint(200, 900), rng.randint(200, 900), 9_999, 10_000, 10_001,
                              rng.randint(10_000, 200_000), rng.randint(10_000, 200_000),
                              rng.randint(900_000, 1_100_000), 2_000_000, 2_000_001,
                              rng.randrange(STAMP_MOD)])
        self.stamp = (self.stamp + gap) % STAMP_MOD
        self.azimuth = (self.azimuth + self.azimuth_rate * gap) % 3600
        self.elevation = min(900.0, max(0.0, self.elevation + self.elevation_rate * gap))

    def peaks(self, rng):
        true = (int(round(self.azimuth)) % 3600, int(round(self.elevation)))
        peaks = []
        for _ in range(rng.choice([1, 1, 2, 3])):
            if rng.random() < 0.7:
                azimuth = (true[0] + rng.randint(-self.noise, self.noise)) % 3600
                elevation = min(900, max(0, true[1] + rng.randint(-self.noise, self.noise)))
                peaks.append((azimuth, elevation))
            else:
                peaks.append((rng.randrange(3600), rng.randrange(901)))
        rng.shuffle(peaks)
        return peaks


def run_traffic(name, records, slots, events=True, calm=False):
    rng = seeded(name)
    store = model.TrackStore()
    mine = ref.Store()
    tags = [Tag(rng, rng.choice(slots)) for _ in range(len(slots) + 3)]
    param = dict(control.RESET_TRACK, enable=1)
    if calm:
        # Give every tag its own slot
        tags = [Tag(rng, slot) for slot in slots]
        param["gate"] = 0x2000
        for tag in tags:
            tag.noise = 4
    states = [0] * 4
    for n in range(records):
        pick = rng.random()
        if events and pick < 0.01:
            cleared = [rng.choice(slots) for _ in range(rng.randint(1, 4))]
            store.abort_clear(cleared)
            mine.clear(cleared)
        elif events and pick < 0.015:
            store.epoch_wrap()
            mine.epoch_wrap()
        elif events and pick < 0.02:
            store.sweep()
            mine.sweep()
        elif events and pick < 0.023:
            sweeps = rng.choice([0, 2, 3, 6])
            store.idle_sweeps(sweeps)
            for _ in range(sweeps):
                mine.sweep()
        elif events and pick < 0.025:
            store.reset()
            mine.reset()
        if events and pick > 0.97:
            param = random_param(rng, enable=1)
            param["gate"] = rng.choice([0x1000, 0x2000, 0x4000, param["gate"]])
            param["timeout"] = rng.choice([2_000_000, STAMP_MOD - 1, param["timeout"]])
        if events and rng.random() < 0.01:
            compare_all(store, mine)

        tag = rng.choice(tags)
        if not calm and rng.random() < 0.02:
            # Move the tag to another slot or a new owner
            tag.slot = rng.choice(slots)
            tag.epoch = rng.choice([tag.epoch, (tag.epoch + 1) % (1 << 16)])
        tag.advance(rng, calm)
        peaks = tag.peaks(rng)
        n_src = rng.choice([0] + [len(peaks)] * 30 + list(range(1, len(peaks))))
        use = dict(param, enable=0) if rng.random() < 0.03 else param
        fields = offer(store, mine, rng, tag.slot, tag.address, tag.epoch, tag.stamp, peaks, use,
                       n_src=n_src, table_slot=n % 4)
        states[fields.state] += 1
    compare_all(store, mine)
    print("%s: none %d, new %d, updated %d, coasted %d" % ((name,) + tuple(states)))
    return states


def test_idle_of_one_sweep_is_refused():
    # One sweep period of idle leaves the store depending on where the counter stood
    with pytest.raises(ValueError):
        model.TrackStore().idle_sweeps(1)


def test_traffic_few_slots():
    states = run_traffic("track-independent-few-slots", 3000, [0, 1, 255])
    assert min(states) > 30


def test_traffic_many_slots():
    states = run_traffic("track-independent-many-slots", 3000, list(range(0, 256, 5)))
    assert min(states) > 30


def test_traffic_moving_tags():
    states = run_traffic("track-independent-moving", 2000, [4, 40, 200], events=False, calm=True)
    assert states[ref.STATE_UPDATED] > 1000


def test_traffic_steady_tag():
    # One slot with no events locks on and saturates the update count
    rng = seeded("track-independent-steady")
    store = model.TrackStore()
    mine = ref.Store()
    param = dict(control.RESET_TRACK, enable=1, gate=0x2000, misses=15)
    stamp = STAMP_MOD - 400_000
    azimuth, elevation = 3590.0, 3.0
    print("steady tag through the timestamp wrap, the azimuth wrap and the zenith")
    for n in range(320):
        stamp = (stamp + rng.choice([300, 20_000])) % STAMP_MOD
        azimuth = (azimuth + 0.2) % 3600
        elevation = abs(elevation - 0.05)
        peaks = [(int(round(azimuth)) % 3600, int(round(elevation)))]
        fields = offer(store, mine, rng, 9, 0xC0FFEE, 17, stamp, peaks, param, table_slot=n % 4)
    assert fields.state == ref.STATE_UPDATED
    assert fields.updates == 255


def test_ownership_and_restart_causes():
    rng = seeded("track-independent-ownership")
    print("each restart cause")
    store = model.TrackStore()
    mine = ref.Store()
    param = dict(control.RESET_TRACK, enable=1, timeout=50_000)
    peaks = [(1200, 400)]

    def go(address=5, epoch=7, stamp=0, slot=3, use=param, points=peaks):
        return offer(store, mine, rng, slot, address, epoch, stamp, points, use).state

    assert go(stamp=100) == ref.STATE_NEW
    assert go(stamp=200) == ref.STATE_UPDATED
    assert go(address=6, stamp=300) == ref.STATE_NEW
    assert go(address=5, stamp=400) == ref.STATE_NEW
    assert go(epoch=8, stamp=500) == ref.STATE_NEW
    assert go(epoch=8, stamp=50_500) == ref.STATE_UPDATED
    assert go(epoch=8, stamp=101_001) == ref.STATE_NEW

    # dt wraps modulo 2^32
    assert go(epoch=8, stamp=STAMP_MOD - 10) == ref.STATE_NEW
    assert go(epoch=8, stamp=20) == ref.STATE_UPDATED
    never = dict(param, timeout=STAMP_MOD - 1)
    assert go(epoch=8, stamp=19, use=never) == ref.STATE_UPDATED

    # Cleared, swept and wrapped tracks restart
    store.abort_clear([3])
    mine.clear([3])
    assert go(epoch=8, stamp=40) == ref.STATE_NEW
    store.sweep()
    mine.sweep()
    assert go(epoch=8, stamp=60) == ref.STATE_UPDATED
    store.sweep()
    mine.sweep()
    store.sweep()
    mine.sweep()
    assert go(epoch=8, stamp=80) == ref.STATE_NEW
    assert go(epoch=0, stamp=90) == ref.STATE_NEW
    store.epoch_wrap()
    mine.epoch_wrap()
    assert go(epoch=0, stamp=100) == ref.STATE_NEW
    assert go(epoch=1, stamp=110) == ref.STATE_NEW
    store.epoch_wrap()
    mine.epoch_wrap()
    assert go(epoch=1, stamp=120) == ref.STATE_UPDATED
    store.reset()
    mine.reset()
    assert go(epoch=1, stamp=130) == ref.STATE_NEW

    # A pass-through record leaves the track alone
    offer(store, mine, rng, 3, 5, 1, 140, peaks, param, n_src=0)
    offer(store, mine, rng, 3, 5, 1, 150, peaks, dict(param, enable=0))
    assert go(epoch=1, stamp=160) == ref.STATE_UPDATED
    assert mine.tracks[3].stamp == 160
    compare_all(store, mine)


def test_coast_past_the_horizon():
    rng = seeded("track-independent-horizon")
    print("a track that coasts below the horizon reports elevation 900")
    store = model.TrackStore()
    mine = ref.Store()
    param = dict(control.RESET_TRACK, enable=1, gate=0xFFFF, misses=15, beta=255,
                 timeout=STAMP_MOD - 1, horizon=(1 << 24) - 1)
    stamp = 1000
    elevation = 700
    offer(store, mine, rng, 200, 1, 1, stamp, [(300, elevation)], param)
    for _ in range(8):
        stamp += 20_000
        elevation = min(900, elevation + 20)
        offer(store, mine, rng, 200, 1, 1, stamp, [(300, elevation)], param)
    assert mine.tracks[200].rate[2] < 0
    coast = dict(param, gate=0)
    horizons = []
    for step in range(15):
        stamp += 1_000_000
        fields = offer(store, mine, rng, 200, 1, 1, stamp, [(1500, 100)], coast)
        horizons.append(fields.elevation)
        assert fields.state == ref.STATE_COASTED
    assert mine.tracks[200].position[2] < 0
    assert horizons[-1] == 900


def test_residual_saturation():
    rng = seeded("track-independent-residual")
    print("residual of a far peak saturates at 65535")
    store = model.TrackStore()
    mine = ref.Store()
    param = dict(control.RESET_TRACK, enable=1, gate=0xFFFF, misses=15)
    offer(store, mine, rng, 17, 2, 2, 500, [(0, 900)], param)
    fields = offer(store, mine, rng, 17, 2, 2, 600, [(1800, 900)], param)
    assert fields.state == ref.STATE_COASTED
    assert fields.residual == 65535
    fields = offer(store, mine, rng, 17, 2, 2, 700, [(1800, 900), (20, 880)], param)
    assert fields.state == ref.STATE_UPDATED
    assert fields.peak == 1
