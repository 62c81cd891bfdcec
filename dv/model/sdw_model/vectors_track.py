"""Track vectors"""

import copy
import os

from . import control, pack, rng, track

P = pack.param
N_JOBS = P("N_JOBS")
MAX_SRC = P("MAX_SRC")
STAMP_MOD = 1 << P("TS_W")
LAST_EPOCH = (1 << P("EPOCH_W")) - 1

# A sweep during the traffic removes nothing as long as the traffic between two idle_sweeps or reset events is
# shorter than the testbench's sweep period of 262,144 cycles, which leaves 1,000 cycles a record
SEGMENT_RECORDS = 250

# An update takes at least two rotations and two vectorings of 16 iterations on the one CORDIC, so an abort
# 48 cycles after the take still finds the record in work
ABORT_INSIDE_CYCLES = (1, 2, 3, 8, 17, 31, 48)

DEFAULT_PARAM = {"enable": 1, "alpha": 128, "beta": 64, "gate": 0x1000, "misses": 3, "timeout": 1000000,
                 "dt_min": 1000, "horizon": 1000000}

CASES = {
    "first_packet": "first records of tags on fresh slots, including slots 0 and 255, then updates",
    "pass_through": "tracking disabled and N_SRC 0 records mixed with updates of the same slots",
    "ownership": "address change and epoch change on one slot, back and forth",
    "dt_zero": "records with the timestamp of the track: position moves, rate stays",
    "dt_min_edge": "dt = TRACK_DT_MIN - 1, TRACK_DT_MIN and TRACK_DT_MIN + 1, also with TRACK_DT_MIN 0 and 1",
    "dt_huge": "dt near 2^32 with TRACK_TIMEOUT 0xFFFFFFFF, not a timeout",
    "timeout_edge": "dt = TRACK_TIMEOUT and TRACK_TIMEOUT + 1, also with TRACK_TIMEOUT 0",
    "miss_limit": "coasting to the restart with TRACK_MISSES 0, 1, 3 and 15",
    "gate_edges": "the nearest peak at d = TRACK_GATE and at TRACK_GATE + 1",
    "azimuth_wrap": "tracks moving across azimuth 0 in both directions",
    "zenith_pass": "tracks moving straight under the zenith",
    "horizon_coast": "a track at elevation 80 degrees moving outward coasts past the horizon",
    "mid_elevations": "random directions at elevations 20 to 70 degrees with small motion and noise",
    "reflection_first": "three peaks with the reflection first and the direct path second, and tied peaks",
    "direct_last": "three peaks with two reflections first and the direct path third",
    "horizon_cap": "gaps above TRACK_HORIZON cap the prediction",
    "rate_saturation": "rate driven to the 18-bit limits by steps of 20 degrees a microsecond",
    "idle_sweep": "tracks idle for two and three sweep periods restart, none for zero",
    "stamp_wrap_return": "a tag back 2^32 + 40,000 microseconds later restarts after idle sweeps",
    "epoch_wrap": "tracks of epoch 0 are invalid after a wrap, tracks of 0xFFFF are kept",
    "abort_before": "abort clears slots before their tags' next records",
    "abort_inside": "abort while an update is in work, then the same tag's next record",
    "abort_after": "abort after a record has left, then the same tag's next record",
    "reset_mid": "reset between records: every track restarts",
    "random_traffic": "about 200 records over the 256 slots with repeats, random parameters, one to three peaks",
    "random_registers": "240 records on 24 slots with every register drawn per job, edges 0, 1 and the largest weighted",
    "random_clears": "220 records on 12 slots with aborts, aborts in work, epoch wraps, resets and idle sweeps among them",
    "sweep_in_traffic": "ten sweeps of the store placed among records, inside an update, at its write and beside clears",
}


class Tag:
    """A device on one context slot."""

    def __init__(self, address, index, epoch=1):
        self.address = address
        self.index = index
        self.epoch = epoch


