#!/usr/bin/env python3
"""Self-tests of the dual-polarized model

Runs under pytest, or alone: python3 dv/model/tests/test_dual.py
"""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from sdw_model import control, cov, ingest, pack, rng  # noqa: E402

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
