"""Shared parts of the use-case accuracy scripts

The accuracy scripts draw packets with the scenario generator, run them
through the bit-true model (or read the records a top-level simulation
wrote), compute the double-precision MUSIC truth and compare the angles.
This module holds what they share: the engine setup, the record layout of
the port specification, the scoring and figures of the runs, the
parallel runner and the writer and reader of top-level vector folders.

A run uses one bank, as one locator would: a switching map and element
errors drawn from the run's seed name, with the calibration table that
removes those errors.  Every packet carries a fresh random device address,
so its context restarts and one packet gives one fix.
"""

import functools
import json
import math
import multiprocessing
import os
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
MODEL = os.path.join(os.path.dirname(HERE), "model")
if MODEL not in sys.path:
    sys.path.insert(0, MODEL)

import numpy as np  # noqa: E402

import music  # noqa: E402
import scenario  # noqa: E402
from sdw_model import jac, pack, top  # noqa: E402
from sdw_model import vectors_top  # noqa: E402

STATUS = pack.STATUS
STATUS_NAME = {code: name for name, code in STATUS.items()}
RECORD_BEATS = 8
MANIFEST = "packets.txt"

# Cache the Jacobi shift schedule, which is rebuilt from exact fractions on every solve
jac.shift_schedule = functools.lru_cache(maxsize=None)(jac.shift_schedule)


# Engine and bank

def run_bank(seed_name, sweeps=8, smooth=False):
    """The bank of a run: switching map, element errors and image (SMOOTH set when smooth)."""
    bank = vectors_top.Bank("accuracy_" + seed_name, 0, sweeps=sweeps)
    bank.smooth = bool(smooth)
    if smooth:
        bank.image = scenario.bank_image(sweeps=sweeps, fov_steps=30, ant_of_elem=bank.switching[0],
                                         ref_ant=bank.switching[1], cal_words=scenario.calibration_words(bank.error),
                                         smooth=True)
    return bank


def model_engine(bank, defer=False):
    """A bit-true engine with the test parameters and the bank committed."""
    engine = top.Engine(defer=defer)
    for register, value in vectors_top.SETUP_PARAM.items():
        engine.set_param(**{vectors_top.PARAM_FIELD[register]: value})
    engine.load(0, bank.image)
    engine.commit(0)
    return engine


# Records

def decode_record(words):
    """Fields of one eight-word record (port specification, record table)."""
    w0 = words[0]
    record = {
        "seq": w0 & 0xFFFF,
        "status": (w0 >> 16) & 0xFF,
        "n_src": (w0 >> 24) & 0x3,
        "n_snap": (w0 >> 26) & 0x7,
        "ctx_restart": (w0 >> 29) & 1,
        "dev_addr": words[1] & ((1 << 48) - 1),
        "offset_step": ((words[1] >> 48) ^ 0x8000) - 0x8000,
        "timestamp": words[2] & 0xFFFFFFFF,
        "count": (words[2] >> 32) & 0xFFFF,
        "peaks": [],
    }
    for rank in range(record["n_src"]):
        word = words[3 + rank]
        record["peaks"].append((((word >> 16) & 0x3FF) / 10.0, (word & 0xFFF) / 10.0, word >> 32))
    record["status_name"] = STATUS_NAME.get(record["status"], "0x%02x" % record["status"])
    return record


def read_records(path):
    """Records of a records_out.hex file, eight 64-bit hex words each."""
    with open(path) as handle:
        words = [int(line.split()[0], 16) for line in handle if line.strip()]
    if len(words) % RECORD_BEATS:
        print("%s ends in a partial record of %d words, which is left out" % (path, len(words) % RECORD_BEATS))
    whole = len(words) - len(words) % RECORD_BEATS
    return [words[i:i + RECORD_BEATS] for i in range(0, whole, RECORD_BEATS)]


# Truth

def truth_peaks(cte, n_sources, smooth=False):
    """MUSIC peaks (el, az, cost) of a packet, best first, from the true offset and exact calibration.

    The peaks are the n_sources lowest local minima of the 0.05 degree grid
    under the neighbour rules of search, and fewer when the grid has fewer.
    """
    real = music.real_transform(music.covariance(scenario.truth_snapshots(cte)), smooth)
    return music.lowest_minima(music.Music(real, n_sources, cte.scale, smooth=smooth), n_sources)


