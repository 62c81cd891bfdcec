"""Angle tracking cases of the top level"""

import os

from . import control, pack, rng, track
from .vectors_top import (PARAM_FIELD, REG, UC3_AGE_LIMIT, UC3_CI_PACKETS, UC3_CONSUMER, UC3_MEM_READY,
                          UC3_RING_LOG2, UC3_SOLVE_INTERVAL, Bank, Script, malformed, set_address, use_case_3)
from .vectors_top_epochs import (CTRL_ENABLE, STATUS_ABORT_BUSY, BankConfig, Plan, commit_by_kind, tag_pool)
from . import vectors_top_ports, vectors_top_stress

CASES = {
    "track_basic": "five tags with updates, coasts, a restart at the miss limit, a timeout, a second peak, "
                   "tracking off for a round and TRACK_CTRL written at a grant",
    "track_use_case_3": "use case 3 traffic with tracking on, the same packets as use_case_3 on the same seed",
    "track_eviction": "a tracked tag evicted by an accumulate-only job of its set returns to its own slot, "
                      "then evictions by solve jobs",
    "track_epoch": "tracked tags across three commits made with jobs in flight",
    "track_abort": "aborts at 39 delays after a solve job's TLAST, each followed by the tag's next packet",
    "track_drop_mode": "a tag's records dropped on a full ring in drop mode still update its track once each",
    "track_write_error": "a record answered with SLVERR and written again updates its track once",
    "track_latency": "four tracked packets back to back from idle at 8 sweeps, latency limit 14000",
    "track_walk_rtl": "a tag walking 1.5 degrees in azimuth every 100 ms for 20 packets, each restarting its context",
    "track_stress": "the session of top stress on the same seed with tracking on at every set-up",
    "track_stress_moving": "the session of top stress on the same seed with random tracking registers, rewritten "
                           "like the parameters, and a slowly moving direction for each tag with outliers and jumps",
    "track_stress_hop": "the session of track_stress_moving on the same seed with the channel scales, channels, "
                        "second sources and SPREAD_GAIN writes of top stress_hop",
    "epoch_wrap_track": "epoch_wrap with tracking on (make epoch-wrap TRACK=1, outside CI)",
}

ST = pack.STATUS
STATE_NAME = {track.NONE: "NONE", track.NEW: "NEW", track.UPDATED: "UPDATED", track.COASTED: "COASTED"}
TRACK_ON = control.track_registers(dict(control.RESET_TRACK, enable=1))
TRACK_OFF = control.track_registers(control.RESET_TRACK)
STATUS_WRITE_ERR = 1 << 7
IRQ_WRITE_ERR = 1 << 6
CTRL_DROP_MODE = 1 << 4
MIN_COUNT_HOLD = 0xFFFF

# One round of packets every 100 ms, so the rate is learnt over every gap
ROUND_US = 100_000
BASIC_AGE_LIMIT = 50_000
BASIC_TIMEOUT = 350_000

# Gains of the walking tag, about 1.25 degrees a round, which the reset gains lose after one update
WALK_CTRL = 1 | (0x80 << pack.param("TRACK_CTRL_ALPHA_LSB")) | (0x2B << pack.param("TRACK_CTRL_BETA_LSB"))

# Abort delays after a TLAST: before the lookup, during the solve, then in steps of 25 cycles across the
# end of search, track and the record, which a lone job at 8 sweeps reaches about 5,300 cycles after its TLAST
ABORT_DELAYS = ([20, 100, 200, 400, 1000, 2000, 3000, 4000, 4500, 5000] + list(range(5100, 5651, 25))
                + [5800, 6200, 7000, 8000, 9000, 11000])


def beat7(record):
    word = record[7]
    return {"state": (word >> pack.param("REC7_STATE_LSB")) & 3, "peak": (word >> pack.param("REC7_PEAK_LSB")) & 3,
            "updates": (word >> pack.param("REC7_UPDATES_LSB")) & 0xFF,
            "residual": (word >> pack.param("REC7_RESIDUAL_LSB")) & 0xFFFF,
            "az": word & 0xFFF, "el": (word >> pack.param("REC7_EL_LSB")) & 0x3FF}


