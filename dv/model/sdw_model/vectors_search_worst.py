"""Search vectors at the zoom bound"""

import argparse
import contextlib
import multiprocessing
import os
import time

import numpy as np

from . import order, rng, search, search_worst_table, steer
from .vectors_jac import bank_tab, default_desc

CASES = {
    "walk_worst": "payloads built from the model's zoom counts, every candidate walked to its re-centring bounds",
    "walk_worst_smooth": "walk_worst in smoothing mode, where zoom 1 takes the scaled elevation step",
}

EL_STEPS = 30
CHANNEL = 19
SEARCH_SEED = "zoom_bound"

# Jobs of each case: slot and D
PLANS = {
    "walk_worst": ((0, 3), (2, 3), (1, 3), (3, 2), (0, 1), (2, 3)),
    "walk_worst_smooth": ((0, 3), (2, 3)),
}
SMOOTH = {"walk_worst": 0, "walk_worst_smooth": 1}

START_DRAWS = 40
ATTEMPTS = {"walk_worst": 5, "walk_worst_smooth": 6}
CLIMB_STEPS = 2500
POLISH_STEPS = 3000
SPREADS = (0.3, 0.1, 0.03)
SHARE = 0.3
WORKERS = 2

# Payloads found by the climb, rewritten by running this module with --search from dv/model
TABLE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "search_worst_table.py")


# Spec bound of the zoom points

def new_points():
    """New points of a window re-centred on a corner of the one before."""
    kept = search.WINDOW - search.HALF
    return search.WINDOW * search.WINDOW - kept * kept


def candidate_bound():
    """Zoom points of one candidate with every zoom at its bound and every re-centred window on a corner."""
    return len(search.ZOOM_STEPS) * search.WINDOW * search.WINDOW + sum(search.WALKS) * new_points()


# Model runs

@contextlib.contextmanager
def steering_cache():
    """Keep every steering vector the model asks for, to speed up the climb.

    The vectors depend only on the point and the job constants, so the cache
    changes no result.
    """
    plain = steer.vector
    kept = {}

    def vector(el, az, constants):
        key = (el, az, tuple(constants[0]), tuple(constants[1]))
        if key not in kept:
            kept[key] = plain(el, az, constants)
        return kept[key]

    steer.vector = vector
    try:
        yield
    finally:
        steer.vector = plain


def zoom_counts(trace):
    """(rank, minimum, walks of each zoom, points of each window of each zoom) of every candidate."""
    found = []
    for item in trace:
        if "rank" not in item:
            continue
        windows = (item["windows1"], item["windows2"])
        found.append({"rank": item["rank"], "minimum": item["minimum"], "el_step": windows[0][0][5],
                      "walks": tuple(len(zoom) - 1 for zoom in windows),
                      "points": tuple(tuple(window[2] for window in zoom) for zoom in windows)})
    return found


def at_bound(candidate):
    return candidate["walks"] == tuple(search.WALKS)


def total_points(counts):
    return sum(sum(sum(zoom) for zoom in candidate["points"]) for candidate in counts)


def run_model(sub, bank):
    trace = []
    result, _ = search.run(sub, bank["el_steps"], bank["pos_x"], bank["pos_y"], trace=trace,
                           sub_x=bank["sub_x"], sub_y=bank["sub_y"])
    return result, zoom_counts(trace)


def score(counts):
    walked = sum(at_bound(candidate) for candidate in counts)
    walks = sum(sum(candidate["walks"]) for candidate in counts)
    return (walked, walks, total_points(counts))


# Payloads

def lanes(smooth):
    return len(order.SMOOTH_LANES) if smooth else 16


