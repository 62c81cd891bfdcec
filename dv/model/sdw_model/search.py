"""Spectral search, bit-true

Models sdw_search with sdw_steer as the search specification states it
(sections Cost arithmetic, Coarse grid, Minima, Zooms, Result).  Angles are
in 0.1 degree, elevation from zenith.  A zoom is a series of 7x7 windows that
walks after a best point on its border.
"""

from . import steer

N_HALF = 8
MAX_SRC = 3
COST_W = 32
ROW = 120
COARSE = 30
ZOOM_STEPS = (5, 1)
WALKS = (2, 1)
EL_SCALE = ((600, 2), (750, 4))
SEPARATION = 50
WINDOW = 7
HALF = 3


def costs(vec, cos_psi, sin_psi):
    """cost_plus of (el, az) and cost_minus of (el, az + 180)."""
    norm = sum(c * c for c in cos_psi) + sum(x * x for x in sin_psi)
    plus = 0
    minus = 0
    for d in range(MAX_SRC):
        p = (sum(vec[d][k] * cos_psi[k] for k in range(N_HALF)) + (1 << 8)) >> 9
        q = (sum(vec[d][k + N_HALF] * sin_psi[k] for k in range(N_HALF)) + (1 << 8)) >> 9
        plus += (p + q) ** 2
        minus += (p - q) ** 2
    return ((norm << 14) - plus) >> 22, ((norm << 14) - minus) >> 22


def field_rows(el_steps):
    return min(max(el_steps, 1), 30)


def raster(row, column):
    return 0 if row == 0 else 1 + ROW * (row - 1) + column


def steering(smooth):
    return steer.smooth_vector if smooth else steer.vector


