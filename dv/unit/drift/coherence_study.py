#!/usr/bin/env python3
"""Whole-turn choice of drift after a coherence error"""

import argparse
import math
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ACCURACY = os.path.join(os.path.dirname(os.path.dirname(HERE)), "accuracy")
sys.path.insert(0, ACCURACY)

import measure  # noqa: E402
import use_case_1  # noqa: E402
import use_case_4  # noqa: E402
from sdw_model import drift, ingest, rng  # noqa: E402
from sdw_model.vectors_top_status import noise_only  # noqa: E402

TOLERANCE = use_case_4.TOLERANCE
ORDER = (0, -1, 1, -2, 2)
ONE_TURN = 1 << 24


def drift_view(engine, beats):
    """The samples of a packet as drift stores them, with its two power sums; None if ingest rejects it."""
    samples, hdr_event, _ = ingest.parse(list(beats), engine.banks.tabs[engine.banks.active], 0, 0)
    marker = samples[-1]
    if marker["err"] != measure.STATUS["ST_OK"]:
        return None
    ref = [(s["i"], s["q"]) for s in samples[:-1] if s["ref_smp"]]
    beats = [s for s in samples[:-1] if not s["ref_smp"]]
    view = {"ref": ref, "sw": [(s["i"], s["q"]) for s in beats], "elems": [s["elem"] for s in beats],
            "e_ref": next(s["elem"] for s in samples[:-1] if s["ref_smp"]), "snaps": marker["n_snap"],
            "slot_us": 2 if hdr_event["hdr"]["slot_2us"] else 1}
    view["p_ref"] = sum(i * i + q * q for i, q in ref)
    view["p_sw"] = sum(i * i + q * q for i, q in view["sw"])
    return view


def turn_costs(view, offset_max):
    """Candidate turns and their costs, as the refinement computes them, over a wider set of turns."""
    ref, sw, elems, snaps, slot_us = view["ref"], view["sw"], view["elems"], view["snaps"], view["slot_us"]
    lam = 4 + slot_us
    d30, a_z, m_z, sh_z = drift.estimate(ref, sw, elems, view["e_ref"], snaps, slot_us)
    result = {"d30": d30, "a_z": a_z, "coherence": ((m_z * drift.KINV) >> sh_z) / max(1, view["p_ref"]) / 65536.0}
    if snaps < 2:
        return result

    # Restate the pairs one snapshot apart and the bridge of drift.estimate
    wr = wi = count = 0
    for n in range(16, 16 * snaps):
        if elems[n] == elems[n - 16]:
            ai, aq = sw[n]
            bi, bq = sw[n - 16]
            wr += ai * bi + aq * bq
            wi += aq * bi - ai * bq
            count += 1
    a_w = drift.vector(wr, wi)[0]
    p0 = elems[:16].index(view["e_ref"])
    bridge = [s for s in range(snaps) if elems[16 * s + p0] == view["e_ref"]]
    rr = ri = br = bi = 0
    for k in range(8):
        x, y = drift.rotate(ref[k][0], ref[k][1], ((2 * k - 7) * a_z * (1 << 5)) % (1 << 30))
        rr, ri = rr + x, ri + y
    for s in bridge:
        x, y = drift.rotate(sw[16 * s + p0][0], sw[16 * s + p0][1], (s * a_w * (1 << 6)) % (1 << 30))
        br, bi = br + x, bi + y
    beta = drift.wrap(drift.vector(br, bi)[0] - drift.vector(rr, ri)[0], 24)
    d1 = a_z * (1 << lam) - a_w
    m0 = (d1 + (1 << 23)) >> 24
    n_ratio, nu = (11 + 4 * p0, 6) if slot_us == 1 else (13 + 8 * p0, 7)
    gain = drift.GAIN_TABLE[len(bridge)][slot_us - 1]

    # Cost every turn whose step lies within the offset limit
    periods = 1 << lam
    low = math.ceil((0.25 - offset_max) * periods - a_w / ONE_TURN)
    high = math.floor((0.25 + offset_max) * periods - a_w / ONE_TURN)
    costs = {}
    for m in sorted(set(range(low, high + 1)) | {m0 + c for c in ORDER}):
        e1 = d1 - m * ONE_TURN
        e2 = drift.wrap(beta - (((a_w + m * ONE_TURN) * n_ratio) >> nu), 24)
        c1, c2 = e1 >> 12, e2 >> 9
        costs[m] = (c1 * c1, (gain * c2 * c2) >> 6)
    in_range = [m for m in costs if low <= m <= high]

    # Pick today's turn and the two wider choices
    today = None
    for c in ORDER:
        if today is None or sum(costs[m0 + c]) < sum(costs[today]):
            today = m0 + c
    ranked = sorted((sum(costs[m]), m) for m in (m0 + c for c in ORDER))
    result.update(a_w=a_w, m0=m0, p0=p0, bridge=len(bridge), costs=costs, lam=lam,
                  today=today, wide=min(in_range, key=lambda m: sum(costs[m])),
                  bridge_only=min(in_range, key=lambda m: costs[m][1]),
                  margin=ranked[1][0] / max(1, ranked[0][0]),
                  pair_coherence=math.hypot(wr, wi) * 16 * snaps / max(1, count * view["p_sw"]))
    if (a_w * (1 << 6) + today * (1 << 30)) >> lam != d30:
        raise RuntimeError("the restated candidate search disagrees with drift.estimate")
    return result


