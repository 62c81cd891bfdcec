#!/usr/bin/env python3
"""Self-tests of the dual-polarized model

Runs under pytest, or alone: python3 dv/model/tests/test_dual.py
"""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from sdw_model import control, cov, ingest, pack, rng  # noqa: E402

import music  # noqa: E402
import scenario  # noqa: E402

N = 16
ST = pack.STATUS
HEADER = 1 << pack.param("TUSER_HDR_BIT")
REFERENCE = 1 << pack.param("TUSER_REF_BIT")
SWITCHED = 1 << pack.param("TUSER_SW_BIT")


def port_order(kind, generator=None):
    """Port sequence of one sweep: element blocks, alternating feeds or a random permutation."""
    if kind == "blocks":
        return list(range(2 * N))
    if kind == "alternating":
        return [16 * (n % 2) + n // 2 for n in range(2 * N)]
    return [int(port) for port in generator.permutation(2 * N)]


def packet(generator, ant_of_port, ref_ant, cte_len, slot_us, order, amplitude=4000):
    """IQ port beats of a dual packet whose switched beats follow ``order`` sweep after sweep."""
    n_sw = ingest.switched_count(cte_len, slot_us == 2)
    beat1 = 0x1234 | (5 << 16) | (cte_len << 22) | ((slot_us == 2) << 27)
    beats = [(word, HEADER, 0) for word in (0xCAFE0001, beat1, 777)]

    def iq():
        i, q = (int(v) & 0xFFFF for v in generator.integers(-amplitude, amplitude + 1, 2))
        return i | (q << 16)

    beats += [(iq(), REFERENCE | ref_ant, 0) for _ in range(8)]
    beats += [(iq(), SWITCHED | int(ant_of_port[order[n % (2 * N)]]), 0) for n in range(n_sw)]
    beats[-1] = beats[-1][:2] + (1,)
    return beats


def dual_bank(generator):
    ant_of_port = [int(a) for a in generator.permutation(32)]
    ref_ant = ant_of_port[int(generator.integers(32))]
    tab = control.make_tab(ref_ant=ref_ant, ant_of_port=ant_of_port)
    return ant_of_port, ref_ant, tab, control.make_dual(ant_of_port)


def set_antenna(beats, position, antenna):
    tdata, tuser, tlast = beats[position]
    beats[position] = (tdata, (tuser & ~0x1F) | antenna, tlast)


# Ingest

def test_dual_counts_and_ports():
    generator = rng("test_dual", "counts")
    for cte_len, slot_us in ((10, 1), (17, 1), (18, 1), (20, 1), (18, 2), (20, 2)):
        for kind in ("blocks", "alternating", "random"):
            ant_of_port, ref_ant, tab, dual = dual_bank(generator)
            beats = packet(generator, ant_of_port, ref_ant, cte_len, slot_us, port_order(kind, generator))
            samples, _, status = ingest.parse(beats, tab, 1, 3, dual)
            n_sw = ingest.switched_count(cte_len, slot_us == 2)
            whole = n_sw // 32
            forwarded = n_sw if whole == 1 else 32 * whole
            assert status == ST["ST_OK"]
            assert len(samples) == 8 + forwarded + 1
            assert all(s["n_snap"] == 2 * whole for s in samples)
            ref_port = ant_of_port.index(ref_ant)
            for s in samples[:8]:
                assert s["ref_smp"] and (s["pol"], s["elem"]) == divmod(ref_port, 16)
            for n, s in enumerate(samples[8:-1]):
                port = ant_of_port.index(beats[11 + n][1] & 0x1F)
                assert s["index"] == n and (s["pol"], s["elem"]) == divmod(port, 16)
                assert s["i"] == ingest.split_iq(beats[11 + n][0])[0]


def test_dual_too_short():
    generator = rng("test_dual", "short")
    ant_of_port, ref_ant, tab, dual = dual_bank(generator)
    for cte_len, slot_us in ((9, 1), (17, 2), (6, 1)):
        beats = packet(generator, ant_of_port, ref_ant, cte_len, slot_us, port_order("blocks"))
        samples, _, status = ingest.parse(beats, tab, 0, 0, dual)
        assert status == ST["ST_ERR_LENGTH"]
        assert len(samples) == 1 and samples[0]["eop"] and samples[0]["n_snap"] == 0
        _, _, single_status = ingest.parse(beats, tab, 0, 0, control.SINGLE)
        assert single_status != ST["ST_ERR_LENGTH"]


def test_dual_repeated_port():
    generator = rng("test_dual", "repeat")
    for cte_len, slot_us, n_bad in ((20, 1, 20), (20, 1, 45), (20, 1, 70), (20, 2, 34), (10, 1, 33)):
        ant_of_port, ref_ant, tab, dual = dual_bank(generator)
        order = port_order("random", generator)
        beats = packet(generator, ant_of_port, ref_ant, cte_len, slot_us, order)
        start = n_bad - n_bad % 32
        set_antenna(beats, 11 + n_bad, ant_of_port[order[(start + int(generator.integers(n_bad - start))) % 32]])
        samples, _, status = ingest.parse(beats, tab, 0, 0, dual)
        assert status == ST["ST_ERR_ANTENNA"], (cte_len, n_bad)
        assert samples[-1]["err"] == ST["ST_ERR_ANTENNA"] and samples[-1]["n_snap"] == 0
        assert all(s["index"] < n_bad for s in samples[8:-1])


def test_dual_other_feed_is_not_a_repeat():
    generator = rng("test_dual", "feeds")
    ant_of_port, ref_ant, tab, dual = dual_bank(generator)
    beats = packet(generator, ant_of_port, ref_ant, 20, 1, port_order("alternating"))
    assert ingest.parse(beats, tab, 0, 0, dual)[2] == ST["ST_OK"]
    single_tab = control.make_tab(ref_ant=ref_ant, ant_of_port=ant_of_port)
    assert ingest.parse(beats, single_tab, 0, 0, control.SINGLE)[2] == ST["ST_ERR_ANTENNA"]


def test_dual_unmapped_antenna():
    generator = rng("test_dual", "unmapped")
    ant_of_port, ref_ant, tab, dual = dual_bank(generator)
    tab["map"][ant_of_port[5]] = {"valid": 0, "elem": 5}
    beats = packet(generator, ant_of_port, ref_ant if ref_ant != ant_of_port[5] else ant_of_port[6], 20, 1,
                   port_order("blocks"))
    assert ingest.parse(beats, tab, 0, 0, dual)[2] == ST["ST_ERR_ANTENNA"]


def test_single_bank_ignores_polarization_bits():
    for index, (cte_len, slot_us) in enumerate(((6, 1), (10, 1), (20, 1), (20, 2), (12, 2))):
        cte, tab, _, _ = control.scenario_job("test_dual_single", index, 0, cte_len=cte_len, slot_us=slot_us)
        generator = rng("test_dual", "single_pol", index)
        noise = {"dual": 0, "pol": [int(b) for b in generator.integers(0, 2, 32)]}
        plain = ingest.parse(cte.beats, tab, 2, 9)
        assert ingest.parse(cte.beats, tab, 2, 9, noise) == plain
        assert ingest.parse(cte.beats, tab, 2, 9, control.SINGLE) == plain
        assert all(s["pol"] == 0 for s in plain[0])


def test_single_bank_forwarding():
    for index, (cte_len, slot_us) in enumerate(((6, 1), (8, 1), (10, 2), (12, 1), (20, 1), (20, 2))):
        cte, tab, _, _ = control.scenario_job("test_dual_forward", index, 0, cte_len=cte_len, slot_us=slot_us)
        samples, _, status = ingest.parse(cte.beats, tab, 0, 0)
        n_sw = ingest.switched_count(cte_len, slot_us == 2)
        snaps = n_sw // 16
        assert status == ST["ST_OK"] and samples[-1]["n_snap"] == snaps
        switched = [s["index"] for s in samples if not s["eop"] and not s["ref_smp"]]
        assert switched == list(range(n_sw if snaps == 1 else 16 * snaps))


# Covariance

def test_cov_sums_both_polarizations():
    generator = rng("test_dual", "cov")
    snapshots = [[(int(i), int(q)) for i, q in generator.integers(-9000, 9001, (N, 2))] for _ in range(4)]
    expected = cov.normalize(cov.accumulate(snapshots))
    tag = {"slot": 2, "seq": 7}
    outputs = []
    for kind in ("blocks", "alternating", "random", "random"):
        unit = cov.Cov()
        out = []
        for sweep in range(2):
            for port in port_order(kind, generator):
                pol, elem = divmod(port, 16)
                i, q = snapshots[2 * sweep + pol][elem]
                beats, end = unit.push({"tag": tag, "eop": 0, "err": ST["ST_OK"], "n_snap": 4, "pol": pol,
                                        "elem": elem, "q": q, "i": i})
                out += beats
                assert end is None
        beats, end = unit.push({"tag": tag, "eop": 1, "err": ST["ST_OK"], "n_snap": 4, "pol": 0, "elem": 0,
                                "q": 0, "i": 0})
        out += beats
        assert end["status"] == ST["ST_OK"] and end["n_snap"] == 4
        assert cov.from_beats(out) == expected
        outputs.append(out)

    # Compare with the floating-point sum
    x = np.array([[complex(i, q) for i, q in snap] for snap in snapshots]).T
    mant, exponent = expected
    for i, j in cov.UPPER:
        value = (x @ x.conj().T)[i, j] / 2.0 ** exponent
        assert abs(complex(*mant[(i, j)]) - value) <= 0.75


# Bank images and records

def test_dual_image_round_trip():
    for order in scenario.SWEEP_ORDERS:
        generator = rng("test_dual", "image", order)
        switching = scenario.make_dual_switching(generator, order, ref_position=3)
        error = scenario.make_port_error(generator)
        words0, words1 = scenario.dual_cal_words(error)
        image = scenario.bank_image(sweeps=5, fov_steps=25, ant_of_elem=switching[0][:16], ref_ant=switching[1],
                                    cal_words=words0, ant_of_port=switching[0], cal_words_pol1=words1)
        assert len(image) == pack.param("IMG_DUAL_BYTES") == control.image_length(image)
        tab, cal, ok = control.image_tables(image)
        assert ok and tab == control.make_tab(ref_ant=switching[1], sweeps=5, el_steps=25, ant_of_port=switching[0])
        assert control.image_dual_table(image) == control.make_dual(switching[0])
        assert cal == control.cal_from_words(words0, words1)
        pol, channel, elem = 1, 37, 9
        address = control.cal_address(pol, channel, elem)
        assert address == 1024 + 16 * 37 + 9 and cal[address] == tuple(int(v) for v in words1[channel, elem])
        assert switching[2][3] == list(switching[0]).index(switching[1])


def test_single_image_loads_as_release_one():
    cte = scenario.random_cte("test_dual_single_image", 0)
    image = bytearray(scenario.bank_image(cte))
    assert len(image) == pack.param("IMG_BYTES") == control.image_length(image)
    for antenna in range(32):
        image[pack.param("IMG_MAP_OFS") + antenna] |= (antenna & 1) << pack.param("IMG_MAP_POL_BIT")
    tab, cal, ok = control.image_tables(bytes(image))
    assert ok and tab == control.make_tab(cte.ant_of_elem, cte.ref_ant)
    assert cal == control.cal_from_words(cte.cal_words)
    assert control.image_dual_table(bytes(image))["dual"] == 0
    assert ingest.parse(cte.beats, tab, 0, 0, control.image_dual_table(bytes(image))) == \
        ingest.parse(cte.beats, tab, 0, 0)


def test_record_flags():
    desc = control.make_desc(control.make_hdr(channel=3), seq=5)
    stat = {"status": 0, "n_snap": 4, "ctx_restart": 1, "ctx_written": 1, "ctx_lookup": 1, "count": 0x100,
            "offset_step": 0, "dual": 0, "ref_outside": 0}
    plain = control.record_words(desc, stat)[0]
    assert not plain >> 61
    for dual, outside in ((1, 0), (0, 1), (1, 1)):
        word = control.record_words(desc, dict(stat, dual=dual, ref_outside=outside))[0]
        assert word == plain | (dual << pack.param("REC_DUAL_BIT")) | (outside << pack.param("REC_REF_OUTSIDE_BIT"))


# Scenario and MUSIC

def test_jones_share_is_uniform():
    generator = rng("test_dual", "jones")
    shares = np.array([abs(scenario.random_jones(generator)[0]) ** 2 for _ in range(20000)])
    assert abs(shares.mean() - 0.5) < 0.01 and abs((shares < 0.25).mean() - 0.25) < 0.01
    jones = scenario.random_jones(generator)
    assert abs(abs(jones[0]) ** 2 + abs(jones[1]) ** 2 - 1) < 1e-12


def test_dual_scenario_beats_parse():
    for index, order in enumerate(scenario.SWEEP_ORDERS):
        for cte_len, slot_us in ((20, 1), (20, 2), (10, 1)):
            cte = scenario.random_dual_cte("test_dual_parse", index,
                                           switching=scenario.make_dual_switching(rng("test_dual", order), order),
                                           cte_len=cte_len, slot_us=slot_us)
            tab = control.make_tab(ref_ant=cte.ref_ant, ant_of_port=cte.ant_of_port)
            samples, _, status = ingest.parse(cte.beats, tab, 0, 0, control.make_dual(cte.ant_of_port))
            assert status == pack.STATUS["ST_OK"] and samples[-1]["n_snap"] == cte.n_snap
            for n, s in enumerate(samples[8:-1]):
                assert 16 * s["pol"] + s["elem"] == cte.switched_port[n]
            assert all(16 * s["pol"] + s["elem"] == cte.ref_port for s in samples[:8])


def test_dual_truth_snapshots_follow_the_feeds():
    jones = scenario.jones_from_share(0.3, 1.1)
    cte = scenario.random_dual_cte("test_dual_truth", 0, sources=[scenario.Source(35.0, 120.0, 1.0, jones)],
                                   noiseless=True, amplitude=2000.0)
    snapshots = scenario.truth_snapshots(cte)
    steering = scenario.steering(35.0, 120.0, cte.scale)
    assert snapshots.shape == (16, 4)
    for column in range(4):
        fit = np.vdot(steering, snapshots[:, column]) / 16
        assert np.linalg.norm(snapshots[:, column] - fit * steering) < 0.01 * np.linalg.norm(snapshots[:, column])
        assert abs(abs(fit) / 2000.0 - abs(jones[column % 2])) < 0.01
    assert abs(snapshots[0, 1] / snapshots[0, 0] - jones[1] / jones[0]) < 0.01


def test_dual_music_recovers_a_source_orthogonal_to_one_feed():
    for index, share in enumerate((0.0, 0.5, 1.0)):
        cte = scenario.random_dual_cte("test_dual_music", index, snr_db=40.0,
                                       sources=[scenario.Source(50.0, 200.0, 1.0, scenario.jones_from_share(share))])
        el, az, _ = music.truth_minima(cte, 1)[0]
        assert music.angular_distance(el, az, 50.0, 200.0) < 0.2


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
