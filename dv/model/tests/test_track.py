"""Track model self-tests"""

import math
import os
import sys

import numpy as np
import pytest

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))

from sdw_model import control, pack, rng, track, track_float, vectors_track  # noqa: E402
import track_reference_check  # noqa: E402

ONE = 1 << 16
RATE_MAX = (1 << 17) - 1
RATE_MIN = -(1 << 17)


def result_of(peaks, n_src=None):
    result = pack.zero("sdw_result_t")
    result["n_src"] = len(peaks) if n_src is None else n_src
    for k, (az, el) in enumerate(peaks):
        result["peak"][k].update(az=az, el=el, cost=1000 + k)
    return result


def desc_of(address, stamp, epoch=1):
    return control.make_desc(control.make_hdr(dev_addr=address, timestamp=stamp), epoch=epoch)


def job_of(index, **overrides):
    job = pack.zero("sdw_track_job_t")
    job["index"] = index
    job["param"].update(enable=1, alpha=128, beta=64, gate=0x1000, misses=3, timeout=1000000, dt_min=1000,
                        horizon=1000000)
    job["param"].update(overrides)
    return job


def feed(store, index, address, stamp, peaks, epoch=1, **overrides):
    return store.process(result_of(peaks), desc_of(address, stamp, epoch), job_of(index, **overrides))


def prediction(word, dt, horizon=1000000):
    h = min(dt, horizon)
    return [track.sat(x + track.rnd(rate * h, 16)) for x, rate in zip(word["dir"], word["rate"])]


def moving_track(store, index=5, address=0xA1, period=20000, records=6, start=(1000, 400), step=(4, 2)):
    """A track of some updates with a non-zero rate; returns the stamp of its last record."""
    for n in range(records):
        fields = feed(store, index, address, 1000 + n * period, [(start[0] + step[0] * n, start[1] + step[1] * n)])
        assert fields["state"] == (track.NEW if n == 0 else track.UPDATED)
    assert any(store.word(index)["rate"]) == any(step)
    return 1000 + (records - 1) * period


def great_circle(az1, el1, az2, el2):
    p = track_float.unit_vector(az1, el1)
    q = track_float.unit_vector(az2, el2)
    return math.degrees(math.acos(min(1.0, max(-1.0, float(p @ q)))))


# Constants

def test_constants():
    assert track.ATAN[0] == 460800
    assert track.RECIP[0] == 65028
    assert track.RECIP[63] == 32897
    assert abs(track.K - 1.6467602) < 1e-7
    assert track.C_INV_K2 == round(2 ** 20 / track.K ** 2)
    assert track.C_K == round(track.K * 2 ** 16)
    assert all(track.ATAN[i] > track.ATAN[i + 1] for i in range(15))
    assert len(track.RECIP) == 64 and all(1 << 15 < value < 1 << 16 for value in track.RECIP)

    # Every constant rounded half up lies clear of a half, so double precision decides it
    exact = [math.atan(2.0 ** -i) * 1800 / math.pi * 1024 for i in range(16)]
    exact += [2 ** 20 / track.K ** 2, track.K * 2 ** 16]
    assert all(abs(value % 1 - 0.5) > 1e-3 for value in exact)
    print("PASS constants: C_INV_K2 %d, C_K %d" % (track.C_INV_K2, track.C_K))


def test_cordic_range_is_checked():
    with pytest.raises(AssertionError):
        track.rotate(1 << 25, 0, 0)
    with pytest.raises(AssertionError):
        track.rotate(1000, 0, 1 << 23)
    with pytest.raises(AssertionError):
        track.vector(-(1 << 25) - 1, 0)
    print("PASS CORDIC range assertions")


def test_rnd_and_sat():
    assert [track.rnd(a, 1) for a in (-3, -2, -1, 0, 1, 2, 3)] == [-1, -1, 0, 0, 1, 1, 2]
    assert track.rnd(-(1 << 15), 16) == 0 and track.rnd(-(1 << 15) - 1, 16) == -1
    assert track.sat(1 << 17) == RATE_MAX and track.sat(-(1 << 17) - 1) == RATE_MIN and track.sat(-5) == -5
    print("PASS rnd and sat")


