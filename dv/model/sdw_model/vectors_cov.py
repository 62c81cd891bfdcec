"""Vectors of the cov unit testbench

Files (names of the cov unit specification, Unit test vectors): in_smp.hex
(sdw_cal_smp_t), abort.hex (input line numbers in hex before which an abort is
pulsed), out_beat.hex (sdw_cov_beat_t), out_end.hex (sdw_end_evt_t) and, for a
paced case, pace.hex (idle cycles before each input line).  A case with long
output stalls also gets ready_hold.hex, one line {beats[15:0], cycles[15:0]} a
stall: once that many matrix beats are taken, rvt_cov_ready is held low for
that many cycles.  Job j carries tag {j mod 4, j mod 16}.
"""

import os

from . import control, cov, drift, ingest, pack, rng

ST = pack.STATUS
N = pack.param("N_ELEM")
N_POL = pack.param("N_POL")

# Idle cycles between the packets of a paced case, fewer than drift's receive and estimate take
PACKET_GAP = 40

# Output stalls of a case: (matrix beats taken before the stall, cycles held)
READY_HOLDS = {"marker_queue_full": [(1, 3000)]}

# Error markers queued behind a waiting good marker
QUEUED_ERRORS = ("ST_ERR_SAT", "ST_ERR_POWER", "ST_ERR_ANTENNA", "ST_ERR_COHERE", "ST_ERR_LENGTH",
                 "ST_ERR_TRUNC", "ST_ERR_OFFSET")

CASES = {
    "single_snapshot": "one scenario packet with one snapshot (CTE length 6, 1 us slots)",
    "four_snapshots": "one scenario packet with four snapshots",
    "carry_diag": "every entry 2^31 - 1 so the mantissas round up to 2^22",
    "carry_small": "largest diagonal 2^23 - 1, mantissa rounds up to 2^22 with exponent 1",
    "error_then_good": "error markers (one after a partial snapshot) followed by a good packet",
    "back_to_back": "eight scenario packets back to back, 1 to 4 snapshots, both slot lengths",
    "all_zero": "a packet of zero samples (exponent -21) followed by a good one",
    "abort_mid_packet": "a packet cut by an abort after 21 samples, then two good packets",
    "random_mix": "twelve synthetic packets of random amplitude, 1 to 4 snapshots, random element order",
    "dual_blocks": "dual packets of one and two sweeps, each sweep all polarization 0 then all polarization 1",
    "dual_alternate": "dual packets whose sweeps alternate feeds, e0p0 e0p1 e1p0 and so on",
    "dual_random_orders": "sixty dual packets, each sweep a random permutation of the 32 ports, paced as drift sends",
    "mode_change": "single and dual packets interleaved, with an error packet between them",
    "marker_queue_full": "output held for 3,000 cycles behind two good packets while seven error markers and a dual packet arrive",
}


def scenario_samples(seed, index, job, **overrides):
    """Drift output beats of one scenario packet."""
    cte, tab, desc, cal = control.scenario_job("cov_" + str(seed), index, job, **overrides)
    tag = control.job_tag(job)
    samples, _, status = ingest.parse(cte.beats, tab, tag["slot"], job)
    out, _, status, _ = drift.process(samples, desc, lambda address: cal[address])
    if status != ST["ST_OK"]:
        raise RuntimeError("scenario packet %d rejected with status %#x" % (index, status))
    # Samples of a single bank are polarization 0, whether or not the drift model names the field
    return [dict(smp, pol=smp.get("pol", 0)) for smp in out]


def synthetic_samples(job, snapshots, order=None):
    """cov input beats of explicit snapshots (lists of 16 (i, q) by element)."""
    tag = control.job_tag(job)
    out = []
    for snap in snapshots:
        for elem in (order or range(N)):
            out.append({"tag": dict(tag), "eop": 0, "err": ST["ST_OK"], "n_snap": len(snapshots), "pol": 0,
                        "elem": elem, "i": snap[elem][0], "q": snap[elem][1]})
    out.append(marker(job, ST["ST_OK"], len(snapshots)))
    return out


def dual_samples(job, sweeps, orders):
    """cov input beats of a dual packet.

    ``sweeps`` holds one (pol 0 snapshot, pol 1 snapshot) pair a sweep, and
    ``orders`` one list of 32 ports (pol, elem) a sweep, in slot order.
    """
    tag = control.job_tag(job)
    n_snap = N_POL * len(sweeps)
    out = []
    for pair, order in zip(sweeps, orders):
        for pol, elem in order:
            i, q = pair[pol][elem]
            out.append({"tag": dict(tag), "eop": 0, "err": ST["ST_OK"], "n_snap": n_snap, "pol": pol,
                        "elem": elem, "i": i, "q": q})
    out.append(marker(job, ST["ST_OK"], n_snap))
    return out


