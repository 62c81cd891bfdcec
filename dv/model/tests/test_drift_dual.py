#!/usr/bin/env python3
"""Self-tests of drift with dual-polarized sweeps and trailing pairs

Runs under pytest, or alone: python3 dv/model/tests/test_drift_dual.py
"""

import cmath
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from sdw_model import drift, pack, rng  # noqa: E402

ST = pack.STATUS
N = pack.param("N_ELEM")
N_REF = pack.param("N_REF")
TONE = 0.25
AMPLITUDE = 8000.0
PARAM = {"power_min": 0x100, "offset_max": 0x2666, "coherence_min": 0x8000}


def sweep_order(generator, dual, p0, ref_port):
    """Ports of one sweep in switching order with the reference port at p0."""
    ports = [(pol, elem) for pol in range(2 if dual else 1) for elem in range(N)]
    ports.remove(ref_port)
    order = [ports[k] for k in generator.permutation(len(ports))]
    order.insert(p0, ref_port)
    return order


def packet(generator, dual, slot_us, n_sw, p0, snr_db, step=None, jones=(0.6, 0.8), ref_port=None, channel=5):
    """Ingest beats, descriptor and true step of a single-source packet as drift receives it."""
    period = 32 if dual else N
    sweeps = n_sw // period
    snaps = 2 * sweeps if dual else sweeps
    ref_port = ref_port or ((1, 3) if dual else (0, 3))
    order = sweep_order(generator, dual, p0, ref_port)
    step = TONE + float(generator.uniform(-0.12, 0.12)) if step is None else step
    phase0 = float(generator.uniform(0, 1))
    spatial = {port: float(generator.uniform(0, 1)) for port in order}
    spatial[ref_port] = 0.0
    sigma = AMPLITUDE * 10 ** (-snr_db / 20) / math.sqrt(2)

    def sample(t, port):
        gain = jones[port[0]] if dual else 1.0
        value = AMPLITUDE * gain * cmath.exp(2j * math.pi * (phase0 + spatial[port] + step * t))
        value += complex(generator.normal(0, sigma), generator.normal(0, sigma))
        return int(round(value.real)), int(round(value.imag))

    # Reference beats, whole sweeps and, with one whole sweep, the trailing beats
    tag = {"slot": 1, "seq": 6}
    beats = []
    for k in range(N_REF):
        i, q = sample(k, ref_port)
        beats.append({"tag": dict(tag), "eop": 0, "err": ST["ST_OK"], "n_snap": snaps, "ref_smp": 1, "index": 0,
                      "pol": ref_port[0], "elem": ref_port[1], "q": q, "i": i})
    forwarded = n_sw if sweeps == 1 else period * sweeps
    for n in range(forwarded):
        port = order[n % period]
        i, q = sample(8 + (2 * n + 1) * slot_us, port)
        beats.append({"tag": dict(tag), "eop": 0, "err": ST["ST_OK"], "n_snap": snaps, "ref_smp": 0,
                      "index": n % 32, "pol": port[0], "elem": port[1], "q": q, "i": i})
    beats.append({"tag": dict(tag), "eop": 1, "err": ST["ST_OK"], "n_snap": snaps, "ref_smp": 0, "index": 0,
                  "pol": 0, "elem": 0, "q": 0, "i": 0})
    desc = {"bank": 0, "param": dict(PARAM), "hdr": {"slot_2us": int(slot_us == 2), "channel": channel}}
    return beats, desc, step


def unity(address):
    return (1 << 14, 0)


def step_of(event):
    return event["offset_step"] / 65536.0


def test_dual_sweeps_tone_step_and_beats():
    generator = rng("test_drift_dual", "tone")
    for dual, slot_us, n_sw, p0 in ((True, 1, 74, 5), (True, 1, 42, 20), (True, 2, 37, 3), (False, 1, 26, 4),
                                    (False, 2, 31, 2)):
        beats, desc, step = packet(generator, dual, slot_us, n_sw, p0, 60.0)
        out, event, status, addresses = drift.process(beats, desc, unity, dual=dual)
        assert status == ST["ST_OK"]
        assert abs(step_of(event) - step) < 2 ** -13
        snaps = beats[-1]["n_snap"]

        # Whole sweeps only, in slot order, with their ports and addresses
        sw = [b for b in beats[:-1] if not b["ref_smp"]]
        assert len(out) == 16 * snaps + 1
        for n, beat in enumerate(out[:-1]):
            assert (beat["pol"], beat["elem"]) == (sw[n]["pol"], sw[n]["elem"])
            assert beat["n_snap"] == snaps
            assert addresses[n] == 1024 * sw[n]["pol"] + 16 * desc["hdr"]["channel"] + sw[n]["elem"]
        assert out[-1]["eop"] == 1 and out[-1]["pol"] == 0 and out[-1]["n_snap"] == snaps