def payload(matrix, tag, scale, smooth=0):
    """Subspace payload of the orthonormalized columns of matrix (lanes x D)."""
    basis, _ = np.linalg.qr(matrix)
    d = basis.shape[1]
    vec = [order.steering_lanes([int(x) for x in np.round(basis[:, src] * 65536.0)], smooth) if src < d
           else [0] * 16 for src in range(search.MAX_SRC)]
    quality = {name: 0x100 * (number + 1) for number, name in
               enumerate(("log2_lmax", "log2_lnext", "log2_noise", "mdl_margin"))}
    return {"tag": tag, "n_src": d, "smooth": smooth, "scale": scale, "quality": quality, "vec": vec}


def climb(generator, d, tag, bank, attempts, every_attempt=False, log=print):
    """Hill climb of a D-column matrix on the score of the model's trace, restarted when it stalls.

    With every_attempt, all attempts run and the best is kept, for a rule
    under which some candidates can reach more zoom points than others.
    """
    scale = bank["scale"][CHANNEL]
    smooth = bank["smooth"]

    def judge(matrix):
        return score(run_model(payload(matrix, tag, scale, smooth), bank)[1])

    kept, kept_score = None, None
    for attempt in range(attempts):

        # Start from the best of a few random subspaces
        best, best_score = None, None
        for _ in range(START_DRAWS):
            matrix = generator.standard_normal((lanes(smooth), d))
            value = judge(matrix)
            if best_score is None or value > best_score:
                best, best_score = matrix, value

        # Move a share of the entries while the score does not drop, then polish the points
        steps = 0
        polish = 0
        while steps < CLIMB_STEPS and polish < POLISH_STEPS:
            steps += 1
            mask = generator.random(best.shape) < SHARE
            spread = SPREADS[steps % len(SPREADS)]
            matrix = best + spread * generator.standard_normal(best.shape) * mask
            value = judge(matrix)
            if value >= best_score:
                if value > best_score:
                    log("  attempt %d, step %d: %d candidates at the bound, %d walks, %d zoom points"
                        % ((attempt, steps) + value))
                best, best_score = matrix, value
            if polish or best_score[0] == search.MAX_SRC:
                polish += 1
        if kept_score is None or best_score > kept_score:
            kept, kept_score = best, best_score
        if polish and not every_attempt:
            break
    return payload(kept, tag, scale, smooth)


# Stored payloads and the case

def default_bank(smooth=0):
    bank = bank_tab(el_steps=EL_STEPS)
    bank["smooth"] = smooth
    return bank


def describe(number, sub, result, counts, log=print):
    """Print the candidates of one job, the walks and window points of each, against the bound."""
    bound = candidate_bound()
    log("job %d: D = %d, n_src %d, %d candidates, %d zoom points, bound %d (%d a candidate)"
        % (number, sub["n_src"], result["n_src"], len(counts), total_points(counts), bound * len(counts), bound))
    for candidate in counts:
        el, az = search.point_of(candidate["minimum"])
        log("  rank %d at (%d, %d), zoom 1 elevation step %d: walks %d/%d of %d/%d, windows %s and %s, %d points%s"
            % (candidate["rank"], el, az, candidate["el_step"], candidate["walks"][0], candidate["walks"][1],
               search.WALKS[0], search.WALKS[1], "+".join(str(n) for n in candidate["points"][0]),
               "+".join(str(n) for n in candidate["points"][1]),
               sum(sum(zoom) for zoom in candidate["points"]), "" if at_bound(candidate) else ", short of the bound"))


def stored_payloads(case):
    return search_worst_table.JOBS[case]


def subspaces(case, banks, descs, log=print):
    """Stored payloads of the case, each checked in the model to walk every candidate to its bounds."""
    if case not in CASES:
        raise KeyError(case)
    subs = []
    short = []
    with steering_cache():
        for number, job in enumerate(stored_payloads(case)):
            sub = {"tag": {"slot": job["slot"], "seq": number % 16}, "n_src": job["n_src"], "smooth": SMOOTH[case],
                   "scale": job["scale"], "quality": dict(job["quality"]), "vec": [list(v) for v in job["vec"]]}
            bank = banks[descs[job["slot"]]["bank"]]
            result, counts = run_model(sub, bank)
            describe(number, sub, result, counts, log)
            if len(counts) < search.MAX_SRC or not all(at_bound(candidate) for candidate in counts):
                short.append(number)
            subs.append(sub)
    if short:
        raise RuntimeError("search case %s: jobs %s do not walk every candidate to its bounds in the model"
                           % (case, ", ".join(str(n) for n in short)))
    return subs