class TrackScript(Script):
    """A model-checked script whose packets may name the track state their record must show."""

    def __init__(self, name):
        super().__init__(name)
        self.ctx_monitor = True
        self.generator = rng("top_track", name)
        self.bank = Bank(name, 0)
        self.wants = {}
        self.labels = {}
        self.jobs = {}
        self.extra_expect = ""

    def start(self, consumer=64, **registers):
        self.setup(consumer=consumer)
        self.track(**registers)
        self.load_commit(0, self.bank)
        self.enable()

    def track(self, **registers):
        """Write the six tracking registers, ENABLE set unless overridden."""
        values = dict(TRACK_ON)
        values.update(registers)
        for name, value in values.items():
            self.write(name, value)
        self.engine.set_param(**{control.TRACK_FIELD[name]: value for name, value in values.items()})

    def param(self, register, value):
        """A job parameter written between packets whose records have all been seen."""
        self.write(register, value)
        field = PARAM_FIELD.get(register) or control.TRACK_FIELD[register]
        self.engine.set_param(**{field: value})

    def tag_packet(self, tag, label, timestamp, direction=None, sources=None, want=None, peak=None, beats=None,
                   **options):
        """One packet of a tag from a direction (elevation, azimuth) or a list of sources."""
        scenario = control.scenario_module()
        if sources is None:
            sources = [scenario.Source(direction[0], direction[1], 1.0)]
        options.setdefault("snr_db", 25.0)
        options.setdefault("cte_len", 20)
        cte = scenario.random_cte("top_track_" + self.name, len(self.entries), error=self.bank.error,
                                  switching=self.bank.switching, sources=sources, dev_addr=tag,
                                  timestamp=timestamp & 0xFFFFFFFF, coherent=True, **options)
        number = len(self.entries)
        self.labels[number] = label
        if want is not None:
            self.wants[number] = (want, peak)
        self.packet(beats(cte.beats) if beats else list(cte.beats))
        self.jobs[number] = self.engine.trace[-1]
        return number

    def send(self):
        self.cmds.append("send %d" % len(self.entries))

    def wait_records(self, count=None):
        self.cmds.append("wait_records %d" % (len(self.entries) if count is None else count))

    def read(self, register, value, mask=0xFFFFFFFF):
        self.cmds.append("read %03x %x %x" % (REG[register], value, mask))

    def poll(self, register, value, mask, cycles=400000):
        self.cmds.append("poll %03x %x %x %d" % (REG[register], value, mask, cycles))

    def note(self, text):
        self.cmds.append("note  " + text)

    def files(self, out_dir, **options):
        super().files(out_dir, **options)
        if self.extra_expect:
            with open(os.path.join(out_dir, "expect.txt"), "a") as handle:
                handle.write(self.extra_expect)
        check_wants(self)


def check_wants(script):
    """Print the track fields of every record and fail when a record misses the state its packet needs."""
    problems = []
    counts = {}
    for number, record in enumerate(script.records):
        fields = beat7(record)
        status = (record[0] >> 16) & 0xFF
        name = STATE_NAME[fields["state"]]
        counts[name] = counts.get(name, 0) + 1
        print("%s: record %d (%s) status 0x%02x restart %d track %s peak %d updates %d residual %d az %d el %d"
              % (script.name, number, script.labels.get(number, "-"), status, (record[0] >> 29) & 1, name,
                 fields["peak"], fields["updates"], fields["residual"], fields["az"], fields["el"]), flush=True)
        if number in script.wants:
            want, peak = script.wants[number]
            if fields["state"] != want or (peak is not None and fields["peak"] != peak):
                problems.append("record %d (%s) is %s with peak %d, the case needs %s%s"
                                % (number, script.labels.get(number, "-"), name, fields["peak"], STATE_NAME[want],
                                   "" if peak is None else " with peak %d" % peak))
    print("%s: track states %s" % (script.name, ", ".join("%s %d" % item for item in sorted(counts.items()))),
          flush=True)
    if problems:
        raise RuntimeError("%s: %s" % (script.name, "; ".join(problems)))