# Unit vectors and angles

def test_unit_vector_round_trip():
    worst = 0.0
    points = 0
    for el in range(0, 901, 7):
        for az in range(0, 3600, 13):
            u, v, w = track.unit_vector(az, el)
            assert abs(math.sqrt(u * u + v * v + w * w) - ONE) <= 8
            back_az, back_el = track.angles(u, v, w)
            worst = max(worst, great_circle(az, el, back_az, back_el))
            if el >= 10:
                assert min((back_az - az) % 3600, (az - back_az) % 3600) <= 1
                assert abs(back_el - el) <= 1
            points += 1
    print("round trip of %d directions: worst %.4f degree" % (points, worst))
    assert worst <= 0.1


def test_unit_vector_against_float():
    generator = rng("test", "track_unit_vector")
    worst = 0
    for _ in range(2000):
        az, el = int(generator.integers(3600)), int(generator.integers(901))
        fixed = np.array(track.unit_vector(az, el))
        worst = max(worst, float(np.abs(fixed - track_float.unit_vector(az, el) * ONE).max()))
    print("unit vectors: worst component error %.2f LSB" % worst)
    assert worst <= 4


def test_angles_horizon_clamp():
    assert track.angles(30000, 20000, -1000)[1] == 900
    assert track.angles(30000, 20000, -(1 << 17))[1] == 900
    assert track.angles(0, 0, ONE) == (999, 0)
    assert track.angles(-ONE, 0, 0) == (1800, 900)
    assert track.angles(0, -ONE, 0) == (2700, 900)
    assert track.angles((1 << 17) - 1, (1 << 17) - 1, (1 << 17) - 1)[1] in range(0, 901)
    print("PASS horizon clamp and axes")


# Reciprocal

def test_reciprocal_whole_range():
    # y1 depends only on the top 16 bits d of the normalized dt, so every d covers its bucket of dt
    worst = 0.0
    for d in range(1 << 15, 1 << 16):
        y1, e = track.reciprocal(d << 16)
        assert e == 31
        for mantissa in (d, d + 1):
            worst = max(worst, abs(y1 * 2.0 ** -16 * mantissa / 2.0 ** 15 - 1.0))
    print("reciprocal: worst relative error 2^%.2f" % math.log2(worst))
    assert worst <= 2.0 ** -13

    generator = rng("test", "track_reciprocal")
    samples = [1, 2, 3, 999, 1000, 1001, (1 << 24) - 1, (1 << 31), (1 << 32) - 1]
    samples += [int(x) for x in generator.integers(1, 1 << 32, 2000)]
    for dt in samples:
        y1, e = track.reciprocal(dt)
        assert e == dt.bit_length() - 1
        assert abs(y1 * 2.0 ** -(16 + e) * dt - 1.0) <= 2.0 ** -13
    with pytest.raises(ValueError):
        track.reciprocal(0)
    print("PASS reciprocal of %d sampled dt" % len(samples))


# State transitions

def test_pass_through_leaves_store():
    store = track.TrackStore()
    stamp = moving_track(store)
    before = store.word(5)
    for fields in (store.process(result_of([(10, 10)]), desc_of(0xA1, stamp + 5000), job_of(5, enable=0)),
                   store.process(result_of([], n_src=0), desc_of(0xA1, stamp + 6000), job_of(5)),
                   store.process(result_of([(10, 10)]), desc_of(0xB2, stamp + 7000), job_of(5, enable=0))):
        assert fields == pack.zero("sdw_track_fields_t")
    assert store.word(5) == before and store.valid(5)
    print("PASS pass-through")


