"""Search vectors"""

import os

import numpy as np

from . import jac, order, pack, rng, search, steer, vectors_search_worst
from .vectors_jac import bank_tab, default_desc, music, scenario, scenario_matrix

N_JOBS = 4

CASES = {
    "one_source": "one source at random directions, 10 to 30 dB",
    "two_sources": "three pairs about 25 degrees apart at 20 dB and three random pairs",
    "three_sources": "three sources at random directions",
    "az_wrap": "azimuth crossing 0/360 and 180",
    "zenith_sweep": "elevation 0 to 3 degrees at eight azimuths",
    "full_fov": "sources near the horizon and on grid points with the full field of view",
    "fov_limited": "field of view of 10 and 1 steps, sources inside and outside",
    "no_source": "D = 0 payloads between solved jobs",
    "el_steps_clamp": "bank field of view 0 and 31, limited to 1 and 30",
    "chain_from_jac": "subspaces from the bit-true Jacobi and order models, 1 to 3 sources",
    "few_minima": "D = 3 near zenith with a field of view of 1 and 2 steps, fewer minima than D",
    "horizon_sweep": "elevation 87 to 90 degrees at four azimuths, the last coarse row and the zoom limit",
    "tied_minima": "two equal sources at opposite azimuths: the best refined points have exactly equal cost",
    "tied_coarse_minima": "sources mirrored about azimuth 0: coarse minima of exactly equal cost in other columns",
    "smooth_one_source": "smoothing mode, one source at random directions, 10 to 30 dB",
    "smooth_two_sources": "smoothing mode, two coherent paths about 25 degrees apart and two random pairs",
    "smooth_three_sources": "smoothing mode, three coherent paths at random directions",
    "smooth_az_wrap": "smoothing mode, azimuth crossing 0/360 and 180",
    "smooth_zenith": "smoothing mode, elevation 0 to 3 degrees at four azimuths",
    "smooth_mixed": "bank 0 in smoothing mode and bank 1 not, one and two sources on every slot",
}

WALK_CASES = {
    "walk_border": "two coherent paths, smoothing, zoom windows re-centred on a border best point",
    "walk_zenith": "one source within 0.8 degree of zenith, a re-centred window across the zenith",
    "walk_az_wrap": "one source within 8 degrees of azimuth 0, a re-centred window across azimuth 0",
    "walk_el_limit": "one source within 8 degrees of the horizon, a re-centred window at the elevation limit",
    "walk_dropped": "two coherent paths, smoothing, a refined point dropped as close to a better one",
    "walk_separation": "two sources 4 to 7 degrees apart, two refined points about the minimum separation apart",
    "walk_one_cell": "two sources inside one coarse cell, 1 to 2 degrees apart",
    "walk_into_other": "a zoom that walked from its own minimum onto another candidate's point",
    "walk_cycle_bound": "the jobs with the most zoom points of 24 draws of two and three sources",
    "walk_el_scaled": "two coherent paths near the horizon, a re-centred zoom 1 window of scaled elevation step "
                      "that found a lower point",
    "walk_part_step": "three sources above 60 degrees at 10 dB, a scaled window that stops part of a step "
                      "below its limit",
    "merged_valleys": "two coherent paths 25 degrees apart, one above 75 degrees, no coarse minimum within "
                      "3 degrees of a path that a reported peak finds",
}
CASES.update(WALK_CASES)
CASES.update(vectors_search_worst.CASES)

SMOOTH_BANKS = {
    "smooth_one_source": (1, 1),
    "smooth_two_sources": (1, 1),
    "smooth_three_sources": (1, 1),
    "smooth_az_wrap": (1, 1),
    "smooth_zenith": (1, 1),
    "smooth_mixed": (1, 0),
    "walk_border": (1, 1),
    "walk_zenith": (1, 0),
    "walk_az_wrap": (1, 0),
    "walk_el_limit": (1, 0),
    "walk_dropped": (1, 1),
    "walk_into_other": (1, 1),
    "walk_cycle_bound": (1, 1),
    "walk_el_scaled": (1, 1),
    "merged_valleys": (1, 1),
    "walk_part_step": (1, 1),
}
STAND_IN = "_stand_in"
for _name in list(SMOOTH_BANKS):
    CASES[_name + STAND_IN] = CASES[_name] + ", steer stand-in"