# Directed cases

def track_basic(script):
    gen = script.generator
    scenario = control.scenario_module()
    tags = dict(zip("ABCDE", tag_pool(gen, 5)))
    script.start(TRACK_TIMEOUT=BASIC_TIMEOUT)
    script.param("AGE_LIMIT", BASIC_AGE_LIMIT)
    near = {name: scenario.random_direction(gen, (20.0, 60.0)) for name in "BCDE"}
    far = {name: ((near[name][0] + 30.0) % 70.0 + 10.0, (near[name][1] + 150.0) % 360.0) for name in "BCE"}
    start = 1_000_000

    # Plan ten rounds; round 4 runs with tracking off
    off_round = 4
    rounds = []
    for number in range(10):
        now = start + number * ROUND_US
        off = number == off_round
        plan = []

        # A walks, with a malformed packet in round 2 and a same-tag pair in round 6
        walk = (40.0 + 0.2 * number, 100.0 + 0.3 * number)
        plan.append(("A", walk, None, None if off else (track.NEW if number == 0 else track.UPDATED), None))
        if number == 2:
            plan.append(("A bad", walk, None, track.NONE, None))
        if number == 6:
            plan.append(("A pair", walk, None, track.UPDATED, None))

        # B coasts three times on a far peak, restarts on the fourth and follows it
        b_states = [track.NEW, track.UPDATED, track.UPDATED, track.COASTED, None, track.COASTED, track.COASTED,
                    track.NEW, track.UPDATED, track.UPDATED]
        plan.append(("B", near["B"] if number < 3 else far["B"], None, b_states[number], None))

        # C coasts once and is found again
        if number != 4:
            c_want = {0: track.NEW, 3: track.COASTED}.get(number, track.UPDATED)
            plan.append(("C", far["C"] if number == 3 else near["C"], None, c_want, None))

        # D pauses longer than TRACK_TIMEOUT
        if number in (0, 1, 6, 7):
            plan.append(("D", near["D"], None, {0: track.NEW, 1: track.UPDATED, 6: track.NEW}.get(number,
                                                                                                 track.UPDATED),
                         None))

        # E sees a stronger second source, and its track takes the weaker peak 1
        if number in (0, 1, 3, 5):
            plan.append(("E", near["E"], None, track.NEW if number == 0 else track.UPDATED, None))
        if number == 2:
            sources = [scenario.Source(near["E"][0], near["E"][1], 0.35),
                       scenario.Source(far["E"][0], far["E"][1], 1.0)]
            plan.append(("E two sources", None, sources, track.UPDATED, 1))
        rounds.append((now, off, plan))

    for number, (now, off, plan) in enumerate(rounds):
        if off:
            script.send()
            script.wait_records()
            script.note("round %d with tracking off" % number)
            script.param("TRACK_CTRL", TRACK_OFF["TRACK_CTRL"])
        for slot, (label, direction, sources, want, peak) in enumerate(plan):
            tag = tags[label[0]]
            stamp = now + 2000 * slot + (300 if label == "A pair" else 0)
            if off:
                want = track.NONE
            beats = (lambda raw: malformed(raw, "header")) if label == "A bad" else None
            script.tag_packet(tag, "round %d %s" % (number, label), stamp, direction=direction, sources=sources,
                              want=want, peak=peak, beats=beats)
        if off:
            script.send()
            script.wait_records()
            script.param("TRACK_CTRL", TRACK_ON["TRACK_CTRL"])
    script.send()
    script.wait_records()

    # TRACK_CTRL placed against grants: a write in the grant cycle is not seen, one in the first-beat cycle is
    script.note("TRACK_CTRL cleared in the grant cycle of a packet of A, set again in the first-beat cycle of another")
    now = start + 10 * ROUND_US
    walk = (42.0, 103.0)
    script.tag_packet(tags["A"], "A grant keeps tracking on", now, direction=walk, want=track.UPDATED)
    script.engine.set_param(track_ctrl=TRACK_OFF["TRACK_CTRL"])
    script.cmds.append("write_at_grant %03x %x 1 %d" % (REG["TRACK_CTRL"], TRACK_OFF["TRACK_CTRL"],
                                                         len(script.entries)))
    script.wait_records()
    script.tag_packet(tags["A"], "A tracking off", now + ROUND_US, direction=(42.2, 103.3), want=track.NONE)
    script.send()
    script.wait_records()
    script.engine.set_param(track_ctrl=TRACK_ON["TRACK_CTRL"])
    script.tag_packet(tags["A"], "A first-beat write seen", now + 2 * ROUND_US, direction=(42.4, 103.6),
                      want=track.UPDATED)
    script.cmds.append("write_at_grant %03x %x 0 %d" % (REG["TRACK_CTRL"], TRACK_ON["TRACK_CTRL"],
                                                         len(script.entries)))
    script.wait_records()


