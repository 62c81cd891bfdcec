"""Vectors of the N = 8 layout top

Files written to the vector folder, one beat a line in hex:

    jac8_in.txt   eight 24-bit lanes of an input beat, lane 0 in the low bits
    jac8_out.txt  col, sweeps, eigval and the eight 24-bit vector entries of an output beat
    jac8.txt      job count, the sweep count every job is sent with and the case name

Every job is an 8 x 8 random PSD matrix solved by the model at one sweep
count, so a job that follows a reset must decode to the same eigenpairs.
"""

import os

import numpy as np

from . import jac, pack, rng
from .vectors_jac import random_psd

N = 8
SWEEPS = 6
JOBS = 8

CASES = {
    "layout_reset": "resets at power-up, with a job in the array, with output beats pending and inside a job's "
                    "input, a beat offered through each reset and one offered in the first cycle after it",
    "reset_mid_matrix": "resets after two and after four of the five input beats of a matrix and while an "
                        "eigenpair is taken, each followed by another matrix, nothing out of a cut matrix",
}

MANT_W = pack.param("MANT_W")
EIGVAL_W = pack.param("EIGVAL_W")
EIGVEC_W = pack.param("EIGVEC_W")


def lanes_word(values, width):
    word = 0
    for lane, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (width * lane)
    return word


def write(case, out_dir, seed="nominal"):
    if case not in CASES:
        raise KeyError(case)
    generator = rng("jac8", case, seed)
    in_lines, out_lines = [], []
    for number in range(JOBS):
        matrix = random_psd(generator, N, rank=None if number % 2 else 3)
        upper = jac.upper_entries(np.asarray(matrix, dtype=np.int64))
        sweeps, eigvals, vecs = jac.solve(upper, SWEEPS, n=N)
        for beat in range(jac.input_beats(N)):
            lanes = [upper[8 * beat + lane] if 8 * beat + lane < len(upper) else 0 for lane in range(8)]
            in_lines.append("%048x" % lanes_word(lanes, MANT_W))
        for col in range(N):
            out_lines.append("%x %x %08x %048x" % (col, sweeps, eigvals[col] & ((1 << EIGVAL_W) - 1),
                                                   lanes_word(vecs[col], EIGVEC_W)))
    with open(os.path.join(out_dir, "jac8_in.txt"), "w") as handle:
        handle.write("\n".join(in_lines) + "\n")
    with open(os.path.join(out_dir, "jac8_out.txt"), "w") as handle:
        handle.write("\n".join(out_lines) + "\n")
    with open(os.path.join(out_dir, "jac8.txt"), "w") as handle:
        handle.write("%d %d %s\n" % (JOBS, SWEEPS, case))
    print("jac8 %s: %d jobs of %d beats at %d sweeps" % (case, JOBS, jac.input_beats(N), SWEEPS))