def subspace(generator, sources, snr_db, tag, channel=None, n_src=None, noiseless=False, smooth=0):
    cte = scenario.make_cte(generator, [scenario.Source(el, az, power) for el, az, power in sources],
                            channel=channel, snr_db=snr_db, noiseless=noiseless, coherent=bool(smooth))
    real = music.real_transform(music.covariance(scenario.truth_snapshots(cte)), smooth=bool(smooth))
    d = len(sources) if n_src is None else n_src
    vectors, _ = music.signal_subspace(real, max(d, 1))
    vec = []
    for src in range(3):
        if src < d:
            entries = [int(x) for x in np.round(vectors[:, src] * 65536.0)]
            vec.append(order.steering_lanes(entries + [0] * (16 - len(entries)), smooth))
        else:
            vec.append([0] * 16)
    quality = {name: int(generator.integers(-32768, 32768))
               for name in ("log2_lmax", "log2_lnext", "log2_noise", "mdl_margin")}
    return {"tag": tag, "n_src": d, "smooth": int(smooth), "scale": scenario.scale_words()[cte.channel], "quality": quality,
            "vec": vec}


def chain_subspaces(generator):
    """Subspace payloads of scenario packets run through the Jacobi and order models."""
    plan = [(1, 4), (1, 1), (2, 4), (2, 2), (3, 4), (1, 3)]
    packets = [scenario_matrix(generator, n_sources, n_snap) + (n_snap,) for n_sources, n_snap in plan]
    results = jac.solve_batch([jac.upper_entries(matrix) for matrix, _, _ in packets], 8)
    subs = []
    for number, ((_, cte, n_snap), result) in enumerate(zip(packets, results)):
        tag = {"slot": number % N_JOBS, "seq": number % 16}
        beats = jac.output_payloads(result, 16, tag, 0x100 * n_snap, scenario.scale_words()[cte.channel])
        subs.append(order.run(beats, 0, 0x352)[0])
    return subs