def track_eviction(script):
    gen = script.generator
    scenario = control.scenario_module()
    target = int(gen.integers(64))
    names = "ABCDEFG"
    tags = {name: set_address(gen, target) for name in names}
    directions = {name: scenario.random_direction(gen, (15.0, 65.0)) for name in names}
    script.start()
    clock = [2_000_000]

    def send(name, want, label=None):
        clock[0] += 10_000
        return script.tag_packet(tags[name], label or name, clock[0], direction=directions[name], want=want)

    def slot(number):
        return script.jobs[number].get("track_job", {}).get("index")

    # A builds a track in way 0, then B, C and D fill the set
    script.note("tag A tracked, then B, C and D fill its set")
    first = [send("A", track.NEW), send("A", track.UPDATED), send("A", track.UPDATED)]
    for name in "BCD":
        send(name, track.NEW)
    script.send()
    script.wait_records()

    # E evicts A's way as an accumulate-only job, which leaves the track alone
    script.note("accumulate-only E evicts A")
    script.param("MIN_COUNT", MIN_COUNT_HOLD)
    evictor = send("E", track.NONE)
    script.send()
    script.wait_records()
    script.param("MIN_COUNT", control.RESET_PARAM["min_count"])
    if script.jobs[evictor]["stat"]["status"] != ST["ST_ACCUMULATED"]:
        raise RuntimeError("E did not accumulate")

    # B, C and D come again, so E's way is the least recently used, and A returns to it
    script.note("B, C and D again, then A returns to its old way and finds its own track")
    for name in "BCD":
        send(name, track.UPDATED)
    back = send("A", track.UPDATED, "A returns")
    script.send()
    script.wait_records()

    # Solve jobs evict in turn
    script.note("F evicts B, B evicts C, C evicts D, then A again")
    evict_b = send("F", track.NEW)
    send("B", track.NEW, "B returns")
    send("C", track.NEW, "C returns")
    send("A", track.UPDATED, "A hits")
    script.send()
    script.wait_records()

    # Check the slots the case is about
    home = slot(first[0])
    if slot(back) != home or script.jobs[back]["stat"]["ctx_restart"] != 1:
        raise RuntimeError("A did not restart its context in its old slot %d" % home)
    if slot(evict_b) == home:
        raise RuntimeError("F took A's slot")
    print("%s: A's slot %d, E evicted it, F took slot %d" % (script.name, home, slot(evict_b)), flush=True)