def test_new_by_each_cause():
    store = track.TrackStore()

    # First record of a slot
    fields = feed(store, 9, 0xA1, 100, [(450, 300), (100, 100)])
    assert fields == {"residual": 0, "updates": 0, "peak": 0, "state": track.NEW, "el": 300, "az": 450}
    word = store.word(9)
    assert word["dir"] == list(track.unit_vector(450, 300)) and word["rate"] == [0, 0, 0]
    assert (word["stamp"], word["epoch"], word["dev_addr"], word["misses"], word["updates"]) == (100, 1, 0xA1, 0, 0)
    assert feed(store, 9, 0xA1, 200, [(451, 300)])["state"] == track.UPDATED

    # Another device address, another epoch, and a gap past the timeout
    assert feed(store, 9, 0xB2, 300, [(451, 300)])["state"] == track.NEW
    assert feed(store, 9, 0xB2, 400, [(451, 300)], epoch=2)["state"] == track.NEW
    assert feed(store, 9, 0xB2, 500, [(451, 300)], epoch=1)["state"] == track.NEW
    assert feed(store, 9, 0xB2, 600, [(451, 300)])["state"] == track.UPDATED
    assert feed(store, 9, 0xB2, 600 + 5001, [(451, 300)], timeout=5000)["state"] == track.NEW
    assert feed(store, 9, 0xB2, 600 + 10001, [(451, 300)], timeout=5000)["state"] == track.UPDATED
    print("PASS new by first record, address, epoch and timeout")


def test_timeout_edge_and_stamp_wrap():
    store = track.TrackStore()
    feed(store, 1, 0xA1, 0xFFFFF000, [(100, 200)], timeout=0x2000)
    assert feed(store, 1, 0xA1, 0x00001000, [(100, 200)], timeout=0x2000)["state"] == track.UPDATED
    assert feed(store, 1, 0xA1, 0x00002001, [(100, 200)], timeout=0x1000)["state"] == track.NEW
    assert feed(store, 1, 0xA1, 0x00003001, [(100, 200)], timeout=0x1000)["state"] == track.UPDATED
    assert feed(store, 1, 0xA1, 0x00003001, [(100, 200)], timeout=0)["state"] == track.UPDATED
    assert feed(store, 1, 0xA1, 0x00003002, [(100, 200)], timeout=0)["state"] == track.NEW
    print("PASS timeout edge across the stamp wrap")


def test_updated_arithmetic():
    store = track.TrackStore()
    stamp = moving_track(store)
    word = store.word(5)
    dt = 30000
    predicted = prediction(word, dt)
    peaks = [(1030, 420), (3000, 800)]
    m = [track.unit_vector(*peak) for peak in peaks]
    residual = [a - b for a, b in zip(m[0], predicted)]
    distance = sum(abs(r) for r in residual)
    assert distance < 0x1000 < track.distance(m[1], predicted)
    fields = feed(store, 5, 0xA1, stamp + dt, peaks, alpha=100, beta=50)
    y1, e = track.reciprocal(dt)
    expected_dir = [track.sat(p + track.rnd(100 * r, 8)) for p, r in zip(predicted, residual)]
    expected_rate = [track.sat(v + track.rnd(50 * r * y1, 8 + e)) for v, r in zip(word["rate"], residual)]
    after = store.word(5)
    assert after["dir"] == expected_dir and after["rate"] == expected_rate
    assert (after["updates"], after["misses"]) == (word["updates"] + 1, 0)
    assert fields == {"residual": distance, "updates": word["updates"] + 1, "peak": 0, "state": track.UPDATED,
                      "az": track.angles(*expected_dir)[0], "el": track.angles(*expected_dir)[1]}
    print("PASS updated: residual %d" % distance)


def test_coasted_keeps_rate_and_count():
    store = track.TrackStore()
    stamp = moving_track(store)
    word = store.word(5)
    dt = 25000
    predicted = prediction(word, dt)
    far = (2800, 100)
    fields = feed(store, 5, 0xA1, stamp + dt, [far])
    after = store.word(5)
    assert fields["state"] == track.COASTED and fields["peak"] == 0
    assert fields["updates"] == word["updates"] and fields["residual"] == min(
        track.distance(track.unit_vector(*far), predicted), 65535)
    assert (fields["az"], fields["el"]) == track.angles(*predicted)
    assert after["dir"] == predicted and after["rate"] == word["rate"] and after["misses"] == 1
    assert after["stamp"] == stamp + dt
    print("PASS coasted")