class Case:
    def __init__(self, name, generator):
        self.name = name
        self.generator = generator
        self.store = track.TrackStore()
        self.inputs = []
        self.descs = []
        self.jobs = []
        self.outputs = []
        self.events = []
        self.segment = 0
        self.used_addresses = set()
        self.used_indices = set()

        # Slots whose bits a sweep inside traffic leaves to timing
        self.window_end = 0
        self.doomed = set()
        self.loose_used = set()
        self.loose_valid = set()
        self.phase_known = True
        self.sweeps = 0

    # Tags

    def tag(self, index=None, epoch=1):
        while True:
            address = int(self.generator.integers(1, 1 << 48))
            if address not in self.used_addresses:
                break
        self.used_addresses.add(address)
        while index is None or index in self.used_indices and len(self.used_indices) < track.N_TRACKS:
            index = int(self.generator.integers(track.N_TRACKS))
        self.used_indices.add(index)
        return Tag(address, index, epoch)

    # Records

    def result(self, number, peaks, n_src):
        result = pack.zero("sdw_result_t")
        result["tag"] = control.job_tag(number)
        result["n_src"] = n_src
        result["quality"] = {name: int(self.generator.integers(-(1 << 15), 1 << 15))
                             for name in ("log2_lmax", "log2_lnext", "log2_noise", "mdl_margin")}
        for k, (az, el) in enumerate(peaks[:n_src]):
            result["peak"][k] = {"cost": int(self.generator.integers(1 << 32)), "el": el, "az": az}
        return result

    def build(self, tag, stamp, peaks, n_src=None, address=None, epoch=None, **param):
        number = len(self.inputs)
        n_src = len(peaks) if n_src is None else n_src
        if n_src > MAX_SRC or any(not (0 <= az < 3600 and 0 <= el <= 900) for az, el in peaks):
            raise ValueError("record %d: peaks %s outside the search ranges" % (number, peaks))
        hdr = control.make_hdr(dev_addr=tag.address if address is None else address,
                               channel=int(self.generator.integers(40)), timestamp=stamp)
        desc = control.make_desc(hdr, seq=number, bank=int(self.generator.integers(2)),
                                 epoch=tag.epoch if epoch is None else epoch)
        job = {"param": dict(DEFAULT_PARAM), "index": tag.index}
        job["param"].update(param)
        return self.result(number, peaks, n_src), desc, job

    def record(self, tag, stamp, peaks, **kwargs):
        """Offer one record; returns its track fields."""
        result, desc, job = self.build(tag, stamp % STAMP_MOD, peaks, **kwargs)
        self.segment += 1
        if self.segment > SEGMENT_RECORDS:
            raise ValueError("%s: more than %d records without an idle or a reset" % (self.name, SEGMENT_RECORDS))
        self.settle(result, desc, job)
        self.inputs.append(result)
        self.descs.append(desc)
        self.jobs.append(job)
        fields = self.store.process(result, desc, job)
        self.outputs.append({"fields": fields, "result": result})
        return fields

    def in_window(self):
        return len(self.inputs) < self.window_end

    def unsure(self, index):
        """True when the valid bit of a slot depends on where a sweep fell."""
        return index in self.loose_valid or (self.in_window() and index in self.doomed)

    def restarts_anyway(self, index, desc, job):
        word = self.store.word(index)
        dt = (desc["hdr"]["timestamp"] - word["stamp"]) % STAMP_MOD
        return (word["dev_addr"] != desc["hdr"]["dev_addr"] or word["epoch"] != desc["epoch"]
                or dt > job["param"]["timeout"])

    def settle(self, result, desc, job):
        """Check that a record does not depend on where a sweep fell, and note the bits it leaves open."""
        if not self.store.on_update_path(result, job):
            return
        index = job["index"]
        if self.unsure(index) and not self.restarts_anyway(index, desc, job):
            raise ValueError("%s record %d: slot %d may be invalid by a sweep, so the record must restart"
                             % (self.name, len(self.inputs), index))

        # A write near a sweep is valid either way, but its used bit is not known
        self.loose_valid.discard(index)
        if self.in_window():
            self.loose_used.add(index)
        else:
            self.loose_used.discard(index)

    def forget(self, indices):
        for index in indices:
            self.loose_used.discard(index)
            self.loose_valid.discard(index)

    def peek(self, tag, stamp, peaks, **kwargs):
        """Fields a record would get, without offering it."""
        result, desc, job = self.build(tag, stamp % STAMP_MOD, peaks, **kwargs)
        return copy.deepcopy(self.store).process(result, desc, job)

    def predicted(self, tag, stamp, horizon=DEFAULT_PARAM["horizon"]):
        """Angles of a track's prediction at a stamp, as a peak."""
        word = self.store.word(tag.index)
        h = min((stamp - word["stamp"]) % STAMP_MOD, horizon)
        return track.angles(*[track.sat(x + track.rnd(v * h, 16)) for x, v in zip(word["dir"], word["rate"])])

    def expect(self, fields, state, peak=None):
        states = state if isinstance(state, tuple) else (state,)
        if fields["state"] not in states or (peak is not None and fields["peak"] != peak):
            raise RuntimeError("%s record %d: state %d peak %d, the case needs state %s peak %s"
                               % (self.name, len(self.inputs) - 1, fields["state"], fields["peak"], state, peak))
        return fields

    # Events

    def event(self, kind, *arguments):
        self.events.append((len(self.inputs), kind) + tuple(arguments))

    def drain(self):
        self.event("drain")

    def abort(self, indices):
        if not 1 <= len(indices) <= N_JOBS:
            raise ValueError("an abort clears one to %d slots" % N_JOBS)
        self.event("abort", *indices)
        self.store.abort_clear(indices)
        self.forget(indices)

    def abort_inside(self, tag, stamp, peaks, indices, **kwargs):
        """Offer a record of the update path and abort it in work."""
        if not 1 <= len(indices) <= N_JOBS:
            raise ValueError("an abort clears one to %d slots" % N_JOBS)

        # Clear the record's own slot, so that the store does not depend on whether its write was made
        if tag.index not in indices:
            raise ValueError("abort_inside must clear the slot of the record it cuts")
        result, desc, job = self.build(tag, stamp % STAMP_MOD, peaks, **kwargs)
        if not self.store.on_update_path(result, job):
            raise ValueError("abort_inside on a pass-through record")
        cycles = int(self.generator.choice(ABORT_INSIDE_CYCLES))

        # Drain first, so that no earlier record is still in the unit at the abort
        self.drain()
        self.event("abort_inside", cycles, *indices)
        self.segment += 1
        self.inputs.append(result)
        self.descs.append(desc)
        self.jobs.append(job)
        self.store.abort_clear(indices)
        self.forget(indices)

    def wrap(self):
        self.event("wrap")
        self.forget([index for index in range(track.N_TRACKS) if self.store.zero_epoch(index)])
        self.store.epoch_wrap()

    def idle_sweeps(self, k):
        if self.in_window() and k:
            raise ValueError("%s: idle sweeps inside a sweep window" % self.name)
        self.event("idle_sweeps", k)
        self.store.idle_sweeps(k)
        if k:
            self.segment = 0
            self.forget(range(track.N_TRACKS))

            # The sweep counter keeps counting through the idle, so where the next sweep falls is not known
            self.phase_known = False

    def reset(self):
        if self.in_window():
            raise ValueError("%s: reset inside a sweep window" % self.name)
        self.event("reset")
        self.store.reset()
        self.segment = 0
        self.forget(range(track.N_TRACKS))
        self.phase_known = True

    def sweep(self, cycles, records):
        """Stop the given cycles before the next sweep, then offer records around it."""
        if not self.phase_known:
            raise ValueError("%s: a sweep event needs a reset after idle sweeps" % self.name)
        if self.in_window():
            raise ValueError("%s: sweep inside a sweep window" % self.name)
        self.event("sweep", cycles, records)

        # Model the sweep ahead of the window, and keep the window off the slots where that matters
        self.doomed = {index for index in range(track.N_TRACKS)
                       if self.store.valid(index) and not self.store.used(index)}
        kept = {index for index in self.loose_used if self.store.valid(index)}
        self.loose_used = set()
        self.store.sweep()
        self.loose_valid = {index for index in self.loose_valid | kept if self.store.valid(index)}
        self.window_end = len(self.inputs) + records
        self.segment = 0
        self.sweeps += 1

    # Helpers of the cases

    def noise(self, scale=2):
        return int(self.generator.integers(-scale, scale + 1))

    def random_peak(self):
        return int(self.generator.integers(3600)), int(self.generator.integers(901))

    def far_peaks(self, az, el, count=1):
        """Peaks at least 60 degrees of azimuth or elevation from (az, el)."""
        out = []
        while len(out) < count:
            peak = self.random_peak()
            if min((peak[0] - az) % 3600, (az - peak[0]) % 3600) >= 600 or abs(peak[1] - el) >= 600:
                out.append(peak)
        return out

    def walk(self, tag, stamp, start, step, records, period, **param):
        """Records of a tag moving at a constant step in azimuth and elevation; returns the next stamp."""
        az, el = start
        for _ in range(records):
            self.record(tag, stamp, [(int(az) % 3600, int(max(0, min(900, el))))], **param)
            az += step[0]
            el += step[1]
            stamp += period
        return stamp