def errors(found, truth):
    """Elevation error and azimuth error along the sphere of one peak against its truth."""
    return music.angle_errors(found[0], found[1], truth[0], truth[1])


def distance(first, second):
    return music.angular_distance(first[0], first[1], second[0], second[1])


def separated_pair(generator, separation, el_range=(0.0, 90.0)):
    """Two directions `separation` degrees apart on the sphere, both within the elevation range."""
    while True:
        first = scenario.random_direction(generator, el_range)
        found, second = separated_pair_from(generator, first, separation, el_range, tries=1)
        if found:
            return first, second


def separated_pair_from(generator, first, separation, el_range=(0.0, 90.0), tries=1000):
    """(True, direction) `separation` degrees from `first` at a random bearing, within the elevation range."""
    el, az = first
    point = np.array([math.sin(math.radians(el)) * math.cos(math.radians(az)),
                      math.sin(math.radians(el)) * math.sin(math.radians(az)), math.cos(math.radians(el))])
    east = np.cross([0.0, 0.0, 1.0], point)
    if np.linalg.norm(east) < 1e-9:
        east = np.array([0.0, 1.0, 0.0])
    east /= np.linalg.norm(east)
    north = np.cross(point, east)
    turn = math.radians(separation)
    for _ in range(tries):
        bearing = generator.uniform(0.0, 2.0 * math.pi)
        other = math.cos(turn) * point + math.sin(turn) * (math.cos(bearing) * east + math.sin(bearing) * north)
        el2 = math.degrees(math.acos(max(-1.0, min(1.0, other[2]))))
        if el_range[0] <= el2 <= el_range[1]:
            return True, (el2, math.degrees(math.atan2(other[1], other[0])) % 360.0)
    return False, None


# Scoring and figures

def score_first_peak(row, record, truth, tolerance):
    """Fill a result row with the record's first peak and its errors against MUSIC."""
    if record["status"] == STATUS["ST_OK"] and record["n_src"] >= 1:
        found = record["peaks"][0][:2]
        el_error, az_error = errors(found, truth)
        row.update(found=found, el_error=el_error, az_error=az_error,
                   raw_az_error=abs(music.wrap180(found[1] - truth[1])),
                   passed=el_error <= tolerance and az_error <= tolerance)
    return row


def describe_first_peak(row):
    """The true and MUSIC directions of a result row and what the engine found."""
    text = "packet %d: true el %.2f az %.2f, MUSIC el %.2f az %.2f, " % (
        row["index"], row["true"][0], row["true"][1], row["truth"][0], row["truth"][1])
    if row["found"] is None:
        return text + "engine %s with %d sources" % (row["status"], row["n_src"])
    return text + "engine el %.1f az %.1f (error el %.3f, az along the sphere %.3f), %d sources" % (
        row["found"][0], row["found"][1], row["el_error"], row["az_error"], row["n_src"])


def source_counts(rows, label):
    counts = {}
    for row in rows:
        counts[row["n_src"]] = counts.get(row["n_src"], 0) + 1
    print("%s: source count of the records: %s" % (
        label, ", ".join("%d sources in %d" % (key, counts[key]) for key in sorted(counts))))


def percentile_95(values):
    return values[int(0.95 * (len(values) - 1))]


def angle_figures(rows, label, tolerance, raw_azimuth_el):
    """Print the angle errors of the solved rows, then the azimuth errors at high MUSIC elevations."""
    solved = [row for row in rows if row["found"] is not None]
    if solved:
        for name, key in (("elevation", "el_error"), ("azimuth along the sphere", "az_error")):
            values = sorted(row[key] for row in solved)
            print("%s: %s error against MUSIC: mean %.3f, 95th percentile %.3f, max %.3f degree" % (
                label, name, sum(values) / len(values), percentile_95(values), values[-1]))

    # Compare the raw azimuth error with the one along the sphere
    high = [row for row in rows if row["truth"][0] >= raw_azimuth_el]
    if not high:
        print("%s: no case at elevation %.0f degree or more" % (label, raw_azimuth_el))
        return
    for name, key in (("along the sphere", "az_error"), ("raw", "raw_az_error")):
        values = sorted(row[key] if row["found"] is not None else float("inf") for row in high)
        inside = sum(1 for value in values if value <= tolerance)
        print("%s: elevation %.0f degree or more: azimuth error %s within %.2f degree in %d of %d (%.2f%%), "
              "95th percentile %.3f degree" % (label, raw_azimuth_el, name, tolerance, inside, len(values),
                                               100.0 * inside / len(values), percentile_95(values)))


