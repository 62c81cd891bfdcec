#!/usr/bin/env python3
"""Accuracy of the drift step estimate, in floating point"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))),
                                "model"))

TONE = 0.25
OFFSET = 0.15
N_REF = 8
N_ELEM = 16
ORDER = (0, -1, 1, -2, 2, -3, 3, -4, 4)


class Case:
    """Mode, slot length and switched count of a packet shape."""

    def __init__(self, dual, slot_us, n_sw):
        self.dual = dual
        self.slot_us = slot_us
        self.n_sw = n_sw
        self.period = 2 * N_ELEM if dual else N_ELEM
        self.sweeps = n_sw // self.period
        self.ls = 2 * self.period * slot_us
        self.pair_end = self.period * self.sweeps if self.sweeps >= 2 else n_sw
        self.pairs = self.pair_end - self.period

    def bridge(self, p0, trailing=True):
        """Sweeps of the bridge set."""
        sweeps = list(range(self.sweeps))
        if trailing and self.sweeps == 1 and self.period + p0 < self.n_sw:
            sweeps.append(1)
        return sweeps

    def ratio(self, p0):
        return (4.5 + (2 * p0 + 1) * self.slot_us) / self.ls

    def name(self):
        mode = "dual" if self.dual else "single"
        return f"{mode} {self.slot_us} us N_sw = {self.n_sw}"


# Weights of the bridge misfit: release 1.0 table by bridge size, and the new table by mode, slot and bridge size
RELEASE_GAIN = {1: (37, 149), 2: (67, 267), 3: (91, 365), 4: (111, 446)}
SWEEP_GAIN = {(False, 1): (34, 56), (False, 2): (134, 223), (True, 1): (141, 243), (True, 2): (563, 973)}


def table_gain(case, bridge):
    """Integer weight that drift uses for this packet shape."""
    if not case.dual and case.sweeps >= 2:
        return RELEASE_GAIN[len(bridge)][case.slot_us - 1]
    return SWEEP_GAIN[(case.dual, case.slot_us)][len(bridge) - 1]


def derived_gain(case, bridge, pairs=None, lever=1.0):
    """Ratio of the two misfit variances, with the pair sum of `pairs` terms and a lever of `lever` on it."""
    pair = 2 / (pairs or case.period)
    return (case.ls ** 2 * (2 / 49) + pair) / (1 / len(bridge) + 1 / N_REF + lever ** 2 * pair)


def release_gain(case, bridge):
    """Weight of the bridge misfit without the noise of the pair sum."""
    return case.ls ** 2 * (2 / 49) / (1 / len(bridge) + 1 / N_REF)


def full_gain(case, p0, bridge):
    """Weight of the bridge misfit with the noise of the pair sum in both misfits."""
    pair = 2 / max(case.pairs, 1)
    lever = case.ratio(p0) + np.mean(bridge)
    return (case.ls ** 2 * (2 / 49) + pair) / (1 / len(bridge) + 1 / N_REF + lever ** 2 * pair)


def draw(generator, case, p0, snr_db, trials, share=None):
    """Reference and switched samples of single-source packets, every port at the same SNR unless shared."""
    sigma = np.reshape(10 ** (-np.asarray(snr_db, float) / 20) / np.sqrt(2), (-1, 1))
    step = TONE + generator.uniform(-OFFSET, OFFSET, trials)
    phase0 = generator.uniform(0, 1, (trials, 1))
    spatial = generator.uniform(0, 1, (trials, case.period))
    spatial[:, p0] = 0.0

    # Port amplitudes: the reference polarization takes its share of the power
    amplitude = np.ones((trials, case.period))
    ref_amplitude = np.ones((trials, 1))
    if share is not None:
        same = np.sqrt(share)[:, None]
        other = np.sqrt(1 - share)[:, None]
        pol = (np.arange(case.period) >= N_ELEM) != (p0 >= N_ELEM)
        amplitude = np.where(pol[None, :], other, same)
        ref_amplitude = same

    k = np.arange(N_REF)
    ref = ref_amplitude * np.exp(2j * np.pi * (phase0 + step[:, None] * k))
    ref += sigma * (generator.standard_normal(ref.shape) + 1j * generator.standard_normal(ref.shape))
    n = np.arange(case.n_sw)
    t = 8 + (2 * n + 1) * case.slot_us
    port = n % case.period
    sw = amplitude[:, port] * np.exp(2j * np.pi * (phase0 + spatial[:, port] + step[:, None] * t))
    sw += sigma * (generator.standard_normal(sw.shape) + 1j * generator.standard_normal(sw.shape))
    return step, ref, sw


def estimate(case, p0, ref, sw, gain=None, candidates=5, trailing=True, refine=True):
    """Step (turns per us) of each packet, the reference estimate and the refined one."""
    k = np.arange(N_REF)
    z = (ref[:, 1:] * np.conj(ref[:, :-1])).sum(1)
    d1 = np.angle(z) / (2 * np.pi)
    if not refine or case.pairs <= 0:
        return d1, z
    p = case.period
    w = (sw[:, p:case.pair_end] * np.conj(sw[:, :case.pair_end - p])).sum(1)
    rho = np.angle(w) / (2 * np.pi)
    centre = (ref * np.exp(-2j * np.pi * d1[:, None] * (k - 3.5))).sum(1)
    bridge = case.bridge(p0, trailing)
    s = np.array(bridge)
    beam = (sw[:, p * s + p0] * np.exp(-2j * np.pi * rho[:, None] * s)).sum(1)
    beta = np.angle(beam * np.conj(centre)) / (2 * np.pi)
    ratio = case.ratio(p0)
    if gain is None:
        gain = table_gain(case, bridge)
    elif gain == "packet":
        gain = full_gain(case, p0, bridge)
    elif gain == "release":
        gain = release_gain(case, bridge)
    m0 = np.round(d1 * case.ls - rho)
    best_cost = np.full(len(d1), np.inf)
    best_m = m0.copy()
    for c in ORDER[:candidates]:
        m = m0 + c
        e1 = d1 * case.ls - rho - m
        e2 = beta - (rho + m) * ratio
        e2 -= np.round(e2)
        cost = e1 ** 2 + gain * e2 ** 2
        better = cost < best_cost
        best_cost[better] = cost[better]
        best_m[better] = m[better]
    return (rho + best_m) / case.ls, z


def wrong_turn(case, step, estimate_step):
    """Packets whose refined step is off by half a turn over the pair period or more."""
    return np.abs(estimate_step - step) * case.ls >= 0.5


def within_one_degree(error, slot_us, rows=8):
    """Share of packets whose tilt across `rows` us per slot reads as under 1 degree near zenith."""
    tilt = np.abs(error) * 2 * np.pi * rows * slot_us
    degrees = np.degrees(np.arcsin(np.minimum(tilt / np.pi, 1.0)))
    return 100.0 * np.mean(degrees < 1.0)


def wrong_rate(generator, case, p0, snr_db, trials, **options):
    step, ref, sw = draw(generator, case, p0, snr_db, trials)
    estimate_step, _ = estimate(case, p0, ref, sw, **options)
    return 100.0 * np.mean(wrong_turn(case, step, estimate_step))


def band_of(rates, limit):
    """Positions whose rate stays at or under the limit, as a mask."""
    mask = 0
    for p0, rate in enumerate(rates):
        if rate <= limit:
            mask |= 1 << p0
    return mask


def positions(mask):
    """Runs of set bits, as text."""
    runs = []
    p0 = 0
    while mask >> p0:
        if mask >> p0 & 1:
            start = p0
            while mask >> p0 & 1:
                p0 += 1
            runs.append(f"{start}" if p0 - 1 == start else f"{start}-{p0 - 1}")
        else:
            p0 += 1
    return ", ".join(runs) if runs else "none"


def population(generator, case, p0, trials, limit_share=0.25, coherence_min=0.5, **options):
    """Use case population: 10 to 30 dB, polarization uniform on the sphere, reference share at least the limit."""
    snr_db = generator.uniform(10, 30, trials)
    share = generator.uniform(0, 1, trials)
    step, ref, sw = draw(generator, case, p0, snr_db, trials, share)
    estimate_step, z = estimate(case, p0, ref, sw, **options)
    power = (np.abs(ref) ** 2).sum(1)
    incoherent = np.abs(z) < coherence_min * power
    wrong = wrong_turn(case, step, estimate_step)
    kept = share >= limit_share
    result = {"kept": int(kept.sum()), "incoherent": 100.0 * np.mean(incoherent[kept]),
              "wrong": 100.0 * np.mean(wrong[kept & ~incoherent]),
              "miss": 100.0 * np.mean((incoherent | wrong)[kept]),
              "below": int((~kept).sum()), "below_miss": 100.0 * np.mean((incoherent | wrong)[~kept])}

    # Residual tilt of the right turns, rows 8 us apart (element blocks) and 16 us apart (alternating feeds)
    for rows in (8, 16):
        tilt = np.abs(estimate_step - step) * 2 * rows * case.slot_us
        off = np.degrees(np.arcsin(np.minimum(tilt, 1.0))) > 0.25
        result[f"tilt{rows}"] = 100.0 * np.mean((incoherent | wrong | off)[kept])
    return result


def model_wrong_rate(case, p0, step, ref, sw, amplitude=8000.0):
    """Wrong-turn rate of the bit-true drift model on the same packets."""
    from sdw_model import drift, pack

    status_ok = pack.STATUS["ST_OK"]
    period = case.period
    ref_port = (1 if p0 >= 16 else 0, p0 % 16) if case.dual else (0, p0)
    ports = [(n // 16, n % 16) if case.dual else (0, n) for n in range(period)]
    ports[p0], ports[ref_port[0] * 16 + ref_port[1]] = ref_port, ports[p0]
    snaps = 2 * case.sweeps if case.dual else case.sweeps
    desc = {"bank": 0, "param": {"power_min": 0, "offset_max": 0x7FFF, "coherence_min": 0},
            "hdr": {"slot_2us": int(case.slot_us == 2), "channel": 0}}
    wrong = 0
    for index in range(len(step)):
        beats = []
        for value in ref[index] * amplitude:
            beats.append({"tag": {"slot": 0, "seq": 0}, "eop": 0, "err": status_ok, "n_snap": snaps, "ref_smp": 1,
                          "pol": ref_port[0], "elem": ref_port[1], "i": int(round(value.real)),
                          "q": int(round(value.imag))})
        for n, value in enumerate(sw[index] * amplitude):
            pol, elem = ports[n % period]
            beats.append({"tag": {"slot": 0, "seq": 0}, "eop": 0, "err": status_ok, "n_snap": snaps, "ref_smp": 0,
                          "pol": pol, "elem": elem, "i": int(round(value.real)), "q": int(round(value.imag))})
        beats.append({"tag": {"slot": 0, "seq": 0}, "eop": 1, "err": status_ok, "n_snap": snaps, "ref_smp": 0,
                      "pol": 0, "elem": 0, "i": 0, "q": 0})
        _, event, _, _ = drift.process(beats, desc, lambda address: (1 << 14, 0), dual=case.dual)
        wrong += abs(event["offset_step"] / 65536.0 - step[index]) * case.ls >= 0.5
    return 100.0 * wrong / len(step)


def print_rates(generator, case, trials, snrs, **options):
    """Wrong-turn rate of every p0 at each SNR."""
    table = {}
    for snr_db in snrs:
        rates = [wrong_rate(generator, case, p0, snr_db, trials, **options) for p0 in range(case.period)]
        table[snr_db] = rates
        text = " ".join(f"{rate:4.1f}" for rate in rates)
        print(f"{case.name()} {snr_db:2d} dB wrong turn % by p0: {text}", flush=True)
    return table


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--trials", type=int, default=10000)
    parser.add_argument("--limit", type=float, default=1.0, help="wrong-turn limit at 10 dB of a band, in percent")
    parser.add_argument("--part", choices=("release", "bands", "gains", "candidates", "trailing", "population",
                                           "model", "all"), default="all")
    args = parser.parse_args()
    generator = np.random.default_rng(20)
    snrs = (10, 15, 20, 30)

    if args.part in ("release", "all"):
        print("Single banks of two or more snapshots, release 1.0 weights, within 1 degree %", flush=True)
        for slot_us in (1, 2):
            for snr_db in snrs:
                for snaps in (2, 4):
                    case = Case(False, slot_us, 16 * snaps)
                    if case.ls * snaps > 128 * slot_us or (slot_us == 2 and snaps > 2):
                        continue
                    shares = []
                    for p0 in range(N_ELEM):
                        step, ref, sw = draw(generator, case, p0, snr_db, args.trials)
                        gain = release_gain(case, case.bridge(p0))
                        estimate_step, _ = estimate(case, p0, ref, sw, gain=gain)
                        shares.append(within_one_degree(estimate_step - step, slot_us))
                    text = " ".join(f"{share:5.1f}" for share in shares)
                    print(f"single {slot_us} us {snr_db:2d} dB {snaps} snapshots by p0: {text}", flush=True)

    # Shapes of the new cases: every packet with one whole sweep, and dual packets of two
    shapes = [Case(False, 1, 74), Case(False, 1, 50), Case(False, 1, 34), Case(False, 2, 37), Case(False, 1, 18), Case(False, 1, 26), Case(False, 2, 17), Case(False, 2, 21), Case(False, 2, 25),
              Case(False, 2, 31), Case(True, 1, 34), Case(True, 1, 42), Case(True, 1, 50), Case(True, 1, 62),
              Case(True, 1, 74), Case(True, 2, 33), Case(True, 2, 37)]

    if args.part in ("gains", "all"):
        print("Wrong turn % at 10 dB, mean over p0: weights without the pair noise / of each packet with it / "
              "of the table / half the table / twice the table", flush=True)
        for case in shapes:
            rates = []
            for gain in ("release", "packet", None, 0.5, 2.0):
                rate = []
                for p0 in range(case.period):
                    if isinstance(gain, float):
                        option = gain * table_gain(case, case.bridge(p0))
                    else:
                        option = gain
                    rate.append(wrong_rate(generator, case, p0, 10, args.trials, gain=option))
                rates.append(np.mean(rate))
            print(f"{case.name()}: " + " / ".join(f"{rate:5.2f}" for rate in rates), flush=True)

    if args.part in ("trailing", "all"):
        print("Wrong turn % at 10 dB, mean over p0: bridge without / with the trailing beat", flush=True)
        for case in shapes:
            if case.sweeps != 1:
                continue
            old = [wrong_rate(generator, case, p0, 10, args.trials, trailing=False) for p0 in range(case.period)]
            new = [wrong_rate(generator, case, p0, 10, args.trials) for p0 in range(case.period)]
            print(f"{case.name()}: {np.mean(old):5.2f} / {np.mean(new):5.2f}", flush=True)
        print("Packets of one sweep within 1 degree %, mean over p0: reference estimate only / refined", flush=True)
        for case in shapes:
            if case.sweeps != 1:
                continue
            for snr_db in (10, 20):
                shares = []
                for refine in (False, True):
                    share = []
                    for p0 in range(case.period):
                        step, ref, sw = draw(generator, case, p0, snr_db, args.trials)
                        estimate_step, _ = estimate(case, p0, ref, sw, refine=refine)
                        share.append(within_one_degree(estimate_step - step, case.slot_us))
                    shares.append(np.mean(share))
                print(f"{case.name()} {snr_db} dB: {shares[0]:5.1f} / {shares[1]:5.1f}", flush=True)

    if args.part in ("candidates", "all"):
        print("Wrong turn % at 10 dB, mean over p0: 5 / 7 / 9 candidates", flush=True)
        for case in shapes:
            rates = [np.mean([wrong_rate(generator, case, p0, 10, args.trials, candidates=count)
                              for p0 in range(case.period)]) for count in (5, 7, 9)]
            print(f"{case.name()}: " + " / ".join(f"{rate:5.2f}" for rate in rates), flush=True)

    if args.part in ("bands", "all"):
        print(f"Working bands: wrong turn at 10 dB at most {args.limit} % in every shape of two or more sweeps",
              flush=True)
        masks = {}
        for case in shapes:
            if case.dual and case.sweeps == 2 and case.n_sw < 74:
                continue
            table = print_rates(generator, case, args.trials, snrs)
            mask = band_of(table[10], args.limit)
            print(f"{case.name()}: {positions(mask)}", flush=True)
            key = (case.dual, case.slot_us)
            if case.sweeps >= 2:
                masks[key] = masks.get(key, (1 << case.period) - 1) & mask
        masks.setdefault((True, 2), 0)
        for (dual, slot_us), mask in sorted(masks.items()):
            digits = 8 if dual else 4
            print(f"Band of {'dual' if dual else 'single'} {slot_us} us: {positions(mask)}, "
                  f"mask 0x{mask:0{digits}x}", flush=True)

    if args.part in ("model", "all"):
        print("Wrong turn % at 10 dB on the same packets: floating point / bit-true model", flush=True)
        for case in (Case(True, 1, 74), Case(True, 1, 42), Case(False, 1, 18), Case(False, 2, 31), Case(False, 1, 74),
                     Case(True, 2, 37)):
            for p0 in (0, 5, 13, 20, 29):
                if p0 >= case.period:
                    continue
                step, ref, sw = draw(generator, case, p0, 10, args.trials // 10)
                estimate_step, _ = estimate(case, p0, ref, sw)
                floating = 100.0 * np.mean(wrong_turn(case, step, estimate_step))
                bit_true = model_wrong_rate(case, p0, step, ref, sw)
                print(f"{case.name()} p0 = {p0:2d}: {floating:5.1f} / {bit_true:5.1f}", flush=True)

    if args.part in ("population", "all"):
        print("Use case population, dual 1 us N_sw = 74, reference share at least 1/4", flush=True)
        case = Case(True, 1, 74)
        for p0 in range(case.period):
            result = population(generator, case, p0, args.trials)
            print(f"p0 = {p0:2d}: {result['kept']} packets, incoherent {result['incoherent']:4.2f} %, "
                  f"wrong turn {result['wrong']:4.2f} %, miss {result['miss']:4.2f} %, with a tilt over 0.25 "
                  f"degree {result['tilt8']:4.2f} % (rows 8 us apart) {result['tilt16']:4.2f} % (16 us); "
                  f"{result['below']} below the share, miss {result['below_miss']:5.2f} %", flush=True)


if __name__ == "__main__":
    main()