def test_dual_calibration_per_port():
    generator = rng("test_drift_dual", "calibration")
    beats, desc, _ = packet(generator, True, 1, 74, 6, 60.0, jones=(0.6, 0.8))
    coefficients = {}

    def cal(address):
        if address not in coefficients:
            angle = float(generator.uniform(-math.pi, math.pi))
            coefficients[address] = (int(round(16384 * math.cos(angle) * 0.9)),
                                     int(round(16384 * math.sin(angle) * 0.9)))
        return coefficients[address]

    out, event, status, addresses = drift.process(beats, desc, cal, dual=True)
    plain, _, _, _ = drift.process(beats, desc, unity, dual=True)
    assert status == ST["ST_OK"]
    assert all(address >= 1024 for address, beat in zip(addresses, out) if beat["pol"])
    for beat, reference, address in zip(out[:-1], plain[:-1], addresses):
        ci, cq = coefficients[address]
        expected = complex(reference["i"], reference["q"]) * complex(ci, cq) / 16384
        assert abs(complex(beat["i"], beat["q"]) - expected) <= 3


def test_right_turn_inside_the_bands():
    generator = rng("test_drift_dual", "bands")
    for dual, slot_us, n_sw in ((True, 1, 74), (True, 1, 50), (False, 1, 26), (False, 2, 31)):
        mask = drift.REF_MASKS[(dual, slot_us)]
        period = 32 if dual else N
        ls = 2 * period * slot_us
        for p0 in range(period):
            if not mask >> p0 & 1:
                continue
            for _ in range(3):
                beats, desc, step = packet(generator, dual, slot_us, n_sw, p0, 25.0)
                _, event, status, _ = drift.process(beats, desc, unity, dual=dual)
                assert status == ST["ST_OK"]
                assert event["ref_outside"] == 0
                assert abs(step_of(event) - step) * ls < 0.2, (dual, slot_us, n_sw, p0)


def test_trailing_pairs_refine_one_sweep():
    generator = rng("test_drift_dual", "trailing")
    for dual, slot_us, n_sw in ((False, 1, 18), (False, 2, 25), (True, 1, 34)):
        refined = []
        plain = []
        for _ in range(20):
            beats, desc, step = packet(generator, dual, slot_us, n_sw, 3, 20.0)
            _, event, status, _ = drift.process(beats, desc, unity, dual=dual)
            assert status == ST["ST_OK"]
            refined.append(abs(step_of(event) - step))
            whole = [b for b in beats if b["ref_smp"] or b["eop"]]
            whole[-1:-1] = [b for b in beats[:-1] if not b["ref_smp"]][:16 * beats[-1]["n_snap"]]
            _, event, _, _ = drift.process(whole, desc, unity, dual=dual)
            plain.append(abs(step_of(event) - step))
        assert np.sqrt(np.mean(np.square(refined))) < 0.3 * np.sqrt(np.mean(np.square(plain)))


def test_ref_outside_flag():
    generator = rng("test_drift_dual", "outside")
    for dual, slot_us, n_sw in ((True, 1, 74), (True, 2, 33), (False, 1, 34), (False, 2, 37), (False, 1, 18)):
        mask = drift.REF_MASKS[(dual, slot_us)]
        period = 32 if dual else N
        for p0 in (0, 1, 2, 11, 12, 15, 16, 24, 25, 31):
            if p0 >= period:
                continue
            beats, desc, _ = packet(generator, dual, slot_us, n_sw, p0, 30.0)
            _, event, _, _ = drift.process(beats, desc, unity, dual=dual)
            assert event["ref_outside"] == (0 if mask >> p0 & 1 else 1)

    # No estimate, no flag
    beats, desc, _ = packet(generator, True, 1, 74, 30, 30.0)
    desc["param"]["power_min"] = 1 << 30
    _, event, status, _ = drift.process(beats, desc, unity, dual=True)
    assert status == ST["ST_ERR_POWER"] and event["ref_outside"] == 0


