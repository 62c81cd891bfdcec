#!/usr/bin/env python3
"""Self-tests of the front of the bit-true model

Runs under pytest, or alone: python3 dv/model/tests/test_front.py
"""

import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from sdw_model import control, cov, ctx, drift, ingest, pack, rng, rvt, top  # noqa: E402

N = 16


def random_value(generator, name):
    return pack.unpack(name, int.from_bytes(generator.bytes((pack.width(name) + 7) // 8), "little")
                       & ((1 << pack.width(name)) - 1))


def psd_matrix(generator, n_snap, amplitude):
    snaps = [[(int(generator.integers(-amplitude, amplitude + 1)), int(generator.integers(-amplitude, amplitude + 1)))
              for _ in range(N)] for _ in range(n_snap)]
    return snaps, cov.accumulate(snaps)


def unitary_q():
    eye = np.eye(8)
    exchange = np.fliplr(eye)
    return np.block([[eye, 1j * eye], [exchange, -1j * exchange]]) / math.sqrt(2)


# Packed structs

def test_pack_round_trip():
    generator = rng("test", "pack")
    for name in pack.STRUCTS:
        for _ in range(5):
            value = random_value(generator, name)
            word = pack.pack(name, value)
            assert pack.unpack(name, word) == value
            assert pack.from_hex(name, pack.to_hex(name, word)) == word
            assert len(pack.to_hex(name, word)) == (pack.width(name) + 3) // 4


def test_pack_matches_package():
    for name, fields in pack.PKG_STRUCTS.items():
        assert pack.width(name) == sum(width for _, width in fields)


# Covariance

def test_cov_matches_numpy_and_is_hermitian():
    generator = rng("test", "cov")
    for n_snap in (1, 4):
        snaps, matrix = psd_matrix(generator, n_snap, 32767)
        x = np.array([[complex(*snap[e]) for snap in snaps] for e in range(N)])
        truth = x @ x.conj().T
        for i, j in cov.UPPER:
            assert matrix[(i, j)] == (int(truth[i, j].real), int(truth[i, j].imag))
        assert all(matrix[(i, i)][1] == 0 and matrix[(i, i)][0] >= 0 for i in range(N))


def test_cov_normalization_bounds():
    generator = rng("test", "cov_norm")
    for trial in range(40):
        _, matrix = psd_matrix(generator, 1 + trial % 4, int(2 ** generator.uniform(0, 15)))
        mant, exponent = cov.normalize(matrix)
        peak = max(mant[(i, i)][0] for i in range(N))
        assert (1 << 21) <= peak <= (1 << 22)
        assert all(-(1 << 22) <= v <= (1 << 22) for pair in mant.values() for v in pair)
        for key, (re, im) in matrix.items():
            assert abs(mant[key][0] * 2.0 ** exponent - re) <= 2.0 ** (exponent - 1) + 1e-9


def test_cov_carry():
    same = [[(32767, 32767)] * N, [(362, 5)] * N]
    mant, exponent = cov.normalize(cov.accumulate(same))
    assert exponent == 9
    assert all(mant[key] == (1 << 22, 0) for key in cov.UPPER)


# Real transform

def test_rvt_matches_unitary_transform():
    generator = rng("test", "rvt")
    q = unitary_q()
    for trial in range(10):
        _, matrix = psd_matrix(generator, 1 + trial % 4, 20000)
        mant, exponent = cov.normalize(matrix)
        full = np.zeros((N, N), complex)
        for (i, j), (re, im) in mant.items():
            full[i, j] = complex(re, im)
            full[j, i] = complex(re, -im)
        truth = (q.conj().T @ full @ q).real
        values, out_exponent = rvt.transform(mant, exponent)
        assert out_exponent == exponent + 1
        for key, value in values.items():
            assert abs(value * 2 - truth[key]) <= 1.0 + 1e-6


def test_rvt_trace_and_bounds():
    generator = rng("test", "rvt_trace")
    for trial in range(40):
        _, matrix = psd_matrix(generator, 1 + trial % 4, int(2 ** generator.uniform(0, 15)))
        mant, exponent = cov.normalize(matrix)
        values, _ = rvt.transform(mant, exponent)
        trace_in = sum(mant[(i, i)][0] for i in range(N))
        trace_out = sum(values[(i, i)] for i in range(N))
        assert -8 <= 2 * trace_out - trace_in <= 16
        assert all(-(1 << 22) <= v <= (1 << 22) for v in values.values())
        assert all(values[(i, i)] >= 0 for i in range(N))


def test_rvt_carry_fits():
    same = [[(32767, 32767)] * N, [(362, 5)] * N]
    values, _ = rvt.transform(*cov.normalize(cov.accumulate(same)))
    assert max(values.values()) == 1 << 22


def test_rvt_eigenvalues_match_float():
    generator = rng("test", "rvt_eig")
    _, matrix = psd_matrix(generator, 4, 30000)
    mant, exponent = cov.normalize(matrix)
    full = np.zeros((N, N), complex)
    for (i, j), (re, im) in mant.items():
        full[i, j] = complex(re, im)
        full[j, i] = complex(re, -im)
    exchange = np.fliplr(np.eye(N))
    forward_backward = (full + exchange @ full.conj() @ exchange) / 2
    values, out_exponent = rvt.transform(mant, exponent)
    real = np.zeros((N, N))
    for (i, j), value in values.items():
        real[i, j] = real[j, i] = value * 2.0 ** (out_exponent - exponent)
    expected = np.linalg.eigvalsh(forward_backward)
    assert np.allclose(np.linalg.eigvalsh(real), expected, atol=4 * N, rtol=1e-5)


# Drift

def test_cordic_vector_and_rotate():
    generator = rng("test", "cordic")
    for _ in range(200):
        x, y = (int(v) for v in generator.integers(-(1 << 36), 1 << 36, 2))
        angle, magnitude, shift = drift.vector(x, y)
        turns = math.atan2(y, x) / (2 * math.pi)
        error = (angle / 2 ** 24 - turns + 0.5) % 1.0 - 0.5
        assert abs(error) < 2 ** -18
        assert abs(magnitude * drift.KINV / 2 ** 16 / 2 ** shift - math.hypot(x, y)) <= 1e-4 * math.hypot(x, y) + 2
    for _ in range(200):
        i, q = (int(v) for v in generator.integers(-32767, 32768, 2))
        theta = int(generator.integers(0, 1 << 30))
        x, y = drift.rotate(i, q, theta)
        expected = complex(i, q) * np.exp(-2j * math.pi * theta / 2 ** 30) * 16 * 1.6467602578
        assert abs(complex(x, y) - expected) < 16 * 4


def test_drift_tone_step_and_calibration():
    for index, slot_us in ((0, 1), (1, 2), (2, 1)):
        cte, tab, desc, cal = control.scenario_job("test_drift", index, 0, snr_db=60.0, slot_us=slot_us)
        samples, _, status = ingest.parse(cte.beats, tab, 0, 0)
        assert status == pack.STATUS["ST_OK"]
        out, event, status, _ = drift.process(samples, desc, lambda a: cal[a])
        assert status == pack.STATUS["ST_OK"]
        assert abs(event["offset_step"] / 65536 - cte.step) < 2 ** -13
        truth = control.scenario_module().truth_snapshots(cte)
        estimate = np.zeros_like(truth)
        for n, beat in enumerate(out[:-1]):
            estimate[beat["elem"], n // N] = complex(beat["i"], beat["q"])
        ratio = np.vdot(truth.ravel(), estimate.ravel()) / np.vdot(truth.ravel(), truth.ravel())
        assert abs(abs(ratio) - 1) < 0.01
        assert np.linalg.norm(estimate - ratio * truth) < 0.02 * np.linalg.norm(estimate)


# Ingest

def test_ingest_good_packet_counts():
    for cte_len, slot_us in ((6, 1), (20, 1), (10, 2), (20, 2)):
        cte, tab, _, _ = control.scenario_job("test_ingest", cte_len, 0, cte_len=cte_len, slot_us=slot_us)
        samples, hdr, status = ingest.parse(cte.beats, tab, 2, 9)
        n_sw = ingest.switched_count(cte_len, slot_us == 2)
        snaps = n_sw >> 4
        assert status == pack.STATUS["ST_OK"]
        assert len(samples) == 8 + (n_sw if snaps == 1 else 16 * snaps) + 1
        assert samples[-1]["eop"] and samples[-1]["n_snap"] == snaps
        assert hdr["hdr"]["dev_addr"] == cte.dev_addr and hdr["hdr"]["timestamp"] == cte.timestamp


def test_ingest_abort_keeps_header_beats():
    cte, tab, _, _ = control.scenario_job("test_ingest_abort", 0, 0, cte_len=20, slot_us=1)
    full, whole, _ = ingest.parse(cte.beats, tab, 1, 5)
    for position in (1, 2, 3, 11, 40):
        samples, hdr = ingest.parse_aborted(cte.beats, position, tab, 1, 5)
        assert hdr == whole
        assert samples == full[:max(0, position - 3)]
    short = cte.beats[:2]
    short[-1] = (short[-1][0], short[-1][1], 1)
    _, hdr = ingest.parse_aborted(short, 1, tab, 1, 5)
    assert hdr["hdr"]["timestamp"] == 0 and hdr["hdr"]["dev_addr"] == cte.dev_addr


# Context store

def test_ctx_restart_is_normalized_packet():
    generator = rng("test", "ctx_restart")
    _, matrix = psd_matrix(generator, 2, 9000)
    values, exponent = rvt.transform(*cov.normalize(matrix))
    entries = [values[key] for key in cov.UPPER]
    merged, out_exponent, zsum, scale = ctx.merge(entries, exponent, [0] * 136, 0, 0, 16129, False, 3)
    peak = max(merged[d] for d in ctx.DIAG)
    assert (1 << 21) <= peak <= (1 << 22)
    for new, old in zip(merged, entries):
        assert abs(new * 2.0 ** out_exponent - old * 2.0 ** exponent) <= 2.0 ** (out_exponent - 1) + 1e-9
    assert abs(scale - 16129) <= 1


def test_ctx_merge_matches_float_average():
    generator = rng("test", "ctx_merge")
    store_entries, store_exponent, zsum = None, 0, 0
    exact = np.zeros(136)
    for step in range(8):
        _, matrix = psd_matrix(generator, 1 + step % 4, int(2 ** generator.uniform(6, 15)))
        values, exponent = rvt.transform(*cov.normalize(matrix))
        entries = [values[key] for key in cov.UPPER]
        packet = np.array(entries) * 2.0 ** exponent
        if store_entries is None:
            store_entries, store_exponent, zsum, _ = ctx.merge(entries, exponent, [0] * 136, 0, 0, 16000, False, 2)
            exact = packet
        else:
            store_entries, store_exponent, zsum, _ = ctx.merge(entries, exponent, store_entries, store_exponent,
                                                               zsum, 16000, True, 2)
            exact = exact * 0.75 + packet
        got = np.array(store_entries) * 2.0 ** store_exponent
        assert np.max(np.abs(got - exact)) <= 2.0 ** -18 * np.max(np.abs(exact)) * 2 ** 5 + 2.0 ** store_exponent


def test_ctx_lru_and_victims():
    store = ctx.Store()
    generator = rng("test", "ctx_lru")
    base = int(generator.integers(1 << 42)) << 6
    addresses = [base | (7 ^ ctx.set_index(base)) for base in
                 [(int(generator.integers(1 << 42)) << 6) for _ in range(5)]]
    job = dict(control.make_param(), epoch=1, n_snap=1, timestamp=0)
    ways = [store.lookup(dict(job, dev_addr=a))["ctx"] for a in addresses[:4]]
    assert ways == [28, 29, 30, 31]
    store.lookup(dict(job, dev_addr=addresses[0]))
    assert store.lookup(dict(job, dev_addr=addresses[4]))["ctx"] == 29
    assert store.choose(dict(job, dev_addr=addresses[1])) == (2, False)


def test_ctx_epoch_wrap_is_ordered_in_lookups():
    store = ctx.Store()
    generator = rng("test", "ctx_wrap")
    addresses = [base | (5 ^ ctx.set_index(base)) for base in
                 [(int(generator.integers(1 << 42)) << 6) for _ in range(3)]]
    job = dict(control.make_param(), epoch=0xFFFF, n_snap=1, timestamp=0)
    for address in addresses[:2]:
        store.lookup(dict(job, dev_addr=address))

    # Jobs granted before the flip see the store as it was
    store.epoch_wrap()
    assert store.wrap_pending
    late = store.lookup(dict(job, dev_addr=addresses[1], timestamp=1), wraps_before_grant=0)
    assert late["h"] and late["ctx"] == 21 and store.wrap_pending
    assert store.lookup(dict(job, dev_addr=addresses[1], timestamp=2), wraps_before_grant=0)["h"]

    # The first job granted after it finds every way invalid
    assert store.choose(dict(job, dev_addr=addresses[1], epoch=0)) == (0, False)
    first = store.lookup(dict(job, dev_addr=addresses[2], epoch=0))
    assert first["ctx"] == 20 and not first["h"] and not store.wrap_pending
    assert [store.valid[20 + way] for way in range(4)] == [True, False, False, False]

    # A wrap stays pending over further wraps until a lookup, and a reset drops it
    store.epoch_wrap()
    store.epoch_wrap()
    assert store.lookup(dict(job, dev_addr=addresses[2], timestamp=3), wraps_before_grant=2)["ctx"] == 20
    assert store.lookup(dict(job, dev_addr=addresses[2], timestamp=4), wraps_before_grant=2)["h"]
    assert store.wrap_pending
    store.reset()
    assert not store.wrap_pending


# Ring arithmetic

def test_ring_full_and_tail():
    base = 0x80000000
    assert control.ring_address(base, 3, 9) == base + 64
    assert not control.ring_full(7, 0, 3)
    assert control.ring_full(8, 0, 3)
    assert control.ring_full(3, (3 - 8) % (1 << 32), 3)
    assert control.tail_write_ok(5, 0, 5) and not control.tail_write_ok(6, 0, 5)
    assert not control.tail_write_ok(0xFFFFFFFF, 0, 5)


# Bank images

def test_bank_image_round_trip():
    scenario = control.scenario_module()
    cte = scenario.random_cte("test_image", 0)
    tab, cal, ok = control.image_tables(scenario.bank_image(cte, sweeps=6, fov_steps=20))
    assert ok and tab["sweeps"] == 6 and tab["el_steps"] == 20 and tab["ref_ant"] == cte.ref_ant
    assert tab == dict(control.make_tab(cte.ant_of_elem, cte.ref_ant, sweeps=6, el_steps=20))
    assert cal == control.cal_from_words(cte.cal_words)
    _, _, ok = control.image_tables(scenario.bank_image(cte, sweeps=9))
    assert not ok


# Whole chain

def test_engine_one_packet_angle():
    scenario = control.scenario_module()
    engine = top.Engine()
    engine.set_param(offset_max=0x2666)
    cte = scenario.random_cte("test_engine", 0, snr_db=30.0, el_range=(20.0, 60.0))
    engine.load(0, scenario.bank_image(cte))
    assert engine.commit(0)
    record = engine.packet(cte.beats)
    assert (record[0] >> 16) & 0xFF == pack.STATUS["ST_OK"]
    assert (record[0] >> 32) & 0xFFFF == 1
    az = (record[3] & 0xFFF) / 10.0
    el = ((record[3] >> 16) & 0x3FF) / 10.0
    source = cte.sources[0]
    assert abs(el - source.el) < 1.0
    assert abs(((az - source.az + 180) % 360 - 180) * math.sin(math.radians(source.el))) < 1.0


# Standalone runner

def main():
    tests = [(name, value) for name, value in sorted(globals().items()) if name.startswith("test_")]
    failed = 0
    for name, test in tests:
        try:
            test()
            print("PASS %s" % name, flush=True)
        except Exception as error:  # noqa: BLE001
            failed += 1
            print("FAIL %s: %r" % (name, error), flush=True)
    print("%d passed, %d failed" % (len(tests) - failed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
