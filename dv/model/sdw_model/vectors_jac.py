"""Jacobi array vectors

Files written to the vector folder, one packed value a line in hex:

    desc.hex     N_JOBS lines of sdw_job_desc_t, entry 0 first
    tab.hex      N_BANKS lines of sdw_bank_tab_t, bank 0 first (sweeps)
    jac_in.hex   sdw_jac_in_t, B_in lines a job, jobs in order
    jac_out.hex  sdw_eig_beat_t, N lines a job, jobs in order
    size.txt     the array size N the case is written for (16 or 8)

A job's sweep count comes from tab[desc[tag.slot].bank].sweeps.  Cases whose
name ends in _n8 are written for the array at N = 8, with the payload types
unchanged (upper triangle of the 8 x 8 matrix, vector lanes 8 to 15 zero).

The input matrices are real symmetric positive semidefinite (up to rounding)
with the largest diagonal entry between 2^21 and 2^22, as ctx delivers them,
except where a case says otherwise.
"""

import os
import sys

import numpy as np

from . import control, cov, jac, pack, rng, rvt

# Reach the scenario generator and the truth beside the package
MODEL_DIR = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
if MODEL_DIR not in sys.path:
    sys.path.insert(0, MODEL_DIR)

import music  # noqa: E402
import scenario  # noqa: E402

N_JOBS = 4
N_BANKS = 2

CASES = {
    "random_psd": "random PSD matrices, 8 and 4 sweeps",
    "single_source": "single-source covariances from the scenario model, 1 to 4 snapshots",
    "two_source": "two-source covariances from the scenario model",
    "zero_matrix": "all-zero matrix (every block a multiple of the identity)",
    "repeated_eigs": "diagonal matrices with repeated eigenvalues and zero off-diagonal",
    "sweep_counts": "sweep counts 5 and 7 on one matrix and a second matrix",
    "sweep_clamp": "bank sweep counts 2 and 11, limited to 4 and 8",
    "full_scale": "largest diagonal exactly 2^22 and a rank-one matrix at the bound",
    "random_psd_n8": "random PSD 8 x 8 matrices, 8 and 4 sweeps",
    "single_source_n8": "rank-one 8 x 8 matrices and a zero matrix",
    "last_beat_fields": "count, scale, spread and exponent differ on every beat but the last, which sets them",
    "padded_smooth": "smoothed 9x9 matrices padded to 16x16 (rows 9 to 15 zero), coherent paths and random PSD",
}


# Shared table helpers (also used by the order and search writers)

def default_param(threshold_mode=0, threshold=0x352):
    return {"forget_shift": 3, "min_count": 0x100, "age_limit": 0xF4240, "force_acc": 0,
            "src_threshold": threshold_mode, "threshold": threshold, "spread_gain": 0x01A0, "power_min": 0x100,
            "offset_max": 0x800, "coherence_min": 0x8000}


def default_desc(slot, bank, param=None):
    return {"seq": slot, "bank": bank, "epoch": 1, "param": param or default_param(),
            "hdr": {"dev_addr": 0x0000C0DE0000 + slot, "channel": 19, "cte_len": 20, "slot_2us": 0,
                    "timestamp": 1000 * slot}}


def bank_tab(sweeps=8, el_steps=30):
    pos_x, pos_y = scenario.geometry_words()
    table = scenario.bank_map(np.arange(16))
    sub_x, sub_y = control.default_sub_positions()
    return {"sweeps": sweeps, "el_steps": el_steps, "smooth": 0, "sub_x": sub_x, "sub_y": sub_y, "ref_ant": 0,
            "map": [{"valid": valid, "elem": elem} for valid, elem in table],
            "pos_x": pos_x, "pos_y": pos_y, "scale": scenario.scale_words()}


def design_matrix(real_matrix):
    """Scale a float symmetric matrix so its largest diagonal has its leading one at bit 21."""
    top = float(np.max(np.diag(real_matrix)))
    if top <= 0.0:
        return np.zeros(real_matrix.shape, dtype=np.int64), 0
    exponent = int(np.floor(np.log2(top))) - 21
    scaled = np.round(real_matrix * 2.0 ** -exponent).astype(np.int64)
    if np.max(np.diag(scaled)) >= 1 << 22:
        exponent += 1
        scaled = np.round(real_matrix * 2.0 ** -exponent).astype(np.int64)
    return scaled, exponent


