"""Vectors of the ctx unit testbench

Files (names of the ctx unit specification, Unit testbench vectors):
desc.hex, tab.hex, rvt_ctx.hex, ctx_jac.hex, evt_lookup.hex,
evt_written.hex and script.txt.  Job j uses table slot j mod 4 and sequence
bits j mod 16.  A case is written as a list of script commands; the writer
works out from them which stage every job reaches.  Victim choice does not
depend on timing, so the expected files hold for any input gaps and jac
backpressure.  A lookup whose victim is pinned by a job held by
``jac_hold`` waits until ``jac_free``, and the writer refuses a script that
waits for such a lookup before then.  A job of epoch 0xFFFF after a
``wrap`` is taken as granted before that flip, because the testbench keeps
epoch 0 active from the wrap on.  Such a job looks up in the store as it was
wherever the wrap falls, so a ``wrap`` may also come while its lookup waits.

A case with no reset also gets ctx_writes.hex, every context
write-back of the model's sequential merge in order (index and the fourteen
matrix words, as for the top-level monitor), and its script starts with
``ctx_writes N``, which arms the testbench's write-back monitor.
"""
import os

from . import control, cov, ctx, drift, ingest, pack, rng, rvt
from .vectors_top import matrix_words

N = pack.param("N_ELEM")
LAST_EPOCH = 0xFFFF
KIND = {"lookup": 0, "written": 1}

CASES = {
    "hit_miss": "miss, hit, a second tag, hits again; solve and accumulate-only jobs",
    "same_tag_back_to_back": "six jobs of one tag back to back (same-tag forwarding)",
    "two_tags_one_set": "two tags of one set alternating back to back",
    "lru_eviction": "five tags of one set: fill, touch, evict the least recently used, miss again",
    "eviction_merge_in_flight": "a held solve job's way is the first stale way of the next job's set: the lookup waits",
    "older_epoch": "same tag across epochs: restart on a newer epoch and again on an older one",
    "ageing": "same tag at the age limit (merge) and one microsecond past it (restart)",
    "channel_hop": "same tag on three channels and both banks: merged wavelength scale",
    "timestamp_wrap": "same tag across the 32-bit timestamp wrap",
    "exponent_gap": "merges with exponent gaps beyond 31 and forget shifts 0 to 15",
    "count_saturation": "merges of four snapshots with forget shift 15 until the count saturates, then shift 2",
    "abort_input": "abort while a job's beats are being accepted",
    "abort_lookup": "abort after a job's lookup, before its write-back",
    "abort_merge": "abort with one job held before its first jac beat and the next looked up",
    "abort_writeback": "abort after the first jac beat: the write-back completes",
    "reset_idle": "a reset of ctx alone between jobs: every tag restarts",
    "reset_input": "a reset while a job's beats are being accepted",
    "reset_writeback": "a reset after the first jac beat: no written event, the tag restarts",
    "epoch_wrap": "epoch wrap with late jobs of the old epochs and a new-epoch job",
    "sweep": "contexts removed by the wrap sweep",
    "random_stream": "forty jobs of twelve tags with repeats and same-tag pairs adjacent",
    "scenario_tags": "twelve scenario packets of three tags through the front chain, channels hopping",
    "random_control": "jobs of eight tags with aborts and resets at every stage and held jac input",
    "victim_timing": "one job sequence whose victims fall on the previous job's way, for any input gaps",
    "abort_then_miss": "abort between a job's lookup and its write-back, then a miss in that set solves",
    "abort_waiting_lookup": "abort while a lookup waits on a held job's way, then a miss in that set solves",
    "abort_lookup_edge": "abort in the cycle of a lookup commit (not made) and of a lookup event (made)",
    "wrap_late_jobs": "jobs of epoch 0xFFFF that look up after the wrap merge and evict by the normal rules",
    "wrap_pinned_victim": "lookups waiting on a held job's way across the wrap, before and after the flip",
    "wrap_then_commits": "a wrap that no lookup follows, later epochs, and a second wrap with the first pending",
    "wrap_abort_before_lookup": "jobs aborted before their lookup leave the wrap pending",
    "evict_job_ahead": "back to back, each miss evicts the stale, most recently used way of the job just ahead",
    "spread_abort": "a context of several channels aborted before write-back, then restarted on other channels",
    "spread_wrap": "a context of several channels across epoch wraps in input, held before jac and idle",
    "spread_age_out": "a context of several channels past its age limit restarts, also back to back",
    "spread_evict": "a context of several channels evicted as the stale and as the LRU way, then its tag returns",
    "spread_forwarding": "same-tag jobs back to back whose channels widen the scale range at every job",
}

# Lookups of evict_job_ahead whose victim must be the job just ahead's context
EVICT_AHEAD_MIN = 24

# A context built on the lowest, highest and a middle channel of bank 0
WIDE_HOPS = ((0, 0), (39, 0), (20, 0))


def same_set_addresses(generator, count, target_set=None):
    """Distinct 48-bit addresses that fold to one set."""
    if target_set is None:
        target_set = int(generator.integers(64))
    out = []
    while len(out) < count:
        address = int(generator.integers(1 << 42)) << 6
        address |= target_set ^ ctx.set_index(address)
        if address not in out:
            out.append(address)
    return out


