"""Vectors of the rvt unit testbench

Files (names of the rvt unit specification, Unit test vectors): in_beat.hex
(sdw_cov_beat_t), abort.hex (input line numbers in hex before which an abort
is pulsed, or the first line of a matrix cut in the network with bit 31 set), out_beat.hex (sdw_mat_beat_t) and slot_smooth.hex (the smoothing
bit of the bank of each job slot, one line per slot).  Every input matrix is a
cov output (positive semidefinite, diagonal imaginary parts zero).
"""

import os

from . import control, cov, pack, rng, rvt

N = pack.param("N_ELEM")
P_JOBS = pack.param("N_JOBS")

CASES = {
    "random": "eight matrices from random snapshots of random amplitude",
    "carry": "every entry 2^22 (largest diagonal rounded up), T11 diagonal reaches 2^22",
    "all_zero": "the all-zero matrix with exponent -21",
    "extreme_imag": "matrices with large negative and positive imaginary parts (quarter-turn phase ramps)",
    "back_to_back": "sixteen matrices back to back, scenario covariances",
    "abort_mid_matrix": "a matrix cut after nine beats by an abort, then two matrices",
    "smooth_random": "smoothing mode, eight matrices from random snapshots of random amplitude",
    "smooth_carry": "smoothing mode, every entry 2^22, the first diagonal of the 9x9 matrix reaches 2^22",
    "smooth_all_zero": "smoothing mode, the all-zero matrix with exponent -21, then a random one",
    "smooth_extreme_imag": "smoothing mode, large imaginary parts of both signs (quarter-turn phase ramps)",
    "smooth_mode_switch": "sixteen scenario matrices back to back, job slots 1 and 3 smoothing, 0 and 2 not",
    "smooth_abort": "smoothing mode, a matrix cut after nine beats by an abort, then two matrices",
    "abort_in_network": "six of twelve matrices cut by an abort 0 to 40 cycles after their last input beat",
    "smooth_abort_in_network": "smoothing mode, six of twelve matrices cut 0 to 40 cycles after their last input beat",
}

# Marks a matrix that is sent whole and cut inside the add network
NETWORK_CUT = 1 << 31

# Smoothing bit of the bank of job slots 0 to 3
SLOT_MODES = {
    "smooth_random": [1, 1, 1, 1],
    "smooth_carry": [1, 1, 1, 1],
    "smooth_all_zero": [1, 1, 1, 1],
    "smooth_extreme_imag": [1, 1, 1, 1],
    "smooth_mode_switch": [0, 1, 0, 1],
    "smooth_abort": [1, 1, 1, 1],
    "smooth_abort_in_network": [1, 1, 1, 1],
}


def matrix_beats(job, snapshots):
    mant, exponent = cov.normalize(cov.accumulate(snapshots))
    return cov.beats(mant, exponent, control.job_tag(job), len(snapshots))


def random_snaps(generator, count, amplitude):
    return [[(int(generator.integers(-amplitude, amplitude + 1)), int(generator.integers(-amplitude, amplitude + 1)))
             for _ in range(N)] for _ in range(count)]


def ramp_snaps(generator, count, amplitude, turn_sign):
    """Element e rotated by e quarter turns, so R(i, j) has large imaginary parts of both signs."""
    snaps = []
    for _ in range(count):
        base = (int(generator.integers(amplitude // 2, amplitude)), int(generator.integers(-amplitude // 4, amplitude // 4)))
        snap = []
        for elem in range(N):
            i, q = base
            for _ in range((elem * turn_sign) % 4):
                i, q = -q, i
            snap.append((i, q))
        snaps.append(snap)
    return snaps


def scenario_snaps(seed, index):
    """Calibrated snapshots of one scenario packet, rounded to 16 bits (no offset: truth path)."""
    cte, _, _, _ = control.scenario_job("rvt_" + str(seed), index, 0)
    truth = control.scenario_module().truth_snapshots(cte)
    return [[(int(round(truth[e, s].real)), int(round(truth[e, s].imag))) for e in range(N)]
            for s in range(truth.shape[1])]


def build(case, seed):
    """Matrices and cuts of a case; a smoothing case reuses the inputs of its normal-mode twin."""
    generator = rng("rvt", case, seed)
    twin = {"smooth_abort": "abort_mid_matrix", "smooth_mode_switch": "back_to_back",
            "smooth_abort_in_network": "abort_in_network"}
    if case.startswith("smooth_"):
        return build_inputs(twin.get(case, case[len("smooth_"):]), generator, seed)
    return build_inputs(case, generator, seed)


def build_inputs(case, generator, seed):
    matrices = []
    cut = {}
    if case == "random":
        for job in range(8):
            amplitude = int(2 ** generator.uniform(1, 15))
            matrices.append(matrix_beats(job, random_snaps(generator, int(generator.integers(1, 5)), amplitude)))
    elif case == "carry":
        same = [[(32767, 32767)] * N, [(362, 5)] * N]
        matrices.append(matrix_beats(0, same))
        matrices.append(matrix_beats(1, [[(-32767, 32767)] * N, [(-362, -5)] * N]))
    elif case == "all_zero":
        matrices.append(matrix_beats(0, [[(0, 0)] * N]))
        matrices.append(matrix_beats(1, random_snaps(generator, 2, 9000)))
    elif case == "extreme_imag":
        for job in range(6):
            matrices.append(matrix_beats(job, ramp_snaps(generator, 1 + job % 4, 30000, 1 if job % 2 else -1)))
    elif case == "back_to_back":
        for job in range(16):
            matrices.append(matrix_beats(job, scenario_snaps(seed, job)))
    elif case == "abort_mid_matrix":
        matrices.append(matrix_beats(0, random_snaps(generator, 3, 12000)))
        matrices.append(matrix_beats(1, random_snaps(generator, 2, 700)))
        cut[1] = 9
        matrices.append(matrix_beats(2, random_snaps(generator, 4, 30000)))
        matrices.append(matrix_beats(3, random_snaps(generator, 1, 5)))
    elif case == "abort_in_network":
        for job in range(12):
            matrices.append(matrix_beats(job, random_snaps(generator, int(generator.integers(1, 5)), 20000)))
        for index in (1, 3, 4, 6, 8, 9):
            cut[index] = "network"
    else:
        raise KeyError(case)
    return matrices, cut


def write(case, out_dir, seed):
    matrices, cut = build(case, seed)
    slot_modes = SLOT_MODES.get(case, [0] * P_JOBS)
    stream = []
    aborts = []
    out = []
    for index, beats in enumerate(matrices):
        if cut.get(index) == "network":
            # Expect every beat, since the testbench skips those the abort drops
            aborts.append(len(stream) | NETWORK_CUT)
        elif index in cut:
            stream.extend(beats[:cut[index]])
            aborts.append(len(stream))
            continue
        stream.extend(beats)
        out.extend(rvt.run(beats, slot_modes[beats[-1]["tag"]["slot"]]))
    pack.write_hex(os.path.join(out_dir, "in_beat.hex"), "sdw_cov_beat_t", stream)
    pack.write_hex(os.path.join(out_dir, "out_beat.hex"), "sdw_mat_beat_t", out)
    with open(os.path.join(out_dir, "abort.hex"), "w") as handle:
        for line in aborts:
            handle.write("%x\n" % line)
    with open(os.path.join(out_dir, "slot_smooth.hex"), "w") as handle:
        for mode in slot_modes:
            handle.write("%x\n" % mode)