def track_drop_mode(script):
    """Records of tag T meet a full four-record ring in drop mode, then T's next record is written."""
    gen = script.generator
    scenario = control.scenario_module()
    tags = tag_pool(gen, 4)
    tag, fillers = tags[0], tags[1:]
    direction = scenario.random_direction(gen, (20.0, 60.0))
    script.ring_log2 = 2
    script.max_latency = 0
    script.start(consumer=0)
    script.write("CTRL", CTRL_ENABLE | CTRL_DROP_MODE)
    stamp = [3_000_000]

    def send(address, want, label):
        stamp[0] += 20_000
        where = direction if address == tag else scenario.random_direction(gen, (20.0, 60.0))
        return script.tag_packet(address, label, stamp[0], direction=where, want=want)

    # Fill the ring
    script.note("T and three fillers fill the ring")
    send(tag, track.NEW, "T")
    for filler in fillers:
        send(filler, track.NEW, "filler")
    script.send()
    script.wait_records()
    script.read("RING_HEAD", 4)

    # Drop three records of T and one of a filler
    script.note("three records of T and one of a filler dropped")
    for _ in range(3):
        send(tag, track.UPDATED, "T dropped")
    send(fillers[0], track.UPDATED, "filler dropped")
    script.send()
    script.poll("REC_COUNT", len(script.entries), 0xFFFFFFFF)
    script.read("RING_DROPS", 4)
    script.read("RING_HEAD", 4)

    # Free the ring; T's next record counts every dropped update once
    script.note("ring freed, T's next record written")
    script.write("RING_TAIL", 4)
    last = send(tag, track.UPDATED, "T written")
    send(fillers[1], track.UPDATED, "filler")
    script.send()
    script.wait_records()
    script.read("RING_DROPS", 4)
    script.read("RING_HEAD", 6)
    script.extra_expect = "dropped_records 4\n"
    return last


def track_write_error(script):
    gen = script.generator
    scenario = control.scenario_module()
    tag = tag_pool(gen, 1)[0]
    direction = scenario.random_direction(gen, (20.0, 60.0))
    script.max_latency = 0
    script.start()
    stamp = 4_000_000
    for want in (track.NEW, track.UPDATED, track.UPDATED):
        stamp += ROUND_US
        script.tag_packet(tag, "T", stamp, direction=direction, want=want)
    script.send()
    script.wait_records()

    # The next record gets SLVERR, waits for the clear and is written again to the same slot
    script.note("SLVERR on T's record, WRITE_ERR cleared, the record written again")
    script.cmds.append("write_error_next")
    stamp += ROUND_US
    retried = script.tag_packet(tag, "T retried", stamp, direction=direction, want=track.UPDATED)
    script.send()
    script.poll("STATUS", STATUS_WRITE_ERR, STATUS_WRITE_ERR)
    script.read("RING_HEAD", 3)
    script.write("IRQ_STATUS", IRQ_WRITE_ERR)
    script.wait_records()
    script.read("RING_HEAD", 4)
    stamp += ROUND_US
    after = script.tag_packet(tag, "T after", stamp, direction=direction, want=track.UPDATED)
    script.send()
    script.wait_records()
    script.extra_expect = "write_errors 1\n"
    return retried, after


def track_latency(script):
    gen = script.generator
    scenario = control.scenario_module()
    tags = tag_pool(gen, 4)
    directions = [scenario.random_direction(gen, (10.0, 70.0)) for _ in tags]
    script.start()

    # Start a track for each tag
    script.note("one packet of each tag")
    for number, (tag, direction) in enumerate(zip(tags, directions)):
        script.tag_packet(tag, "first", 5_000_000 + 1000 * number, direction=direction, want=track.NEW,
                          snr_db=float(gen.uniform(10, 30)))
    script.send()
    script.wait_records()
    script.cmds.append("wait 20000")

    # Four packets back to back from idle, each updating its track
    script.note("four packets back to back from idle, every record updating its track")
    for number, (tag, direction) in enumerate(zip(tags, directions)):
        script.tag_packet(tag, "burst", 5_000_000 + ROUND_US + 1000 * number, direction=direction,
                          want=track.UPDATED, snr_db=float(gen.uniform(10, 30)))
    script.send()
    script.wait_records()