def test_trailing_beats_saturation_and_power():
    generator = rng("test_drift_dual", "trailing_checks")
    for dual, n_sw in ((False, 26), (True, 50)):
        beats, desc, _ = packet(generator, dual, 1, n_sw, 2, 30.0)
        last = len(beats) - 2
        assert not beats[last]["ref_smp"]

        # A saturated trailing beat stops the packet
        hot = [dict(b) for b in beats]
        hot[last] = dict(hot[last], i=32767)
        _, _, status, _ = drift.process(hot, desc, unity, dual=dual)
        assert status == ST["ST_ERR_SAT"]

        # Trailing beats do not count toward the switched power
        quiet = [dict(b) for b in beats]
        sw = [k for k, b in enumerate(quiet) if not b["ref_smp"] and not b["eop"]]
        whole = 16 * quiet[-1]["n_snap"]
        p_sw = sum(quiet[k]["i"] ** 2 + quiet[k]["q"] ** 2 for k in sw[:whole])
        desc = dict(desc, param=dict(desc["param"], power_min=p_sw // whole))
        _, _, status, _ = drift.process(quiet, desc, unity, dual=dual)
        assert status == ST["ST_OK"]
        for k in sw[whole:]:
            quiet[k] = dict(quiet[k], i=0, q=0)
        _, _, status_zero, _ = drift.process(quiet, desc, unity, dual=dual)
        assert status_zero == ST["ST_OK"]
        desc = dict(desc, param=dict(desc["param"], power_min=p_sw // whole + 1))
        _, _, status, _ = drift.process(beats, desc, unity, dual=dual)
        assert status == ST["ST_ERR_POWER"]


def test_single_sweeps_keep_release_rule():
    assert drift.GAIN_TABLE == {1: (37, 149), 2: (67, 267), 3: (91, 365), 4: (111, 446)}
    for size in range(1, 5):
        for slot_us in (1, 2):
            assert drift.bridge_gain(size, 4, False, slot_us) == drift.GAIN_TABLE[size][slot_us - 1]
    assert drift.bridge_gain(1, 1, False, 1) == drift.SWEEP_GAIN_TABLE[(False, 1)][0]
    assert drift.bridge_gain(2, 2, True, 2) == drift.SWEEP_GAIN_TABLE[(True, 2)][1]

    # Without pairs a one-sweep single packet keeps the reference estimate
    generator = rng("test_drift_dual", "release")
    beats, desc, _ = packet(generator, False, 1, 16, 4, 20.0)
    ref = [(b["i"], b["q"]) for b in beats if b["ref_smp"]]
    _, event, _, _ = drift.process(beats, desc, unity)
    a_z = drift.vector(*[sum(v) for v in zip(*[(ai * bi + aq * bq, aq * bi - ai * bq)
                                                for (ai, aq), (bi, bq) in zip(ref[1:], ref[:-1])])])[0]
    assert event["offset_step"] == drift.clamp(((a_z << 6) + (1 << 13)) >> 14, -32767, 32767)


def test_bands_and_tables():
    for (dual, slot_us), mask in drift.REF_MASKS.items():
        assert mask < 1 << (32 if dual else 16)
        for first, last in drift.REF_BANDS[(dual, slot_us)]:
            assert all(mask >> p0 & 1 for p0 in range(first, last + 1))
    assert drift.REF_MASKS[(True, 1)] == 0x01FF0FFC
    for (dual, slot_us), gains in drift.SWEEP_GAIN_TABLE.items():
        ls = 2 * (32 if dual else 16) * slot_us
        pair = 2 / (32 if dual else 16)
        for size, gain in enumerate(gains, 1):
            assert gain == round((ls * ls * 2 / 49 + pair) / (1 / size + 1 / 8 + pair))
            assert gain < 1 << 10


if __name__ == "__main__":
    for name, function in list(globals().items()):
        if name.startswith("test_"):
            print(name, flush=True)
            function()
    print("all passed")