@pytest.mark.parametrize("limit", [0, 1, 3, 15])
def test_restart_at_miss_limit(limit):
    store = track.TrackStore()
    stamp = moving_track(store)
    for miss in range(limit):
        fields = feed(store, 5, 0xA1, stamp + 1000 * (miss + 1), [(2800, 100), (2900, 150)], misses=limit)
        assert fields["state"] == track.COASTED and store.word(5)["misses"] == miss + 1
    fields = feed(store, 5, 0xA1, stamp + 1000 * (limit + 1), [(2800, 100), (2900, 150)], misses=limit)
    assert fields == {"residual": 0, "updates": 0, "peak": 0, "state": track.NEW, "az": 2800, "el": 100}
    assert store.word(5)["misses"] == 0 and store.word(5)["rate"] == [0, 0, 0]
    print("PASS restart after %d misses" % limit)


def test_hit_clears_misses_and_count_saturates():
    store = track.TrackStore()
    stamp = moving_track(store, step=(0, 0))
    feed(store, 5, 0xA1, stamp + 1000, [(2800, 100)])
    assert store.word(5)["misses"] == 1
    feed(store, 5, 0xA1, stamp + 2000, [(1000, 400)])
    assert store.word(5)["misses"] == 0
    for n in range(300):
        fields = feed(store, 5, 0xA1, stamp + 3000 + n, [(1000, 400)])
    assert fields["updates"] == 255 and store.word(5)["updates"] == 255
    print("PASS miss count cleared by a hit, update count saturates")


def test_dt_zero_and_dt_min():
    store = track.TrackStore()
    stamp = moving_track(store)
    rate = store.word(5)["rate"]

    # dt = 0 moves the position only, even with TRACK_DT_MIN 0
    before = store.word(5)
    fields = feed(store, 5, 0xA1, stamp, [(1025, 412)], dt_min=0)
    assert fields["state"] == track.UPDATED and store.word(5)["rate"] == rate
    assert store.word(5)["dir"] != before["dir"]

    # The rate moves from dt = TRACK_DT_MIN on
    dt_min = 4000
    for offset, moves in ((-1, False), (0, True), (1, True)):
        trial = track.TrackStore()
        trial.words = [dict(word) for word in store.words]
        trial.valid_bits = list(store.valid_bits)
        fields = feed(trial, 5, 0xA1, stamp + dt_min + offset, [(1027, 413)], dt_min=dt_min)
        assert fields["state"] == track.UPDATED
        assert (trial.word(5)["rate"] != rate) == moves
    print("PASS dt = 0 and dt around TRACK_DT_MIN")


def test_prediction_capped_at_horizon():
    store = track.TrackStore()
    stamp = moving_track(store)
    word = store.word(5)
    horizon = 40000
    dt = 90000
    capped = prediction(word, dt, horizon)
    assert capped != prediction(word, dt) and capped == prediction(word, horizon)
    fields = feed(store, 5, 0xA1, stamp + dt, [(2800, 100)], horizon=horizon)
    assert fields["state"] == track.COASTED and store.word(5)["dir"] == capped
    print("PASS prediction over at most TRACK_HORIZON")


def test_gate_edges():
    store = track.TrackStore()
    stamp = moving_track(store)
    dt = 20000
    predicted = prediction(store.word(5), dt)
    peak = (1040, 425)
    distance = track.distance(track.unit_vector(*peak), predicted)
    for gate, state in ((distance, track.UPDATED), (distance - 1, track.COASTED)):
        trial = track.TrackStore()
        trial.words = [dict(word) for word in store.words]
        trial.valid_bits = list(store.valid_bits)
        fields = feed(trial, 5, 0xA1, stamp + dt, [peak], gate=gate)
        assert fields["state"] == state and fields["residual"] == distance
    print("PASS gate edges at d = %d" % distance)