def scenario_matrix(generator, n_sources, n_snap, snr_db=None):
    """Real transformed covariance of a scenario packet (design scaling) and its packet."""
    sources = []
    for _ in range(n_sources):
        el, az = scenario.random_direction(generator)
        sources.append(scenario.Source(el, az, float(generator.uniform(0.5, 1.0))))
    cte_len = {1: 6, 2: 10, 3: 14, 4: 20}[n_snap]
    snr = float(generator.uniform(10.0, 30.0)) if snr_db is None else snr_db
    cte = scenario.make_cte(generator, sources, cte_len=cte_len, slot_us=1, snr_db=snr)
    real = music.real_transform(music.covariance(scenario.truth_snapshots(cte)))
    return design_matrix(real)[0], cte


def smooth_matrix(generator, n_paths, n_snap, snr_db=None):
    """Padded smoothed real matrix of a packet with coherent paths, through the cov and rvt models."""
    sources = []
    for _ in range(n_paths):
        el, az = scenario.random_direction(generator)
        sources.append(scenario.Source(el, az, float(generator.uniform(0.5, 1.0))))
    cte_len = {1: 6, 2: 10, 3: 14, 4: 20}[n_snap]
    snr = float(generator.uniform(15.0, 30.0)) if snr_db is None else snr_db
    cte = scenario.make_cte(generator, sources, cte_len=cte_len, slot_us=1, snr_db=snr, coherent=True)
    truth = scenario.truth_snapshots(cte)
    snaps = [[(int(round(truth[e, s].real)), int(round(truth[e, s].imag))) for e in range(16)]
             for s in range(truth.shape[1])]
    mant, exponent = cov.normalize(cov.accumulate(snaps))
    values, _ = rvt.transform(mant, exponent, smooth=1)
    return padded(values), cte


def padded(values):
    """Full symmetric 16x16 matrix from upper-triangle values keyed (row, col)."""
    matrix = np.zeros((16, 16), dtype=np.int64)
    for (row, col), value in values.items():
        matrix[row, col] = value
        matrix[col, row] = value
    return matrix


def random_psd(generator, n, rank=None):
    rank = n if rank is None else rank
    x = generator.standard_normal((n, rank))
    weights = generator.uniform(0.05, 1.0, rank) ** 3
    matrix = (x * weights) @ x.T
    return design_matrix(matrix)[0]


# Writer

