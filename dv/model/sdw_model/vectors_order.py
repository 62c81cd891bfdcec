"""Order vectors

Files written to the vector folder, as the order specification lists them:

    desc.hex       N_JOBS lines of sdw_job_desc_t, entry 0 first
    order_in.hex   sdw_eig_beat_t, 16 lines a job, jobs in order
    order_out.hex  sdw_subspace_t, one line a job

Slots 0 and 1 select MDL, slot 2 the threshold mode with the reset THRESHOLD
(0x352) and slot 3 the threshold mode with THRESHOLD 0x100.  In the
``spread_limit`` case slot 1 sets SPREAD_GAIN to 0xFFFF and slot 3 to 0, and
slots 0 and 2 keep its reset value.  In the ``spread_edges`` case slot 1
selects the threshold mode with THRESHOLD 0x080, and slots 0 to 3 set
SPREAD_GAIN to 0, 1, 0x8000 and 0xFFFF.  Realistic jobs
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
    "spread_edges": "eigenvalues at the spread floor and one log2 LSB to either side, gain bits 0 and 15, widest R",
}

# Cases whose jobs are all in smoothing mode
SMOOTH_CASES = ("smooth_coherent", "smooth_size", "smooth_lanes")

# SPREAD_GAIN by slot in the spread case
SPREAD_GAINS = (0x01A0, 0xFFFF, 0x01A0, 0x0000)

# SPREAD_GAIN by slot in the spread edge case
EDGE_GAINS = (0x0000, 0x0001, 0x8000, 0xFFFF)


def descs(case=None):
    table = []
    for slot in range(N_JOBS):
        if slot in MDL_SLOTS:
            param = default_param()
        else:
            param = default_param(threshold_mode=1, threshold=0x352 if slot == 2 else 0x100)
        if case == "spread_edges" and slot == 1:
            param = default_param(threshold_mode=1, threshold=0x080)
        if case == "spread_limit":
            param["spread_gain"] = SPREAD_GAINS[slot]
        if case == "spread_edges":
            param["spread_gain"] = EDGE_GAINS[slot]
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


EDGE_COUNT = 0x1000
EDGE_TOP = 1 << 30
EDGE_NOISE = 1 << 8
EDGE_SPREAD = 516
LAST_NOISE = 1 << 16
LOG_ONE = 1 << 12


def _lam_at(target):
    """Smallest eigenvalue code whose log2 L is exactly target."""
    low, high = 1, (1 << 31) - 1
    while low < high:
        middle = (low + high) // 2
        if order.log2_fixed(middle) < target:
            low = middle + 1
        else:
            high = middle
    if order.log2_fixed(low) != target:
        raise RuntimeError("spread_edges: no eigenvalue has log2 %d" % target)
    return low


def _wrap(value, bits):
    """Two's-complement value of the low bits of value."""
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def _edge_detail(values, count, spread, slot, smooth=0, gain=None):
    param = descs("spread_edges")[slot]["param"]
    if gain is None:
        gain = param["spread_gain"]
    return order.source_count(values, count, param["src_threshold"], param["threshold"], smooth,
                              spread=spread, spread_gain=gain)


def _spread_term(spread, gain, log_spread=None):
    """R of the order specification, optionally from a given L(spread)."""
    if log_spread is None:
        log_spread = order.log2_fixed(spread)
    return 2 * log_spread - 28 * LOG_ONE + 16 * gain


def _floor(values, count, spread, gain, smooth=0):
    """F of the order specification for descending eigenvalue codes."""
    size = order.effective_size(count, smooth)[0]
    top = order.log2_fixed(max(values[0], 1))
    last = order.log2_fixed(max(values[size - 1], 1))
    return max(top + _spread_term(spread, gain), last) + LOG_ONE


def _with(**change):
    """Contrast: the model's count of the job with some inputs changed."""
    def count(job, detail):
        inputs = dict(job)
        inputs.update(change)
        return _edge_detail(**inputs)["d"]
    return count


def _with_floor(make_floor):
    """Contrast: min(D, 1 + m) of the job against another floor."""
    def count(job, detail):
        floor = make_floor(job)
        passing = sum(1 for i in range(1, detail["kmax"] + 1) if order.log2_fixed(detail["lam"][i]) > floor)
        return min(detail["d_test"], 1 + passing)
    return count


