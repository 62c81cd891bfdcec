"""Order vectors

Files written to the vector folder, as the order specification lists them:

    desc.hex       N_JOBS lines of sdw_job_desc_t, entry 0 first
    order_in.hex   sdw_eig_beat_t, 16 lines a job, jobs in order
    order_out.hex  sdw_subspace_t, one line a job

Slots 0 and 1 select MDL, slot 2 the threshold mode with the reset THRESHOLD
(0x352) and slot 3 the threshold mode with THRESHOLD 0x100.  In the
``spread_limit`` case slot 1 sets SPREAD_GAIN to 0xFFFF and slot 3 to 0, and
slots 0 and 2 keep its reset value.  Realistic jobs
run a scenario covariance through the bit-true Jacobi array; synthetic jobs
set eigenvalues and vectors directly to reach the corners.  The smoothing
cases set the ``smooth`` bit of every input beat and take their realistic jobs
from padded smoothed matrices of packets with coherent paths.
"""

import os

import numpy as np

from . import jac, order, pack, rng
from .vectors_jac import default_desc, default_param, scenario_matrix, smooth_matrix

N_JOBS = 4
MDL_SLOTS = (0, 1)
THRESHOLD_SLOTS = (2, 3)

CASES = {
    "mdl_snapshots": "MDL count of 1 to 3 sources at 1 to 4 snapshots through the Jacobi model",
    "threshold_mode": "threshold count, reset and low THRESHOLD, same kind of jobs",
    "no_source": "D = 0 from flat and noise-like eigenvalues in both modes",
    "clamping": "eigenvalues at or below zero, ties, 2^31 - 1, and counts 0, 0.5, 1.5, 255.99",
    "gain_removal": "every sweep count 4 to 8 with full-range eigenvector entries",
    "random_spectra": "40 random eigenvalue spectra and counts, both modes",
    "first_beat_fields": "count, sweeps and scale differ on every beat but the first, which sets them",
    "smooth_coherent": "smoothing mode, two and three coherent paths at 1 to 4 snapshots through the Jacobi model",
    "smooth_size": "smoothing mode, counts 0 to 255.99 (N = 8 below two snapshots, 9 from two) on two spectra",
    "smooth_lanes": "smoothing mode, three sources with every eigenvector entry non-zero, for the lane remap",
    "spread_limit": "random spreads and spectra that lower, keep and leave alone the count, SPREAD_GAIN 0 and 0xFFFF",
}

# Cases whose jobs are all in smoothing mode
SMOOTH_CASES = ("smooth_coherent", "smooth_size", "smooth_lanes")

# SPREAD_GAIN by slot in the spread case
SPREAD_GAINS = (0x01A0, 0xFFFF, 0x01A0, 0x0000)


def descs(case=None):
    table = []
    for slot in range(N_JOBS):
        if slot in MDL_SLOTS:
            param = default_param()
        else:
            param = default_param(threshold_mode=1, threshold=0x352 if slot == 2 else 0x100)
        if case == "spread_limit":
            param["spread_gain"] = SPREAD_GAINS[slot]
        table.append(default_desc(slot, 0, param))
    return table


def realistic_job(generator, n_sources, n_snap, sweeps=8):
    matrix, cte = scenario_matrix(generator, n_sources, n_snap)
    upper = jac.upper_entries(matrix)
    result = jac.solve(upper, sweeps)
    return result, 0x100 * n_snap, int(round(cte.scale * (1 << 14)))


def synthetic_job(eigvals, generator, sweeps=8, full_range=False):
    vecs = []
    for _ in range(16):
        if full_range:
            column = generator.integers(-(1 << 23), 1 << 23, 16)
            column[generator.integers(16)] = (1 << 23) - 1
            column[generator.integers(16)] = -(1 << 23)
        else:
            column = np.round(generator.standard_normal(16) / 4.0 * (1 << 22))
        vecs.append([int(x) for x in column])
    return sweeps, [int(x) for x in eigvals], vecs


def smooth_job(generator, n_paths, n_snap, sweeps=8):
    matrix, cte = smooth_matrix(generator, n_paths, n_snap)
    result = jac.solve(jac.upper_entries(matrix), sweeps)
    return result, 0x100 * n_snap, int(round(cte.scale * (1 << 14)))