def block_order(generator, first_pol=0):
    """All ports of one polarization, then the other, elements shuffled within each block."""
    return [(pol, int(elem)) for pol in (first_pol, 1 - first_pol) for elem in generator.permutation(N)]


def alternate_order(generator, first_pol=0):
    """Both feeds of an element one after the other, elements shuffled."""
    return [(pol, int(elem)) for elem in generator.permutation(N) for pol in (first_pol, 1 - first_pol)]


def random_order(generator):
    return [(int(port) // N, int(port) % N) for port in generator.permutation(N_POL * N)]


def marker(job, status, n_snap):
    return {"tag": control.job_tag(job), "eop": 1, "err": status, "n_snap": n_snap if status == ST["ST_OK"] else 0,
            "pol": 0, "elem": 0, "i": 0, "q": 0}


def four_squares(target):
    """Four integers below 2^15 whose squares add to target."""
    limit = (1 << 15) - 1
    a = min(limit, int(target ** 0.5))
    for a in range(a, 0, -1):
        rest_a = target - a * a
        for b in range(min(limit, int(rest_a ** 0.5)), -1, -1):
            rest_b = rest_a - b * b
            for c in range(min(limit, int(rest_b ** 0.5)), max(-1, int(rest_b ** 0.5) - 40), -1):
                rest_c = rest_b - c * c
                d = int(round(rest_c ** 0.5))
                if d * d == rest_c and d <= limit:
                    return a, b, c, d
    raise ValueError("no decomposition of %d" % target)


def build(case, seed):
    """Return (packets, cut, paced) where cut maps a packet index to the samples kept before an abort."""
    generator = rng("cov", case, seed)
    packets = []
    cut = {}
    paced = False
    if case == "single_snapshot":
        packets.append(scenario_samples(seed, 0, 0, cte_len=6))
    elif case == "four_snapshots":
        packets.append(scenario_samples(seed, 0, 0, cte_len=20))
    elif case in ("carry_diag", "carry_small"):
        target = (1 << 31) - 1 if case == "carry_diag" else (1 << 23) - 1
        a, b, c, d = four_squares(target)
        same = [[(a, b)] * N, [(c, d)] * N]
        packets.append(synthetic_samples(0, same))
        # Largest diagonal on one element only, the rest smaller
        snaps = [[(a, b)] + [(a // 3, -b // 5)] * (N - 1), [(c, d)] + [(-c // 2, d // 7)] * (N - 1)]
        packets.append(synthetic_samples(1, snaps, order=list(generator.permutation(N))))
    elif case == "error_then_good":
        packets.append([marker(0, ST["ST_ERR_SAT"], 0)])
        partial = synthetic_samples(1, [random_snapshot(generator, 3000)])[:N]
        partial += synthetic_samples(1, [random_snapshot(generator, 3000)])[:5]
        packets.append(partial + [marker(1, ST["ST_ERR_POWER"], 0)])
        packets.append([marker(2, ST["ST_ERR_ANTENNA"], 0)])
        packets.append(scenario_samples(seed, 0, 3, cte_len=12))
        packets.append([marker(4, ST["ST_ERR_COHERE"], 0)])
        packets.append(scenario_samples(seed, 1, 5, cte_len=20, slot_us=2))
    elif case == "back_to_back":
        for job in range(8):
            slot_us = 1 + job % 2
            cte_len = int(generator.integers(6 if slot_us == 1 else 10, 21))
            packets.append(scenario_samples(seed, job, job, cte_len=cte_len, slot_us=slot_us))
    elif case == "all_zero":
        packets.append(synthetic_samples(0, [[(0, 0)] * N] * 2))
        packets.append(scenario_samples(seed, 0, 1))
    elif case == "abort_mid_packet":
        packets.append(scenario_samples(seed, 0, 0))
        head = scenario_samples(seed, 1, 1)
        cut[1] = head[:21]
        packets.append(head)
        packets.append(scenario_samples(seed, 2, 2, cte_len=9))
        packets.append(scenario_samples(seed, 3, 3))
    elif case == "random_mix":
        for job in range(12):
            amplitude = int(2 ** generator.uniform(0, 15))
            snaps = [random_snapshot(generator, amplitude) for _ in range(int(generator.integers(1, 5)))]
            packets.append(synthetic_samples(job, snaps, order=list(generator.permutation(N))))
    elif case in ("dual_blocks", "dual_alternate"):
        make_order = block_order if case == "dual_blocks" else alternate_order
        for job in range(8):
            n_sweeps = 1 + job % 2
            sweeps = [random_pair(generator) for _ in range(n_sweeps)]
            packets.append(dual_samples(job, sweeps, [make_order(generator, (job // 2) % 2) for _ in sweeps]))
    elif case == "dual_random_orders":
        paced = True
        for job in range(60):
            n_sweeps = 1 + int(generator.integers(2))
            sweeps = [random_pair(generator) for _ in range(n_sweeps)]
            packets.append(dual_samples(job, sweeps, [random_order(generator) for _ in sweeps]))
    elif case == "mode_change":
        for job in range(10):
            kind = job % 5
            if kind == 0:
                snaps = [random_snapshot(generator, 20000) for _ in range(int(generator.integers(1, 5)))]
                packets.append(synthetic_samples(job, snaps, order=list(generator.permutation(N))))
            elif kind == 1:
                sweeps = [random_pair(generator) for _ in range(2)]
                packets.append(dual_samples(job, sweeps, [random_order(generator) for _ in sweeps]))
            elif kind == 2:
                # Dual error packet cut after one and a half sweeps
                sweeps = [random_pair(generator) for _ in range(2)]
                head = dual_samples(job, sweeps, [random_order(generator) for _ in sweeps])[:48]
                packets.append(head + [marker(job, ST["ST_ERR_SAT"], 0)])
            elif kind == 3:
                packets.append(synthetic_samples(job, [random_snapshot(generator, 3000)],
                                                 order=list(generator.permutation(N))))
            else:
                sweeps = [random_pair(generator)]
                packets.append(dual_samples(job, sweeps, [alternate_order(generator)]))
    elif case == "marker_queue_full":
        # The second marker waits for the held output, and the markers behind it fill the queue
        packets.append(synthetic_samples(0, [random_snapshot(generator, 12000) for _ in range(2)]))
        packets.append(synthetic_samples(1, [random_snapshot(generator, 9000)], order=list(generator.permutation(N))))
        for job, status in enumerate(QUEUED_ERRORS, start=2):
            packets.append([marker(job, ST[status], 0)])
        job = 2 + len(QUEUED_ERRORS)
        sweeps = [random_pair(generator) for _ in range(2)]
        packets.append(dual_samples(job, sweeps, [random_order(generator) for _ in sweeps]))
        packets.append(synthetic_samples(job + 1, [random_snapshot(generator, 20000) for _ in range(3)]))
    else:
        raise KeyError(case)
    return packets, cut, paced


def random_pair(generator):
    """Snapshots of both polarizations of one sweep, each of its own random amplitude."""
    return [random_snapshot(generator, int(2 ** generator.uniform(4, 15))) for _ in range(N_POL)]


def random_snapshot(generator, amplitude):
    amplitude = max(1, min(32767, amplitude))
    values = generator.integers(-amplitude, amplitude + 1, size=(N, 2))
    return [(int(i), int(q)) for i, q in values]


def write(case, out_dir, seed):
    packets, cut, paced = build(case, seed)
    stream = []
    pace = []
    aborts = []
    beats = []
    ends = []
    for index, packet in enumerate(packets):
        if index in cut:
            stream.extend(cut[index])
            pace.extend([PACKET_GAP] + [0] * (len(cut[index]) - 1))
            aborts.append(len(stream))
            continue
        stream.extend(packet)
        pace.extend([PACKET_GAP] + [0] * (len(packet) - 1))
        model = cov.Cov()
        for smp in packet:
            out, end = model.push(smp)
            beats.extend(out)
            if end is not None:
                ends.append(end)
    pack.write_hex(os.path.join(out_dir, "in_smp.hex"), "sdw_cal_smp_t", stream)
    pack.write_hex(os.path.join(out_dir, "out_beat.hex"), "sdw_cov_beat_t", beats)
    pack.write_hex(os.path.join(out_dir, "out_end.hex"), "sdw_end_evt_t", ends)
    with open(os.path.join(out_dir, "abort.hex"), "w") as handle:
        for line in aborts:
            handle.write("%x\n" % line)
    if paced:
        with open(os.path.join(out_dir, "pace.hex"), "w") as handle:
            for gap in pace:
                handle.write("%x\n" % gap)
    if case in READY_HOLDS:
        with open(os.path.join(out_dir, "ready_hold.hex"), "w") as handle:
            for beats_taken, cycles in READY_HOLDS[case]:
                handle.write("%08x\n" % ((beats_taken << 16) | cycles))
    print("cov %s: %d input lines, %d packets, %d matrix beats%s" % (
        case, len(stream), len(packets), len(beats), ", paced" if paced else ""))