def _faulty_floor(job, term_bits=None, floor_bits=None, last_index=None, spread_bits=None, term_only=False):
    """F with one width or operand of the specification changed."""
    values, gain = job["values"], EDGE_GAINS[job["slot"]]
    size = order.effective_size(job["count"], job["smooth"])[0]
    log_spread = order.log2_fixed(job["spread"])
    if spread_bits is not None:
        log_spread %= 1 << spread_bits
    term = _spread_term(job["spread"], gain, log_spread)
    if term_bits is not None:
        term = _wrap(term, term_bits)
    top = order.log2_fixed(max(values[0], 1))
    last = order.log2_fixed(max(values[size - 1 if last_index is None else last_index], 1))
    floor = (top + term if term_only else max(top + term, last)) + LOG_ONE
    return floor if floor_bits is None else _wrap(floor, floor_bits)


def _moved(values, index, target):
    values = list(values)
    values[index] = _lam_at(target)
    return values


def _spectrum(second, third=EDGE_NOISE, fourth=EDGE_NOISE):
    return [EDGE_TOP, second, third, fourth] + [EDGE_NOISE] * 12


def _edge_jobs(generator):
    """List of (slot, jac result, count, scale, spread, smooth), each job at an edge of the spread limit."""
    jobs = []

    def add(aim, slot, values, spread, contrasts, count=EDGE_COUNT, smooth=0):
        # Check that the job reaches its edge
        if list(values) != sorted(values, reverse=True):
            raise RuntimeError("spread_edges job %d (%s): eigenvalues out of order" % (len(jobs), aim))
        job = {"values": list(values), "count": count, "spread": spread, "slot": slot, "smooth": smooth}
        detail = _edge_detail(**job)
        for name, contrast in contrasts:
            other = contrast(job, detail)
            if other == detail["d"]:
                raise RuntimeError("spread_edges job %d (%s) misses its edge: %s also counts %d" % (
                    len(jobs), aim, name, other))
            print("order spread_edges: job %d slot %d spread %d %s, count %d of %d, %d with %s" % (
                len(jobs), slot, spread, aim, detail["d"], detail["d_test"], other, name))
        arrival = [int(x) for x in generator.permutation(values)]
        jobs.append((slot, synthetic_job(arrival, generator), count, 16384, spread, smooth))

    def at_floor(slot, values, index, offset, spread, count=EDGE_COUNT, smooth=0, contrasts=()):
        # Place Lam(index) at F + offset and check the other side of F
        gain = EDGE_GAINS[slot]
        floor = _floor(values, count, spread, gain, smooth)
        values = _moved(values, index, floor + offset)
        if order.log2_fixed(values[index]) - _floor(values, count, spread, gain, smooth) != offset:
            raise RuntimeError("spread_edges: Lam(%d) is not at F %+d" % (index, offset))
        if offset > 0:
            aim, side, other = "Lam(%d) at F + %d" % (index, offset), "Lam(%d) at F" % index, floor
        elif offset < 0:
            aim, side, other = "Lam(%d) at F - %d" % (index, -offset), "Lam(%d) at F + 1" % index, floor + 1
        else:
            aim, side, other = "Lam(%d) at F" % index, "Lam(%d) at F + 1" % index, floor + 1
        add(aim, slot, values, spread, [(side, _with(values=_moved(values, index, other)))] + list(contrasts),
            count, smooth)
        return values

    # Floor from the spread term at gain 0, D = 2 and 3
    base = _spectrum(EDGE_NOISE)
    strong = _spectrum(1 << 28)
    for offset in (0, 1, -1):
        at_floor(0, base, 1, offset, EDGE_SPREAD)
    for offset in (0, 1, -1):
        at_floor(0, strong, 2, offset, EDGE_SPREAD)

    # Gains 0 and 1 on either side of one floor
    floor_zero = _floor(base, EDGE_COUNT, EDGE_SPREAD, 0)
    if _floor(base, EDGE_COUNT, EDGE_SPREAD, 1) != floor_zero + 16:
        raise RuntimeError("spread_edges: the gain LSB does not move the floor by 16")
    values = at_floor(1, base, 1, 0, EDGE_SPREAD, contrasts=[("gain 0", _with(gain=0))])
    add("Lam(1) at F + 16 of gain 0", 0, values, EDGE_SPREAD, [("gain 1", _with(gain=1))])
    at_floor(1, base, 1, 1, EDGE_SPREAD)

    # Gain bit 15 against the same gain without it, smallest and typical spread
    three = _spectrum(1 << 26, 1 << 24)
    for spread in (1, EDGE_SPREAD):
        add("three sources, gain bit 15", 2, three, spread, [("gain 0", _with(gain=0))])
        add("three sources, gain 0", 0, three, spread, [("gain 0x8000", _with(gain=0x8000))])

    # Floor from Lam(N-1) at N = 16, 8 and 9, where the log2 steps are fine
    lam_last = [("the spread term alone", _with_floor(lambda job: _faulty_floor(job, term_only=True)))]
    lam_fifteen = [("Lam(15) for Lam(N-1)", _with_floor(lambda job: _faulty_floor(job, last_index=15)))]
    raised = [EDGE_TOP] + [LAST_NOISE] * 15
    at_floor(0, raised, 1, 0, 1, count=0xFFFF, contrasts=lam_last)
    at_floor(0, raised, 1, 1, 1, count=0xFFFF)
    narrow = [EDGE_TOP] + [LAST_NOISE] * 7 + [4] * 8
    at_floor(1, narrow, 1, 0, 1, count=0x400, contrasts=lam_fifteen)
    at_floor(1, narrow, 1, 1, 1, count=0x400)
    smoothed = [EDGE_TOP] + [LAST_NOISE] * 8 + [0] * 7
    at_floor(0, smoothed, 1, 0, 1, count=0xFFFF, smooth=1, contrasts=lam_fifteen)
    at_floor(0, smoothed, 1, 1, 1, count=0xFFFF, smooth=1)

    # Spread 0 leaves the count alone
    add("spread 0, gain 0xFFFF", 3, three, 0, [("spread 1", _with(spread=1))])
    add("spread 0, gain 0", 0, _spectrum(1 << 20), 0, [("spread %d" % EDGE_SPREAD, _with(spread=EDGE_SPREAD))])

    # Largest spread and gain, and the smallest spreads with R = 2^19 and 2^20
    if order.log2_fixed((1 << 16) - 1) != 1 << 16:
        raise RuntimeError("spread_edges: L of the largest spread is not 2^16")
    add("largest spread and gain", 3, three, (1 << 16) - 1,
        [("R in 21 bits", _with_floor(lambda job: _faulty_floor(job, term_bits=21))),
         ("F in 21 bits", _with_floor(lambda job: _faulty_floor(job, floor_bits=21))),
         ("spread 0", _with(spread=0))])
    spread = next(value for value in range(1, 1 << 16) if _spread_term(value, 0xFFFF) >= 1 << 20)
    if _spread_term(spread, 0xFFFF) != 1 << 20:
        raise RuntimeError("spread_edges: no spread gives R = 2^20")
    add("R = 2^20", 3, three, spread, [("R in 21 bits", _with_floor(lambda job: _faulty_floor(job, term_bits=21)))])
    spread = next(value for value in range(1, 1 << 16) if _spread_term(value, 0x8000) >= 1 << 19)
    if _spread_term(spread, 0x8000) != 1 << 19:
        raise RuntimeError("spread_edges: no spread gives R = 2^19")
    add("R = 2^19", 2, three, spread, [("R in 20 bits", _with_floor(lambda job: _faulty_floor(job, term_bits=20)))])
    add("largest spread at gain 0", 0, strong, (1 << 16) - 1,
        [("L(spread) in 16 bits", _with_floor(lambda job: _faulty_floor(job, spread_bits=16)))])

    # min(D, 1 + m) with D the smaller
    four = _spectrum(1 << 28, 1 << 27, 1 << 26)
    add("D = 3, m = 3", 0, four, EDGE_SPREAD, [("1 + m", lambda job, detail: detail["limit"])])
    small = [1 << 20, 1 << 14, 1 << 12, 1 << 12] + [1] * 12
    add("D = 1, m = 1 at N = 4", 0, small, 1, [("1 + m", lambda job, detail: detail["limit"])], count=0x200)
    return jobs


def _jobs(case, generator):
    """List of (slot, jac result, count, scale), or with the spread and the smooth bit added."""
    jobs = []
    if case == "spread_limit":
        return _spread_jobs(generator)
    if case == "spread_edges":
        return _edge_jobs(generator)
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
    for number, (slot, result, count, scale, *extra) in enumerate(_jobs(case, generator)):
        spread = extra[0] if extra else 0
        smooth = extra[1] if len(extra) > 1 else int(case in SMOOTH_CASES)
        tag = {"slot": slot, "seq": number % 16}
        beats = jac.output_payloads(result, 16, tag, count, scale, smooth, spread)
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