def d30_of(result, m):
    return (result["a_w"] * (1 << 6) + m * (1 << 30)) >> result["lam"]


def true_turn(result, step):
    """Whole turn of the true step over one snapshot period, and the fraction left over."""
    exact = step * (1 << result["lam"]) - result["a_w"] / ONE_TURN
    return round(exact), exact - round(exact)


def solve_with(seed_name, index, d30):
    """Record of use case 4 packet `index` with drift's step forced to `d30` and no coherence check."""
    bank, engine = use_case_4.engine_for(seed_name, True)
    limit = engine.param["coherence_min"]
    engine.set_param(coherence_min=0)
    original = drift.estimate

    def forced(*args):
        _, a_z, m_z, sh_z = original(*args)
        return d30, a_z, m_z, sh_z

    drift.estimate = forced
    try:
        cte = use_case_4.draw(seed_name, bank, index)
        record = measure.decode_record(engine.packet(list(cte.beats)))
    finally:
        drift.estimate = original
        engine.set_param(coherence_min=limit)
    return use_case_4.judge(cte, record, index, True)


def coherence_errors(args):
    """Reference estimate and own-cost choices of the use case 4 coherence errors."""
    bank, engine = use_case_4.engine_for(args.seed_name, True)
    limit = engine.param["coherence_min"] / 65536.0
    offset_max = engine.param["offset_max"] / 65536.0
    failing, passing = [], []
    rejected = 0
    print("use case 4: %d packets, seed %s, drift stage only" % (args.count, args.seed_name), flush=True)
    for index in range(args.count):
        cte = use_case_4.draw(args.seed_name, bank, index)
        view = drift_view(engine, cte.beats)
        if view is None:
            rejected += 1
            continue
        result = turn_costs(view, offset_max)
        result.update(index=index, step=cte.step)
        (failing if result["coherence"] < limit else passing).append(result)
        if (index + 1) % 100 == 0:
            print("use case 4: %d of %d packets, %d coherence errors so far" % (index + 1, args.count, len(failing)),
                  flush=True)
    print("use case 4: %d coherence errors (limit %.3f), %d packets rejected by ingest" % (
        len(failing), limit, rejected))

    # Solve each coherence error with each choice of turn
    tallies = {"today": [0, 0], "wide": [0, 0], "bridge_only": [0, 0], "truth": [0, 0]}
    outcomes = []
    for result in failing:
        m_true, left = true_turn(result, result["step"])
        reference_error = result["a_z"] / ONE_TURN - result["step"]
        print("packet %d: coherence %.3f, p0 %d, %d bridge samples, reference step error %+.4f turn/us "
              "(%+.2f turns a snapshot period), true turn %d (fraction left %+.3f), m0 %d" % (
                  result["index"], result["coherence"], result["p0"], result["bridge"], reference_error,
                  reference_error * (1 << result["lam"]), m_true, left, result["m0"]))
        ranked = sorted(result["costs"].items(), key=lambda item: sum(item[1]))[:4]
        print("  lowest costs (turn: reference term + bridge term): %s; margin of today's best %.2f" % (
            ", ".join("%d: %d + %d" % (m, c1, c2) for m, (c1, c2) in ranked), result["margin"]))
        solved = {}
        for name in tallies:
            m = m_true if name == "truth" else result[name]
            if m not in solved:
                solved[m] = solve_with(args.seed_name, result["index"], d30_of(result, m))
            row = solved[m]
            tallies[name][0] += m == m_true
            tallies[name][1] += row["passed"]
            if name == "today" and m != m_true:
                outcomes.append(row["status"])
            print("  %-11s turn %d (%s), step error %+.5f turn/us, %s with %d sources, within %.0f degree of "
                  "MUSIC %s, of the true directions %s" % (
                      name, m, "right" if m == m_true else "wrong", d30_of(result, m) / (1 << 30) - result["step"],
                      row["status"], row["n_src"], TOLERANCE, "yes" if row["passed"] else "no",
                      "yes" if row["true_passed"] else "no"), flush=True)
        truth_row = solved[m_true]
        print("  MUSIC itself within %.0f degree of the true directions %s, highest MUSIC elevation %.1f degree" % (
            TOLERANCE, "yes" if truth_row["music_true_passed"] else "no",
            max(peak[0] for peak in truth_row["truth"])), flush=True)
    turns = sorted(abs(result["a_z"] / ONE_TURN - result["step"]) * (1 << result["lam"]) for result in failing)
    print("coherence errors: reference step error over a snapshot period, median %.2f turns, largest %.2f" % (
        turns[len(turns) // 2], turns[-1]))
    among = sum(1 for result in failing if true_turn(result, result["step"])[0] - result["m0"] in ORDER)
    print("coherence errors: true turn among the five candidates in %d of %d" % (among, len(failing)))
    print("coherence errors, today choice: %d wrong turns solved with ST_OK, %d caught as offset errors" % (
        outcomes.count("ST_OK"), outcomes.count("ST_ERR_OFFSET")))
    for name, wanted in (("right turns", True), ("wrong turns", False)):
        margins = sorted(result["margin"] for result in failing
                         if (result["today"] == true_turn(result, result["step"])[0]) == wanted)
        print("coherence errors, today choice: margin of the best cost over the next for %s: %s" % (
            name, " ".join("%.2f" % margin for margin in margins)))
    for name, (right, passed) in tallies.items():
        print("coherence errors, %s choice: right turn in %d of %d, angles within %.0f degree of MUSIC in %d" % (
            name, right, len(failing), TOLERANCE, passed))
    return failing, passing


def risk(label, results, seed_name=None):
    """How often the wider choices differ from today's on packets that pass the coherence check."""
    refined = [result for result in results if "today" in result]
    wrong_today = [result for result in refined if result["today"] != true_turn(result, result["step"])[0]]
    print("%s: %d packets pass the coherence check, %d of them refined, today's turn wrong in %d" % (
        label, len(results), len(refined), len(wrong_today)))

    # Solve the use case 4 packets whose turn is wrong today, also with the true turn
    for result in wrong_today if seed_name else []:
        m_true = true_turn(result, result["step"])[0]
        today = solve_with(seed_name, result["index"], result["d30"])
        right = solve_with(seed_name, result["index"], d30_of(result, m_true))
        print("  packet %d: coherence %.3f, p0 %d, margin %.2f, turn %d for %d, within %.0f degree of MUSIC %s, "
              "with the true turn %s" % (result["index"], result["coherence"], result["p0"], result["margin"],
                                         result["today"], m_true, TOLERANCE, "yes" if today["passed"] else "no",
                                         "yes" if right["passed"] else "no"), flush=True)
    for name in ("wide", "bridge_only"):
        differ = [result for result in refined if result[name] != result["today"]]
        worse = sum(1 for result in differ if result[name] != true_turn(result, result["step"])[0])
        print("%s: %s choice differs from today's in %d of %d, and is then the wrong turn in %d" % (
            label, name, len(differ), len(refined), worse))
    if refined:
        margins = sorted(result["margin"] for result in refined)
        pairs = sorted(result["pair_coherence"] for result in refined)
        print("%s: margin of today's best cost, 1st percentile %.2f, median %.2f; pair coherence, lowest %.3f" % (
            label, margins[len(margins) // 100], margins[len(margins) // 2], pairs[0]))


def use_case_1_packets(args):
    bank, engine = use_case_1.engine_for(args.uc1_seed_name)
    offset_max = engine.param["offset_max"] / 65536.0
    limit = engine.param["coherence_min"] / 65536.0
    results = []
    for mix in ("full", "mixed"):
        print("use case 1: %d packets, %s CTE shapes, seed %s" % (args.uc1_count, mix, args.uc1_seed_name), flush=True)
        failing = rejected = 0
        for index in range(args.uc1_count):
            cte = use_case_1.draw(args.uc1_seed_name, mix, bank, index)
            view = drift_view(engine, cte.beats)
            if view is None:
                rejected += 1
                continue
            result = turn_costs(view, offset_max)
            result["step"] = cte.step
            if result["coherence"] < limit:
                failing += 1
            else:
                results.append(result)
        print("use case 1, %s: %d coherence errors, %d packets rejected by ingest" % (mix, failing, rejected),
              flush=True)
    return results


def noise_packets(args, failing):
    """Coherence and pair figures of noise-only packets beside those of the coherence errors."""
    bank, engine = use_case_4.engine_for(args.seed_name, True)
    offset_max = engine.param["offset_max"] / 65536.0
    generator = rng("coherence_study_noise", args.seed_name)
    sigma = 8000.0 * 10 ** (-use_case_4.SNR_DB / 20) / math.sqrt(2)
    print("noise only: %d packets of the use case 4 shape, noise as at %.0f dB" % (args.noise_count,
                                                                                  use_case_4.SNR_DB), flush=True)
    results = []
    for index in range(args.noise_count):
        cte = use_case_4.draw(args.seed_name, bank, index)
        view = drift_view(engine, noise_only(cte.beats, generator, sigma))
        results.append(turn_costs(view, offset_max))
    limit = engine.param["coherence_min"] / 65536.0
    passing = [row for row in results if row["coherence"] >= limit]
    steps = sum(1 for row in passing
                if abs(drift.clamp((row["d30"] + (1 << 13)) >> 14, -32767, 32767) - drift.TONE_STEP)
                <= engine.param["offset_max"])
    print("noise only: %d of %d pass the coherence check, %d of those also the offset check" % (
        len(passing), len(results), steps))
    for label, rows in (("noise only", results), ("coherence errors", failing)):
        coherence = sorted(row["coherence"] for row in rows)
        pairs = sorted(row["pair_coherence"] for row in rows)
        margins = sorted(row["margin"] for row in rows)
        print("%s: reference coherence %.3f to %.3f, pair coherence %.3f to %.3f, margin %.2f to %.2f" % (
            label, coherence[0], coherence[-1], pairs[0], pairs[-1], margins[0], margins[-1]))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed-name", default="two_path_walk")
    parser.add_argument("--count", type=int, default=500)
    parser.add_argument("--uc1-seed-name", default="single_source_walk")
    parser.add_argument("--uc1-count", type=int, default=200)
    parser.add_argument("--noise-count", type=int, default=100)
    args = parser.parse_args()

    failing, passing = coherence_errors(args)
    risk("use case 4", passing, args.seed_name)
    risk("use case 1", use_case_1_packets(args))
    noise_packets(args, failing)
    print("coherence study done")
    return 0


if __name__ == "__main__":
    sys.exit(main())