def test_association_ties_and_order():
    store = track.TrackStore()
    stamp = moving_track(store, step=(0, 0))
    near = (1001, 401)

    # The lower index wins a tie
    fields = feed(store, 5, 0xA1, stamp + 1000, [(2000, 800), near, near])
    assert fields["state"] == track.UPDATED and fields["peak"] == 1
    fields = feed(store, 5, 0xA1, stamp + 2000, [near, near, (2000, 800)])
    assert fields["peak"] == 0

    # The nearest peak wins over peak 0
    fields = feed(store, 5, 0xA1, stamp + 3000, [(3000, 600), (1500, 800), (1001, 400)])
    assert fields["peak"] == 2
    print("PASS association ties and order")


def test_rate_saturation():
    store = track.TrackStore()
    index = 17
    seen_max = seen_min = False

    # Steps of 20 degrees a microsecond round the horizon
    for n in range(40):
        fields = feed(store, index, 0xC3, n, [(200 * n % 3600, 900)], alpha=255, beta=255, dt_min=1, gate=0xFFFF,
                      horizon=1)
        assert fields["state"] == (track.NEW if n == 0 else track.UPDATED)
        rate = store.word(index)["rate"]
        assert all(RATE_MIN <= value <= RATE_MAX for value in rate)
        seen_max |= RATE_MAX in rate
        seen_min |= RATE_MIN in rate
    assert seen_max and seen_min
    print("PASS rate saturation at both limits")


def test_coasting_past_horizon():
    store = track.TrackStore()
    stamp = 0
    for n in range(6):
        stamp = n * 50000
        feed(store, 40, 0xD4, stamp, [(200, 760 + 8 * n)], misses=15, gate=0x2000, dt_min=1000)
    assert store.word(40)["rate"][2] < 0
    for n in range(15):
        stamp += 500000
        fields = feed(store, 40, 0xD4, stamp, [(2200, 100)], misses=15, gate=0x2000)
        assert fields["state"] == track.COASTED
    assert store.word(40)["dir"][2] < 0 and fields["el"] == 900
    print("PASS coast past the horizon: w %d, elevation clamped" % store.word(40)["dir"][2])


# Store maintenance

def test_abort_clear():
    store = track.TrackStore()
    stamp = moving_track(store)
    moving_track(store, index=6, address=0xB2)
    store.abort_clear([5, 200])
    assert not store.valid(5) and store.valid(6)
    assert feed(store, 5, 0xA1, stamp + 1000, [(1020, 410)])["state"] == track.NEW
    assert feed(store, 6, 0xB2, stamp + 1000, [(1020, 410)])["state"] == track.UPDATED
    print("PASS abort clears")


def test_epoch_wrap():
    store = track.TrackStore()
    feed(store, 1, 0xA1, 100, [(100, 100)], epoch=0)
    feed(store, 2, 0xB2, 100, [(100, 100)], epoch=0xFFFF)
    feed(store, 3, 0xC3, 100, [(100, 100)], epoch=0)
    feed(store, 3, 0xC3, 200, [(100, 100)], epoch=0xFFFF)
    store.epoch_wrap()
    assert [store.valid(index) for index in (1, 2, 3)] == [False, True, True]
    assert feed(store, 1, 0xA1, 300, [(100, 100)], epoch=0)["state"] == track.NEW
    assert feed(store, 2, 0xB2, 300, [(100, 100)], epoch=0xFFFF)["state"] == track.UPDATED
    assert feed(store, 3, 0xC3, 300, [(100, 100)], epoch=0xFFFF)["state"] == track.UPDATED
    print("PASS epoch wrap")