def extra_peaks(c, peaks):
    """Add zero to two random peaks after the given ones."""
    count = int(c.generator.integers(0, MAX_SRC - len(peaks) + 1))
    return peaks + [c.random_peak() for _ in range(count)]


# Cases

def first_packet(c):
    tags = [c.tag(0), c.tag(255), c.tag(), c.tag()]
    stamp = int(c.generator.integers(STAMP_MOD))
    for tag in tags:
        peak = (int(c.generator.integers(3600)), int(c.generator.integers(901)))
        c.expect(c.record(tag, stamp, extra_peaks(c, [peak])), track.NEW)
        stamp += 3000
    for n in range(3):
        for tag in tags:
            word = c.store.word(tag.index)
            az, el = track.angles(*word["dir"])
            c.expect(c.record(tag, stamp, [(az, el)]), track.UPDATED)
            stamp += 7000


def pass_through(c):
    tags = [c.tag() for _ in range(3)]
    stamp = 50000
    position = {tag.index: (int(c.generator.integers(3600)), int(c.generator.integers(200, 800))) for tag in tags}
    for n in range(60):
        tag = tags[int(c.generator.integers(len(tags)))]
        az, el = position[tag.index]
        az, el = (az + c.noise()) % 3600, el + c.noise()
        position[tag.index] = (az, el)
        kind = int(c.generator.integers(5))
        peaks = extra_peaks(c, [(az, el)])
        if kind == 0:
            # Disabled, with another address and a gap that would restart the track
            c.expect(c.record(tag, stamp + 5000000, peaks, enable=0, address=tag.address ^ 1), track.NONE)
        elif kind == 1:
            c.expect(c.record(tag, stamp, peaks, n_src=0), track.NONE)
        elif kind == 2:
            c.expect(c.record(tag, stamp, [], n_src=0, enable=0), track.NONE)
        else:
            c.record(tag, stamp, peaks)
        stamp += int(c.generator.integers(1000, 30000))


def ownership(c):
    a = c.tag(77)
    b = Tag(c.tag().address, 77)
    stamp = 1000
    c.expect(c.record(a, stamp, [(1200, 300)]), track.NEW)
    c.expect(c.record(a, stamp + 10000, [(1202, 301)]), track.UPDATED)
    c.expect(c.record(b, stamp + 20000, [(1202, 301)]), track.NEW)
    c.expect(c.record(b, stamp + 30000, [(1204, 302)]), track.UPDATED)
    c.expect(c.record(a, stamp + 40000, [(1204, 302)]), track.NEW)
    c.expect(c.record(a, stamp + 50000, [(1206, 303)], epoch=2), track.NEW)
    c.expect(c.record(a, stamp + 60000, [(1208, 304)], epoch=2), track.UPDATED)
    c.expect(c.record(a, stamp + 70000, [(1210, 305)], epoch=1), track.NEW)
    c.expect(c.record(a, stamp + 80000, [(1212, 306)], epoch=1), track.UPDATED)
    c.expect(c.record(a, stamp + 90000, [(1214, 307)], epoch=0), track.NEW)
    c.expect(c.record(a, stamp + 100000, [(1216, 308)], epoch=LAST_EPOCH), track.NEW)

    # Addresses one bit apart, alternating on one slot
    d = Tag(c.tag().address, 78)
    e = Tag(d.address ^ (1 << 47), 78)
    for n in range(6):
        c.expect(c.record((d, e)[n % 2], stamp + 200000 + 1000 * n, [(500, 500)]), track.NEW)
    c.expect(c.record(e, stamp + 300000, [(500, 500)]), track.UPDATED)


def dt_zero(c):
    tag = c.tag()
    stamp = 123456
    c.expect(c.record(tag, stamp, [(3000, 450)]), track.NEW)
    c.expect(c.record(tag, stamp, [(3004, 452)], dt_min=0), track.UPDATED)
    stamp = c.walk(tag, stamp + 20000, (3008, 454), (4, 2), 5, 20000)
    for n in range(4):
        c.expect(c.record(tag, stamp - 20000, [(3030 + n, 464 + n)], dt_min=n % 2), track.UPDATED)
    c.expect(c.record(tag, stamp, [(3032, 466)]), track.UPDATED)


def dt_min_edge(c):
    for dt_min in (5000, 1, 0, 0xFFFFFF):
        for offset in (-1, 0, 1):
            if dt_min + offset < 0:
                continue
            tag = c.tag()
            stamp = c.walk(tag, 1000, (100 + 300 * offset, 300), (3, 2), 4, 30000, dt_min=1000)
            last = stamp - 30000
            before = c.store.word(tag.index)["rate"]
            peak = c.predicted(tag, last + dt_min + offset)
            peak = ((peak[0] + 3) % 3600, min(900, peak[1] + 2))
            c.expect(c.record(tag, last + dt_min + offset, [peak], dt_min=dt_min, timeout=0xFFFFFFFF), track.UPDATED)
            moved = c.store.word(tag.index)["rate"] != before
            if moved != (dt_min + offset >= max(1, dt_min)):
                raise RuntimeError("dt_min_edge: rate change does not follow TRACK_DT_MIN %d" % dt_min)


def dt_huge(c):
    for dt in ((1 << 32) - 1, (1 << 32) - 2, 0xF0000000, 0x80000000, 0x7FFFFFFF):
        tag = c.tag()
        stamp = c.walk(tag, int(c.generator.integers(STAMP_MOD)), (2000, 600), (2, 1), 4, 15000,
                       timeout=0xFFFFFFFF)
        last = stamp - 15000
        horizon = int(c.generator.choice([0, 100000, 0xFFFFFF]))
        peak = c.predicted(tag, last + dt, horizon)
        peak = ((peak[0] + c.noise(5)) % 3600, min(900, max(0, peak[1] + c.noise(5))))
        # A long horizon takes the prediction far off the sphere, so the track may coast
        c.expect(c.record(tag, last + dt, [peak], timeout=0xFFFFFFFF, horizon=horizon, gate=0xFFFF),
                 (track.UPDATED, track.COASTED) if horizon > 100000 else track.UPDATED)
        peak = c.predicted(tag, last + dt + 20000, 0)
        c.expect(c.record(tag, last + dt + 20000, [peak], timeout=0xFFFFFFFF, horizon=0),
                 (track.UPDATED, track.COASTED))