def track_walk_rtl(script):
    gen = script.generator
    tag = tag_pool(gen, 1)[0]
    el, az = 30.0, float(gen.uniform(0.0, 360.0))
    script.start(TRACK_CTRL=WALK_CTRL)
    script.param("AGE_LIMIT", BASIC_AGE_LIMIT)
    for number in range(20):
        want = track.NEW if number == 0 else None
        script.tag_packet(tag, "walk %.1f %.1f" % (el + number, (az + 1.5 * number) % 360.0),
                          6_000_000 + number * ROUND_US, direction=(el + number, (az + 1.5 * number) % 360.0),
                          want=want, snr_db=20.0)
    script.send()
    script.wait_records()


def require_updates(script, wanted):
    """Fail unless each named record shows the update count its track must have reached."""
    for number, count in wanted.items():
        got = beat7(script.records[number])["updates"]
        print("%s: record %d (%s) shows %d updates, %d expected" % (script.name, number, script.labels[number], got,
                                                                   count), flush=True)
        if got != count:
            raise RuntimeError("%s: record %d shows %d track updates, not %d" % (script.name, number, got, count))


def walk_summary(script):
    """Require the walking tag's track to stay locked after its first few packets."""
    states = [beat7(record)["state"] for record in script.records]
    updated = sum(1 for state in states[1:] if state == track.UPDATED)
    print("%s: %d of %d records after the first update the track" % (script.name, updated, len(states) - 1),
          flush=True)
    if updated < len(states) - 4:
        raise RuntimeError("%s: the track lost the walking tag (%d of %d updated)" % (script.name, updated,
                                                                                    len(states) - 1))
    if any(((record[0] >> 29) & 1) != 1 for record in script.records):
        raise RuntimeError("%s: a packet merged its context although AGE_LIMIT is below the interval" % script.name)


def track_use_case_3(seed):
    """The packets of use_case_3 on the same seed, with tracking on."""
    name = "use_case_3_" + str(seed)
    script = TrackScript(name)
    generator = rng("top", "use_case_3", name)
    bank = Bank(script.name, 0)
    script.bank = bank
    script.ring_log2 = UC3_RING_LOG2
    script.max_solve_interval = UC3_SOLVE_INTERVAL
    script.watchdog = 100000 + 20000 * UC3_CI_PACKETS
    script.setup(consumer=UC3_CONSUMER)
    script.track()
    script.write("AGE_LIMIT", UC3_AGE_LIMIT)
    script.engine.set_param(age_limit=UC3_AGE_LIMIT)
    script.load_commit(0, bank)
    script.enable()
    use_case_3(script, bank, generator, UC3_CI_PACKETS)
    script.send_all()
    script.cmds.append("read_min %03x 1" % REG["RING_FULL_EVENTS"])
    script.cmds.append("read_min %03x 1" % REG["RING_STALL_CYCLES"])
    script.cmds.append("read %03x 0 ffffffff" % REG["RING_DROPS"])
    return script


# Replayed cases

def tracked_packet(plan, bank, tag, direction):
    scenario = control.scenario_module()
    return plan.scenario_packet(bank, tag, sources=[scenario.Source(direction[0], direction[1], 1.0)],
                                snr_db=25.0, cte_len=20)


def track_epoch(plan):
    gen = plan.generator
    scenario = control.scenario_module()
    tags = tag_pool(gen, 4)
    directions = {tag: scenario.random_direction(gen, (15.0, 65.0)) for tag in tags}
    plan.setup(dict(TRACK_ON))
    bank = BankConfig(plan.name, 1, sweeps=8)
    plan.first_bank(bank)
    plan.enable()

    # Two packets of every tag in epoch 1
    for _ in range(2):
        for tag in tags:
            tracked_packet(plan, bank, tag, directions[tag])
    plan.send()
    plan.wait_records(plan.packets)

    # Commit three times with packets of every tag in flight; a bank keeps the map so packets stay valid
    for number, kind in enumerate(["ready_mid_packet", "ready_after_tlast", "load_mid_packet"]):
        for tag in tags:
            tracked_packet(plan, bank, tag, directions[tag])
        plan.send()
        last = plan.packets
        index = 1 - plan.active
        bank = BankConfig(plan.name, 2 + number, sweeps=8, like=bank)
        plan.note(" commit by %s with tracked jobs in flight, epoch %d" % (kind, plan.epoch + 1))
        plan.wait_free(index)
        commit_by_kind(plan, kind, index, last, bank)
        for tag in tags:
            tracked_packet(plan, bank, tag, directions[tag])
        plan.send()
    for tag in tags:
        tracked_packet(plan, bank, tag, directions[tag])
    plan.send()