def _spread_jobs(generator):
    """List of (slot, jac result, count, scale, spread) around the floor of the spread limit."""
    jobs = []

    # Second source 2^-8 of the first at a merged count of 64, reset gain
    eigvals = [1 << 28, 1 << 20] + [1 << 12] * 14
    jobs.append((0, synthetic_job(generator.permutation(eigvals), generator), 0x4000, 16384, 516))

    # Random spectra, spreads from zero to full scale
    for _ in range(39):
        n_signal = int(generator.integers(1, 4))
        noise = 2.0 ** generator.uniform(0, 16)
        values = noise * generator.uniform(0.5, 1.5, 16)
        values[0] *= 2.0 ** generator.uniform(8, 15)
        values[1:n_signal] = values[0] * 2.0 ** -generator.uniform(0, 14, n_signal - 1)
        values = np.minimum(np.round(values), (1 << 31) - 1).astype(np.int64)
        spread = int(generator.choice([0, int(generator.integers(1, 64)), int(generator.integers(200, 2000)),
                                       int(generator.integers(1, 1 << 16))]))
        count = int(generator.choice([generator.integers(0x100, 0x800), generator.integers(0x800, 0x10000)]))
        jobs.append((int(generator.integers(4)), synthetic_job(generator.permutation(values), generator,
                                                               sweeps=int(generator.integers(4, 9))),
                     count, int(generator.integers(15800, 16400)), spread))
    return jobs


def _jobs(case, generator):
    """List of (slot, jac result, count, scale), or with the spread as a fifth entry."""
    jobs = []
    if case == "spread_limit":
        return _spread_jobs(generator)
    if case == "smooth_coherent":
        plan = [(2, 4), (3, 4), (2, 2), (3, 2), (2, 1), (3, 1), (1, 4), (3, 3)]
        for index, (n_paths, n_snap) in enumerate(plan):
            result, count, scale = smooth_job(generator, n_paths, n_snap)
            jobs.append(((0, 1, 0, 2)[index % 4], result, count, scale))
        return jobs
    if case == "smooth_size":
        # Two strong values, six at the noise floor, a ninth above or far below it, seven near zero
        for ninth in (1 << 17, 3):
            eigvals = [1 << 26, 1 << 24] + [1 << 14] * 6 + [ninth] + [3] * 7
            eigvals = [int(x) for x in generator.permutation(eigvals)]
            for count in (0x0000, 0x0080, 0x0100, 0x01FF, 0x0200, 0x0280, 0x0400, 0xFFFF):
                for slot in (0, 3):
                    jobs.append((slot, synthetic_job(eigvals, generator), count, 16384))
        return jobs
    if case == "smooth_lanes":
        eigvals = [1 << 25, 1 << 24, 1 << 23] + [1 << 12] * 6 + [1] * 7
        for sweeps in (8, 5):
            jobs.append((0, synthetic_job(generator.permutation(eigvals), generator, sweeps=sweeps,
                                          full_range=True), 0x400, 16384))
            jobs.append((1, synthetic_job(generator.permutation(eigvals), generator, sweeps=sweeps), 0x180, 16390))
        return jobs
    if case in ("mdl_snapshots", "threshold_mode"):
        slots = MDL_SLOTS if case == "mdl_snapshots" else THRESHOLD_SLOTS
        plan = [(1, 1), (1, 2), (1, 3), (1, 4), (2, 2), (2, 4), (3, 2), (3, 4)]
        for index, (n_sources, n_snap) in enumerate(plan):
            result, count, scale = realistic_job(generator, n_sources, n_snap)
            jobs.append((slots[index % 2], result, count, scale))
        return jobs
    if case == "no_source":
        flat = [1 << 20] * 16
        noisy = list(np.round((1 << 20) * (1.0 + 0.02 * generator.standard_normal(16))).astype(np.int64))
        for slot in (0, 2, 3, 1):
            jobs.append((slot, synthetic_job(flat, generator), 0x400, 16384))
            jobs.append((slot, synthetic_job(noisy, generator), 0x400, 16384))
        return jobs
    if case == "clamping":
        base = np.round((1 << 10) * generator.uniform(1.0, 2.0, 16)).astype(np.int64)
        negative = base.copy()
        negative[[3, 9]] = [-5, 0]
        negative[0] = (1 << 31) - 1
        negative[5] = -(1 << 31)
        ties = np.array([1 << 24] * 3 + [1 << 12] * 13)
        ties[7] = 1 << 24
        huge = np.array([(1 << 31) - 1] * 2 + [1] * 14)
        for slot, eigvals, count in [(0, negative, 0x400), (2, negative, 0x400), (0, ties, 0x0000),
                                     (1, ties, 0x0080), (0, ties, 0x0180), (3, ties, 0x0180),
                                     (0, huge, 0xFFFF), (2, huge, 0xFFFF), (1, base, 0x0100)]:
            jobs.append((slot, synthetic_job(eigvals, generator), count, 16384 + len(jobs)))
        return jobs
    if case == "gain_removal":
        for sweeps in (4, 5, 6, 7, 8):
            eigvals = [1 << 24, 1 << 23, 1 << 22] + [1 << 10] * 13
            jobs.append((sweeps % 2, synthetic_job(eigvals, generator, sweeps=sweeps, full_range=True),
                         0x400, 16384))
        return jobs
    if case == "random_spectra":
        for number in range(40):
            n_signal = int(generator.integers(0, 5))
            noise = 2.0 ** generator.uniform(0, 20)
            values = noise * generator.uniform(0.5, 1.5, 16)
            values[:n_signal] *= 2.0 ** generator.uniform(0, 10, n_signal)
            values = np.minimum(np.round(values), (1 << 31) - 1).astype(np.int64)
            values[generator.integers(16)] = int(generator.integers(-1000, 1))
            count = int(generator.choice([generator.integers(0, 0x500), generator.integers(0, 0x10000)]))
            jobs.append((int(generator.integers(4)), synthetic_job(generator.permutation(values), generator,
                                                                   sweeps=int(generator.integers(4, 9))),
                         count, int(generator.integers(15800, 16400))))
        return jobs
    if case == "first_beat_fields":
        for slot in (0, 2, 1):
            result, count, scale = realistic_job(generator, 2, 4, sweeps=6)
            jobs.append((slot, result, count, scale))
        return jobs
    raise KeyError(case)