def stored_entry(sub):
    return {"slot": sub["tag"]["slot"], "n_src": sub["n_src"], "scale": sub["scale"], "quality": sub["quality"],
            "vec": sub["vec"]}


def write_table(tables, path=TABLE):
    lines = ['"""Payloads of the search cases walk_worst and walk_worst_smooth"""', "",
             "# Generated from dv/model by python3 -m sdw_model.vectors_search_worst --search (seed %s), do not edit"
             % SEARCH_SEED, "",
             "JOBS = {"]
    for case in PLANS:
        lines.append('    "%s": [' % case)
        for job in tables[case]:
            lines.append("        {")
            lines.append('            "slot": %d, "n_src": %d, "scale": %d,' % (job["slot"], job["n_src"], job["scale"]))
            lines.append('            "quality": %r,' % (job["quality"],))
            lines.append('            "vec": [')
            for entries in job["vec"]:
                lines.append("                %r," % (entries,))
            lines.append("            ],")
            lines.append("        },")
        lines.append("    ],")
    lines.append("}")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def climb_job(item):
    """Climb one job of a case, and return its payload and what was printed."""
    case, number = item
    slot, d = PLANS[case][number]
    bank = default_bank(SMOOTH[case])
    lines = []
    start = time.time()
    with steering_cache():
        generator = rng("search", case, SEARCH_SEED, number)
        sub = climb(generator, d, {"slot": slot, "seq": number % 16}, bank, ATTEMPTS[case],
                    every_attempt=bool(SMOOTH[case]), log=lines.append)
        result, counts = run_model(sub, bank)
        describe(number, sub, result, counts, log=lines.append)
    lines.append("  %.0f s" % (time.time() - start))
    return sub, lines


def search_all(items, workers=WORKERS):
    """Climb (case, job) items on a pool of processes, printing each climb when it ends."""
    with multiprocessing.Pool(workers) as pool:
        jobs = []
        for (case, number), (sub, lines) in zip(items, pool.imap(climb_job, items)):
            print("climb of %s job %d (slot %d, D = %d)" % ((case, number) + PLANS[case][number]))
            print("\n".join(lines), flush=True)
            jobs.append(sub)
    return jobs


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--search", action="store_true", help="climb the jobs and rewrite the table")
    parser.add_argument("--case", action="append", choices=list(PLANS), help="only these cases")
    parser.add_argument("--job", type=int, action="append",
                        help="climb only these jobs, and with --search replace only them in the table")
    parser.add_argument("--workers", type=int, default=WORKERS)
    args = parser.parse_args()
    cases = args.case or list(PLANS)
    items = [(case, number) for case in cases for number in range(len(PLANS[case]))
             if args.job is None or number in args.job]
    if args.search:
        tables = {case: list(stored_payloads(case)) if case in search_worst_table.JOBS else [None] * len(PLANS[case])
                  for case in PLANS}
        for (case, number), sub in zip(items, search_all(items, args.workers)):
            if number >= len(tables[case]):
                tables[case] += [None] * (number + 1 - len(tables[case]))
            tables[case][number] = stored_entry(sub)
        write_table(tables)
        print("wrote %s" % TABLE)
        return
    if args.job:
        search_all(items, args.workers)
        return

    # Check the stored payloads
    for case in cases:
        banks = [default_bank(SMOOTH[case]) for _ in range(2)]
        descs = [default_desc(slot, 0 if slot < 2 else 1) for slot in range(4)]
        subspaces(case, banks, descs)


if __name__ == "__main__":
    main()
