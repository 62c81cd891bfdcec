"""Search vectors at the zoom bound"""

import argparse
import contextlib
import multiprocessing
import os
import time

import numpy as np

from . import rng, search, steer

CASES = {
    "walk_worst": "payloads built from the model's zoom counts, every candidate walked to its re-centring bounds",
}

EL_STEPS = 30
CHANNEL = 19
SEARCH_SEED = "zoom_bound"

# Jobs of the case: slot and D
PLAN = ((0, 3), (2, 3), (1, 3), (3, 2), (0, 1), (2, 3))

START_DRAWS = 40
ATTEMPTS = 5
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

def payload(matrix, tag, scale):
    """Subspace payload of the orthonormalized columns of matrix (16 x D)."""
    basis, _ = np.linalg.qr(matrix)
    d = basis.shape[1]
    vec = [[int(x) for x in np.round(basis[:, src] * 65536.0)] if src < d else [0] * 16
           for src in range(search.MAX_SRC)]
    quality = {name: 0x100 * (number + 1) for number, name in
               enumerate(("log2_lmax", "log2_lnext", "log2_noise", "mdl_margin"))}
    return {"tag": tag, "n_src": d, "smooth": 0, "scale": scale, "quality": quality, "vec": vec}


def climb(generator, d, tag, bank, log=print):
    """Hill climb of a D-column matrix on the score of the model's trace, restarted when it stalls."""
    scale = bank["scale"][CHANNEL]

    def judge(matrix):
        return score(run_model(payload(matrix, tag, scale), bank)[1])

    kept, kept_score = None, None
    for attempt in range(ATTEMPTS):

        # Start from the best of a few random subspaces
        best, best_score = None, None
        for _ in range(START_DRAWS):
            matrix = generator.standard_normal((16, d))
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
        if polish:
            break
    return payload(kept, tag, scale)


# Stored payloads and the case

def default_bank():
    from .vectors_jac import bank_tab
    return bank_tab(el_steps=EL_STEPS)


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


def stored_payloads():
    from . import search_worst_table
    return search_worst_table.JOBS


def subspaces(case, banks, descs, log=print):
    """Stored payloads of the case, each checked in the model to walk every candidate to its bounds."""
    if case not in CASES:
        raise KeyError(case)
    subs = []
    short = []
    with steering_cache():
        for number, job in enumerate(stored_payloads()):
            sub = {"tag": {"slot": job["slot"], "seq": number % 16}, "n_src": job["n_src"], "smooth": 0,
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


def write_table(jobs, path=TABLE):
    lines = ['"""Payloads of the search case walk_worst"""', "",
             "# Generated from dv/model by python3 -m sdw_model.vectors_search_worst --search (seed %s), do not edit"
             % SEARCH_SEED, "",
             "JOBS = ["]
    for job in jobs:
        lines.append("    {")
        lines.append('        "slot": %d, "n_src": %d, "scale": %d,' % (job["slot"], job["n_src"], job["scale"]))
        lines.append('        "quality": %r,' % (job["quality"],))
        lines.append('        "vec": [')
        for entries in job["vec"]:
            lines.append("            %r," % (entries,))
        lines.append("        ],")
        lines.append("    },")
    lines.append("]")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def climb_job(number):
    """Climb one job of the plan, and return its payload and what was printed."""
    slot, d = PLAN[number]
    bank = default_bank()
    lines = []
    start = time.time()
    with steering_cache():
        generator = rng("search", "walk_worst", SEARCH_SEED, number)
        sub = climb(generator, d, {"slot": slot, "seq": number % 16}, bank, log=lines.append)
        result, counts = run_model(sub, bank)
        describe(number, sub, result, counts, log=lines.append)
    lines.append("  %.0f s" % (time.time() - start))
    return sub, lines


def search_all(numbers, workers=WORKERS):
    """Climb the jobs on a pool of processes, printing each job's climb when it ends."""
    with multiprocessing.Pool(workers) as pool:
        jobs = []
        for number, (sub, lines) in zip(numbers, pool.imap(climb_job, numbers)):
            print("climb of job %d (slot %d, D = %d)" % ((number,) + PLAN[number]))
            print("\n".join(lines), flush=True)
            jobs.append(sub)
    return jobs


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--search", action="store_true", help="climb every job and rewrite the table")
    parser.add_argument("--job", type=int, action="append",
                        help="climb only these jobs, and with --search replace only them in the table")
    parser.add_argument("--workers", type=int, default=WORKERS)
    args = parser.parse_args()
    if args.search:
        numbers = args.job or list(range(len(PLAN)))
        jobs = list(stored_payloads()) if args.job else [None] * len(PLAN)
        for number, sub in zip(numbers, search_all(numbers, args.workers)):
            jobs[number] = stored_entry(sub)
        write_table(jobs)
        print("wrote %s" % TABLE)
        return
    if args.job:
        search_all(args.job, args.workers)
        return

    # Check the stored payloads
    bank = default_bank()
    from .vectors_jac import default_desc
    descs = [default_desc(slot, 0 if slot < 2 else 1) for slot in range(4)]
    subspaces("walk_worst", [bank, bank], descs)


if __name__ == "__main__":
    main()
