"""Spectral search, bit-true

Models sdw_search with sdw_steer as the search specification states it
(sections Cost arithmetic, Coarse grid, Minima, Zooms, Result).  Angles are
in 0.1 degree, elevation from zenith.
"""

from . import steer

N_HALF = 8
MAX_SRC = 3
COST_W = 32
ROW = 120
COARSE = 30
ZOOM_STEPS = (5, 1)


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


def zoom(vec, constants, centre, step, smooth=0):
    vector = steering(smooth)

    # Keep the window below the horizon instead of folding it back
    el_c = min(centre[0], 900 - 3 * step)
    best = None
    for i in range(7):
        for j in range(7):
            el, az = norm(el_c + step * (i - 3), centre[1] + step * (j - 3))
            cos_psi, sin_psi = vector(el, az, constants)
            cost = costs(vec, cos_psi, sin_psi)[0]
            if best is None or cost < best[2]:
                best = (el, az, cost)
    return best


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
    n_src = min(d, len(minima))

    # Zoom twice around each kept minimum
    peaks = []
    for rank in range(n_src):
        centre = (15, az_b) if minima[rank] == 0 else point_of(minima[rank])
        first = zoom(vec, constants, centre, ZOOM_STEPS[0], smooth)
        second = zoom(vec, constants, first[:2], ZOOM_STEPS[1], smooth)
        peaks.append((second[2], rank, second))
        if trace is not None:
            trace.append({"rank": rank, "minimum": minima[rank], "zoom1": first, "zoom2": second})

    # Rank the peaks by cost
    peaks.sort(key=lambda item: (item[0], item[1]))
    out = [{"cost": to_word(p[2][2]), "el": p[2][0], "az": p[2][1]} for p in peaks]
    out += [dict(empty) for _ in range(MAX_SRC - len(out))]
    return ({"tag": dict(sub["tag"]), "n_src": n_src, "quality": dict(sub["quality"]), "peak": out}, grid)