def timeout_edge(c):
    for timeout in (30000, 0, 1, 0xFFFFFFFE):
        for offset, state in ((0, track.UPDATED), (1, track.NEW)):
            tag = c.tag()
            stamp = c.walk(tag, 0xFFFF0000, (900, 100), (5, 3), 3, 20000)
            last = stamp - 20000
            peak = c.predicted(tag, last + timeout + offset)
            c.expect(c.record(tag, last + timeout + offset, [peak], timeout=timeout), state)


def miss_limit(c):
    for limit in (0, 1, 3, 15):
        tag = c.tag()
        stamp = c.walk(tag, 1000, (1800, 500), (3, -2), 4, 20000, misses=limit)
        for miss in range(limit):
            c.expect(c.record(tag, stamp, extra_peaks(c, c.far_peaks(1812, 492)), misses=limit), track.COASTED)
            stamp += 20000
        c.expect(c.record(tag, stamp, c.far_peaks(1812, 492, 2), misses=limit), track.NEW)
        az, el = track.angles(*c.store.word(tag.index)["dir"])
        c.expect(c.record(tag, stamp + 20000, [(az, el)], misses=limit), track.UPDATED)

        # A hit between misses starts the count again
        if limit >= 1:
            c.expect(c.record(tag, stamp + 40000, c.far_peaks(az, el), misses=limit), track.COASTED)
            c.expect(c.record(tag, stamp + 60000, [(az, el)], misses=limit), track.UPDATED)
            c.expect(c.record(tag, stamp + 80000, c.far_peaks(az, el), misses=limit), track.COASTED)


def gate_edges(c):
    trials = 0
    while trials < 12:
        tag = c.tag()
        start = (int(c.generator.integers(3600)), int(c.generator.integers(100, 800)))
        stamp = c.walk(tag, 5000, start, (3, 2), 4, 20000)
        offset = (int(c.generator.integers(-40, 41)), int(c.generator.integers(-40, 41)))
        peaks = [((start[0] + 12 + offset[0]) % 3600, start[1] + 8 + offset[1])]
        if trials % 3 == 2:
            peaks = c.far_peaks(*peaks[0]) + peaks + c.far_peaks(*peaks[0])
        probe = c.peek(tag, stamp, peaks, gate=0xFFFF)
        distance = probe["residual"]
        if probe["state"] != track.UPDATED or not 1 <= distance < 0xFFFF:
            continue
        gate = distance if trials % 2 == 0 else distance - 1
        state = track.UPDATED if gate == distance else track.COASTED
        fields = c.expect(c.record(tag, stamp, peaks, gate=gate), state)
        if fields["residual"] != distance:
            raise RuntimeError("gate_edges: residual %d, probe %d" % (fields["residual"], distance))
        trials += 1


def azimuth_wrap(c):
    for start, step, el in ((3500, 6, 600), (80, -5, 300), (3590, 2, 880), (20, -1, 30)):
        tag = c.tag()
        c.walk(tag, 1000, (start, el), (step, 0), 30, 20000)


def zenith_pass(c):
    for az, step in ((900, 10), (0, 15), (2250, 7), (1300, 30)):
        tag = c.tag()
        stamp = 1000
        for n in range(-12, 13):
            el = abs(step * n)
            side = az if n < 0 else (az + 1800) % 3600
            c.record(tag, stamp, [(side if el else 0, min(el, 900))], gate=0x2000)
            stamp += 20000


def horizon_coast(c):
    tag = c.tag()
    stamp = c.walk(tag, 1000, (450, 740), (0, 10), 7, 50000, misses=15, gate=0x2000, horizon=0xFFFFFF)
    seen = False
    for n in range(15):
        stamp += 400000
        fields = c.expect(c.record(tag, stamp, c.far_peaks(450, 800), misses=15, horizon=0xFFFFFF), track.COASTED)
        seen |= fields["el"] == 900 and c.store.word(tag.index)["dir"][2] < 0
    if not seen:
        raise RuntimeError("horizon_coast: the prediction never passed the horizon")
    c.expect(c.record(tag, stamp + 1000, c.far_peaks(450, 800), misses=15), track.NEW)


def mid_elevations(c):
    tags = [c.tag() for _ in range(8)]
    state = {}
    for tag in tags:
        state[tag.index] = [int(c.generator.integers(3600)), int(c.generator.integers(200, 701)),
                            int(c.generator.integers(-6, 7)), int(c.generator.integers(-4, 5))]
    stamp = 1000
    for n in range(120):
        tag = tags[n % len(tags)]
        az, el, step_az, step_el = state[tag.index]
        az, el = (az + step_az) % 3600, min(700, max(200, el + step_el))
        state[tag.index][:2] = [az, el]
        peaks = [((az + c.noise()) % 3600, el + c.noise())]
        if c.generator.integers(4) == 0:
            peaks = peaks + c.far_peaks(az, el, int(c.generator.integers(1, 3)))
        c.record(tag, stamp, peaks, alpha=int(c.generator.integers(32, 256)), beta=int(c.generator.integers(0, 128)))
        stamp += int(c.generator.integers(2000, 12000))


def reflection_first(c):
    for n in range(4):
        tag = c.tag()
        start = (int(c.generator.integers(3600)), int(c.generator.integers(200, 800)))
        stamp = c.walk(tag, 1000, start, (2, 1), 4, 20000)
        az, el = (start[0] + 8) % 3600, start[1] + 4
        for _ in range(6):
            reflection = c.far_peaks(az, el)[0]
            other = c.far_peaks(az, el)[0]
            c.expect(c.record(tag, stamp, [reflection, (az, el), other]), track.UPDATED, peak=1)
            az, el, stamp = (az + 2) % 3600, el + 1, stamp + 20000

        # Tied peaks go to the lower index
        c.expect(c.record(tag, stamp, [c.far_peaks(az, el)[0], (az, el), (az, el)]), track.UPDATED, peak=1)
        c.expect(c.record(tag, stamp + 20000, [(az, el), (az, el), c.far_peaks(az, el)[0]]), track.UPDATED, peak=0)