def test_sweeps():
    store = track.TrackStore()
    feed(store, 1, 0xA1, 100, [(100, 100)])
    store.idle_sweeps(0)
    assert store.valid(1)
    with pytest.raises(ValueError):
        store.idle_sweeps(1)

    # One sweep keeps a track written since the last one, the next removes it
    store.sweep()
    assert store.valid(1) and not store.used(1)
    feed(store, 2, 0xB2, 100, [(100, 100)])
    store.sweep()
    assert not store.valid(1) and store.valid(2)

    for k in (2, 3):
        feed(store, 1, 0xA1, 200, [(100, 100)])
        store.idle_sweeps(k)
        assert not any(store.valid(index) for index in range(track.N_TRACKS))
        assert feed(store, 1, 0xA1, 300, [(100, 100)])["state"] == track.NEW
    print("PASS idle sweeps")


def test_reset():
    store = track.TrackStore()
    stamp = moving_track(store)
    word = store.word(5)
    store.reset()
    assert not store.valid(5) and store.word(5) == word
    assert feed(store, 5, 0xA1, stamp + 1000, [(1020, 410)])["state"] == track.NEW
    print("PASS reset")


def test_fields_and_word_fit_the_package():
    store = track.TrackStore()
    generator = rng("test", "track_pack")
    for n in range(300):
        peaks = [(int(generator.integers(3600)), int(generator.integers(901))) for _ in range(generator.integers(1, 4))]
        fields = feed(store, int(generator.integers(4)), 0xE5, n * 700, peaks, gate=int(generator.integers(1 << 16)),
                      alpha=int(generator.integers(256)), beta=int(generator.integers(256)),
                      misses=int(generator.integers(16)), dt_min=int(generator.integers(2000)))
        assert pack.unpack("sdw_track_fields_t", pack.pack("sdw_track_fields_t", fields)) == fields
        word = store.word(int(generator.integers(4)))
        assert pack.unpack("sdw_track_word_t", pack.pack("sdw_track_word_t", word)) == word
    print("PASS fields and words pack")


# Fixed point against double precision

WALKS = [
    # alpha, beta, period in microseconds, azimuth rate in degree per second
    (128, 32, 20000, 0.5),
    (64, 8, 100000, 2.0),
    (200, 100, 5000, 0.2),
    (32, 4, 50000, 5.0),
]

# Rounding of the rate to 2^-32 per microsecond is integrated over each gap and averaged over about 256 / alpha
# records, so the low-gain walks set the bound
DIR_BOUND = 32
ANGLE_BOUND = 1.0


@pytest.mark.parametrize("alpha,beta,period,speed", WALKS)
def test_fixed_against_float(alpha, beta, period, speed):
    fixed = track.TrackStore()
    double = track_float.TrackStore()
    job = job_of(3, alpha=alpha, beta=beta, gate=0x4000, timeout=10 ** 7, horizon=10 ** 7)
    worst_dir = worst_angle = 0.0
    for n in range(300):
        stamp = 1000 + n * period
        az = (300 + speed * stamp / 1e6 * 10) % 3600
        el = 500 + 200 * math.sin(stamp / 1e6 * 0.1)
        result = result_of([(int(round(az)) % 3600, int(round(el)))])
        desc = desc_of(0x99, stamp)
        a = fixed.process(result, desc, job)
        b = double.process(result, desc, job)
        assert (a["state"], a["peak"]) == (b["state"], b["peak"])
        worst_dir = max(worst_dir, float(np.abs(np.array(fixed.word(3)["dir"]) - b["direction"] * ONE).max()))
        worst_angle = max(worst_angle, min((a["az"] - b["az"]) % 3600, (b["az"] - a["az"]) % 3600),
                          abs(a["el"] - b["el"]))
    print("walk alpha %d beta %d period %d: direction %.1f LSB, angles %.2f x 0.1 degree"
          % (alpha, beta, period, worst_dir, worst_angle))
    assert worst_dir <= DIR_BOUND and worst_angle <= ANGLE_BOUND


# Unit testbench vectors