def _jobs(case, generator):
    """Return (size, bank sweeps, [(slot, matrix)])."""
    jobs = []
    if case == "random_psd":
        for index in range(6):
            jobs.append((index % N_JOBS, random_psd(generator, 16, rank=None if index % 2 else 4)))
        return 16, (8, 4), jobs
    if case == "single_source":
        for n_snap in (1, 2, 3, 4):
            jobs.append((n_snap % N_JOBS, scenario_matrix(generator, 1, n_snap)[0]))
        return 16, (8, 5), jobs
    if case == "two_source":
        for index in range(4):
            jobs.append((index % N_JOBS, scenario_matrix(generator, 2, 4 if index % 2 else 2)[0]))
        return 16, (8, 6), jobs
    if case == "zero_matrix":
        return 16, (8, 4), [(0, np.zeros((16, 16), dtype=np.int64)), (2, np.zeros((16, 16), dtype=np.int64))]
    if case == "repeated_eigs":
        values = [np.full(16, 1 << 21), np.repeat([3 << 20, 1 << 20, 5, 0], 4),
                  np.array([1 << 21, 1 << 21, 7, 7] * 4), np.arange(16)[::-1] // 2 * (1 << 17)]
        for index, diagonal in enumerate(values):
            jobs.append((index % N_JOBS, np.diag(diagonal).astype(np.int64)))
        return 16, (8, 4), jobs
    if case == "sweep_counts":
        matrix = random_psd(generator, 16)
        return 16, (5, 7), [(slot, matrix) for slot in range(N_JOBS)] + [(0, random_psd(generator, 16))]
    if case == "sweep_clamp":
        matrix = random_psd(generator, 16)
        return 16, (2, 11), [(0, matrix), (2, matrix)]
    if case == "full_scale":
        matrix = random_psd(generator, 16)
        matrix = np.round(matrix * ((1 << 22) / np.max(np.diag(matrix)))).astype(np.int64)
        vector = np.full(16, 1 << 11, dtype=np.int64)
        rank_one = np.outer(vector, vector)
        return 16, (8, 4), [(0, matrix), (2, rank_one)]
    if case == "random_psd_n8":
        for index in range(6):
            jobs.append((index % N_JOBS, random_psd(generator, 8, rank=None if index % 2 else 2)))
        return 8, (8, 4), jobs
    if case == "single_source_n8":
        for index in range(3):
            x = generator.standard_normal(8)
            jobs.append((index % N_JOBS, design_matrix(np.outer(x, x))[0]))
        jobs.append((3, np.zeros((8, 8), dtype=np.int64)))
        return 8, (8, 4), jobs
    if case == "last_beat_fields":
        return 16, (8, 4), [(1, random_psd(generator, 16)), (3, random_psd(generator, 16, rank=2))]
    if case == "padded_smooth":
        nine = np.zeros((16, 16), dtype=np.int64)
        nine[:9, :9] = random_psd(generator, 9)
        for slot, n_paths, n_snap in [(2, 2, 4), (3, 3, 4), (2, 1, 2), (3, 2, 1), (0, 3, 2)]:
            jobs.append((slot, smooth_matrix(generator, n_paths, n_snap)[0]))
        jobs.append((3, nine))
        return 16, (8, 6), jobs
    raise KeyError(case)


def write(case, out_dir, seed="nominal"):
    generator = rng("jac", case, seed)
    size, sweeps, jobs = _jobs(case, generator)
    banks = [bank_tab(sweeps=sweeps[0]), bank_tab(sweeps=sweeps[1])]
    if case == "padded_smooth":
        banks[1]["smooth"] = 1
    descs = [default_desc(slot, 0 if slot < 2 else 1) for slot in range(N_JOBS)]
    in_lines, out_lines = [], []
    for number, (slot, matrix) in enumerate(jobs):
        tag = {"slot": slot, "seq": number % 16}
        count = 0x100 * (1 + number % 4)
        scale = 16384 + number
        spread = (515 * number) % (1 << 16)
        upper = jac.upper_entries(np.asarray(matrix, dtype=np.int64))
        result = jac.solve(upper, banks[descs[slot]["bank"]]["sweeps"], n=size)
        beats = jac.input_payloads(upper, size, tag, count, scale, spread=spread)
        if case == "last_beat_fields":
            for beat in beats[:-1]:
                beat["count"] = int(generator.integers(1 << 16))
                beat["scale"] = int(generator.integers(1 << 16))
                beat["spread"] = int(generator.integers(1 << 16))
                beat["exponent"] = int(generator.integers(-128, 128))
        in_lines += [pack.hex_line("sdw_jac_in_t", beat) for beat in beats]
        out_lines += [pack.hex_line("sdw_eig_beat_t", beat)
                      for beat in jac.output_payloads(result, size, tag, count, scale,
                                                      banks[descs[slot]["bank"]]["smooth"], spread)]
    pack.write_hex(os.path.join(out_dir, "desc.hex"), "sdw_job_desc_t", descs)
    pack.write_hex(os.path.join(out_dir, "tab.hex"), "sdw_bank_tab_t", banks)
    with open(os.path.join(out_dir, "jac_in.hex"), "w") as handle:
        handle.write("\n".join(in_lines) + "\n")
    with open(os.path.join(out_dir, "jac_out.hex"), "w") as handle:
        handle.write("\n".join(out_lines) + "\n")
    with open(os.path.join(out_dir, "size.txt"), "w") as handle:
        handle.write("%d\n" % size)