def direct_last(c):
    for n in range(4):
        tag = c.tag()
        start = (int(c.generator.integers(3600)), int(c.generator.integers(200, 800)))
        stamp = c.walk(tag, 1000, start, (2, 1), 4, 20000)
        az, el = (start[0] + 8) % 3600, start[1] + 4
        for _ in range(6):
            c.expect(c.record(tag, stamp, c.far_peaks(az, el, 2) + [(az, el)]), track.UPDATED, peak=2)
            az, el, stamp = (az + 2) % 3600, el + 1, stamp + 20000

        # A miss with three far peaks coasts and reports peak 0
        c.expect(c.record(tag, stamp, c.far_peaks(az, el, 3)), track.COASTED, peak=0)
        stamp += 20000
        az, el = track.angles(*c.store.word(tag.index)["dir"])
        c.expect(c.record(tag, stamp, c.far_peaks(az, el, 2) + [(az, el)]), track.UPDATED, peak=2)


def horizon_cap(c):
    for horizon in (0, 1, 10000, 60000):
        tag = c.tag()
        stamp = c.walk(tag, 1000, (1500, 400), (6, 4), 5, 20000, horizon=horizon)
        for gap in (horizon + 1, horizon + 50000, 900000):
            word = c.store.word(tag.index)
            capped = [track.sat(x + track.rnd(v * min(gap, horizon), 16)) for x, v in zip(word["dir"], word["rate"])]
            last = stamp - 20000
            c.record(tag, last + gap, [track.angles(*capped)], horizon=horizon)
            stamp = last + gap + 20000
        c.record(tag, stamp, c.far_peaks(1500, 400), horizon=horizon)


def rate_saturation(c):
    tag = c.tag()
    for n in range(40):
        c.record(tag, 1000 + n, [(200 * n % 3600, 900)], alpha=255, beta=255, gate=0xFFFF, dt_min=1, horizon=1)
    rate = c.store.word(tag.index)["rate"]
    if (1 << 17) - 1 not in rate and -(1 << 17) not in rate:
        raise RuntimeError("rate_saturation: no component at the limit")

    # Coast on a saturated rate
    other = c.tag()
    stamp = 1000
    for n in range(12):
        c.record(other, stamp, [((300 * n) % 3600, 600)], alpha=255, beta=255, gate=0xFFFF, dt_min=1, horizon=1)
        stamp += 2
    c.record(other, stamp + 100000, c.far_peaks(0, 600), horizon=100000, misses=2)


def idle_sweep(c):
    tags = [c.tag() for _ in range(3)]
    stamp = 1000
    for tag in tags:
        stamp = c.walk(tag, stamp, (int(c.generator.integers(3600)), 450), (2, 2), 3, 10000)
    c.idle_sweeps(0)
    for tag in tags:
        az, el = track.angles(*c.store.word(tag.index)["dir"])
        c.expect(c.record(tag, stamp, [(az, el)]), track.UPDATED)
        stamp += 10000
    for k in (2, 3):
        c.idle_sweeps(k)
        for tag in tags:
            az, el = track.angles(*c.store.word(tag.index)["dir"])
            c.expect(c.record(tag, stamp, [(az, el)]), track.NEW)
            stamp += 10000
        for tag in tags:
            az, el = track.angles(*c.store.word(tag.index)["dir"])
            c.expect(c.record(tag, stamp, [(az, el)]), track.UPDATED)
            stamp += 10000


def stamp_wrap_return(c):
    tag = c.tag()
    stamp = int(c.generator.integers(STAMP_MOD))
    stamp = c.walk(tag, stamp, (3300, 620), (2, 1), 4, 20000)
    last = stamp - 20000

    # 40,000 microseconds later the track continues
    c.expect(c.record(tag, last + 40000, [(3310, 625)]), track.UPDATED)
    last += 40000

    # 2^32 + 40,000 later it would look the same, so the idle sweeps must have removed it
    probe = c.peek(tag, last + STAMP_MOD + 40000, [(3312, 626)])
    if probe["state"] != track.UPDATED:
        raise RuntimeError("stamp_wrap_return: the return would not match without the sweeps")
    c.idle_sweeps(2)
    c.expect(c.record(tag, last + STAMP_MOD + 40000, [(3312, 626)]), track.NEW)
    c.expect(c.record(tag, last + STAMP_MOD + 60000, [(3313, 626)]), track.UPDATED)


def epoch_wrap(c):
    old = c.tag(epoch=0)
    late = c.tag(epoch=LAST_EPOCH)
    moved = c.tag(epoch=0)
    stamp = 1000
    for tag in (old, late, moved):
        stamp = c.walk(tag, stamp, (int(c.generator.integers(3600)), 500), (1, 1), 3, 10000)

    # The slot of an epoch-0 track taken over in epoch 0xFFFF is kept
    taker = Tag(c.tag().address, moved.index, LAST_EPOCH)
    c.expect(c.record(taker, stamp, [(100, 100)]), track.NEW)
    stamp += 10000
    c.wrap()
    for tag, state in ((old, track.NEW), (late, track.UPDATED), (taker, track.UPDATED)):
        az, el = track.angles(*c.store.word(tag.index)["dir"])
        c.expect(c.record(tag, stamp, [(az, el)]), state)
        stamp += 10000

    # A track of epoch 0 written after the wrap goes at the next one
    az, el = track.angles(*c.store.word(old.index)["dir"])
    c.expect(c.record(old, stamp, [(az, el)]), track.UPDATED)
    c.wrap()
    c.expect(c.record(old, stamp + 10000, [(az, el)]), track.NEW)
    c.expect(c.record(late, stamp + 20000, [track.angles(*c.store.word(late.index)["dir"])]), track.UPDATED)


def established(c, count, stamp=1000):
    tags = []
    for _ in range(count):
        while True:
            tag = c.tag()
            if tag.index not in [other.index for other in tags]:
                break
        stamp = c.walk(tag, stamp, (int(c.generator.integers(3600)), int(c.generator.integers(100, 800))),
                       (2, 1), 3, 10000)
        tags.append(tag)
    return tags, stamp


def next_record(c, tag, stamp, state):
    az, el = track.angles(*c.store.word(tag.index)["dir"])
    return c.expect(c.record(tag, stamp, [(az, el)]), state)


def abort_before(c):
    tags, stamp = established(c, 5)
    c.abort([tags[0].index, tags[1].index])
    for tag, state in zip(tags, (track.NEW, track.NEW, track.UPDATED, track.UPDATED, track.UPDATED)):
        next_record(c, tag, stamp, state)
        stamp += 10000
    c.abort([tags[2].index, tags[3].index, tags[4].index, c.tag().index])
    for tag, state in zip(tags, (track.UPDATED, track.UPDATED, track.NEW, track.NEW, track.NEW)):
        next_record(c, tag, stamp, state)
        stamp += 10000