def coarse_scan(vec, constants, rows, smooth=0):
    """Costs in raster order: index 0 the zenith, then rows 1 to E of 120 points."""
    vector = steering(smooth)
    grid = [0] * (1 + ROW * rows)
    cos_psi, sin_psi = vector(0, 0, constants)
    grid[0] = costs(vec, cos_psi, sin_psi)[0]
    for row in range(1, rows + 1):
        for column in range(ROW // 2):
            cos_psi, sin_psi = vector(COARSE * row, COARSE * column, constants)
            plus, minus = costs(vec, cos_psi, sin_psi)
            grid[raster(row, column)] = plus
            grid[raster(row, column + ROW // 2)] = minus
    return grid


def neighbours(row, column, rows):
    if row == 0:
        return [raster(1, a) for a in range(ROW)]
    found = [raster(row, (column - 1) % ROW), raster(row, (column + 1) % ROW)]
    if row == 1:
        found.append(0)
    else:
        found += [raster(row - 1, (column + da) % ROW) for da in (-1, 0, 1)]
    if row < rows:
        found += [raster(row + 1, (column + da) % ROW) for da in (-1, 0, 1)]
    return found


def local_minima(grid, rows):
    """All local minima as raster indices, in (cost, raster) order."""
    def key(index):
        return (grid[index], index)

    points = [(0, 0)] + [(row, column) for row in range(1, rows + 1) for column in range(ROW)]
    minima = []
    for row, column in points:
        index = raster(row, column)
        if all(key(index) < key(other) for other in neighbours(row, column, rows)):
            minima.append(index)
    minima.sort(key=key)
    return minima


def point_of(index):
    """Raster index to (el, az) in 0.1 degree."""
    if index == 0:
        return 0, 0
    row = 1 + (index - 1) // ROW
    column = (index - 1) % ROW
    return COARSE * row, COARSE * column


def norm(el, az):
    if el < 0:
        el, az = -el, az + 1800
    if az < 0:
        az += 3600
    elif az >= 3600:
        az -= 3600
    return el, az


def el_limit(rows):
    """Elevation limit L of the job's grid."""
    return min(900, COARSE * rows + 15)


def el_scale(el):
    """Elevation step factor of a zoom 1 that starts at elevation `el`."""
    factor = 1
    for bound, value in EL_SCALE:
        if el >= bound:
            factor = value
    return factor


def zoom(vec, constants, centre, step, walks, limit, smooth=0, windows=None, el_step=None):
    """Best (el, az, cost) of a zoom of `step` from `centre`, re-centred at most `walks` times.

    ``el_step`` is the elevation step of the windows, `step` when left out.
    ``windows`` collects (el_c, az_c, visited points, best el, best az, el step) for every window.
    """
    vector = steering(smooth)
    el_step = step if el_step is None else el_step
    el_c, az_c = min(centre[0], limit - HALF * el_step), centre[1]
    best = None
    shift = None
    count = 0
    while True:
        visited = 0
        for i in range(WINDOW):
            for j in range(WINDOW):

                # Skip the points of the window just visited
                if shift is not None and 0 <= i + shift[0] < WINDOW and 0 <= j + shift[1] < WINDOW:
                    continue
                el, az = norm(el_c + el_step * (i - HALF), az_c + step * (j - HALF))
                cos_psi, sin_psi = vector(el, az, constants)
                cost = costs(vec, cos_psi, sin_psi)[0]
                visited += 1
                if best is None or cost < best[2]:
                    best = [el, az, cost, i, j]
        if windows is not None:
            windows.append((el_c, az_c, visited, best[0], best[1], el_step))

        # Re-centre on a border best point while the bound allows
        border = best[3] in (0, WINDOW - 1) or best[4] in (0, WINDOW - 1)
        if not border or count == walks:
            return tuple(best[:3])
        shift_el = best[3] - HALF
        while shift_el > 0 and el_c + el_step * shift_el > limit - HALF * el_step:
            shift_el -= 1
        shift = (shift_el, best[4] - HALF)
        if shift == (0, 0):
            return tuple(best[:3])
        el_c, az_c = el_c + el_step * shift_el, (az_c + step * shift[1]) % 3600
        best[3] -= shift[0]
        best[4] -= shift[1]
        count += 1


def refine(vec, constants, centre, limit, smooth=0, windows=([], []), n_src=1):
    """Zoom 1, its elevation step scaled in smoothing jobs of two or more sources, then zoom 2 from its result."""
    factor = el_scale(centre[0]) if smooth and n_src >= 2 else 1
    first = zoom(vec, constants, centre, ZOOM_STEPS[0], WALKS[0], limit, smooth, windows[0], ZOOM_STEPS[0] * factor)
    second = zoom(vec, constants, first[:2], ZOOM_STEPS[1], WALKS[1], limit, smooth, windows[1])
    return first, second


def close(first, second):
    """Two refined points within SEPARATION in elevation and in azimuth, or both near the zenith."""
    el_gap = abs(first[0] - second[0])
    az_gap = abs(first[1] - second[1])
    az_gap = min(az_gap, 3600 - az_gap)
    return el_gap <= SEPARATION and (az_gap <= SEPARATION or max(first[0], second[0]) <= SEPARATION)


def rank_points(refined):
    """(kept points, [(rank, dropped point)]) from (cost, rank, (el, az, cost)) of every candidate."""
    kept, dropped = [], []
    for _, rank, point in sorted(refined, key=lambda item: (item[0], item[1])):
        if any(close(point, other) for other in kept):
            dropped.append((rank, point))
        else:
            kept.append(point)
    return kept, dropped


def to_word(cost):
    return cost & ((1 << COST_W) - 1)


def run(sub, el_steps, pos_x, pos_y, trace=None, sub_x=None, sub_y=None):
    """One job: sdw_subspace_t dict and bank tables -> (sdw_result_t dict, coarse costs or None).

    A payload with ``smooth`` set is steered with the subarray positions sub_x, sub_y.
    """
    d = sub["n_src"]
    empty = {"cost": 0, "el": 0, "az": 0}
    if d == 0:
        return ({"tag": dict(sub["tag"]), "n_src": 0, "quality": dict(sub["quality"]),
                 "peak": [dict(empty) for _ in range(MAX_SRC)]}, None)

    # Scan the coarse grid and rank its minima
    smooth = sub.get("smooth", 0)
    if smooth:
        if sub_x is None or sub_y is None:
            raise ValueError("smoothing-mode payload without subarray positions")
        constants = steer.job_constants(sub["scale"], sub_x, sub_y)
    else:
        constants = steer.job_constants(sub["scale"], pos_x, pos_y)
    vec = sub["vec"]
    rows = field_rows(el_steps)
    grid = coarse_scan(vec, constants, rows, smooth)
    minima = local_minima(grid, rows)[:MAX_SRC]
    row_one = min(range(1, 1 + ROW), key=lambda index: (grid[index], index))
    az_b = point_of(row_one)[1]
    limit = el_limit(rows)

    # Zoom twice from every kept minimum
    refined = []
    for rank, index in enumerate(minima):
        centre = (15, az_b) if index == 0 else point_of(index)
        windows = ([], [])
        first, second = refine(vec, constants, centre, limit, smooth, windows, d)
        refined.append((second[2], rank, second))
        if trace is not None:
            trace.append({"rank": rank, "minimum": index, "zoom1": first, "zoom2": second,
                          "windows1": windows[0], "windows2": windows[1]})

    # Rank by cost and drop a point close to a better one
    kept, dropped = rank_points(refined)
    if trace is not None:
        trace += [{"dropped": rank, "point": point} for rank, point in dropped]
    n_src = min(d, len(kept))
    out = [{"cost": to_word(point[2]), "el": point[0], "az": point[1]} for point in kept[:n_src]]
    out += [dict(empty) for _ in range(MAX_SRC - len(out))]
    return ({"tag": dict(sub["tag"]), "n_src": n_src, "quality": dict(sub["quality"]), "peak": out}, grid)