def _jobs(case, generator):
    """Return (bank 1 el_steps, bank 0 el_steps, [(slot, sources, snr, n_src)])."""
    def direction():
        return scenario.random_direction(generator)

    jobs = []
    if case == "one_source":
        for index in range(8):
            el, az = direction()
            jobs.append((index % N_JOBS, [(el, az, 1.0)], float(generator.uniform(10, 30)), None))
        return 30, 30, jobs
    if case == "two_sources":
        for index in range(6):
            el, az = direction()
            if index < 3:
                other = (min(90.0, el + 12.5) if el < 60 else el - 12.5, (az + 25.0 / max(np.sin(np.radians(el)), 0.3)) % 360)
                jobs.append((index % N_JOBS, [(el, az, 1.0), (other[0], other[1], 1.0)], 20.0, None))
            else:
                jobs.append((index % N_JOBS, [(el, az, 1.0), direction() + (0.5,)], 25.0, None))
        return 30, 30, jobs
    if case == "three_sources":
        for index in range(4):
            jobs.append((index % N_JOBS, [direction() + (1.0,), direction() + (0.7,), direction() + (0.5,)], 25.0, None))
        return 30, 30, jobs
    if case == "az_wrap":
        for index, (el, az) in enumerate([(45.0, 359.2), (45.0, 0.3), (70.0, 0.0), (20.0, 359.95), (60.0, 179.9),
                                          (60.0, 180.1), (85.0, 358.5), (30.0, 1.4)]):
            jobs.append((index % 2, [(el, az, 1.0)], 25.0, None))
        return 30, 30, jobs
    if case == "zenith_sweep":
        index = 0
        for el in np.arange(0.0, 3.01, 0.5):
            for az in np.arange(0.0, 360.0, 45.0) + 10.0:
                jobs.append((index % 2, [(float(el), float(az), 1.0)], 30.0, None))
                index += 1
        return 30, 30, jobs
    if case == "full_fov":
        for index, (el, az) in enumerate([(90.0, 0.0), (89.0, 123.4), (87.0, 270.0), (84.9, 45.6), (3.0, 0.0),
                                          (45.0, 90.0)]):
            jobs.append((index % N_JOBS, [(el, az, 1.0)], 30.0, None))
        return 30, 30, jobs
    if case == "fov_limited":
        for index, (el, az) in enumerate([(20.0, 33.0), (40.0, 200.0), (29.0, 300.0), (10.0, 100.0)]):
            jobs.append((2 + index % 2, [(el, az, 1.0)], 25.0, None))
        for index, (el, az) in enumerate([(2.0, 10.0), (40.0, 200.0), (2.0, 250.0)]):
            jobs.append((index % 2, [(el, az, 1.0)], 25.0, None))
        return 10, 1, jobs
    if case == "no_source":
        el, az = direction()
        jobs = [(0, [(el, az, 1.0)], 20.0, 0), (1, [(el, az, 1.0)], 20.0, None), (2, [(30.0, 30.0, 1.0)], 20.0, 0)]
        return 30, 30, jobs
    if case in ("chain_from_jac", "tied_minima", "tied_coarse_minima") or case in vectors_search_worst.CASES:
        return 30, 30, []
    if case == "horizon_sweep":
        index = 0
        for el in np.arange(87.0, 90.01, 0.25):
            for az in (0.0, 90.0, 200.5, 324.0):
                jobs.append((index % 2, [(float(el), az, 1.0)], 30.0, None))
                index += 1
        return 30, 30, jobs
    if case == "few_minima":
        for index in range(8):
            sources = [(float(generator.uniform(0, 5)), float(generator.uniform(0, 360)), 1.0) for _ in range(3)]
            jobs.append((index % N_JOBS, sources, 30.0, None))
        return 2, 1, jobs
    if case == "smooth_one_source":
        for index in range(8):
            jobs.append((index % N_JOBS, [direction() + (1.0,)], float(generator.uniform(10, 30)), None))
        return 30, 30, jobs
    if case == "smooth_two_sources":
        for index in range(4):
            el, az = direction()
            if index < 2:
                other = (min(90.0, el + 12.5) if el < 60 else el - 12.5, (az + 25.0 / max(np.sin(np.radians(el)), 0.3)) % 360)
                jobs.append((index % N_JOBS, [(el, az, 1.0), (other[0], other[1], 1.0)], 25.0, None))
            else:
                jobs.append((index % N_JOBS, [(el, az, 1.0), direction() + (0.5,)], 25.0, None))
        return 30, 30, jobs
    if case == "smooth_three_sources":
        for index in range(4):
            jobs.append((index % N_JOBS, [direction() + (1.0,), direction() + (0.7,), direction() + (0.5,)], 30.0, None))
        return 30, 30, jobs
    if case == "smooth_az_wrap":
        for index, (el, az) in enumerate([(45.0, 359.2), (45.0, 0.3), (70.0, 0.0), (20.0, 359.95), (60.0, 179.9),
                                          (60.0, 180.1), (85.0, 358.5), (30.0, 1.4)]):
            jobs.append((index % 2, [(el, az, 1.0)], 25.0, None))
        return 30, 30, jobs
    if case == "smooth_zenith":
        index = 0
        for el in np.arange(0.0, 3.01, 0.5):
            for az in (10.0, 100.0, 190.0, 280.0):
                jobs.append((index % 2, [(float(el), az, 1.0)], 30.0, None))
                index += 1
        return 30, 30, jobs
    if case == "smooth_mixed":
        for index in range(8):
            sources = [direction() + (1.0,)] if index % 2 == 0 else [direction() + (1.0,), direction() + (0.6,)]
            jobs.append((index % N_JOBS, sources, 25.0, None))
        return 20, 30, jobs
    if case == "el_steps_clamp":
        for index, (el, az) in enumerate([(2.0, 77.0), (50.0, 10.0), (88.0, 300.0)]):
            jobs.append((index % 2 * 2, [(el, az, 1.0)], 25.0, None))
        return 0, 31, jobs
    if case in WALK_CASES:
        return 30, 30, jobs
    raise KeyError(case)