def abort_inside(c):
    tags, stamp = established(c, 4)
    for n, tag in enumerate(tags):
        indices = [tag.index] + [other.index for other in tags[n + 1:n + 2]]
        az, el = track.angles(*c.store.word(tag.index)["dir"])
        c.abort_inside(tag, stamp, extra_peaks(c, [(az, el)]), indices)
        stamp += 10000
        next_record(c, tag, stamp, track.NEW)
        stamp += 10000
        next_record(c, tag, stamp, track.UPDATED)
        stamp += 10000


def abort_after(c):
    tags, stamp = established(c, 4)
    for n, tag in enumerate(tags):
        next_record(c, tag, stamp, track.UPDATED)
        other = tags[(n + 1) % len(tags)]
        next_record(c, other, stamp + 1000, track.UPDATED)
        c.abort([tag.index])
        next_record(c, tag, stamp + 10000, track.NEW)
        next_record(c, other, stamp + 11000, track.UPDATED)
        stamp += 20000


def reset_mid(c):
    tags, stamp = established(c, 6)
    c.reset()
    for tag in tags:
        next_record(c, tag, stamp, track.NEW)
        stamp += 10000
    for tag in tags:
        next_record(c, tag, stamp, track.UPDATED)
        stamp += 10000
    c.reset()
    c.reset()
    next_record(c, tags[0], stamp, track.NEW)


def random_traffic(c):
    indices = [int(x) for x in c.generator.choice(track.N_TRACKS, 20, replace=False)]

    # A few slots shared by two tags
    indices += [indices[int(c.generator.integers(20))] for _ in range(4)]
    tags = [c.tag(index, epoch=int(c.generator.choice([1, 1, 1, 2]))) for index in indices]
    motion = [[int(c.generator.integers(3600)), int(c.generator.integers(0, 901)), int(c.generator.integers(-8, 9)),
               int(c.generator.integers(-5, 6))] for _ in tags]
    stamp = int(c.generator.integers(STAMP_MOD))
    for n in range(200):
        which = int(c.generator.integers(len(tags)))
        tag = tags[which]
        az, el, step_az, step_el = motion[which]
        az = (az + step_az) % 3600
        el = el + step_el
        if not 0 <= el <= 900:
            motion[which][3] = -step_el
            el = min(900, max(0, el))
        motion[which][:2] = [az, el]
        direct = ((az + c.noise(3)) % 3600, min(900, max(0, el + c.noise(3))))
        peaks = [direct] + [c.random_peak() for _ in range(int(c.generator.integers(0, 3)))]
        if len(peaks) > 1 and c.generator.integers(3) == 0:
            peaks[0], peaks[1] = peaks[1], peaks[0]
        param = {"alpha": int(c.generator.integers(256)), "beta": int(c.generator.integers(256)),
                 "gate": int(c.generator.choice([0, 0x400, 0x1000, 0x1000, 0x4000, 0xFFFF])),
                 "misses": int(c.generator.integers(16)),
                 "timeout": int(c.generator.choice([0, 50000, 1000000, 10000000, 10000000, 0xFFFFFFFF])),
                 "dt_min": int(c.generator.choice([0, 1, 1000, 20000, 0xFFFFFF])),
                 "horizon": int(c.generator.choice([0, 5000, 100000, 1000000, 0xFFFFFF]))}
        draw = int(c.generator.integers(20))
        if draw == 0:
            param["enable"] = 0
        n_src = 0 if draw == 1 else None
        epoch = tag.epoch + 1 if draw == 2 else None
        c.record(tag, stamp, peaks, n_src=n_src, epoch=epoch, **param)
        stamp += int(c.generator.choice([0, int(c.generator.integers(1, 2000)), int(c.generator.integers(1, 40000))]))

        # Events between records
        if n in (60, 140):
            slots = sorted(set(indices))
            c.abort([int(x) for x in c.generator.choice(slots, int(c.generator.integers(1, 5)), replace=False)])
        elif n == 100:
            c.wrap()
        elif n == 170:
            c.idle_sweeps(0)


# Random sessions

REGISTER_MAX = {"alpha": (1 << P("TRACK_COEF_W")) - 1, "beta": (1 << P("TRACK_COEF_W")) - 1,
                "gate": (1 << P("TRACK_GATE_W")) - 1, "misses": (1 << P("TRACK_MISSES_W")) - 1,
                "timeout": STAMP_MOD - 1, "dt_min": (1 << P("TRACK_DT_MIN_W")) - 1,
                "horizon": (1 << P("TRACK_HORIZON_W")) - 1}
REGISTER_TYPICAL = {"alpha": (64, 128, 200), "beta": (16, 43, 64), "gate": (0x400, 0x1000, 0x2000, 0x4000),
                    "misses": (2, 3, 5), "timeout": (50000, 1000000, 10000000),
                    "dt_min": (500, 1000, 20000), "horizon": (5000, 100000, 1000000)}
HALF_STAMP = STAMP_MOD >> 1

# Leads of a sweep event: inside the first record's work, at its store write, among later arrivals.
# The first record of a window starts a new track, which this testbench saw leave 80 cycles after its offer.
LEAD_EARLY = (1, 48)
LEAD_WRITE = (72, 88)
LEAD_LATE = (300, 3000)

# With no record in the window, an abort or an epoch wrap right after the event is sampled 10 or 9 cycles after
# the lead starts, so these leads put it up to ten cycles either side of the sweep
LEAD_CLEAR = (1, 19)