def write(case, out_dir, seed="nominal"):
    generator = rng("order", case, seed)
    table = descs(case)
    in_lines, out_lines = [], []
    effects = set()
    for number, (slot, result, count, scale, *spread) in enumerate(_jobs(case, generator)):
        spread = spread[0] if spread else 0
        tag = {"slot": slot, "seq": number % 16}
        beats = jac.output_payloads(result, 16, tag, count, scale, int(case in SMOOTH_CASES), spread)
        param = table[slot]["param"]
        payload, detail = order.run(beats, param["src_threshold"], param["threshold"],
                                    spread_gain=param["spread_gain"])
        if case == "first_beat_fields":
            for beat in beats[1:]:
                beat["count"] = int(generator.integers(1 << 16))
                beat["sweeps"] = int(generator.integers(16))
                beat["scale"] = int(generator.integers(1 << 16))
        if case == "spread_limit":
            # Change the spread after the first beat, which alone sets it
            for beat in beats[1:]:
                beat["spread"] = int(generator.integers(1 << 16))
            if spread == 0:
                effects.add("untouched")
            elif detail["d"] < detail["d_test"]:
                effects.add("lowered")
                effects.add("gain %#06x" % param["spread_gain"])
            elif detail["d_test"] > 1:
                effects.add("kept")
                effects.add("gain %#06x" % param["spread_gain"])
            print("order spread_limit: job %d slot %d spread %d count %d of %d" % (
                number, slot, spread, detail["d"], detail["d_test"]))
        in_lines += [pack.hex_line("sdw_eig_beat_t", beat) for beat in beats]
        out_lines.append(pack.hex_line("sdw_subspace_t", payload))
    if case == "spread_limit":
        wanted = {"untouched", "lowered", "kept", "gain 0x0000", "gain 0xffff"}
        if not wanted <= effects:
            raise RuntimeError("spread_limit jobs miss %s" % sorted(wanted - effects))
    pack.write_hex(os.path.join(out_dir, "desc.hex"), "sdw_job_desc_t", table)
    with open(os.path.join(out_dir, "order_in.hex"), "w") as handle:
        handle.write("\n".join(in_lines) + "\n")
    with open(os.path.join(out_dir, "order_out.hex"), "w") as handle:
        handle.write("\n".join(out_lines) + "\n")
