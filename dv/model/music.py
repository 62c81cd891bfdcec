"""Double-precision MUSIC truth"""

import math
import os
import sys

import numpy as np
import scipy.linalg
import scipy.optimize

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import scenario  # noqa: E402

N_ELEM = 16
N_HALF = 8
FINE_STEP = 0.05


def exchange(size):
    return np.eye(size)[::-1]


def unitary_q():
    eye = np.eye(N_HALF)
    flip = exchange(N_HALF)
    return np.block([[eye, 1j * eye], [flip, -1j * flip]]) / math.sqrt(2.0)


def covariance(snapshots):
    return snapshots @ snapshots.conj().T / snapshots.shape[1]


def forward_backward(matrix):
    flip = exchange(matrix.shape[0])
    return 0.5 * (matrix + flip @ matrix.conj() @ flip)


SUB_SIDE = 3
SUB_N = 9
SUB_HALF = 4


def subarray_elements(k):
    """Array elements of subarray k (row offset k // 2, column offset k % 2), row-major."""
    return [4 * (m // SUB_SIDE + k // 2) + (m % SUB_SIDE + k % 2) for m in range(SUB_N)]


def subarray_positions():
    """X, Y of subarray elements 0 to 8 from the subarray centre, in half-wavelengths."""
    index = np.arange(SUB_N)
    return (index % SUB_SIDE) - 1.0, (index // SUB_SIDE) - 1.0


def smoothed_covariance(matrix):
    """Mean of the four 3x3 subarray covariances (9x9)."""
    total = np.zeros((SUB_N, SUB_N), dtype=complex)
    for k in range(4):
        elements = subarray_elements(k)
        total += matrix[np.ix_(elements, elements)]
    return total / 4.0


def unitary_q9():
    eye = np.eye(SUB_HALF)
    flip = exchange(SUB_HALF)
    zero = np.zeros((SUB_HALF, 1))
    centre = np.full((1, 1), math.sqrt(2.0))
    return np.block([[eye, zero, 1j * eye], [zero.T, centre, zero.T], [flip, zero, -1j * flip]]) / math.sqrt(2.0)


def real_transform(matrix, smooth=False):
    """Return Q^H R_fb Q, which is real and symmetric (9x9 from the smoothed covariance when smooth)."""
    if smooth:
        matrix = smoothed_covariance(matrix)
        q = unitary_q9()
    else:
        q = unitary_q()
    result = q.conj().T @ forward_backward(matrix) @ q
    if np.max(np.abs(result.imag)) > 1e-9 * max(1.0, np.max(np.abs(result.real))):
        raise ValueError("real transform left an imaginary part")
    real = result.real
    return 0.5 * (real + real.T)


def signal_subspace(real_matrix, n_sources):
    """Eigenvectors of the n_sources largest eigenvalues, and all eigenvalues descending."""
    values, vectors = scipy.linalg.eigh(real_matrix)
    order = np.argsort(values)[::-1]
    return vectors[:, order[:n_sources]], values[order]


def real_steering(el_deg, az_deg, scale, pos_x=None, pos_y=None):
    """Real steering vectors [cos psi(0..7), sin psi(0..7)], shape (..., 16)."""
    if pos_x is None:
        pos_x, pos_y = scenario.element_positions()
    u, v = scenario.direction_uv(np.asarray(el_deg, dtype=float), np.asarray(az_deg, dtype=float))
    psi = math.pi * scale * (np.multiply.outer(u, pos_x[:N_HALF]) + np.multiply.outer(v, pos_y[:N_HALF]))
    return np.concatenate([np.cos(psi), np.sin(psi)], axis=-1)


class Music:
    """MUSIC cost of one real covariance with a known source count.

    With ``smooth`` the matrix is the 9x9 smoothed one and pos_x, pos_y are
    subarray element positions from the subarray centre.
    """

    def __init__(self, real_matrix, n_sources, scale, pos_x=None, pos_y=None, smooth=False):
        if pos_x is None:
            pos_x, pos_y = subarray_positions() if smooth else scenario.element_positions()
        self.half = SUB_HALF if smooth else N_HALF
        self.pos_x = np.asarray(pos_x, dtype=float)[:self.half]
        self.pos_y = np.asarray(pos_y, dtype=float)[:self.half]
        self.scale = scale
        self.n_sources = n_sources
        self.smooth = smooth
        self.subspace, self.eigenvalues = signal_subspace(real_matrix, n_sources)
        if smooth:
            self.centre = self.subspace[SUB_HALF] / math.sqrt(2.0)
            self.norm = SUB_HALF + 0.5
        else:
            self.centre = np.zeros(n_sources)
            self.norm = float(N_HALF)
        self.cos_part = self.subspace[:self.half]
        self.sin_part = self.subspace[-self.half:]

    def project(self, psi):
        projection = np.cos(psi) @ self.cos_part + np.sin(psi) @ self.sin_part + self.centre
        return 1.0 - np.sum(projection ** 2, axis=-1) / self.norm

    def cost_uv(self, u, v):
        psi = math.pi * self.scale * (np.multiply.outer(u, self.pos_x) + np.multiply.outer(v, self.pos_y))
        return self.project(psi)

    def cost(self, el_deg, az_deg):
        u, v = scenario.direction_uv(np.asarray(el_deg, dtype=float), np.asarray(az_deg, dtype=float))
        return self.cost_uv(u, v)

    def grid(self, el_values, az_values, rows=64):
        """Cost on the product grid, shape (len(el), len(az))."""
        el_values = np.asarray(el_values, dtype=float)
        az = np.radians(np.asarray(az_values, dtype=float))
        cos_az, sin_az = np.cos(az), np.sin(az)
        radial = np.multiply.outer(cos_az, self.pos_x) + np.multiply.outer(sin_az, self.pos_y)
        out = np.empty((len(el_values), len(az)))
        for start in range(0, len(el_values), rows):
            sine = np.sin(np.radians(el_values[start:start + rows]))
            psi = math.pi * self.scale * sine[:, None, None] * radial[None, :, :]
            out[start:start + rows] = self.project(psi)
        return out

    def spectrum(self, el_deg, az_deg):
        return 1.0 / np.maximum(self.cost(el_deg, az_deg), 1e-300)

    def refine(self, el_deg, az_deg):
        """Nelder-Mead in (u, v) from a grid point; returns (el, az, cost)."""
        u0, v0 = scenario.direction_uv(el_deg, az_deg)

        def objective(point):
            radius = math.hypot(point[0], point[1])
            if radius > 1.0:
                return float(self.cost_uv(point[0] / radius, point[1] / radius)) + (radius - 1.0)
            return float(self.cost_uv(point[0], point[1]))

        result = scipy.optimize.minimize(objective, [u0, v0], method="Nelder-Mead",
                                         options={"xatol": 1e-8, "fatol": 1e-14, "initial_simplex":
                                                  [[u0, v0], [u0 + 1e-3, v0], [u0, v0 + 1e-3]]})
        u, v = result.x
        radius = min(1.0, math.hypot(u, v))
        el = math.degrees(math.asin(radius))
        az = math.degrees(math.atan2(v, u)) % 360.0 if radius > 0 else 0.0
        return el, az, float(self.cost_uv(*scenario.direction_uv(el, az)))


def grid_minima(cost, el_values):
    """Local minima of a (el, az) cost grid: list of (cost, el_index, az_index)."""
    padded = np.pad(cost, ((1, 1), (0, 0)), constant_values=np.inf)
    n_az = cost.shape[1]
    if el_values[0] == 0.0:
        padded[0] = np.roll(cost[1], n_az // 2) if n_az % 2 == 0 else np.inf
    is_min = np.ones(cost.shape, dtype=bool)
    for d_el in (-1, 0, 1):
        for d_az in (-1, 0, 1):
            if d_el == 0 and d_az == 0:
                continue
            neighbour = np.roll(padded[1 + d_el:padded.shape[0] - 1 + d_el], -d_az, axis=1)
            is_min &= cost <= neighbour
    found = []
    rows = range(cost.shape[0])
    for el_index in rows:
        if el_values[el_index] == 0.0:
            if cost[el_index, 0] <= np.min(cost[el_index + 1]):
                found.append((float(cost[el_index, 0]), el_index, 0))
            continue
        for az_index in np.nonzero(is_min[el_index])[0]:
            found.append((float(cost[el_index, az_index]), el_index, int(az_index)))
    found.sort()
    return found


def angular_distance(el1, az1, el2, az2):
    """Great-circle distance in degrees."""
    a = np.array(scenario.direction_uv(el1, az1) + (math.cos(math.radians(el1)),))
    b = np.array(scenario.direction_uv(el2, az2) + (math.cos(math.radians(el2)),))
    return math.degrees(math.acos(max(-1.0, min(1.0, float(a @ b)))))


def find_peaks(music, n_peaks, grid="fast", candidates=8, separation=1.0):
    """Return up to n_peaks (el, az, cost), best first."""
    if grid == "full":
        el_values = np.round(np.arange(0, 1801) * FINE_STEP, 6)
        az_values = np.round(np.arange(0, 7200) * FINE_STEP, 6)
        minima = grid_minima(music.grid(el_values, az_values), el_values)
        starts = [(el_values[i], az_values[j]) for _, i, j in minima[:candidates]]
    else:
        el_coarse = np.arange(0, 181) * 0.5
        az_coarse = np.arange(0, 720) * 0.5
        coarse = grid_minima(music.grid(el_coarse, az_coarse), el_coarse)
        starts = []
        for _, i, j in coarse[:candidates]:
            el_window = np.round(el_coarse[i] + np.arange(-30, 31) * FINE_STEP, 6)
            el_window = el_window[(el_window >= 0.0) & (el_window <= 90.0)]
            az_window = np.round((az_coarse[j] + np.arange(-30, 31) * FINE_STEP) % 360.0, 6)
            local = music.grid(el_window, az_window)
            flat = int(np.argmin(local))
            starts.append((el_window[flat // local.shape[1]], az_window[flat % local.shape[1]]))
    peaks = []
    for el, az in starts:
        refined = music.refine(float(el), float(az))
        if all(angular_distance(refined[0], refined[1], p[0], p[1]) > separation for p in peaks):
            peaks.append(refined)
    peaks.sort(key=lambda peak: peak[2])
    return peaks[:n_peaks]


FINE_ROWS = 1800
FINE_COLUMNS = 7200


def fine_grid(music):
    """Cost on the 0.05 degree grid: row 0 the zenith, rows 1 to 1800, 7200 azimuths a row.

    Each row is costed for azimuths below 180 degrees only, because the point
    (el, az + 180) negates every psi, which keeps the cosines and negates the
    sines.
    """
    half = FINE_COLUMNS // 2
    az = np.radians(np.arange(half) * FINE_STEP)
    radial = np.multiply.outer(np.cos(az), music.pos_x) + np.multiply.outer(np.sin(az), music.pos_y)
    out = np.empty((FINE_ROWS + 1, FINE_COLUMNS))
    for start in range(0, FINE_ROWS + 1, 64):
        rows = np.arange(start, min(start + 64, FINE_ROWS + 1))
        sine = np.sin(np.radians(rows * FINE_STEP))
        psi = math.pi * music.scale * sine[:, None, None] * radial[None, :, :]
        cos_part = np.cos(psi) @ music.cos_part + music.centre
        sin_part = np.sin(psi) @ music.sin_part
        out[rows, :half] = 1.0 - np.sum((cos_part + sin_part) ** 2, axis=-1) / music.norm
        out[rows, half:] = 1.0 - np.sum((cos_part - sin_part) ** 2, axis=-1) / music.norm
    out[0] = out[0, 0]
    return out


def search_minima(cost):
    """Local minima of a fine grid under the neighbour rules of search: [(cost, row, column)], in order.

    Points are ordered by cost and then by raster index (zenith, then row by
    row).  The zenith is one point whose neighbours are all of row 1, azimuth
    wraps, and the last row has no neighbour below it.  A point is a minimum
    when it precedes each of its neighbours.
    """
    body = cost[1:]
    rows, columns = body.shape

    # Same row first: the left neighbour has the smaller index except across azimuth 0
    left = np.roll(body, 1, axis=1)
    right = np.roll(body, -1, axis=1)
    column_index = np.arange(columns)[None, :]
    is_min = (body < left) | ((body == left) & (column_index == 0))
    is_min &= (body < right) | ((body == right) & (column_index != columns - 1))

    # Then the rows above and below, which precede and follow on equal cost
    row_at, column_at = np.nonzero(is_min)
    keep = np.ones(len(row_at), dtype=bool)
    value = body[row_at, column_at]
    for shift in (-1, 0, 1):
        column = (column_at + shift) % columns
        upper = row_at > 0
        keep[upper] &= value[upper] < body[row_at[upper] - 1, column[upper]]
        lower = row_at < rows - 1
        keep[lower] &= value[lower] <= body[row_at[lower] + 1, column[lower]]
    top = row_at == 0
    keep[top] &= value[top] < cost[0, 0]
    row_at, column_at = row_at[keep], column_at[keep]

    found = [(float(body[r, c]), int(r) + 1, int(c)) for r, c in zip(row_at, column_at)]
    if cost[0, 0] <= np.min(body[0]):
        found.append((float(cost[0, 0]), 0, 0))
    found.sort(key=lambda item: (item[0], 0 if item[1] == 0 else 1 + columns * (item[1] - 1) + item[2]))
    return found


def lowest_minima(music, n_peaks, merge=FINE_STEP):
    """The n_peaks lowest local minima of the spectrum as (el, az, cost) on the 0.05 degree grid.

    A narrow valley that runs obliquely to the grid can hold several grid
    minima of one minimum of the spectrum, a few grid steps apart and equal
    in cost to about 1e-6.  Every grid minimum is therefore refined without
    the grid, and one whose refinement lies within `merge` degrees of that of
    a lower grid minimum is the same minimum and is passed over.  Fewer than
    n_peaks are returned when the spectrum has fewer minima.
    """
    peaks, refined = [], []
    for value, row, column in search_minima(fine_grid(music)):
        el, az = round(row * FINE_STEP, 2), round(column * FINE_STEP, 2)
        point = music.refine(el, az)
        if any(angular_distance(point[0], point[1], other[0], other[1]) <= merge for other in refined):
            continue
        peaks.append((el, az, value))
        refined.append(point)
        if len(peaks) == n_peaks:
            break
    return peaks


def truth_minima(cte, n_sources, smooth=False):
    """MUSIC truth of a packet: the n_sources lowest grid minima under search's neighbour rules.

    The snapshots are de-rotated with the true offset and calibrated exactly.
    A dual packet gives two snapshots a sweep, one per polarization, and both
    go into the one covariance, as in the engine.
    """
    real = real_transform(covariance(scenario.truth_snapshots(cte)), smooth)
    return lowest_minima(Music(real, n_sources, cte.scale, smooth=smooth), n_sources)


def music_truth(cte, n_sources=None, grid="fast", smooth=False):
    """MUSIC angles of a scenario packet: list of (el, az, cost), best first."""
    if n_sources is None:
        n_sources = len(cte.sources)
    real = real_transform(covariance(scenario.truth_snapshots(cte)), smooth)
    return find_peaks(Music(real, n_sources, cte.scale, smooth=smooth), n_sources, grid=grid)


def music_from_real(real_matrix, n_sources, scale, grid="fast", smooth=False):
    return find_peaks(Music(real_matrix, n_sources, scale, smooth=smooth), n_sources, grid=grid)


def wrap180(angle):
    return (angle + 180.0) % 360.0 - 180.0


def angle_errors(el_test, az_test, el_true, az_true):
    """Elevation error and azimuth error along the sphere, in degrees."""
    el_error = abs(el_test - el_true)
    az_error = abs(wrap180(az_test - az_true)) * math.sin(math.radians(el_true))
    return el_error, az_error


def match_peaks(found, truth):
    """Pair found (el, az) with truth (el, az) greedily by sphere distance."""
    pairs = []
    remaining = list(range(len(found)))
    for true_peak in truth:
        if not remaining:
            pairs.append((None, true_peak))
            continue
        best = min(remaining, key=lambda k: angular_distance(found[k][0], found[k][1], true_peak[0], true_peak[1]))
        remaining.remove(best)
        pairs.append((found[best], true_peak))
    return pairs