# Minima of exactly equal cost

TIE_WANTED = (4, 4)
TIE_DRAWS = 120


def exact_subspace(sources, d, tag, channel):
    """Subspace of the exact covariance of uncorrelated sources (el, az, power), rounded to 16 fraction bits."""
    scale = scenario.channel_scale(channel)
    matrix = np.zeros((16, 16), dtype=complex)
    for el, az, power in sources:
        vector = scenario.steering(el, az, scale)
        matrix += power * np.outer(vector, vector.conj())
    vectors, _ = music.signal_subspace(music.real_transform(matrix), d)
    vec = [order.steering_lanes([int(x) for x in np.round(vectors[:, src] * 65536.0)], 0) if src < d else [0] * 16
           for src in range(3)]
    quality = {name: 0x100 * (number + 1) for number, name in
               enumerate(("log2_lmax", "log2_lnext", "log2_noise", "mdl_margin"))}
    return {"tag": tag, "n_src": d, "smooth": 0, "scale": scenario.scale_words()[channel], "quality": quality,
            "vec": vec}


def opposite_pair_subspace(el, az, d, tag, channel):
    """Subspace of two equal sources at (el, az) and (el, az + 180), or None if an eigenvector mixes cos and sin."""
    sub = exact_subspace([(el, az, 1.0), (el, (az + 180.0) % 360.0, 1.0)], d, tag, channel)
    if any(any(entries[:8]) and any(entries[8:]) for entries in sub["vec"]):
        return None
    return sub


def tie_decides(sub, bank):
    """True when the two best refined points tie and the result changes if the tie went the other way."""
    trace = []
    result, _ = search.run(sub, bank["el_steps"], bank["pos_x"], bank["pos_y"], trace=trace)
    refined = sorted((item["zoom2"][2], item["rank"], item["zoom2"]) for item in trace if "rank" in item)
    if len(refined) < 3 or refined[0][0] != refined[1][0] or refined[1][0] == refined[2][0]:
        return False

    # Rank the tied pair the other way and compare the reported peaks
    swapped = [(cost, -rank, point) for cost, rank, point in refined[:2]] + refined[2:]
    kept, _ = search.rank_points(swapped)
    n_src = min(sub["n_src"], len(kept))
    other = [(point[0], point[1]) for point in kept[:n_src]]
    return n_src == result["n_src"] and other != [(peak["el"], peak["az"]) for peak in result["peak"][:n_src]]


def reversed_coarse_peaks(sub, bank):
    """Reported (el, az) when equal coarse costs are ranked by the higher raster index first."""
    constants = steer.job_constants(sub["scale"], bank["pos_x"], bank["pos_y"])
    rows = search.field_rows(bank["el_steps"])
    grid = search.coarse_scan(sub["vec"], constants, rows)
    minima = sorted(search.local_minima(grid, rows), key=lambda index: (grid[index], -index))[:search.MAX_SRC]
    row_one = min(range(1, 1 + search.ROW), key=lambda index: (grid[index], index))
    limit = search.el_limit(rows)
    refined = []
    for rank, index in enumerate(minima):
        centre = (15, search.point_of(row_one)[1]) if index == 0 else search.point_of(index)
        _, second = search.refine(sub["vec"], constants, centre, limit, windows=([], []))
        refined.append((second[2], rank, second))
    kept, _ = search.rank_points(refined)
    return [point[:2] for point in kept[:min(sub["n_src"], len(kept))]]