def packet_matrix(generator, n_snap, amplitude):
    """Packet matrix P (rvt output) of random snapshots."""
    amplitude = max(1, min(32767, int(amplitude)))
    snaps = [[(int(generator.integers(-amplitude, amplitude + 1)), int(generator.integers(-amplitude, amplitude + 1)))
              for _ in range(N)] for _ in range(n_snap)]
    mant, exponent = cov.normalize(cov.accumulate(snaps))
    values, exponent = rvt.transform(mant, exponent)
    return [values[key] for key in cov.UPPER], exponent


def scenario_matrix(name, index, address):
    """(entries, exponent, n_snap) and channel of a scenario packet through ingest, drift, cov and rvt."""
    scenario = control.scenario_module()
    direction = rng("ctx_tag_direction", address)
    source = scenario.Source(float(direction.uniform(0, 80)), float(direction.uniform(0, 360)))
    cte, tab, desc, cal = control.scenario_job(name, index, 0, dev_addr=address, sources=[source])
    samples, _, _ = ingest.parse(cte.beats, tab, 0, 0)
    out, _, status, _ = drift.process(samples, desc, lambda a: cal[a])
    unit = cov.Cov()
    beats = []
    for smp in out:
        beats.extend(unit.push(smp)[0])
    if status != pack.STATUS["ST_OK"]:
        raise RuntimeError("scenario packet %d rejected" % index)
    values, exponent = rvt.from_beats(rvt.run(beats))
    return ([values[key] for key in cov.UPPER], exponent, out[-1]["n_snap"]), cte.channel


class Case:
    def __init__(self, generator):
        self.name = None
        self.generator = generator
        self.jobs = []
        self.ops = []
        self.tabs = [control.make_tab(), control.make_tab(scales=[max(1, s - 97 * (ch % 5)) for ch, s in
                                                                  enumerate(control.default_scales())])]

    def job(self, address, timestamp=0, epoch=1, channel=0, bank=0, n_snap=None, amplitude=None, matrix=None,
            **param):
        if matrix is None:
            n_snap = n_snap if n_snap is not None else int(self.generator.integers(1, 5))
            amplitude = amplitude if amplitude is not None else 2 ** self.generator.uniform(4, 15)
            entries, exponent = packet_matrix(self.generator, n_snap, amplitude)
        else:
            entries, exponent, n_snap = matrix
        number = len(self.jobs)
        hdr = control.make_hdr(dev_addr=address, channel=channel, timestamp=timestamp)
        param.setdefault("min_count", 0x0200)
        desc = control.make_desc(hdr, seq=number, bank=bank, epoch=epoch, **param)
        self.jobs.append({"desc": desc, "entries": entries, "exponent": exponent, "n_snap": n_snap})
        self.ops.append(("job", number))
        return number

    def op(self, *words):
        self.ops.append(tuple(words))

    def hops(self, address, timestamp, channels, step=1, **param):
        """Jobs of one tag on the given (channel, bank) pairs, solve unless told."""
        param.setdefault("min_count", 0)
        return [self.job(address, timestamp + step * n, channel=channel, bank=bank, **param)
                for n, (channel, bank) in enumerate(channels)]