class Session:
    """Tags on a pool of slots, with random registers, stamps and peaks."""

    def __init__(self, c, slots, fresh_share, edge_share, owner_share):
        self.c = c
        self.slots = list(slots)
        self.fresh_share = fresh_share
        self.edge_share = edge_share
        self.owner_share = owner_share
        self.tags = {}
        self.motion = {}
        self.profile = {}
        self.counts = {state: 0 for state in (track.NONE, track.NEW, track.UPDATED, track.COASTED)}
        self.follows = {}
        for index in self.slots:
            self.new_owner(index)

    # Draws

    def draw(self, low, high):
        return int(self.c.generator.integers(low, high + 1))

    def chance(self, share):
        return self.c.generator.random() < share

    def register(self, name):
        if self.chance(self.edge_share):
            return int(self.c.generator.choice([0, 1, REGISTER_MAX[name]]))
        if self.chance(0.5):
            return int(self.c.generator.choice(REGISTER_TYPICAL[name]))
        return self.draw(0, REGISTER_MAX[name])

    def address(self):
        while True:
            address = self.draw(1, (1 << 48) - 1)
            if address not in self.c.used_addresses:
                self.c.used_addresses.add(address)
                return address

    def new_owner(self, index, kind=None):
        """Put a new tag on a slot: a new address, an address one bit away, or the same address in another epoch."""
        old = self.tags.get(index)
        kind = self.draw(0, 2) if kind is None and old is not None else kind or 0
        epoch = int(self.c.generator.choice([1, 1, 2, 0, LAST_EPOCH]))
        if kind == 1:
            tag = Tag(old.address ^ (1 << self.draw(0, 47)), index, old.epoch)
        elif kind == 2:
            tag = Tag(old.address, index, (old.epoch + self.draw(1, LAST_EPOCH)) % (LAST_EPOCH + 1))
        else:
            tag = Tag(self.address(), index, epoch)
        self.tags[index] = tag
        self.motion[index] = [self.draw(0, 3599), self.draw(0, 900), self.draw(-8, 8), self.draw(-5, 5)]
        self.profile[index] = {name: self.register(name) if self.chance(0.3)
                               else int(self.c.generator.choice(REGISTER_TYPICAL[name])) for name in REGISTER_MAX}
        return tag

    def param(self, index):
        param = dict(self.profile[index])
        for name in REGISTER_MAX:
            if self.chance(self.fresh_share):
                param[name] = self.register(name)
        return param

    def stamp(self, index, param):
        """A stamp whose gap to the slot's last write sits on an edge of the registers or of the stamp range."""
        last = self.c.store.word(index)["stamp"]
        pick = self.draw(0, 15)
        if pick < 5:
            dt = self.draw(1, 50000)
        elif pick == 5:
            dt = 0
        elif pick == 6:
            dt = max(0, param["dt_min"] + self.draw(-1, 1))
        elif pick == 7:
            dt = param["timeout"] + self.draw(0, 1)
        elif pick == 8:
            dt = param["horizon"] + self.draw(-1, 1)
        elif pick == 9:
            dt = HALF_STAMP + self.draw(-2, 2)
        elif pick == 10:
            dt = STAMP_MOD - self.draw(1, 3)
        elif pick == 11:
            dt = self.draw(1, STAMP_MOD - 1)
        elif pick == 12:
            # Cross the wrap of the stamp from just below 2^32
            return self.draw(STAMP_MOD - 30000, STAMP_MOD - 1) if last < STAMP_MOD - 30000 else last + self.draw(1, 60000)
        else:
            dt = self.draw(1000, 40000)
        return (last + dt) % STAMP_MOD

    def peaks(self, index, stamp, param):
        """A direct peak near the prediction or the tag's own direction, reflections and ties."""
        tag = self.tags[index]
        word = self.c.store.word(index)
        az, el, step_az, step_el = self.motion[index]
        owned = self.c.store.valid(index) and word["dev_addr"] == tag.address and word["epoch"] == tag.epoch
        if owned and self.chance(0.8):
            az, el = self.c.predicted(tag, stamp, param["horizon"])
        az, el = (az + step_az) % 3600, min(900, max(0, el + step_el))
        self.motion[index][:2] = [az, el]
        scale = int(self.c.generator.choice([0, 2, 2, 8, 30]))
        direct = ((az + self.c.noise(scale)) % 3600, min(900, max(0, el + self.c.noise(scale))))
        count = self.draw(1, MAX_SRC)
        peaks = [self.c.random_peak() for _ in range(count)]
        if self.chance(0.85):
            peaks[self.draw(0, count - 1)] = direct
        if count > 1 and self.chance(0.15):
            first = self.draw(0, count - 1)
            peaks[(first + 1) % count] = peaks[first]
        return peaks

    # Records

    def pick(self):
        return int(self.c.generator.choice(self.slots))

    def record(self, index=None, update=False, owner=None):
        """One random record of the tag on a slot; with update set it takes the update path."""
        c = self.c
        index = self.pick() if index is None else index
        if owner is not None or self.chance(self.owner_share):
            self.new_owner(index, owner)

        # A slot that a sweep may have invalidated takes a new tag, so the record restarts either way
        if c.unsure(index):
            self.new_owner(index, 0)
        tag = self.tags[index]
        param = self.param(index)
        stamp = self.stamp(index, param)
        peaks = self.peaks(index, stamp, param)
        n_src = None
        draw = self.draw(0, 19)
        if not update and draw == 0:
            param["enable"] = 0
        elif not update and draw == 1:
            n_src = 0
        else:
            param["enable"] = 1

        # Put the gate on the nearest peak's distance, or one below it
        if param.get("enable", 1) and n_src is None and self.chance(0.15):
            probe = c.peek(tag, stamp, peaks, **dict(param, gate=REGISTER_MAX["gate"]))
            if probe["state"] == track.UPDATED and 1 <= probe["residual"] < REGISTER_MAX["gate"]:
                param["gate"] = probe["residual"] - self.draw(0, 1)
        fields = c.record(tag, stamp, peaks, n_src=n_src, **param)
        self.counts[fields["state"]] += 1
        return fields

    def follow(self, index, group):
        """A record of the slot's own tag on its track's direction, which updates the track if it is still valid."""
        c = self.c
        tag = self.tags[index]
        param = dict(self.profile[index], enable=1, timeout=STAMP_MOD - 1, gate=REGISTER_MAX["gate"])
        stamp = (c.store.word(index)["stamp"] + self.draw(1, 40000)) % STAMP_MOD
        fields = c.record(tag, stamp, [c.predicted(tag, stamp, param["horizon"])], **param)
        self.counts[fields["state"]] += 1
        states = self.follows.setdefault(group, {})
        states[fields["state"]] = states.get(fields["state"], 0) + 1

    def abort_inside(self, others=None):
        c = self.c
        index = self.pick()
        if c.unsure(index):
            self.new_owner(index, 0)
        tag = self.tags[index]
        param = dict(self.param(index), enable=1)
        stamp = self.stamp(index, param)
        others = self.draw(0, N_JOBS - 1) if others is None else others
        indices = [index] + [int(x) for x in c.generator.choice(track.N_TRACKS, others, replace=False) if x != index]
        c.abort_inside(tag, stamp, self.peaks(index, stamp, param), indices[:N_JOBS], **param)

    def abort(self):
        count = self.draw(1, N_JOBS)
        pool = self.slots + [self.draw(0, track.N_TRACKS - 1)]
        self.c.abort(sorted({int(x) for x in self.c.generator.choice(pool, count)}))

    def event(self, shares):
        """Draw one event between records from the given shares."""
        c = self.c
        kind = self.c.generator.choice(list(shares), p=[share / sum(shares.values()) for share in shares.values()])
        if kind == "abort":
            self.abort()
        elif kind == "abort_inside":
            self.abort_inside()
        elif kind == "wrap":
            c.wrap()
        elif kind == "drain":
            c.drain()
        elif kind == "idle":
            c.idle_sweeps(0)
        elif kind == "idle_sweeps":
            c.idle_sweeps(int(c.generator.choice([2, 2, 3])))
        elif kind == "reset":
            c.reset()

    def summary(self):
        c = self.c
        events = {}
        for item in c.events:
            events[item[1]] = events.get(item[1], 0) + 1
        print("%s: %d records, %d none, %d new, %d updated, %d coasted, events %s"
              % (c.name, len(c.inputs), self.counts[track.NONE], self.counts[track.NEW],
                 self.counts[track.UPDATED], self.counts[track.COASTED],
                 " ".join("%s %d" % item for item in sorted(events.items())) or "none"))