def coarse_tie_decides(sub, bank):
    """True when two of the first four coarse minima tie and the result changes with the tie reversed."""
    result, grid = search.run(sub, bank["el_steps"], bank["pos_x"], bank["pos_y"])
    costs = [grid[index] for index in search.local_minima(grid, search.field_rows(bank["el_steps"]))[:4]]
    if len(set(costs)) == len(costs):
        return False
    peaks = [(peak["el"], peak["az"]) for peak in result["peak"][:result["n_src"]]]
    return peaks != reversed_coarse_peaks(sub, bank)


def mirrored_sources(generator, kind):
    """Sources symmetric about azimuth 0: one on the axis and a pair, or two on the axis and a weaker pair."""
    def elevation():
        return round(float(generator.uniform(10.0, 80.0)), 1)

    if kind == 0:
        el, az = elevation(), round(float(generator.uniform(5.0, 175.0)), 1)
        return [(elevation(), 0.0, 1.0), (el, az, 0.8), (el, 360.0 - az, 0.8)]
    el, az = elevation(), round(float(generator.uniform(20.0, 160.0)), 1)
    return [(elevation(), 0.0, 1.0), (elevation(), 180.0, 0.9), (el, az, 0.4), (el, 360.0 - az, 0.4)]


def coarse_tied_subspaces(generator, banks, descs):
    """D = 3 jobs of both mirrored kinds whose coarse tie decides the result, each checked in the model."""
    found = []
    for kind in (0, 1):
        kept = 0
        for _ in range(TIE_DRAWS):
            slot = len(found) % N_JOBS
            sub = exact_subspace(mirrored_sources(generator, kind), 3, {"slot": slot, "seq": len(found) % 16},
                                 int(generator.integers(40)))
            if not coarse_tie_decides(sub, banks[descs[slot]["bank"]]):
                continue
            found.append(sub)
            kept += 1
            if kept == TIE_WANTED[kind]:
                break
        if kept < TIE_WANTED[kind]:
            raise RuntimeError("search case tied_coarse_minima: %d of %d jobs of kind %d in %d draws"
                               % (kept, TIE_WANTED[kind], kind, TIE_DRAWS))
    return found


def tied_subspaces(generator, banks, descs):
    """Jobs of one and two sources whose best refined points tie, each checked in the model."""
    found = []
    for d, wanted in zip((2, 1), TIE_WANTED):
        kept = 0
        for _ in range(TIE_DRAWS):
            el = round(float(generator.uniform(10.0, 80.0)), 1)
            az = round(float(generator.uniform(0.0, 180.0)), 1)
            channel = int(generator.integers(40))
            slot = len(found) % N_JOBS
            sub = opposite_pair_subspace(el, az, d, {"slot": slot, "seq": len(found) % 16}, channel)
            if sub is None or not tie_decides(sub, banks[descs[slot]["bank"]]):
                continue
            found.append(sub)
            kept += 1
            if kept == wanted:
                break
        if kept < wanted:
            raise RuntimeError("search case tied_minima: %d of %d jobs with D = %d in %d draws"
                               % (kept, wanted, d, TIE_DRAWS))
    return found


# Zoom behaviour of one job

def separation_gap(first, second):
    """The larger of the elevation and azimuth gaps that the close test of search compares with SEPARATION."""
    az_gap = abs(first[1] - second[1])
    az_gap = min(az_gap, 3600 - az_gap)
    if max(first[0], second[0]) <= search.SEPARATION:
        az_gap = 0
    return max(abs(first[0] - second[0]), az_gap)