def build(case, seed):
    generator = rng("ctx", case, seed)
    c = Case(generator)
    c.name = case
    if case == "hit_miss":
        a, b = int(generator.integers(1 << 48)), int(generator.integers(1 << 48))
        c.job(a, 100, n_snap=1)
        c.job(a, 200, n_snap=1)
        c.job(b, 300, n_snap=3)
        c.job(a, 400)
        c.job(b, 500, force_acc=1)
        c.job(a, 600)
    elif case == "same_tag_back_to_back":
        a = int(generator.integers(1 << 48))
        for n in range(6):
            c.job(a, 1000 + 10 * n)
    elif case == "two_tags_one_set":
        a, b = same_set_addresses(generator, 2)
        for n in range(7):
            c.job((a, b)[n % 2], 50 * n)
    elif case == "lru_eviction":
        tags = same_set_addresses(generator, 5)
        for n in range(4):
            c.job(tags[n], 10 * n)
        c.job(tags[0], 50)
        c.job(tags[4], 60)
        c.job(tags[1], 70)
        c.job(tags[0], 80)
        c.job(tags[2], 90)
    elif case == "eviction_merge_in_flight":
        tags = same_set_addresses(generator, 5)
        for n in range(4):
            c.job(tags[n], n, epoch=1)
        c.op("idle")
        c.op("jac_hold")
        c.job(tags[0], 10, epoch=1, n_snap=4)
        c.job(tags[4], 11, epoch=2)
        c.op("cycles", 400)
        c.op("jac_free")
        c.op("idle")
        c.job(tags[0], 20, epoch=2)
        c.job(tags[1], 21, epoch=2)
    elif case == "older_epoch":
        a = int(generator.integers(1 << 48))
        for epoch in (1, 2, 2, 1, 2, 3, 3):
            c.job(a, 10, epoch=epoch)
    elif case == "ageing":
        a = int(generator.integers(1 << 48))
        limit = 5000
        c.job(a, 1000, age_limit=limit)
        c.job(a, 1000 + limit, age_limit=limit)
        c.job(a, 1000 + 2 * limit + 1, age_limit=limit)
        c.job(a, 1000 + 2 * limit + 1, age_limit=0)
        c.job(a, 1000 + 2 * limit + 2, age_limit=0)
    elif case == "channel_hop":
        a = int(generator.integers(1 << 48))
        c.hops(a, 0, ((0, 0), (39, 0), (20, 0), (3, 1), (39, 1), (0, 0)), step=10)
    elif case == "timestamp_wrap":
        a = int(generator.integers(1 << 48))
        c.job(a, 0xFFFFFF00)
        c.job(a, 0x00000010)
        c.job(a, 0x000F4200)
    elif case == "exponent_gap":
        a, b = same_set_addresses(generator, 2)
        c.job(a, 0, amplitude=1, n_snap=1)
        c.job(a, 1, amplitude=32767, n_snap=4, forget_shift=0)
        c.job(a, 2, amplitude=1, n_snap=1, forget_shift=1)
        for k in range(16):
            c.job(b, 3 + k, amplitude=2 ** generator.uniform(0, 15), forget_shift=k, min_count=0)
    elif case == "count_saturation":
        a = int(generator.integers(1 << 48))
        for n in range(72):
            c.job(a, n, n_snap=4, forget_shift=15 if n < 67 else 2, min_count=0xFF00)
    elif case == "abort_input":
        a, b = int(generator.integers(1 << 48)), int(generator.integers(1 << 48))
        c.job(a, 0)
        c.job(b, 1)
        c.op("wait_written", 1)
        j = c.job(a, 2)
        c.op("wait_beats", j, 5)
        c.op("abort")
        c.job(a, 3)
        c.job(b, 4)
    elif case == "abort_lookup":
        a, b = int(generator.integers(1 << 48)), int(generator.integers(1 << 48))
        c.job(a, 0)
        c.job(b, 1)
        c.op("wait_written", 1)
        j = c.job(a, 2)
        c.op("wait_lookup", j)
        c.op("abort")
        c.job(a, 3)
        c.job(b, 4)
    elif case == "abort_merge":
        a, b = same_set_addresses(generator, 2)
        c.job(a, 0, n_snap=4)
        c.job(b, 1, n_snap=4)
        c.op("idle")
        c.op("jac_hold")
        c.job(a, 2, n_snap=4)
        j = c.job(b, 3)
        c.op("wait_lookup", j)
        c.op("abort")
        c.op("jac_free")
        c.job(a, 4)
        c.job(b, 5)
    elif case == "abort_writeback":
        a = int(generator.integers(1 << 48))
        c.job(a, 0, n_snap=4)
        c.op("idle")
        j = c.job(a, 1, n_snap=4)
        c.op("wait_jac", j)
        c.op("abort")
        c.job(a, 2, n_snap=4)
    elif case == "reset_idle":
        a, b = same_set_addresses(generator, 2)
        c.job(a, 0)
        c.job(b, 1)
        c.job(a, 2)
        c.op("idle")
        c.op("reset")
        c.job(a, 3)
        c.job(b, 4)
        c.job(a, 5)
    elif case == "reset_input":
        a = int(generator.integers(1 << 48))
        c.job(a, 0)
        c.op("wait_written", 0)
        j = c.job(a, 1)
        c.op("wait_beats", j, 9)
        c.op("reset")
        c.job(a, 2)
        c.job(a, 3)
    elif case == "reset_writeback":
        a, b = int(generator.integers(1 << 48)), int(generator.integers(1 << 48))
        c.job(a, 0, n_snap=4)
        c.job(b, 1, n_snap=2)
        c.op("idle")
        j = c.job(a, 2, n_snap=4)
        c.op("wait_jac", j)
        c.op("reset")
        c.job(a, 3, n_snap=4)
        c.job(b, 4)
    elif case == "epoch_wrap":
        # Job 5 has epoch 0xFFFF but follows a job of epoch 0, which grant order does not allow.
        # No clear is due for it, so it looks up in the store as job 4 left it.
        a, b, d = (int(generator.integers(1 << 48)) for _ in range(3))
        c.job(a, 0, epoch=0xFFFE)
        c.job(b, 1, epoch=0xFFFF)
        c.op("idle")
        c.op("wrap")
        c.job(a, 2, epoch=0xFFFF)
        c.job(a, 3, epoch=0xFFFF)
        c.job(d, 4, epoch=0)
        c.job(b, 5, epoch=0xFFFF)
        c.job(a, 6, epoch=0)
        c.job(a, 7, epoch=0)
    elif case == "sweep":
        a, b = int(generator.integers(1 << 48)), int(generator.integers(1 << 48))
        c.job(a, 0)
        c.job(b, 1)
        c.op("sweep_idle")
        c.job(a, 2)
        c.job(b, 3)
    elif case == "random_stream":
        tags = same_set_addresses(generator, 6) + [int(generator.integers(1 << 48)) for _ in range(6)]
        timestamp = 0
        for n in range(40):
            timestamp += int(generator.integers(1, 3000))
            tag = tags[int(generator.integers(len(tags)))]
            if n and generator.uniform() < 0.3:
                tag = c.jobs[-1]["desc"]["hdr"]["dev_addr"]
            c.job(tag, timestamp, epoch=1 + n // 15, channel=int(generator.integers(40)),
                  forget_shift=int(generator.integers(0, 6)), age_limit=20000, min_count=0x0300)
    elif case == "scenario_tags":
        tags = [int(generator.integers(1 << 48)) for _ in range(3)]
        for n in range(12):
            tag = tags[int(generator.integers(3))]
            matrix, channel = scenario_matrix("ctx_" + str(seed), n, tag)
            c.job(tag, 500 * n, channel=channel, matrix=matrix)
    elif case == "random_control":
        tags = same_set_addresses(generator, 5) + [int(generator.integers(1 << 48)) for _ in range(3)]
        state = {"time": 0, "epoch": 1}

        def pick():
            return tags[int(generator.integers(len(tags)))]

        def add(new_epoch=True, **kw):
            state["time"] += int(generator.integers(1, 4000))
            if generator.uniform() < 0.05 and new_epoch:
                state["epoch"] += 1
            kw.setdefault("forget_shift", int(generator.integers(0, 5)))
            kw.setdefault("min_count", 0x0300)
            return c.job(pick(), state["time"], epoch=state["epoch"], age_limit=30000, **kw)

        for _ in range(30):
            choice = int(generator.integers(8))
            cut = ("abort", "reset")[int(generator.integers(2))]
            if choice < 3 or not c.jobs:
                add()
            elif choice == 3:
                c.op("idle")
                j = add()
                c.op("wait_beats", j, int(generator.integers(1, 16)))
                c.op(cut)
            elif choice == 4:
                c.op("idle")
                j = add()
                c.op("wait_lookup", j)
                c.op(cut)
            elif choice == 5:
                c.op("idle")
                j = add(min_count=0)
                c.op("wait_jac", j)
                c.op(cut)
            elif choice == 6:
                c.op("idle")
                c.op("jac_hold")
                add(min_count=0)
                # Keep the epoch, so the held job's way is never the next victim and its lookup never waits
                j = add(new_epoch=False)
                c.op("wait_lookup", j)
                c.op(cut)
                c.op("jac_free")
            else:
                c.op("idle")
                c.op(cut)
    elif case == "victim_timing":
        # Draw the jobs from the case name alone, so every seed runs the same sequence
        fixed = rng("ctx", case)
        c.generator = fixed
        tags = same_set_addresses(fixed, 7)
        other = same_set_addresses(fixed, 2)
        rotating = [tags[4], tags[5], tags[6], tags[0]]
        c.op("gaps", 160)
        for n in range(4):
            c.job(tags[n], 10 * n, age_limit=100000)
        timestamp = 100
        for n in range(28):
            timestamp += 7
            step = n % 7
            epoch = 1 if n < 14 else 2
            if step < 3:
                # Every way is past an age limit of 0, so the miss takes way 0, the previous job's way
                c.job(rotating[n % 4], timestamp, epoch=epoch, age_limit=0, min_count=0 if n % 2 else 0x0200)
            elif step == 3:
                c.job(c.jobs[-1]["desc"]["hdr"]["dev_addr"], timestamp, epoch=epoch, age_limit=100000, min_count=0)
            elif step == 4:
                c.job(tags[1 + n % 3], timestamp, epoch=epoch, age_limit=100000)
            elif step == 5:
                c.job(rotating[n % 4], timestamp, epoch=epoch, age_limit=0, force_acc=1)
            else:
                c.job(other[n % 2], timestamp, epoch=epoch, age_limit=0, min_count=0)
    elif case == "abort_then_miss":
        tags = same_set_addresses(generator, 6)
        other = same_set_addresses(generator, 1, (ctx.set_index(tags[0]) + 1) % 64)[0]
        for n in range(4):
            c.job(tags[n], n, n_snap=2)
        c.op("idle")

        # Cut a merged job held before its first jac beat, then miss in its set
        c.op("jac_hold")
        c.job(tags[4], 10, n_snap=4, min_count=0)
        j = c.job(other, 11, n_snap=4, min_count=0)
        c.op("wait_lookup", j)
        c.op("abort")
        c.op("jac_free")
        c.job(tags[5], 20, n_snap=4, min_count=0)
        c.op("idle")

        # Cut a job just after its lookup, then miss in its set again
        j = c.job(tags[4], 30, n_snap=4, min_count=0)
        c.op("wait_lookup", j)
        c.op("abort")
        c.job(tags[0], 31, min_count=0)
        c.job(tags[4], 32, n_snap=4, min_count=0)
        c.job(tags[5], 33, min_count=0)
    elif case == "abort_waiting_lookup":
        tags = same_set_addresses(generator, 7)
        for n in range(4):
            c.job(tags[n], n, n_snap=2)
        c.op("idle")
        c.op("jac_hold")
        c.job(tags[4], 100, n_snap=4, min_count=0, age_limit=0)
        j = c.job(tags[5], 101, n_snap=4, min_count=0, age_limit=0)
        c.op("wait_beats", j, 17)
        c.op("cycles", 60)
        c.op("abort")
        c.op("jac_free")
        c.job(tags[6], 110, n_snap=4, min_count=0)
        c.job(tags[4], 111, n_snap=4, min_count=0)
        c.job(tags[6], 112, min_count=0)
    elif case == "abort_lookup_edge":
        tags = same_set_addresses(generator, 6)
        for n in range(4):
            c.job(tags[n], n)
        c.op("idle")
        j = c.job(tags[4], 10, n_snap=4)
        c.op("abort_commit", j)
        c.job(tags[0], 11)
        c.job(tags[5], 12)
        c.op("idle")
        j = c.job(tags[4], 13, n_snap=4)
        c.op("abort_event", j)
        c.job(tags[1], 14)
        c.job(tags[4], 15)
        c.job(tags[2], 16)
    elif case == "wrap_late_jobs":
        tags = same_set_addresses(generator, 6)
        other = int(generator.integers(1 << 48))
        for n in range(4):
            c.job(tags[n], n, epoch=LAST_EPOCH)
        c.job(other, 4, epoch=LAST_EPOCH)
        c.op("idle")

        # Wrap while a job of the old epoch is in input
        j = c.job(tags[0], 10, epoch=LAST_EPOCH, n_snap=4)
        c.op("wait_beats", j, 9)
        c.op("wrap")
        c.job(tags[1], 11, epoch=LAST_EPOCH)
        c.job(tags[0], 12, epoch=LAST_EPOCH)
        c.job(tags[4], 13, epoch=LAST_EPOCH)
        c.job(tags[2], 14, epoch=LAST_EPOCH)
        c.job(other, 15, epoch=LAST_EPOCH)

        # First jobs granted after the flip
        c.job(tags[5], 20, epoch=0)
        c.job(tags[0], 21, epoch=0)
        c.job(other, 22, epoch=0)
        c.job(tags[5], 23, epoch=0)
        c.job(tags[4], 24, epoch=0)
    elif case == "wrap_pinned_victim":
        tags = same_set_addresses(generator, 6)
        for n in range(4):
            c.job(tags[n], n, epoch=LAST_EPOCH, n_snap=2, age_limit=100000)
        c.op("idle")

        # An old-epoch lookup waits on way 0 while the wrap comes
        c.op("jac_hold")
        c.job(tags[0], 10, epoch=LAST_EPOCH, n_snap=4, min_count=0, age_limit=100000)
        j = c.job(tags[4], 11, epoch=LAST_EPOCH, n_snap=4, min_count=0, age_limit=0)
        c.op("wait_beats", j, 17)
        c.op("cycles", 60)
        c.op("wrap")
        c.op("cycles", 20)
        c.op("jac_free")
        c.job(tags[1], 12, epoch=LAST_EPOCH, age_limit=100000)
        c.op("idle")

        # The first job after the flip waits on way 0, held by an old-epoch job
        c.op("jac_hold")
        c.job(tags[4], 13, epoch=LAST_EPOCH, n_snap=4, min_count=0, age_limit=100000)
        j = c.job(tags[3], 20, epoch=0)
        c.op("wait_beats", j, 17)
        c.op("cycles", 60)
        c.op("jac_free")
        c.job(tags[5], 21, epoch=0)
        c.job(tags[3], 22, epoch=0)
        c.job(tags[4], 23, epoch=0)
    elif case == "wrap_then_commits":
        tags = same_set_addresses(generator, 5)
        for n in range(4):
            c.job(tags[n], n, epoch=LAST_EPOCH)
        c.op("idle")
        c.op("wrap")
        c.op("cycles", 300)

        # Epochs 1 to 3 committed with no packet in between
        c.job(tags[2], 40, epoch=3)
        c.job(tags[4], 41, epoch=3)
        c.job(tags[2], 42, epoch=3)
        c.job(tags[0], 43, epoch=3)
        c.op("idle")

        # Two more wraps with no lookup between them
        c.op("wrap")
        c.op("cycles", 100)
        c.op("idle")
        c.op("wrap")
        c.job(tags[1], 60, epoch=LAST_EPOCH)
        c.job(tags[1], 61, epoch=LAST_EPOCH)
        c.job(tags[3], 62, epoch=0)
        c.job(tags[1], 63, epoch=0)
        c.job(tags[3], 64, epoch=0)
    elif case == "wrap_abort_before_lookup":
        tags = same_set_addresses(generator, 6)
        for n in range(4):
            c.job(tags[n], n, epoch=LAST_EPOCH)
        c.op("idle")
        c.op("wrap")
        j = c.job(tags[0], 10, epoch=LAST_EPOCH)
        c.op("wait_written", j)

        # Abort an old-epoch job, then the first job after the flip, before their lookups
        j = c.job(tags[1], 11, epoch=LAST_EPOCH)
        c.op("wait_beats", j, 5)
        c.op("abort")
        j = c.job(tags[4], 20, epoch=0)
        c.op("wait_beats", j, 12)
        c.op("abort")

        # Abort the next one after its lookup, which has invalidated every context
        j = c.job(tags[2], 21, epoch=0)
        c.op("wait_lookup", j)
        c.op("abort")
        c.job(tags[1], 22, epoch=0)
        c.job(tags[2], 23, epoch=0)
        c.job(tags[1], 24, epoch=0)
        c.job(tags[5], 25, epoch=0)
    elif case == "evict_job_ahead":
        tags = same_set_addresses(generator, 8)
        for n in range(4):
            c.job(tags[n], n, epoch=1, n_snap=2, age_limit=100000)
        c.op("idle")

        # Every way is past an age limit of 0, so each miss takes way 0, the job ahead's way
        timestamp = 100
        for n in range(18):
            timestamp += 3
            c.job(tags[4 + n % 2], timestamp, epoch=1, age_limit=0, n_snap=1 + n % 4, min_count=0,
                  force_acc=int(n % 3 == 2))

        # Restart ways 1 to 3 and replace way 0 under epoch 2
        for n in range(1, 4):
            c.job(tags[n], 200 + n, epoch=2, age_limit=100000, min_count=0)
        c.job(tags[6], 210, epoch=2, age_limit=100000, min_count=0)

        # The job ahead alone has epoch 3, so its way is the only stale one
        timestamp = 300
        ahead, behind = [tags[1], tags[2], tags[3]], [tags[7], tags[1], tags[2]]
        for turn in range(2):
            for first, second in zip(ahead, behind):
                timestamp += 2
                c.job(first, timestamp, epoch=3, age_limit=100000, min_count=0, force_acc=turn)
                c.job(second, timestamp + 1, epoch=2, age_limit=100000, min_count=0)
            ahead, behind = [tags[7], tags[1], tags[2]], [tags[3], tags[7], tags[1]]
        c.op("idle")

        # Hold the job ahead before its first jac beat, so the next lookup waits on its pin
        for n in range(3):
            c.op("jac_hold")
            c.job(tags[4], 400 + 2 * n, epoch=1, age_limit=0, n_snap=4, min_count=0)
            c.job(tags[5], 401 + 2 * n, epoch=1, age_limit=0, min_count=0)
            c.op("cycles", 200)
            c.op("jac_free")
            c.op("idle")
    elif case == "spread_abort":
        tags = same_set_addresses(generator, 2)
        other = same_set_addresses(generator, 1, (ctx.set_index(tags[0]) + 1) % 64)[0]
        c.hops(tags[0], 0, WIDE_HOPS)
        c.job(tags[1], 5, channel=10, min_count=0)
        c.op("idle")

        # Cut a merge held before its first jac beat, then restart and merge back to back
        c.op("jac_hold")
        c.job(tags[0], 10, channel=4, bank=1, n_snap=4, min_count=0)
        j = c.job(other, 11, channel=30, n_snap=4, min_count=0)
        c.op("wait_lookup", j)
        c.op("abort")
        c.op("jac_free")
        c.hops(tags[0], 20, ((12, 0), (25, 0), (17, 0)))
        c.op("idle")

        # Cut a job just after its lookup, then restart on another bank
        j = c.job(tags[0], 30, channel=39, bank=1, min_count=0)
        c.op("wait_lookup", j)
        c.op("abort")
        c.hops(tags[0], 40, ((7, 1), (8, 0), (35, 0)))
        c.job(tags[1], 43, channel=22, min_count=0)
    elif case == "spread_wrap":
        tags = same_set_addresses(generator, 2)
        other = same_set_addresses(generator, 1, (ctx.set_index(tags[0]) + 1) % 64)[0]
        c.hops(tags[0], 0, WIDE_HOPS, epoch=LAST_EPOCH)
        c.job(tags[1], 5, channel=10, epoch=LAST_EPOCH, min_count=0)
        c.op("idle")

        # Wrap while the tag's next job is in input, so the first job after the flip restarts
        j = c.job(tags[0], 10, channel=4, bank=1, epoch=LAST_EPOCH, min_count=0)
        c.op("wait_beats", j, 9)
        c.op("wrap")
        c.hops(tags[0], 11, ((30, 0),), epoch=LAST_EPOCH)
        c.hops(tags[0], 20, ((14, 0), (16, 0), (2, 1)), epoch=0)
        c.job(tags[1], 23, channel=22, epoch=0, min_count=0)
        c.op("idle")

        # Bring the tag back in the last epoch and hold it before jac across the next flip
        c.hops(tags[0], 40, ((2, 0), (37, 0), (3, 1)), epoch=LAST_EPOCH)
        c.op("idle")
        c.op("jac_hold")
        c.job(tags[0], 50, channel=39, epoch=LAST_EPOCH, n_snap=4, min_count=0)
        j = c.job(other, 51, channel=6, epoch=LAST_EPOCH, min_count=0)
        c.op("wait_lookup", j)
        c.op("wrap")
        c.op("cycles", 20)
        c.op("jac_free")
        c.hops(tags[0], 52, ((4, 1),), epoch=LAST_EPOCH)
        c.hops(tags[0], 60, ((11, 0), (28, 0), (8, 1)), epoch=0)
        c.op("idle")

        # Wrap with nothing in flight, which clears the context although its epoch matches
        c.op("wrap")
        c.hops(tags[0], 70, ((13, 0), (15, 0), (9, 1)), epoch=0)
        c.job(tags[1], 73, channel=26, epoch=0, min_count=0)
    elif case == "spread_age_out":
        a = int(generator.integers(1 << 48))
        limit = 5000
        c.hops(a, 1000, WIDE_HOPS, age_limit=limit)
        c.hops(a, 1002 + limit, ((4, 1),), age_limit=limit)

        # Restart one microsecond past the limit, right behind the merge at the limit
        c.hops(a, 1003 + 2 * limit, ((18, 0), (22, 0), (3, 1)), step=0, age_limit=limit)
        c.op("idle")
        c.hops(a, 30000, ((0, 0), (39, 0)), step=0, age_limit=limit)
        c.op("idle")
        c.hops(a, 40000, ((25, 0), (27, 0)), step=0, age_limit=limit)

        # Restart at every new microsecond with an age limit of 0, then merge twice within one
        c.hops(a, 40001, ((6, 1), (24, 0), (36, 0), (1, 1)), age_limit=0)
        c.hops(a, 40004, ((20, 0), (39, 0)), step=0, age_limit=0)
    elif case == "spread_evict":
        tags = same_set_addresses(generator, 6)
        c.hops(tags[0], 0, WIDE_HOPS, age_limit=100000)
        for n in range(1, 4):
            c.job(tags[n], 10 + n, channel=5 * n, age_limit=100000, min_count=0)
        c.op("idle")

        # Take way 0 from the job just ahead with a miss that finds every way past an age limit of 0
        c.hops(tags[0], 20, ((4, 1),), age_limit=100000)
        c.hops(tags[4], 21, ((12, 0),), age_limit=0)
        c.hops(tags[0], 22, ((25, 1), (17, 0)), age_limit=100000)
        c.op("idle")

        # Touch the other ways until the tag's way is least recently used, evict it and return
        for n in (2, 3, 4):
            c.job(tags[n], 30 + n, channel=7 * n, age_limit=100000, min_count=0)
        c.hops(tags[5], 40, ((33, 0),), age_limit=100000)
        c.hops(tags[0], 41, ((9, 0), (2, 1), (38, 0)), age_limit=100000)
    elif case == "spread_forwarding":
        a, b = same_set_addresses(generator, 2)

        # Widen the range of the tag at every job, on alternate sides
        widening = ((20, 0), (21, 0), (19, 0), (23, 0), (17, 0), (26, 0), (14, 0), (30, 0), (9, 0), (36, 0),
                    (3, 1), (39, 0), (4, 1))
        for n, (channel, bank) in enumerate(widening):
            c.job(a, n, channel=channel, bank=bank, min_count=0, force_acc=int(n % 4 == 3))

        # Alternate two tags of one set with a same-tag pair now and then
        for n, tag in enumerate((b, a, b, b, a, a, b, a)):
            c.hops(tag, 100 + n, (widening[(5 * n) % len(widening)],))
    else:
        raise KeyError(case)
    return c