def sequence_problem(record, number, cte):
    """What is wrong with the sequence number or device address of a written record, or None."""
    if record["seq"] == number and record["dev_addr"] == cte.dev_addr:
        return None
    return "record %d has sequence %d and address %012x, packet %012x" % (
        number, record["seq"], record["dev_addr"], cte.dev_addr)


# Parallel runner

def run_all(function, items, jobs, label):
    """Map `function` over `items` in up to `jobs` processes, in order, printing progress."""
    start = time.time()
    results = []
    step = max(1, len(items) // 20)
    if jobs <= 1:
        iterator = map(function, items)
        pool = None
    else:
        pool = multiprocessing.Pool(jobs)
        iterator = pool.imap(function, items, chunksize=1)
    try:
        for number, result in enumerate(iterator, 1):
            results.append(result)
            if number % step == 0 or number == len(items):
                print("%s: %d of %d done, %.0f s" % (label, number, len(items), time.time() - start), flush=True)
    finally:
        if pool is not None:
            pool.close()
            pool.join()
    return results


# Top-level vector folders

def write_top(out_dir, name, bank, draw, count, settings, max_latency=14000):
    """Write a top-level vector folder of `count` packets drawn by draw(index, attempt).

    The packets go back to back from idle.  The manifest lists the index and
    attempt of every packet (always 0), so the records the design wrote can
    be matched with their packets later.
    """
    os.makedirs(out_dir, exist_ok=True)
    script = vectors_top.Script(name)
    script.ring_log2 = max(6, int(math.ceil(math.log2(max(count, 2)))))
    script.max_latency = max_latency
    script.setup()
    script.load_commit(0, bank)
    script.enable()
    manifest = []
    for index in range(count):
        cte = draw(index, 0)
        script.packet(list(cte.beats))
        manifest.append((index, 0))
    script.send_all()
    script.files(out_dir)

    # Give long runs a watchdog in proportion to their packets
    path = os.path.join(out_dir, "expect.txt")
    with open(path) as handle:
        lines = handle.read().splitlines()
    lines = ["watchdog %d" % max(400000, 20000 * count) if line.startswith("watchdog ") else line
             for line in lines]
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(out_dir, MANIFEST), "w") as handle:
        handle.write("settings %s\n" % " ".join("%s=%s" % item for item in sorted(settings.items())))
        for index, attempt in manifest:
            handle.write("%d %d\n" % (index, attempt))
    return script.records


def read_run(path, label):
    """Settings, manifest, written and model records of a top-level run, and whether their counts agree."""
    folder = os.path.dirname(os.path.abspath(path))
    settings, manifest = read_manifest(folder)
    records = read_records(path)
    expected = read_records(os.path.join(folder, "records.hex"))
    print("%s: %d written, %d packets in the manifest" % (label, len(records), len(manifest)))
    ok = len(records) == len(manifest)
    if not ok:
        print("FAIL %s: %d records for %d packets" % (label, len(records), len(manifest)))
    return settings, manifest, records, expected, ok


def write_table(path, rows):
    """Every result row as one line of JSON."""
    with open(path, "w") as handle:
        for row in rows:
            handle.write(json.dumps(row, default=float) + "\n")


def read_manifest(folder):
    """Settings and (index, attempt) rows of a folder's manifest."""
    settings = {}
    rows = []
    with open(os.path.join(folder, MANIFEST)) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "settings":
                settings = dict(field.split("=", 1) for field in fields[1:])
            else:
                rows.append((int(fields[0]), int(fields[1])))
    return settings, rows