def walk_summary(trace, el_steps, result):
    """What the zooms of one job did, from the trace of search.run.

    The window flags count only the re-centred windows of candidates whose
    refined point is a reported peak.  ``lower`` is set for those that found
    a lower point, so that the result differs from a zoom of one window.
    """
    limit = search.el_limit(search.field_rows(el_steps))
    reported = [(peak["el"], peak["az"]) for peak in result["peak"][:result["n_src"]]]
    info = {"points": 0, "recentred": False, "lower": False, "zenith": False, "wrap": False, "limit": False,
            "scaled": False, "part_step": False, "minima": [],
            "dropped": [], "refined": [], "starts": {}, "walks": [0, 0]}
    for item in trace:
        if "dropped" in item:
            info["dropped"].append((item["dropped"], item["point"]))
            continue
        info["refined"].append(item["zoom2"])
        info["minima"].append(search.point_of(item["minimum"]))
        info["starts"][item["rank"]] = search.point_of(item["minimum"])
        shown = item["zoom2"][:2] in reported
        for stage, key in enumerate(("windows1", "windows2")):
            windows = item[key]
            info["points"] += sum(window[2] for window in windows)
            info["walks"][stage] = max(info["walks"][stage], len(windows) - 1)
            step = search.ZOOM_STEPS[stage]
            for before, (el_c, az_c, _, best_el, best_az, el_step) in zip(windows, windows[1:]) if shown else ():
                lower = (best_el, best_az) != before[3:5]
                info["recentred"] = True
                info["lower"] |= lower
                info["zenith"] |= lower and el_c - search.HALF * el_step < 0
                info["wrap"] |= az_c - search.HALF * step < 0 or az_c + search.HALF * step >= 3600
                info["limit"] |= el_c + el_step > limit - search.HALF * el_step
                info["scaled"] |= lower and el_step > step
                info["part_step"] |= el_c + el_step > limit - search.HALF * el_step and \
                    el_c != limit - search.HALF * el_step
    return info


def walked_into_other(info):
    """A dropped point whose zoom started more than the separation away from the point that dropped it."""
    for rank, point in info["dropped"]:
        for other in info["refined"]:
            if other != point and separation_gap(point, other) <= search.SEPARATION and \
                    separation_gap(info["starts"][rank], other) > search.SEPARATION:
                return True
    return False


def near_separation(info):
    gaps = [separation_gap(first, second) for number, first in enumerate(info["refined"])
            for second in info["refined"][number + 1:]]
    return any(abs(gap - search.SEPARATION) <= 15 for gap in gaps)


def degrees_apart(first, second):
    """Great-circle distance in degrees of two (el, az) in degrees."""
    return music.angular_distance(first[0], first[1], second[0], second[1])


def pair_apart(generator, separation, high):
    """Two directions `separation` degrees apart, the first at `high` degrees of elevation or more."""
    while True:
        el = float(generator.uniform(high, 89.0))
        az = float(generator.uniform(0.0, 360.0))
        bearing = float(generator.uniform(0.0, 2.0 * np.pi))
        point = np.array([np.sin(np.radians(el)) * np.cos(np.radians(az)),
                          np.sin(np.radians(el)) * np.sin(np.radians(az)), np.cos(np.radians(el))])
        east = np.cross([0.0, 0.0, 1.0], point)
        east /= np.linalg.norm(east)
        north = np.cross(point, east)
        turn = np.radians(separation)
        other = np.cos(turn) * point + np.sin(turn) * (np.cos(bearing) * east + np.sin(bearing) * north)
        if other[2] >= 0.0:
            second = (float(np.degrees(np.arccos(min(1.0, other[2])))),
                      float(np.degrees(np.arctan2(other[1], other[0]))) % 360.0)
            return [(el, az, 1.0), (second[0], second[1], 1.0)]


def merged_valley(info):
    """A path with no kept coarse minimum within 3 degrees that a reported peak finds within 1 degree."""
    minima = [(el / 10.0, az / 10.0) for el, az in info["minima"]]
    for source in info["sources"]:
        if any(degrees_apart(source[:2], point) <= 3.0 for point in minima):
            continue
        if any(degrees_apart(source[:2], peak) <= 1.0 for peak in info["reported"]):
            return True
    return False


def two_paths(generator):
    el = float(generator.uniform(40.0, 85.0))
    az = float(generator.uniform(0.0, 360.0))
    other = (max(0.0, el - 25.0 * float(generator.uniform(0.2, 1.0))), (az + float(generator.uniform(-30, 30))) % 360)
    return [(el, az, 1.0), (other[0], other[1], 1.0)]