def plan(c):
    """Return the stage every job reaches.

    'full', 'input' (cut before its lookup), 'lookup' (cut after lookup,
    before write-back) or 'writeback' (write-back cut by a reset: no written
    event).  A job is held before its first jac beat when it was queued after
    ``jac_hold`` with no ``idle`` or wait for its written event since.
    """
    fate = ["full"] * len(c.jobs)
    c.held_cut = set()
    c.full_input = set()
    held_jobs = set()
    held = False
    for index, op in enumerate(c.ops):
        if op[0] == "jac_hold":
            held = True
        elif op[0] == "jac_free":
            held = False
            held_jobs = set()
        elif op[0] == "job" and held:
            held_jobs.add(op[1])
        elif op[0] in ("idle", "sweep_idle"):
            held_jobs = set()
        elif op[0] == "wait_written":
            held_jobs.discard(op[1])
        if op[0] in ("abort_commit", "abort_event"):
            if c.ops[index - 1] != ("job", op[1]) or (index > 1 and c.ops[index - 2][0] != "idle"):
                raise ValueError("%s must follow idle and the job it cuts" % op[0])
            fate[op[1]] = "input" if op[0] == "abort_commit" else "lookup"
            held_jobs = set()
            continue
        if op[0] not in ("abort", "reset"):
            continue
        previous = c.ops[index - 1]
        if previous[0] == "cycles":
            previous = c.ops[index - 2]
            if previous[0] != "wait_beats" or previous[2] < 17:
                raise ValueError("cycles before %s must follow a job's last beat" % op[0])
        if op[0] == "reset" and previous[0] == "wait_jac":
            fate[previous[1]] = "writeback"
        elif previous[0] in ("wait_beats", "wait_lookup"):
            fate[previous[1]] = "input" if previous[0] == "wait_beats" else "lookup"
            if previous[0] == "wait_beats" and previous[2] >= 17:
                c.full_input.add(previous[1])
            if previous[1] - 1 in held_jobs:
                fate[previous[1] - 1] = "lookup"
                c.held_cut.add(previous[1] - 1)
        elif previous[0] not in ("wait_jac", "idle"):
            raise ValueError("%s after %s is not at a known state" % (op[0], previous))
        held_jobs = set()
    return fate