def track_abort(plan):
    gen = plan.generator
    scenario = control.scenario_module()
    tag, other = tag_pool(gen, 2)
    direction = scenario.random_direction(gen, (20.0, 60.0))
    plan.setup(dict(TRACK_ON))
    bank = BankConfig(plan.name, 1, sweeps=8)
    plan.first_bank(bank)
    plan.enable()
    tracked_packet(plan, bank, other, scenario.random_direction(gen, (20.0, 60.0)))
    for _ in range(2):
        tracked_packet(plan, bank, tag, direction)
    plan.send()
    plan.wait_records(plan.packets)

    # Abort the tag's solve job at each delay, then send its next packet
    for delay in ABORT_DELAYS:
        plan.note(" abort %d cycles after the TLAST of a tracked solve job" % delay)
        tracked_packet(plan, bank, tag, direction)
        plan.send()
        plan.wait_sent(plan.packets)
        plan.wait(delay)
        plan.cmds.append("abort")
        plan.poll("STATUS", 0, STATUS_ABORT_BUSY)
        plan.enable()
        tracked_packet(plan, bank, tag, direction)
        plan.send()
        plan.wait_records(plan.packets)
    plan.extra["track_abort"] = True


def epoch_wrap_track(plan):
    vectors_top_ports.epoch_wrap(plan, param=dict(TRACK_ON))


def track_stress(out_dir, seed):
    """The stress session of the seed, with the tracking registers written at every set-up."""
    stress = vectors_top_stress.Stress("stress_" + str(seed))
    setup = stress.plan.setup
    stress.plan.setup = lambda param=None: setup(dict(param or {}, **TRACK_ON))
    vectors_top_stress.write_run(stress, out_dir, seed)


def track_stress_moving(out_dir, seed, hopping=False):
    stress = vectors_top_stress.Stress("stress_" + str(seed), tracking=True, hopping=hopping)
    vectors_top_stress.write_run(stress, out_dir, seed)


# Writers

def write(case, out_dir, seed):
    name = case + "_" + str(seed)
    if case == "track_stress":
        track_stress(out_dir, seed)
        return
    if case in ("track_stress_moving", "track_stress_hop"):
        track_stress_moving(out_dir, seed, hopping=case == "track_stress_hop")
        return
    if case in ("track_epoch", "track_abort", "epoch_wrap_track"):
        plan = Plan(name)
        {"track_epoch": track_epoch, "track_abort": track_abort, "epoch_wrap_track": epoch_wrap_track}[case](plan)
        if case == "epoch_wrap_track":
            plan.files(out_dir, mem_ready=100, stream_ready=100, watchdog=200_000_000)
        else:
            plan.files(out_dir, mem_ready=60 if case == "track_epoch" else 80)
        return
    if case == "track_use_case_3":
        script = track_use_case_3(seed)
        script.files(out_dir, mem_ready=UC3_MEM_READY)
        return
    script = TrackScript(name)
    if case == "track_basic":
        track_basic(script)
    elif case == "track_eviction":
        track_eviction(script)
    elif case == "track_drop_mode":
        last = track_drop_mode(script)
        script.files(out_dir, allow_drops=1)
        require_updates(script, {last: 4})
        return
    elif case == "track_write_error":
        retried, after = track_write_error(script)
        script.files(out_dir)
        require_updates(script, {retried: 3, after: 4})
        return
    elif case == "track_latency":
        track_latency(script)
    elif case == "track_walk_rtl":
        track_walk_rtl(script)
        script.files(out_dir)
        walk_summary(script)
        return
    else:
        raise KeyError(case)
    script.files(out_dir)