def _walk_draw(case, generator, bank):
    """(sources, snr) of one draw of a walk case."""
    if case in ("walk_border", "walk_dropped", "walk_into_other"):
        return two_paths(generator), 20.0
    if case == "walk_zenith":
        return [(float(generator.uniform(0.0, 0.8)), float(generator.uniform(0.0, 360.0)), 1.0)], 25.0
    if case == "walk_az_wrap":
        return [(float(generator.uniform(20.0, 80.0)), float(generator.uniform(-8.0, 8.0)) % 360.0, 1.0)], 25.0
    if case == "walk_el_limit":
        return [(float(generator.uniform(82.0, 90.0)), float(generator.uniform(0.0, 360.0)), 1.0)], 25.0
    if case == "walk_separation":
        el = float(generator.uniform(20.0, 70.0))
        az = float(generator.uniform(0.0, 360.0))
        gap = float(generator.uniform(4.0, 7.0))
        bearing = float(generator.uniform(0.0, 2.0 * np.pi))
        other = (el + gap * np.cos(bearing), (az + gap * np.sin(bearing) / np.sin(np.radians(el))) % 360.0)
        return [(el, az, 1.0), (float(other[0]), float(other[1]), 1.0)], 30.0
    if case == "walk_one_cell":
        el = 3.0 * int(generator.integers(3, 28)) + float(generator.uniform(0.3, 1.2))
        az = 3.0 * int(generator.integers(0, 120)) + float(generator.uniform(0.3, 1.2))
        return [(el, az, 1.0), (el + float(generator.uniform(0.5, 1.4)), az + float(generator.uniform(0.5, 1.4)),
                                1.0)], 30.0
    if case == "walk_el_scaled":
        return pair_apart(generator, float(generator.uniform(10.0, 25.0)), 65.0), 20.0
    if case == "walk_part_step":
        return [(float(generator.uniform(60.0, 90.0)), float(generator.uniform(0.0, 360.0)), 1.0)
                for _ in range(3)], 10.0
    if case == "merged_valleys":
        return pair_apart(generator, 25.0, 75.0), 30.0
    if case == "walk_cycle_bound":
        if generator.integers(0, 2):
            return two_paths(generator), 15.0
        return [(float(generator.uniform(0.0, 90.0)), float(generator.uniform(0.0, 360.0)), 1.0)
                for _ in range(3)], 15.0
    raise KeyError(case)


WALK_KEEP = {
    "walk_border": lambda info: info["lower"],
    "walk_zenith": lambda info: info["zenith"],
    "walk_az_wrap": lambda info: info["wrap"],
    "walk_el_limit": lambda info: info["limit"],
    "walk_dropped": lambda info: bool(info["dropped"]),
    "walk_separation": near_separation,
    "walk_one_cell": lambda info: True,
    "walk_into_other": walked_into_other,
    "walk_el_scaled": lambda info: info["scaled"],
    "walk_part_step": lambda info: info["part_step"],
    "merged_valleys": merged_valley,
}
WALK_WANTED = 4
WALK_DRAWS = {"walk_el_limit": 80, "walk_part_step": 320}
BOUND_DRAWS = 24
WALK_SLOTS = (0, 2, 1, 3)