def write(case, out_dir, seed):
    emit(build(case, seed), out_dir)


def victims_of_job_ahead(c):
    """Lookups whose victim is a valid way that the job just ahead looked up, counted in the model."""
    store = ctx.Store()
    count = 0
    previous = None
    for job in c.jobs:
        desc = job["desc"]
        request = {"dev_addr": desc["hdr"]["dev_addr"], "timestamp": desc["hdr"]["timestamp"],
                   "epoch": desc["epoch"], "n_snap": job["n_snap"], **desc["param"]}
        way, matched = store.choose(request)
        index = 4 * ctx.set_index(request["dev_addr"]) + way
        if not matched and store.valid[index] and index == previous:
            count += 1
        previous = store.lookup(request)["ctx"]
    return count


def emit(c, out_dir):
    """Run the model over a case's commands and write its files."""
    fate = plan(c)
    store = ctx.Store()
    if c.name == "evict_job_ahead" and victims_of_job_ahead(c) < EVICT_AHEAD_MIN:
        raise RuntimeError("evict_job_ahead: fewer than %d lookups evict the job ahead's way" % EVICT_AHEAD_MIN)
    script = []
    lookups, written, jac = [], [], []
    writebacks = []
    held = False
    held_pins = None
    blocked = set()
    pending_abort_pins = []

    for index, op in enumerate(c.ops):
        kind = op[0]
        previous = c.ops[index - 1] if index else ("idle",)
        if kind == "job":
            number = op[1]
            job = c.jobs[number]
            desc = job["desc"]
            request = {"dev_addr": desc["hdr"]["dev_addr"], "timestamp": desc["hdr"]["timestamp"],
                       "epoch": desc["epoch"], "n_snap": job["n_snap"], **desc["param"]}
            script.append(op)

            # A job of epoch 0xFFFF after a wrap was granted before that flip
            before = store.wraps - 1 if store.wraps and desc["epoch"] == LAST_EPOCH else None

            # A miss whose victim is pinned by a held job waits for jac_free
            way, matched = store.choose(request, before)
            waits = (held_pins is not None and not matched and
                     4 * ctx.set_index(request["dev_addr"]) + way in held_pins)
            if waits:
                blocked.add(number)
            if fate[number] == "input":
                if number in c.full_input and not waits:
                    raise RuntimeError("job %d is cut after its last beat but its lookup does not wait" % number)
                continue
            if number in c.full_input:
                raise RuntimeError("job %d is cut after its last beat but was looked up" % number)
            decision = store.lookup(request, before)
            tag = control.job_tag(number)
            lookups.append(ctx.lookup_event(tag["slot"], decision, KIND["lookup"]))
            if held and (held_pins is not None or decision["solve"]):
                held_pins = (held_pins or set()) | {decision["ctx"]}
            if fate[number] == "lookup":
                if number in c.held_cut and not decision["solve"]:
                    raise RuntimeError("job %d is cut while held but is not a solve job" % number)
                pending_abort_pins.append(decision["ctx"])
                continue
            bank = desc["bank"]
            scale = c.tabs[bank]["scale"][desc["hdr"]["channel"]]
            entries, exponent, sent, spread = store.merge_job(decision, job["entries"], job["exponent"], scale,
                                                              desc["param"]["forget_shift"])
            if decision["solve"]:
                jac.extend(ctx.jac_beats(tag, entries, exponent, decision["count"], sent, spread))
            if fate[number] != "writeback":
                written.append(ctx.lookup_event(tag["slot"], decision, KIND["written"]))
                writebacks.append((decision["ctx"],) + store.matrix[decision["ctx"]])
            continue

        if kind in ("wait_lookup", "wait_jac", "wait_written") and op[1] in blocked:
            raise ValueError("%s %d waits on a lookup held until jac_free" % (kind, op[1]))
        if kind == "wrap" and store.wrap_pending and previous[0] != "idle":
            raise ValueError("a second wrap with the first pending must follow idle")
        script.append(op)
        if kind == "jac_hold":
            held = True
        elif kind in ("jac_free", "abort", "abort_commit", "abort_event", "reset"):
            held = kind == "jac_hold" or (held and kind != "jac_free")
            held_pins = None
            blocked = set()
        if kind in ("abort", "abort_commit", "abort_event"):
            store.abort_pinned(pending_abort_pins)
            pending_abort_pins = []
        elif kind == "reset":
            store.reset()
            pending_abort_pins = []
        elif kind == "wrap":
            store.epoch_wrap()
        elif kind == "sweep_idle":
            store.sweep()
            store.sweep()

    # Arm the write-back monitor unless a reset can cut a write-back between its groups
    if writebacks and not any(op[0] == "reset" for op in c.ops):
        script.insert(0, ("ctx_writes", len(writebacks)))
        with open(os.path.join(out_dir, "ctx_writes.hex"), "w") as handle:
            for index, *context in writebacks:
                words = matrix_words(*context)
                handle.write("%02x %s\n" % (index, " ".join("%064x" % word for word in words)))
    pack.write_hex(os.path.join(out_dir, "desc.hex"), "sdw_job_desc_t", [job["desc"] for job in c.jobs])
    pack.write_hex(os.path.join(out_dir, "tab.hex"), "sdw_bank_tab_t", c.tabs)
    beats = []
    for number, job in enumerate(c.jobs):
        tag = control.job_tag(number)
        values = dict(zip(cov.UPPER, job["entries"]))
        beats.extend(rvt.beats(values, job["exponent"], tag, job["n_snap"]))
    pack.write_hex(os.path.join(out_dir, "rvt_ctx.hex"), "sdw_mat_beat_t", beats)
    pack.write_hex(os.path.join(out_dir, "ctx_jac.hex"), "sdw_jac_in_t", jac)
    pack.write_hex(os.path.join(out_dir, "evt_lookup.hex"), "sdw_ctx_evt_t", lookups)
    pack.write_hex(os.path.join(out_dir, "evt_written.hex"), "sdw_ctx_evt_t", written)
    with open(os.path.join(out_dir, "script.txt"), "w") as handle:
        for op in script:
            handle.write(" ".join(str(word) for word in op) + "\n")