def replay(folder, sweep=track.TrackStore.sweep):
    """Records that leave, from the written files and events alone; sweep is the rule of a sweep event."""
    inputs = pack.read_hex(os.path.join(folder, "track_in.hex"), "sdw_result_t")
    descs = pack.read_hex(os.path.join(folder, "track_desc.hex"), "sdw_job_desc_t")
    jobs = pack.read_hex(os.path.join(folder, "track_job.hex"), "sdw_track_job_t")
    assert len(inputs) == len(descs) == len(jobs) <= 600
    events = {}
    with open(os.path.join(folder, "track_events.txt")) as handle:
        for line in handle:
            words = line.split()
            events.setdefault(int(words[0]), []).append((words[1], [int(word) for word in words[2:]]))
    assert all(0 <= n <= len(inputs) for n in events)

    store = track.TrackStore()
    out = []
    for n in range(len(inputs) + 1):
        dropped = False
        drained = False
        for kind, arguments in events.get(n, []):
            if kind == "drain":
                drained = True
            elif kind == "abort":
                assert 1 <= len(arguments) <= 4
                store.abort_clear(arguments)
            elif kind == "abort_inside":
                assert drained and n < len(inputs) and 1 <= len(arguments) - 1 <= 4
                assert 1 <= arguments[0] <= 48 and store.on_update_path(inputs[n], jobs[n])
                store.abort_clear(arguments[1:])
                dropped = True
            elif kind == "wrap":
                store.epoch_wrap()
            elif kind == "idle_sweeps":
                assert len(arguments) == 1 and arguments[0] != 1
                store.idle_sweeps(arguments[0])
            elif kind == "reset":
                store.reset()
            elif kind == "sweep":
                # The generator keeps the window's records off every slot where the sweep's place matters
                assert len(arguments) == 2 and n + arguments[1] <= len(inputs)
                sweep(store)
            else:
                raise AssertionError("unknown event %s" % kind)
        if n == len(inputs) or dropped:
            continue
        assert inputs[n]["tag"] == control.job_tag(n)
        out.append({"fields": store.process(inputs[n], descs[n], jobs[n]), "result": inputs[n]})
    return out


@pytest.mark.parametrize("seed", ["nominal", "second_draw"])
def test_vector_cases_replay(tmp_path, seed):
    for case in vectors_track.CASES:
        folder = tmp_path / case
        folder.mkdir()
        vectors_track.write(case, str(folder), seed)
        expected = pack.read_hex(str(folder / "track_out.hex"), "sdw_track_result_t")
        assert replay(str(folder)) == expected
        print("PASS %s %s: %d records leave" % (case, seed, len(expected)))


# Sweep rules with a fault, each of which must change some record of sweep_in_traffic

def sweep_removes_nothing(store):
    store.used_bits = [False] * track.N_TRACKS


def sweep_removes_all(store):
    store.valid_bits = [False] * track.N_TRACKS
    store.used_bits = [False] * track.N_TRACKS


def sweep_keeps_used(store):
    for index in range(track.N_TRACKS):
        if not store.used_bits[index]:
            store.valid_bits[index] = False


@pytest.mark.parametrize("rule", [sweep_removes_nothing, sweep_removes_all, sweep_keeps_used])
@pytest.mark.parametrize("seed", ["nominal", "sweep_walk"])
def test_sweep_in_traffic_sees_the_sweep(tmp_path, seed, rule):
    vectors_track.write("sweep_in_traffic", str(tmp_path), seed)
    expected = pack.read_hex(str(tmp_path / "track_out.hex"), "sdw_track_result_t")
    changed = sum(1 for got, want in zip(replay(str(tmp_path), rule), expected) if got != want)
    print("PASS %s %s: %d of %d records change" % (rule.__name__, seed, changed, len(expected)))
    assert changed > 0


# The random cases against the independent reference

@pytest.mark.parametrize("case", ["random_registers", "random_clears", "sweep_in_traffic"])
def test_random_cases_against_reference(tmp_path, case):
    vectors_track.write(case, str(tmp_path), "nominal")
    expected = [control.track_word(row["fields"]) for row in
                pack.read_hex(str(tmp_path / "track_out.hex"), "sdw_track_result_t")]
    beats = track_reference_check.replay(str(tmp_path))
    assert beats == expected
    print("PASS %s nominal: %d records equal to the independent reference" % (case, len(beats)))