def walk_subspaces(case, generator, banks, descs):
    """Subspaces of a walk case, each checked against the model's trace."""
    found = []
    draws = BOUND_DRAWS if case == "walk_cycle_bound" else WALK_DRAWS.get(case, 40)
    for number in range(draws):
        slot = WALK_SLOTS[len(found) % len(WALK_SLOTS)] if case != "walk_cycle_bound" else WALK_SLOTS[number % 4]
        bank = banks[descs[slot]["bank"]]
        sources, snr = _walk_draw(case, generator, bank)
        sub = subspace(generator, sources, snr, {"slot": slot, "seq": number % 16}, smooth=bank["smooth"])
        trace = []
        result, _ = search.run(sub, bank["el_steps"], bank["pos_x"], bank["pos_y"], trace=trace,
                               sub_x=bank["sub_x"], sub_y=bank["sub_y"])
        info = walk_summary(trace, bank["el_steps"], result)
        info["sources"] = sources
        info["reported"] = [(peak["el"] / 10.0, peak["az"] / 10.0) for peak in result["peak"][:result["n_src"]]]
        if case == "walk_cycle_bound":
            found.append((info["points"], number, sub))
        elif WALK_KEEP[case](info):
            found.append(sub)
            if len(found) == WALK_WANTED:
                return found
    if case == "walk_cycle_bound":
        chosen = sorted(found, key=lambda item: (-item[0], item[1]))[:WALK_WANTED]
        return [sub for _, _, sub in sorted(chosen, key=lambda item: item[1])]
    raise RuntimeError("search case %s: %d of %d jobs found in %d draws" % (case, len(found), WALK_WANTED, draws))


def steer_view(bank):
    """The bank as steer sees it in a stand-in case: smoothing cleared, subarray positions in lanes 0 to 3."""
    view = dict(bank)
    if bank["smooth"]:
        view["smooth"] = 0
        view["pos_x"] = list(bank["sub_x"]) + list(bank["pos_x"][len(bank["sub_x"]):])
        view["pos_y"] = list(bank["sub_y"]) + list(bank["pos_y"][len(bank["sub_y"]):])
    return view


def write(case, out_dir, seed="nominal"):
    stand_in = case.endswith(STAND_IN)
    if stand_in:
        case = case[:-len(STAND_IN)]
    generator = rng("search", case, seed)
    steps_b, steps_a, jobs = _jobs(case, generator)
    banks = [bank_tab(el_steps=steps_a), bank_tab(el_steps=steps_b)]
    for bank, smooth in zip(banks, SMOOTH_BANKS.get(case, (0, 0))):
        bank["smooth"] = smooth
    descs = [default_desc(slot, 0 if slot < 2 else 1) for slot in range(N_JOBS)]
    if case == "chain_from_jac":
        subs = chain_subspaces(generator)
    elif case in WALK_CASES:
        subs = walk_subspaces(case, generator, banks, descs)
    elif case == "tied_minima":
        subs = tied_subspaces(generator, banks, descs)
    elif case == "tied_coarse_minima":
        subs = coarse_tied_subspaces(generator, banks, descs)
    elif case in vectors_search_worst.CASES:
        subs = vectors_search_worst.subspaces(case, banks, descs)
    else:
        subs = [subspace(generator, sources, snr, {"slot": slot, "seq": number % 16}, n_src=n_src,
                         smooth=banks[descs[slot]["bank"]]["smooth"])
                for number, (slot, sources, snr, n_src) in enumerate(jobs)]
    in_lines, out_lines, cost_lines = [], [], []
    for sub in subs:
        slot = sub["tag"]["slot"]
        bank = banks[descs[slot]["bank"]]
        result, grid = search.run(sub, bank["el_steps"], bank["pos_x"], bank["pos_y"], sub_x=bank["sub_x"],
                                  sub_y=bank["sub_y"])
        in_lines.append(pack.hex_line("sdw_subspace_t", sub))
        out_lines.append(pack.hex_line("sdw_result_t", result))
        if grid is not None:
            cost_lines += ["%08x" % search.to_word(cost) for cost in grid]
    pack.write_hex(os.path.join(out_dir, "desc.hex"), "sdw_job_desc_t", descs)
    pack.write_hex(os.path.join(out_dir, "tab.hex"), "sdw_bank_tab_t", banks)
    pack.write_hex(os.path.join(out_dir, "steer_tab.hex"), "sdw_bank_tab_t",
                   [steer_view(bank) for bank in banks] if stand_in else banks)
    for name, lines in (("search_in.hex", in_lines), ("search_out.hex", out_lines), ("cost_map.hex", cost_lines)):
        with open(os.path.join(out_dir, name), "w") as handle:
            handle.write("".join(line + "\n" for line in lines))