def session_slots(c, count):
    slots = [int(x) for x in c.generator.choice(track.N_TRACKS, count, replace=False)]
    slots[0] = int(c.generator.choice([0, track.N_TRACKS - 1]))
    return sorted(set(slots))


def traffic(session, records, event_share, shares):
    for _ in range(records):
        if session.c.segment >= SEGMENT_RECORDS - 2:
            session.c.idle_sweeps(2)
        session.record()
        if session.chance(event_share):
            session.event(shares)


def random_registers(c):
    session = Session(c, session_slots(c, 24), fresh_share=0.5, edge_share=0.35, owner_share=0.05)
    traffic(session, 240, 0.03, {"abort": 2, "wrap": 1, "idle": 1, "drain": 1})
    session.summary()


def random_clears(c):
    session = Session(c, session_slots(c, 12), fresh_share=0.15, edge_share=0.25, owner_share=0.08)
    traffic(session, 220, 0.25, {"abort": 5, "abort_inside": 4, "wrap": 2, "reset": 1, "drain": 1,
                                 "idle": 1, "idle_sweeps": 1})
    session.summary()


def sweep_in_traffic(c):
    """Sweeps placed among records, with tracks kept by their used bit and tracks that go."""
    session = Session(c, session_slots(c, 20), fresh_share=0.1, edge_share=0.15, owner_share=0.03)
    shares = {"abort": 3, "abort_inside": 1, "wrap": 1, "drain": 1, "idle": 1}
    kinds = {"early": 0, "write": 0, "late": 0, "clear": 0, "wrap": 0}
    periods = 10
    for period in range(periods):
        # Now and then lose the phase of the sweeps with idle sweeps and find it again with a reset
        if period == periods // 2:
            c.idle_sweeps(2)
            c.reset()

        # Periods write the two halves of the slots in turn, so each sweep finds tracks without their used bit
        active = [index for number, index in enumerate(session.slots)
                  if (number + period) % 2 == 0 or session.chance(0.2)]
        for _ in range(session.draw(15, 45)):
            session.record(int(c.generator.choice(active)))
            if session.chance(0.1):
                session.event(shares)

        # Place the sweep
        kind = str(c.generator.choice(["early", "write", "write", "late", "clear", "wrap"]))
        kinds[kind] += 1
        written = []
        if kind in ("clear", "wrap"):
            c.sweep(session.draw(*LEAD_CLEAR), 0)
            if kind == "clear":
                session.abort()
            else:
                c.wrap()
        else:
            if kind == "late":
                lead = session.draw(*LEAD_LATE)
                window = lead // 100 + 2
            else:
                lead = session.draw(*(LEAD_EARLY if kind == "early" else LEAD_WRITE))
                window = session.draw(1, 3)
            c.sweep(lead, window)

            # The first record of the window writes a slot whose valid bit the sweep would otherwise take
            targets = sorted(c.doomed & set(session.slots)) or session.slots
            written.append(int(c.generator.choice(targets)))
            session.record(written[0], update=True, owner=0)
            for _ in range(window - 1):
                session.record()
                if session.chance(0.1):
                    session.event({"abort": 2, "abort_inside": 1, "wrap": 1})

        # Follow up the slot written at the sweep, slots the sweep kept and slots it invalidated
        kept = [index for index in session.slots if c.store.valid(index) and not c.unsure(index)]
        gone = [index for index in sorted(c.doomed & set(session.slots))
                if not c.store.valid(index) and not c.unsure(index)]
        for group, name, count in ((written, "written", 1), (kept, "kept", 3), (gone, "gone", 6)):
            for index in group[:count]:
                session.follow(index, name)

    # Every tag once more after the last sweep
    for index in session.slots:
        session.record(index)
    session.summary()
    print("sweep_in_traffic: %d sweeps in traffic, %s" % (c.sweeps, " ".join("%s %d" % item for item in kinds.items())))
    for name, states in session.follows.items():
        print("sweep_in_traffic: follow-up of slots %s at a sweep: %s" % (name, " ".join(
            "%s %d" % (label, states.get(state, 0)) for label, state in
            (("new", track.NEW), ("updated", track.UPDATED), ("coasted", track.COASTED)))))

BUILDERS = {name: globals()[name] for name in CASES}


def build(case, seed):
    c = Case(case, rng("track", case, seed))
    BUILDERS[case](c)
    return c


def write(case, out_dir, seed="nominal"):
    c = build(case, seed)
    pack.write_hex(os.path.join(out_dir, "track_in.hex"), "sdw_result_t", c.inputs)
    pack.write_hex(os.path.join(out_dir, "track_desc.hex"), "sdw_job_desc_t", c.descs)
    pack.write_hex(os.path.join(out_dir, "track_job.hex"), "sdw_track_job_t", c.jobs)
    pack.write_hex(os.path.join(out_dir, "track_out.hex"), "sdw_track_result_t", c.outputs)
    with open(os.path.join(out_dir, "track_events.txt"), "w") as handle:
        for event in c.events:
            handle.write(" ".join(str(word) for word in event) + "\n")
