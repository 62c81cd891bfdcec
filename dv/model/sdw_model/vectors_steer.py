"""Steer vectors

Files written to the vector folder:

    desc.hex        N_JOBS lines of sdw_job_desc_t, entry 0 first
    tab.hex         N_BANKS lines of sdw_bank_tab_t, bank 0 first
    steer_job.hex   one sdw_steer_job_t a job
    steer_req.hex   "<job> <sdw_steer_req_t>" a point, in request order
    steer_vec.hex   the expected sdw_steer_vec_t of every point, same order

Slots 0 and 1 use bank 0, slots 2 and 3 bank 1.  Every point is checked on
its own, so the testbench may spread the points of a job over both lanes.
"""

import os

from . import pack, rng, steer
from .vectors_jac import bank_tab, default_desc

N_JOBS = 4
EL_MAX = 900
AZ_MAX = 3600

CASES = {
    "random_points": "random points, scales and element positions, no smoothing",
    "octant_edges": "azimuths and elevations on multiples of 45 degrees and one step either side",
    "smooth_points": "random points with smoothing set in both banks",
    "smooth_bank_switch": "jobs alternating between a smoothing bank and a full-array bank",
    "clear_in_flight": "random points in both modes, the testbench clears the pipeline and sends dropped points again",
}


def _positions(generator):
    """Random Q4.12 positions over the whole signed range, to wrap the phases."""
    return ([int(generator.integers(-32768, 32768)) for _ in range(8)],
            [int(generator.integers(-32768, 32768)) for _ in range(8)])


def _random_points(generator, count):
    return [(int(generator.integers(0, EL_MAX + 1)), int(generator.integers(0, AZ_MAX))) for _ in range(count)]


def _edge_points():
    points = []
    for el in (0, 1, 449, 450, 451, 899, 900):
        for centre in range(0, AZ_MAX, 450):
            for az in (centre - 1, centre, centre + 1):
                points.append((el, az % AZ_MAX))
    return points


def _banks(generator, case):
    banks = [bank_tab(), bank_tab()]
    if case in ("random_points", "smooth_points"):
        banks[1]["pos_x"], banks[1]["pos_y"] = _positions(generator)
    if case in ("smooth_points", "smooth_bank_switch", "clear_in_flight"):
        banks[0]["smooth"] = 1
    if case == "smooth_points":
        banks[1]["smooth"] = 1
        banks[1]["sub_x"] = [int(generator.integers(-32768, 32768)) for _ in range(4)]
        banks[1]["sub_y"] = [int(generator.integers(-32768, 32768)) for _ in range(4)]
    return banks


def expected_vector(bank, scale, el, az):
    """cos_psi and sin_psi lanes of one point under the bank's mode."""
    if bank["smooth"]:
        return steer.smooth_vector(el, az, steer.job_constants(scale, bank["sub_x"], bank["sub_y"]))
    return steer.vector(el, az, steer.job_constants(scale, bank["pos_x"], bank["pos_y"]))


def write(case, out_dir, seed="nominal"):
    generator = rng("steer", case, seed)
    banks = _banks(generator, case)
    descs = [default_desc(slot, 0 if slot < 2 else 1) for slot in range(N_JOBS)]

    # Draw the jobs and their points
    jobs = []
    if case == "octant_edges":
        for slot, scale in ((0, 16384), (2, 16384), (1, 65535), (3, 1)):
            jobs.append(({"slot": slot, "scale": scale}, _edge_points()))
    else:
        for number in range(8):
            slot = number % N_JOBS if case != "smooth_bank_switch" else (number % 2) * 2
            scale = int(generator.integers(12000, 21000)) if number % 4 else int(generator.integers(0, 65536))
            jobs.append(({"slot": slot, "scale": scale}, _random_points(generator, 96)))

    # Model every point
    job_lines, req_lines, vec_lines = [], [], []
    for number, (job, points) in enumerate(jobs):
        job_lines.append(pack.hex_line("sdw_steer_job_t", job))
        bank = banks[descs[job["slot"]]["bank"]]
        for index, (el, az) in enumerate(points):
            point = {"info": (number * 97 + index) % 1024, "el": el, "az": az}
            cos_psi, sin_psi = expected_vector(bank, job["scale"], el, az)
            req_lines.append("%d %s" % (number, pack.hex_line("sdw_steer_req_t", point)))
            vec_lines.append(pack.hex_line("sdw_steer_vec_t", {"point": point, "sin_psi": sin_psi,
                                                               "cos_psi": cos_psi}))

    pack.write_hex(os.path.join(out_dir, "desc.hex"), "sdw_job_desc_t", descs)
    pack.write_hex(os.path.join(out_dir, "tab.hex"), "sdw_bank_tab_t", banks)
    for name, lines in (("steer_job.hex", job_lines), ("steer_req.hex", req_lines), ("steer_vec.hex", vec_lines)):
        with open(os.path.join(out_dir, name), "w") as handle:
            handle.write("".join(line + "\n" for line in lines))
