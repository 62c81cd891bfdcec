"""Tracking register edges, capture and modes at the top level"""

from . import control, ctx, pack, track
from .vectors_top import IMAGE_BASE, REG
from .vectors_top_epochs import STATUS_ABORT_BUSY, BankConfig, Plan, set_address, tag_pool
from .vectors_top_track import ROUND_US, TRACK_OFF, TRACK_ON, TrackScript, beat7, tracked_packet
from . import vectors_top_dual as dual

CASES = {
    "track_gain_edges": "ALPHA and BETA at 0 and 0xFF, TRACK_DT_MIN and TRACK_HORIZON at 0 and their largest "
                        "value, with gaps on both sides of the largest TRACK_DT_MIN and a rate that saturates",
    "track_gate_edges": "TRACK_GATE 0 against repeated packets and 0xFFFF against a peak past it, TRACK_MISSES 0 "
                        "and 15, TRACK_TIMEOUT 0, 1 and its largest value, and a track across the timestamp wrap",
    "track_capture_in_flight": "a tracking register rewritten before every packet with earlier jobs in flight, "
                               "some writes placed against the grant",
    "track_enable_toggle": "TRACK_CTRL.ENABLE cleared and set with jobs in flight, a slot taken over while "
                           "tracking is off, and no-source and accumulate-only records of tracked tags",
    "track_modes": "tracking in a smoothing bank with coherent paths, in batched accumulation, in a dual bank and "
                   "in a dual smoothing bank",
    "track_angle_corners": "tracks at the zenith, across azimuth 0 and coasting past the horizon",
    "track_updates_saturate": "one tag updated 260 times, so TRK_UPDATES stops at 255",
    "track_abort_table": "aborts with tracked jobs of four tags in the table at seven delays, each followed by "
                         "a packet of every tag",
    "track_capture_held": "tracking registers written while a first beat waits in the port stage for the grant "
                          "rule, and while one waits through an abort",
    "track_reset": "tracked tags across a reset at idle and one with jobs in flight, under the same epoch and "
                   "addresses after each, the second set-up leaving five tracking registers at reset",
}

P = pack.param
ST = pack.STATUS
COEF_MAX = (1 << P("TRACK_COEF_W")) - 1
GATE_MAX = (1 << P("TRACK_GATE_W")) - 1
MISSES_MAX = (1 << P("TRACK_MISSES_W")) - 1
TIMEOUT_MAX = (1 << P("TS_W")) - 1
DT_MIN_MAX = (1 << P("TRACK_DT_MIN_W")) - 1
HORIZON_MAX = (1 << P("TRACK_HORIZON_W")) - 1
RESIDUAL_MAX = (1 << P("TRACK_RESIDUAL_W")) - 1
ALL_ONES = 0xFFFFFFFF
CTRL_RESERVED = 0xFF0000FE
STAMP_MASK = (1 << P("TS_W")) - 1
RESTART_AGE_LIMIT = 50_000
CTRL_ENABLE = 1
CTRL_FORCE_ACC = 1 << 2
CTRL_THRESH_MODE = 1 << 3
THRESHOLD_NEVER = 0xFFFF
MIN_COUNT_HOLD = 0xFFFF


def ctrl(enable=1, alpha=0x40, beta=0x10):
    return ((enable << P("TRACK_CTRL_ENABLE_BIT")) | (alpha << P("TRACK_CTRL_ALPHA_LSB"))
            | (beta << P("TRACK_CTRL_BETA_LSB")))


class EdgeScript(TrackScript):
    """A tracking script whose packets may repeat a draw and name the track fields their records must show."""

    def __init__(self, name):
        super().__init__(name)
        self.pool = tag_pool(self.generator, 48)
        self.next_tag = 0
        self.fields = {}
        self.sections = {}
        self.section = None

    def new_tag(self):
        tag = self.pool[self.next_tag]
        self.next_tag += 1
        return tag

    def begin(self, text, **registers):
        """Wait for every record, write the six tracking registers and name the records that follow."""
        if self.entries:
            self.send()
            self.wait_records()
        self.note(text)
        self.track(**registers)
        for name, value in control.track_registers(self.engine.track_param).items():
            self.read(name, value)
        self.section = text

    def shot(self, tag, label, stamp, direction=None, sources=None, want=None, peak=None, draw=None,
             fields=None, **options):
        """One packet; ``draw`` names a noise draw, so packets of one draw carry the same samples."""
        scenario = control.scenario_module()
        if sources is None:
            sources = [scenario.Source(direction[0], direction[1], 1.0)]
        options.setdefault("snr_db", 25.0)
        options.setdefault("cte_len", 20)
        name = "top_track_edges_" + self.name + ("_draw" if draw is not None else "")
        cte = scenario.random_cte(name, len(self.entries) if draw is None else draw, error=self.bank.error,
                                  switching=self.bank.switching, sources=sources, dev_addr=tag,
                                  timestamp=stamp & STAMP_MASK, coherent=True, **options)
        return self.queue(list(cte.beats), label, want, peak, fields)

    def queue(self, beats, label, want=None, peak=None, fields=None):
        number = len(self.entries)
        self.labels[number] = label
        if want is not None:
            self.wants[number] = (want, peak)
        if fields:
            self.fields[number] = fields
        self.sections[number] = self.section
        self.packet(beats)
        self.jobs[number] = self.engine.trace[-1]
        return number

    def slot(self, number):
        return self.jobs[number].get("track_job", {}).get("index")

    def files(self, out_dir, **options):
        super().files(out_dir, **options)
        problems = []
        for number, wanted in self.fields.items():
            got = beat7(self.records[number])
            for name, value in wanted.items():
                if got[name] != value:
                    problems.append("record %d (%s) has %s %d, the case needs %d"
                                    % (number, self.labels[number], name, got[name], value))
        if problems:
            raise RuntimeError("%s: %s" % (self.name, "; ".join(problems)))

    def records_of(self, section):
        return [number for number in range(len(self.records)) if self.sections.get(number) == section]


def walk(start, number, step_el=0.0, step_az=0.0):
    return (start[0] + step_el * number, (start[1] + step_az * number) % 360.0)


def require(condition, script, text):
    if not condition:
        raise RuntimeError("%s: %s" % (script.name, text))
    print("%s: %s" % (script.name, text), flush=True)


# Gains, rate gap and horizon

def track_gain_edges(script):
    gen = script.generator
    scenario = control.scenario_module()
    script.start(TRACK_TIMEOUT=TIMEOUT_MAX)
    script.param("AGE_LIMIT", RESTART_AGE_LIMIT)
    clock = 1_000_000

    # Both gains 0: the track keeps its first peak until it restarts
    script.begin("ALPHA 0 and BETA 0", TRACK_CTRL=ctrl(alpha=0, beta=0), TRACK_TIMEOUT=TIMEOUT_MAX)
    still = {}
    for tag in (script.new_tag(), script.new_tag()):
        still[tag] = scenario.random_direction(gen, (20.0, 60.0))
    for number in range(7):
        for offset, (tag, start) in enumerate(still.items()):
            script.shot(tag, "still gains %d" % number, clock + number * ROUND_US + 1000 * offset,
                        direction=walk(start, number, step_az=0.5), want=track.NEW if number == 0 else None)
    clock += 7 * ROUND_US
    gains_zero = script.section

    # Both gains 0xFF with TRACK_DT_MIN 0 and the largest horizon; pairs 1 us and 0 us apart
    script.begin("ALPHA and BETA 0xFF, TRACK_DT_MIN 0, TRACK_HORIZON written as all ones, reserved TRACK_CTRL bits "
                 "set", TRACK_CTRL=ctrl(alpha=COEF_MAX, beta=COEF_MAX) | CTRL_RESERVED, TRACK_TIMEOUT=TIMEOUT_MAX,
                 TRACK_DT_MIN=0, TRACK_HORIZON=ALL_ONES)
    lone, pair, same = script.new_tag(), script.new_tag(), script.new_tag()
    starts = {tag: scenario.random_direction(gen, (20.0, 60.0)) for tag in (lone, pair, same)}
    for number in range(5):
        now = clock + number * ROUND_US
        script.shot(lone, "full gains %d" % number, now, direction=walk(starts[lone], number, 0.4, 0.8),
                    want=track.NEW if number == 0 else None)
        script.shot(pair, "full gains pair %d" % number, now + 2000, direction=walk(starts[pair], number, 0.0, 0.8),
                    want=track.NEW if number == 0 else None)
        script.shot(pair, "full gains pair 1 us later %d" % number, now + 2001,
                    direction=walk(starts[pair], number, 0.0, 0.8))
        script.shot(same, "full gains same stamp %d" % number, now + 4000, direction=starts[same],
                    want=track.NEW if number == 0 else None)
        script.shot(same, "full gains same stamp again %d" % number, now + 4000, direction=starts[same])

    # A rate saturated over 1 us, then a gap past the largest horizon, so the prediction takes the whole product
    for sign in (1.0, -1.0):
        tag = script.new_tag()
        start = scenario.random_direction(gen, (25.0, 55.0))
        now = clock + 6 * ROUND_US
        script.shot(tag, "saturating rate", now, direction=start, want=track.NEW)
        script.shot(tag, "saturating rate 1 us later", now + 1, direction=walk(start, 1, sign * 1.0, sign * 1.5),
                    want=track.UPDATED)
        for number in range(2, 5):
            now += HORIZON_MAX + 20_000 * number
            script.shot(tag, "saturating rate %d after %d us" % (number, HORIZON_MAX + 20_000 * number), now,
                        direction=walk(start, number, sign * 1.0, sign * 1.5))
    clock += 4 * HORIZON_MAX

    # Largest position gain with no rate gain
    script.begin("ALPHA 0xFF and BETA 0", TRACK_CTRL=ctrl(alpha=COEF_MAX, beta=0), TRACK_TIMEOUT=TIMEOUT_MAX)
    tag = script.new_tag()
    start = scenario.random_direction(gen, (20.0, 60.0))
    for number in range(5):
        script.shot(tag, "position gain only %d" % number, clock + number * ROUND_US,
                    direction=walk(start, number, 0.3, 0.6), want=track.NEW if number == 0 else None)
    clock += 5 * ROUND_US

    # No position gain, so the track moves by its learnt rate alone
    script.begin("ALPHA 0 and BETA 0xFF, TRACK_DT_MIN 0", TRACK_CTRL=ctrl(alpha=0, beta=COEF_MAX),
                 TRACK_TIMEOUT=TIMEOUT_MAX, TRACK_DT_MIN=0, TRACK_GATE=0x3000)
    tag = script.new_tag()
    start = scenario.random_direction(gen, (20.0, 60.0))
    for number in range(6):
        script.shot(tag, "rate gain only %d" % number, clock + number * ROUND_US,
                    direction=walk(start, number, 0.0, 0.6), want=track.NEW if number == 0 else None)
    clock += 6 * ROUND_US

    # Gaps one below, at and above the largest TRACK_DT_MIN, and past the largest horizon
    script.begin("TRACK_DT_MIN and TRACK_HORIZON written as all ones, ALPHA 0x80, BETA 0xFF",
                 TRACK_CTRL=ctrl(alpha=0x80, beta=COEF_MAX), TRACK_TIMEOUT=TIMEOUT_MAX, TRACK_DT_MIN=ALL_ONES,
                 TRACK_HORIZON=ALL_ONES, TRACK_GATE=0x3000)
    for gaps in ([DT_MIN_MAX - 1, DT_MIN_MAX, DT_MIN_MAX + 20_000, DT_MIN_MAX],
                 [DT_MIN_MAX, DT_MIN_MAX - 1, DT_MIN_MAX + 1, 2 * DT_MIN_MAX]):
        tag = script.new_tag()
        start = scenario.random_direction(gen, (20.0, 60.0))
        now = clock
        script.shot(tag, "long gaps 0", now, direction=start, want=track.NEW)
        for number, gap in enumerate(gaps, start=1):
            now += gap
            script.shot(tag, "long gaps %d after %d us" % (number, gap), now, direction=walk(start, number, 0.2, 0.5),
                        want=track.UPDATED)
        clock += 1000

    # No horizon: the rate is learnt but never predicts
    script.begin("TRACK_HORIZON 0, BETA 0xFF, TRACK_DT_MIN 0", TRACK_CTRL=ctrl(alpha=0x40, beta=COEF_MAX),
                 TRACK_TIMEOUT=TIMEOUT_MAX, TRACK_DT_MIN=0, TRACK_HORIZON=0, TRACK_GATE=0x3000)
    tag = script.new_tag()
    start = scenario.random_direction(gen, (20.0, 60.0))
    clock = 200_000_000
    for number in range(5):
        script.shot(tag, "no horizon %d" % number, clock + number * ROUND_US, direction=walk(start, number, 0.0, 0.6),
                    want=track.NEW if number == 0 else None)
    script.send()
    script.wait_records()
    return gains_zero


def check_gains_zero(script, section):
    """With both gains 0 a track keeps the angles of its NEW record until it restarts."""
    last = {}
    held = 0
    for number in script.records_of(section):
        tag = script.jobs[number]["desc"]["hdr"]["dev_addr"]
        fields = beat7(script.records[number])
        if fields["state"] == track.NEW:
            last[tag] = (fields["az"], fields["el"])
        elif fields["state"] in (track.UPDATED, track.COASTED):
            if (fields["az"], fields["el"]) != last[tag]:
                raise RuntimeError("%s: record %d moved the track with both gains 0" % (script.name, number))
            held += 1
    require(held >= 4, script, "%d records with both gains 0 kept the angles of their NEW record" % held)


# Gate, misses, timeout and the timestamp wrap

def track_gate_edges(script):
    gen = script.generator
    scenario = control.scenario_module()
    script.start()
    script.param("AGE_LIMIT", RESTART_AGE_LIMIT)
    clock = 3_000_000

    # Gate 0: a repeated draw lies exactly on the track, a new draw does not
    script.begin("TRACK_GATE 0", TRACK_GATE=0)
    repeat, noisy = script.new_tag(), script.new_tag()
    spot = scenario.random_direction(gen, (20.0, 60.0))
    other = scenario.random_direction(gen, (20.0, 60.0))
    for number in range(4):
        script.shot(repeat, "repeated draw %d" % number, clock + number * ROUND_US, direction=spot, draw=0,
                    want=track.NEW if number == 0 else track.UPDATED,
                    fields=None if number == 0 else {"residual": 0, "updates": number})
        script.shot(noisy, "new draws %d" % number, clock + number * ROUND_US + 1000, direction=other,
                    want=track.NEW if number == 0 else None)
    script.shot(repeat, "new draw", clock + 4 * ROUND_US, direction=spot)
    script.shot(repeat, "repeated draw again", clock + 5 * ROUND_US, direction=spot, draw=0, want=track.UPDATED,
                fields={"residual": 0})
    clock += 6 * ROUND_US

    # Largest gate: a peak more than 0xFFFF away coasts with the residual saturated
    script.begin("TRACK_GATE written as all ones", TRACK_GATE=ALL_ONES)
    wide = script.new_tag()
    az = float(gen.uniform(0.0, 360.0))
    plan = [((10.0, az), track.NEW, None), ((80.0, (az + 180.0) % 360.0), track.COASTED, {"residual": RESIDUAL_MAX}),
            ((32.0, az), track.UPDATED, None), ((80.0, (az + 180.0) % 360.0), track.COASTED,
                                                {"residual": RESIDUAL_MAX}),
            ((35.0, az), track.UPDATED, None)]
    for number, (direction, want, fields) in enumerate(plan):
        script.shot(wide, "wide gate %d" % number, clock + number * ROUND_US, direction=direction, want=want,
                    fields=fields)
    clock += len(plan) * ROUND_US

    # No misses allowed: every miss restarts
    script.begin("TRACK_MISSES 0", TRACK_MISSES=0)
    tag = script.new_tag()
    near = scenario.random_direction(gen, (15.0, 35.0))
    far = (near[0] + 40.0, (near[1] + 120.0) % 360.0)
    for number, (direction, want) in enumerate([(near, track.NEW), (near, track.UPDATED), (far, track.NEW),
                                                (far, track.UPDATED), (near, track.NEW)]):
        script.shot(tag, "no misses %d" % number, clock + number * ROUND_US, direction=direction, want=want)
    clock += 5 * ROUND_US

    # Fifteen misses: fifteen coasts, then the sixteenth miss restarts
    script.begin("TRACK_MISSES written as all ones", TRACK_MISSES=ALL_ONES)
    tag = script.new_tag()
    near = scenario.random_direction(gen, (15.0, 35.0))
    far = (near[0] + 40.0, (near[1] + 120.0) % 360.0)
    plan = [(near, track.NEW), (near, track.UPDATED)] + [(far, track.COASTED)] * MISSES_MAX
    plan += [(far, track.NEW), (far, track.UPDATED)]
    for number, (direction, want) in enumerate(plan):
        script.shot(tag, "fifteen misses %d" % number, clock + number * ROUND_US, direction=direction,
                    want=want, fields={"updates": 1} if want == track.COASTED else None)
    clock += len(plan) * ROUND_US

    # Timeouts 0 and 1 against gaps of 0, 1 and 2 us
    script.begin("TRACK_TIMEOUT 0", TRACK_TIMEOUT=0)
    tag = script.new_tag()
    spot = scenario.random_direction(gen, (20.0, 60.0))
    for number, (gap, want) in enumerate([(0, track.NEW), (0, track.UPDATED), (1, track.NEW), (0, track.UPDATED)]):
        clock += gap
        script.shot(tag, "timeout 0, gap %d" % gap, clock, direction=spot, want=want)
    script.begin("TRACK_TIMEOUT 1", TRACK_TIMEOUT=1)
    tag = script.new_tag()
    clock += ROUND_US
    for number, (gap, want) in enumerate([(0, track.NEW), (1, track.UPDATED), (2, track.NEW), (1, track.UPDATED)]):
        clock += gap
        script.shot(tag, "timeout 1, gap %d" % gap, clock, direction=spot, want=want)

    # Timestamps across the wrap of 2^32, then one that goes back
    script.begin("timestamps across the wrap, reset TRACK_TIMEOUT")
    tag = script.new_tag()
    spot = scenario.random_direction(gen, (20.0, 60.0))
    for number, (stamp, want) in enumerate([(STAMP_MASK - 0xFF, track.NEW), (0x100, track.UPDATED),
                                            (0x100 + ROUND_US, track.UPDATED), (0x100, track.NEW)]):
        script.shot(tag, "wrap %d" % number, stamp, direction=spot, want=want)
    script.begin("a timestamp that goes back, largest TRACK_TIMEOUT", TRACK_TIMEOUT=TIMEOUT_MAX)
    tag = script.new_tag()
    stamp = 40_000_000
    for number, (step, want) in enumerate([(0, track.NEW), (-100, track.UPDATED), (ROUND_US, track.UPDATED)]):
        stamp += step
        script.shot(tag, "back %d" % number, stamp, direction=spot, want=want)
    script.send()
    script.wait_records()


# Capture at the grant with jobs in flight

PROFILE_VALUES = {
    "ALPHA": (0x10, 0xF0),
    "BETA": (0x00, 0xC0),
    "TRACK_GATE": (0x0800, GATE_MAX),
    "TRACK_MISSES": (0, MISSES_MAX),
    "TRACK_TIMEOUT": (150_000, TIMEOUT_MAX),
    "TRACK_DT_MIN": (DT_MIN_MAX, 0),
    "TRACK_HORIZON": (0, HORIZON_MAX),
    "ENABLE": (1, 0),
}
CAPTURE_ORDER = ["TRACK_GATE", "ALPHA", "TRACK_HORIZON", "ENABLE", "ENABLE", "TRACK_MISSES", "BETA", "TRACK_TIMEOUT",
                 "TRACK_DT_MIN"]
# Placed writes by packet: the offset from the cycle that takes the first beat, 0 or less seen by the packet
CAPTURE_PLACED = {5: 0, 9: 1, 13: -1, 18: 2, 22: 0, 27: 1}


def profile_registers(profile):
    registers = {name: profile[name] for name in ("TRACK_GATE", "TRACK_MISSES", "TRACK_TIMEOUT", "TRACK_DT_MIN",
                                                  "TRACK_HORIZON")}
    registers["TRACK_CTRL"] = ctrl(profile["ENABLE"], profile["ALPHA"], profile["BETA"])
    return registers


def capture_profiles(count):
    """The register values each packet must see; packet n from 4 on flips one of them."""
    profile = {name: values[0] for name, values in PROFILE_VALUES.items()}
    profile.update(TRACK_GATE=GATE_MAX, TRACK_TIMEOUT=TIMEOUT_MAX)
    profiles = []
    for number in range(count):
        if number >= 4:
            name = CAPTURE_ORDER[(number - 4) % len(CAPTURE_ORDER)]
            low, high = PROFILE_VALUES[name]
            profile = dict(profile, **{name: high if profile[name] == low else low})
        profiles.append(profile)
    return profiles


def capture_packets(script, count):
    """Four walking tags in turn, each now and then from a far direction so that gates and misses matter."""
    gen = script.generator
    scenario = control.scenario_module()
    tags = [script.new_tag() for _ in range(4)]
    starts = [scenario.random_direction(gen, (20.0, 55.0)) for _ in tags]
    shots = []
    for number in range(count):
        which = number % 4
        turn = number // 4
        direction = walk(starts[which], turn, 0.3, 0.9)
        if (turn + which) % 3 == 2:
            direction = (direction[0] + 25.0, (direction[1] + 70.0) % 360.0)
        late = 60_000 if (turn + which) % 2 else 0
        shots.append((tags[which], "tag %d turn %d" % (which, turn), 5_000_000 + turn * ROUND_US + late + 700 * which,
                      direction))
    return shots


def track_capture_in_flight(script, lag=False):
    """With ``lag`` set, the model gives each job the values of the packet after it, as a late capture would."""
    count = 36
    profiles = capture_profiles(count + 1)
    script.start(**profile_registers(profiles[0]))
    script.param("AGE_LIMIT", RESTART_AGE_LIMIT)
    shots = capture_packets(script, count)
    held = profile_registers(profiles[0])

    def changes(target):
        return [name for name, value in profile_registers(target).items() if value != held[name]]

    def place(register, value, offset, number):
        script.cmds.append("write_at_grant %03x %x %d %d" % (REG[register], value, offset, number + 1))
        held[register] = value

    for number, (tag, label, stamp, direction) in enumerate(shots):
        seen = profiles[number + 1] if lag else profiles[number]
        script.engine.set_param(**{control.TRACK_FIELD[name]: value
                                   for name, value in profile_registers(seen).items()})

        # Let the earlier grants pass, then write what this packet must see
        if number:
            script.cmds.append("wait_sent %d" % number)
        target = profile_registers(profiles[number])
        pending = changes(profiles[number])
        offset = CAPTURE_PLACED.get(number)
        placed = False
        if offset is not None and offset <= 0 and pending:
            for name in pending[1:]:
                script.write(name, target[name])
                held[name] = target[name]
            script.note("%s placed %d cycles from the first beat of packet %d, which sees it"
                        % (pending[0], offset, number))
            place(pending[0], target[pending[0]], offset, number)
            placed = True
        else:
            for name in pending:
                script.write(name, target[name])
                held[name] = target[name]

        # A write placed after the grant belongs to the next packet
        following = changes(profiles[number + 1])
        if not placed and offset is not None and offset > 0 and following:
            value = profile_registers(profiles[number + 1])[following[0]]
            script.note("%s placed %d cycles after the first beat of packet %d, seen from the next packet"
                        % (following[0], offset, number))
            place(following[0], value, offset, number)
            placed = True
        if not placed:
            script.cmds.append("send %d" % (number + 1))
        script.shot(tag, label, stamp, direction=direction)
    script.send()
    script.wait_records()


def capture_differs(script, seed_name):
    """Count the records whose beat 7 changes when every job takes the next packet's values."""
    shifted = EdgeScript(script.name)
    track_capture_in_flight(shifted, lag=True)
    shifted.cmds.append("end")
    solved = shifted.engine.finish()
    lagged = [record if record is not None else solved[seq] for seq, record in shifted.entries]
    differ = sum(1 for got, want in zip(lagged, script.records) if got[7] != want[7])
    require(differ >= 8, script, "%d of %d records change beat 7 when each job takes the next packet's values"
            % (differ, len(script.records)))


# ENABLE toggled in traffic

def track_enable_toggle(script):
    gen = script.generator
    scenario = control.scenario_module()
    timeout = 250_000
    script.start(TRACK_TIMEOUT=timeout)
    script.param("AGE_LIMIT", RESTART_AGE_LIMIT)
    target = int(gen.integers(64))
    shared = {name: set_address(gen, target) for name in "AEFGH"}
    others = {}
    for name in "BCDK":
        tag = script.new_tag()
        while ctx.set_index(tag) == target:
            tag = script.new_tag()
        others[name] = tag
    tags = dict(shared, **others)
    directions = {name: scenario.random_direction(gen, (15.0, 65.0)) for name in tags}
    far_c = (directions["C"][0] + 10.0, (directions["C"][1] + 150.0) % 360.0)
    start = 8_000_000
    marks = {}

    def send(name, round_number, offset, want=None, direction=None, fields=None, label=None, **options):
        stamp = start + round_number * ROUND_US + 1000 * offset
        number = script.shot(tags[name], label or "%s round %d" % (name, round_number), stamp,
                             direction=direction or directions[name], want=want, fields=fields, **options)
        marks.setdefault(name, []).append(number)
        return number

    # Round 0 starts every track; A, F, G and H fill ways 0 to 3 of one set
    script.note("round 0 with tracking on: A, F, G and H fill one set")
    for offset, name in enumerate("AFGHBCD"):
        send(name, 0, offset, want=track.NEW)
    script.send()

    # Round 1 with tracking off from its first grant, while round 0 runs; E takes A's stale way
    script.cmds.append("wait_sent %d" % len(script.entries))
    script.note("TRACK_CTRL.ENABLE cleared in the cycle that takes the first beat of round 1")
    script.engine.set_param(track_ctrl=TRACK_OFF["TRACK_CTRL"])
    script.cmds.append("write_at_grant %03x %x 0 %d" % (REG["TRACK_CTRL"], TRACK_OFF["TRACK_CTRL"],
                                                         len(script.entries) + 1))
    evict_off = send("E", 1, 0, want=track.NONE)
    send("C", 1, 1, want=track.NONE, direction=far_c, label="C far, tracking off")
    send("B", 1, 2, want=track.NONE)
    send("D", 1, 3, want=track.NONE)
    script.send()

    # Round 2: ENABLE set in the grant cycle of its first packet, which still runs with tracking off
    script.cmds.append("wait_sent %d" % len(script.entries))
    script.note("TRACK_CTRL.ENABLE set in the grant cycle of the first packet of round 2")
    script.cmds.append("write_at_grant %03x %x 1 %d" % (REG["TRACK_CTRL"], TRACK_ON["TRACK_CTRL"],
                                                         len(script.entries) + 1))
    send("D", 2, 0, want=track.NONE)
    script.engine.set_param(track_ctrl=TRACK_ON["TRACK_CTRL"])
    back_a = send("A", 2, 1, want=track.UPDATED, fields={"updates": 1}, label="A back in its way")
    send("C", 2, 2, want=track.UPDATED, fields={"updates": 1})
    send("F", 2, 3, want=track.UPDATED, fields={"updates": 1})
    send("H", 2, 4, want=track.UPDATED, fields={"updates": 1})
    send("K", 2, 5, want=track.NEW)
    script.send()
    script.wait_records()

    # G accumulates only, K gets no source, each with tracking on
    script.note("G accumulate-only and K without a source, tracking on")
    script.param("MIN_COUNT", MIN_COUNT_HOLD)
    send("G", 2, 6, want=track.NONE, label="G accumulate-only")
    script.send()
    script.wait_records()
    script.param("MIN_COUNT", control.RESET_PARAM["min_count"])
    script.write("CTRL", CTRL_ENABLE | CTRL_THRESH_MODE)
    script.engine.set_param(src_threshold=1)
    script.param("THRESHOLD", THRESHOLD_NEVER)
    no_source = send("K", 3, 6, want=track.NONE, label="K no source")
    script.send()
    script.wait_records()
    script.write("CTRL", CTRL_ENABLE)
    script.engine.set_param(src_threshold=0)
    script.param("THRESHOLD", control.RESET_PARAM["threshold"])

    # Round 3: E takes the way again, B and G are older than the timeout
    script.note("round 3: E takes A's way, B and G past TRACK_TIMEOUT since their last tracked record")
    evict_on = send("E", 3, 0, want=track.NEW, label="E takes A's way")
    send("B", 3, 1, want=track.NEW, label="B past the timeout")
    send("G", 3, 2, want=track.NEW, label="G past the timeout")
    send("C", 3, 3, want=track.UPDATED, fields={"updates": 2})
    script.send()

    # Round 4 and 5 in flight behind round 3, with an offset error of K between
    back_e = send("A", 4, 0, want=track.NEW, label="A finds E's track")
    send("F", 4, 1, want=track.UPDATED, fields={"updates": 2})
    offset_error = send("K", 4, 2, want=track.NONE, label="K offset error", step=0.45)
    send("K", 5, 0, want=track.NEW, label="K past the timeout")
    script.send()
    script.wait_records()

    # Check the ways the case is about
    home = script.slot(marks["A"][0])
    for number in (evict_off, back_a, evict_on, back_e):
        if script.slot(number) != home:
            raise RuntimeError("%s: record %d (%s) used slot %s, not A's slot %d" % (
                script.name, number, script.labels[number], script.slot(number), home))
    print("%s: A's slot %d taken by E with tracking off and on" % (script.name, home), flush=True)
    return no_source, offset_error


# Smoothing, batched accumulation and dual banks

def load_commit_image(script, index, image):
    """Load an image of either size once its bank is free and commit it."""
    address = IMAGE_BASE + dual.IMAGE_STRIDE * script.images
    script.images += 1
    for offset in range(0, len(image), dual.BEAT_BYTES):
        script.mem[address + offset] = int.from_bytes(image[offset:offset + dual.BEAT_BYTES], "little")
    shift = 4 * index
    script.poll("BANK_STATUS", 0, 7 << shift, 200000)
    script.write("LOAD_ADDR_LO", address & 0xFFFFFFF8)
    script.write("LOAD_ADDR_HI", address >> 32)
    script.write("LOAD_CTRL", 2 | index)
    script.poll("BANK_STATUS", 2 << shift, 7 << shift, 200000)
    script.write("COMMIT", index)
    script.poll("BANK_STATUS", 0x100 | (index << 9), 0x700, 200000)
    if not script.engine.load(index, image) or not script.engine.commit(index):
        raise RuntimeError("%s: the model refuses the image of bank %d" % (script.name, index))


def dual_shot(script, wiring, paths, tag, label, stamp, want=None):
    beats, _ = dual.synthesize(script.generator, wiring, paths, tag, stamp, cte_len=20, snr_db=22.0)
    return script.queue(beats, label, want)


def track_modes(script):
    gen = script.generator
    scenario = control.scenario_module()
    script.bank = BankConfig(script.name, 1, smooth=True, sweeps=8, fov=30, pitch=1.0)
    script.start(TRACK_CTRL=ctrl(alpha=0x60, beta=0x20), TRACK_GATE=0x2000)
    script.param("AGE_LIMIT", RESTART_AGE_LIMIT)
    clock = 9_000_000

    # Coherent paths of one tone in the smoothing bank
    script.begin("coherent paths in a smoothing bank", TRACK_CTRL=ctrl(alpha=0x60, beta=0x20), TRACK_GATE=0x2000)
    paths = {}
    for count in (2, 2, 3):
        base = scenario.random_direction(gen, (15.0, 45.0))
        paths[script.new_tag()] = [(base[0] + 12.0 * path, (base[1] + 40.0 * path) % 360.0) for path in range(count)]
    for number in range(4):
        for offset, (tag, directions) in enumerate(paths.items()):
            sources = [scenario.Source(el, (az + 0.4 * number) % 360.0, 1.0) for el, az in directions]
            script.shot(tag, "%d paths %d" % (len(directions), number), clock + number * ROUND_US + 1000 * offset,
                        sources=sources, snr_db=20.0, want=track.NEW if number == 0 else None)
    clock += 4 * ROUND_US

    # Batches of accumulate-only packets closed by a solve; b1 skips the solve of round 2
    script.begin("batched accumulation, TRACK_TIMEOUT 150,000 us", TRACK_CTRL=ctrl(alpha=0x60, beta=0x20),
                 TRACK_GATE=0x2000, TRACK_TIMEOUT=150_000)
    script.param("AGE_LIMIT", control.RESET_PARAM["age_limit"])
    batch = {script.new_tag(): scenario.random_direction(gen, (15.0, 60.0)) for _ in range(2)}
    first, second = list(batch)
    for number in range(5):
        now = clock + number * ROUND_US
        script.cmds.append("wait_sent %d" % len(script.entries))
        script.write("CTRL", CTRL_ENABLE | CTRL_FORCE_ACC)
        script.engine.set_param(force_acc=1)
        for offset, (tag, direction) in enumerate(batch.items()):
            for repeat in range(2):
                script.shot(tag, "accumulate %d" % number, now + 1000 * offset + 300 * repeat, direction=direction,
                            want=track.NONE)
        script.send()
        script.cmds.append("wait_sent %d" % len(script.entries))
        script.write("CTRL", CTRL_ENABLE)
        script.engine.set_param(force_acc=0)
        for offset, (tag, direction) in enumerate(batch.items()):
            if tag == first and number == 2:
                continue
            want = track.NEW if number == 0 or (tag == first and number == 3) else track.UPDATED
            script.shot(tag, "solve %d" % number, now + 1000 * offset + 600, direction=direction, want=want)
        script.send()
    clock += 5 * ROUND_US
    script.send()
    script.wait_records()
    script.param("AGE_LIMIT", RESTART_AGE_LIMIT)

    # A dual bank: the commit starts every track again
    wiring = dual.Wiring(gen, dual=True, order="random")
    load_commit_image(script, 1, dual.bank_image(wiring, sweeps=8, fov=30))
    script.begin("dual bank after a commit", TRACK_CTRL=ctrl(alpha=0x60, beta=0x20), TRACK_GATE=0x2000)
    tags = [first, second, script.new_tag()]
    directions = [scenario.random_direction(gen, (15.0, 60.0)) for _ in tags]
    jones = [dual.random_jones(gen, wiring.ref_port[1], dual.REF_SHARE_MIN) for _ in tags]
    for number in range(4):
        for offset, tag in enumerate(tags):
            el, az = walk(directions[offset], number, 0.0, 0.4)
            dual_shot(script, wiring, [dual.Path(el, az, jones[offset])], tag, "dual %d" % number,
                      clock + number * ROUND_US + 1000 * offset, want=track.NEW if number == 0 else None)
    clock += 4 * ROUND_US

    # Two coherent paths in a dual smoothing bank
    script.send()
    script.wait_records()
    wiring = dual.Wiring(gen, dual=True, order="random")
    load_commit_image(script, 0, dual.bank_image(wiring, sweeps=8, fov=30, smooth=True))
    script.begin("coherent paths in a dual smoothing bank", TRACK_CTRL=ctrl(alpha=0x60, beta=0x20),
                 TRACK_GATE=0x2000)
    for offset in range(2):
        tag = tags[offset]
        base = scenario.random_direction(gen, (15.0, 45.0))
        polar = dual.random_jones(gen, wiring.ref_port[1], dual.REF_SHARE_MIN)
        turned = dual.poincare_turn(polar, 90.0 if offset == 0 else 0.0)
        for number in range(3):
            paths = [dual.Path(base[0], (base[1] + 0.4 * number) % 360.0, polar),
                     dual.Path(base[0] + 12.0, (base[1] + 40.0 + 0.4 * number) % 360.0, turned)]
            dual_shot(script, wiring, paths, tag, "dual smoothing %d" % number,
                      clock + number * ROUND_US + 1000 * offset, want=track.NEW if number == 0 else None)
    script.send()
    script.wait_records()


# Angle corners

def track_angle_corners(script):
    gen = script.generator
    script.start(TRACK_CTRL=ctrl(alpha=0x80, beta=0x40), TRACK_GATE=0x2000, TRACK_MISSES=6)
    script.param("AGE_LIMIT", RESTART_AGE_LIMIT)
    clock = 11_000_000

    # Zenith, where the azimuth of a peak carries no direction
    script.begin("tracks at the zenith", TRACK_CTRL=ctrl(alpha=0x80, beta=0x40), TRACK_GATE=0x2000,
                 TRACK_MISSES=6)
    zenith = script.new_tag()
    first, second = zero_azimuth_draws(script, 0x80)
    script.shot(zenith, "zenith, first draw", clock, direction=(0.0, 0.0), snr_db=30.0, draw=first, want=track.NEW)
    script.shot(zenith, "zenith, second draw", clock + ROUND_US, direction=(0.0, 0.0), snr_db=30.0, draw=second,
                want=track.UPDATED, fields={"az": NO_AZIMUTH, "el": 0})
    for number in range(2, ZENITH_PACKETS):
        az = float(gen.uniform(0.0, 360.0))
        script.shot(zenith, "zenith %.0f" % az, clock + number * ROUND_US, direction=(0.0, az), snr_db=30.0)

    # One far peak each: the empty peak slots read as the zenith, and they must not update the track
    for number in range(ZENITH_PACKETS, ZENITH_PACKETS + 2):
        script.shot(zenith, "zenith tag seen far away", clock + number * ROUND_US,
                    direction=(45.0, float(gen.uniform(0.0, 360.0))), want=track.COASTED)
    script.shot(zenith, "zenith again", clock + (ZENITH_PACKETS + 2) * ROUND_US, direction=(0.0, 0.0), snr_db=30.0,
                want=track.UPDATED, fields={"peak": 0})

    # Across azimuth 0 both ways
    wrap = script.new_tag()
    for number, az in enumerate([359.5, 0.2, 359.7, 0.5, 359.6, 0.8, 359.9, 0.1]):
        script.shot(wrap, "azimuth %.1f" % az, clock + number * ROUND_US + 1000, direction=(40.0, az),
                    want=track.NEW if number == 0 else track.UPDATED)
    clock += 8 * ROUND_US

    # A tag walking down to the horizon, then peaks far away, so the track coasts on its rate past it
    script.begin("a track coasting past the horizon", TRACK_CTRL=ctrl(alpha=0xC0, beta=0x80), TRACK_GATE=0x3000,
                 TRACK_MISSES=6, TRACK_DT_MIN=0)
    horizon = script.new_tag()
    az = float(gen.uniform(0.0, 360.0))
    descent = [78.0, 80.5, 83.0, 85.5, 88.0]
    for number, el in enumerate(descent):
        script.shot(horizon, "descent %.1f" % el, clock + number * ROUND_US, direction=(el, az),
                    want=track.NEW if number == 0 else None)
    for number in range(5):
        script.shot(horizon, "far peak %d" % number, clock + (len(descent) + number) * ROUND_US,
                    direction=(30.0, (az + 180.0) % 360.0), want=track.COASTED)
    script.send()
    script.wait_records()


NO_AZIMUTH = 999
ZENITH_PACKETS = 8
ZENITH_DRAWS = 32


def zero_azimuth_draws(script, alpha):
    """Two zenith draws whose update from the first peak to the second leaves u = v = 0.

    The candidates are solved in one batch. The search reports a zenith
    peak at one of a few azimuths whose unit vectors differ from (0, 0) by a
    unit or less, so the pair is chosen with the update arithmetic.
    """
    from . import top
    scenario = control.scenario_module()
    engine = top.Engine(defer=True)
    engine.load(0, script.bank.image)
    engine.commit(0)
    for draw in range(ZENITH_DRAWS):
        cte = scenario.random_cte("top_track_edges_" + script.name + "_draw", draw, error=script.bank.error,
                                  switching=script.bank.switching, sources=[scenario.Source(0.0, 0.0, 1.0)],
                                  dev_addr=script.pool[-1] + draw, timestamp=0, coherent=True, snr_db=30.0,
                                  cte_len=20)
        engine.packet(list(cte.beats))
    solved = engine.finish()
    vectors = {}
    for draw in range(ZENITH_DRAWS):
        record = solved.get(draw)
        if record is not None and (record[0] >> 24) & 3 and (record[3] >> P("REC7_EL_LSB")) & 0x3FF == 0:
            vectors[draw] = track.unit_vector(record[3] & 0xFFF, 0)
    for first, start in vectors.items():
        for second, end in vectors.items():
            moved = [track.sat(p + track.rnd(alpha * (m - p), 8)) for p, m in zip(start, end)]
            if first != second and moved[:2] == [0, 0]:
                print("%s: zenith draws %d and %d, unit vectors %s and %s" % (script.name, first, second, start, end),
                      flush=True)
                return first, second
    raise RuntimeError("%s: no two of %d zenith draws update a track to u = v = 0" % (script.name, ZENITH_DRAWS))


def check_corners(script):
    states = {}
    for number in range(len(script.records)):
        label = script.labels.get(number, "")
        fields = beat7(script.records[number])
        if label.startswith("far peak") and fields["state"] == track.COASTED:
            states.setdefault("coast", []).append(fields["el"])
        if label.startswith("zenith") and fields["state"] != track.COASTED:
            states.setdefault("zenith", []).append(fields["az"])
    require(max(states.get("coast", [0])) == track.EL_MAX, script,
            "coasting elevations %s reach the horizon" % states.get("coast"))
    print("%s: track azimuths at the zenith %s" % (script.name, states.get("zenith")), flush=True)


# Saturation of the update count

SATURATE_PACKETS = 260


def track_updates_saturate(script):
    gen = script.generator
    scenario = control.scenario_module()
    script.watchdog = 100_000 + 4000 * SATURATE_PACKETS
    script.start(TRACK_GATE=0x2000)
    script.param("AGE_LIMIT", RESTART_AGE_LIMIT)
    tag = script.new_tag()
    spot = scenario.random_direction(gen, (20.0, 60.0))
    for number in range(SATURATE_PACKETS):
        count = min(number, (1 << P("TRACK_UPDATES_W")) - 1)
        script.shot(tag, "packet %d" % number, 12_000_000 + number * ROUND_US, direction=spot, cte_len=12,
                    want=track.NEW if number == 0 else track.UPDATED,
                    fields={"updates": count} if number >= 250 else None)
        if number % 64 == 63:
            script.send()
    script.send()
    script.wait_records()


# Reset

RESET_SEGMENT_REGISTERS = {"TRACK_GATE": 0, "TRACK_MISSES": 0, "TRACK_TIMEOUT": TIMEOUT_MAX,
                           "TRACK_DT_MIN": DT_MIN_MAX, "TRACK_HORIZON": 0}


def track_reset(plan):
    gen = plan.generator
    scenario = control.scenario_module()
    tags = tag_pool(gen, 3)
    directions = {tag: scenario.random_direction(gen, (20.0, 60.0)) for tag in tags}
    plan.setup(dict(TRACK_ON))
    bank = BankConfig(plan.name, 1, sweeps=8)
    plan.first_bank(bank)
    plan.enable()

    def rounds(count):
        for _ in range(count):
            for tag in tags:
                tracked_packet(plan, bank, tag, directions[tag])
        plan.send()

    # Two packets of every tag, then a reset with the engine idle
    rounds(2)
    plan.wait_records(plan.packets)
    plan.note(" reset at idle; TRACK_CTRL reads its reset value in the first cycle after it")
    plan.cmds.append("reset 4 2 %03x %x" % (REG["TRACK_CTRL"], control.TRACK_RESET["TRACK_CTRL"]))

    # The same bank gives epoch 1 again, so only the reset tells the old tracks from new ones
    plan.setup(dict(TRACK_ON))
    bank = BankConfig(plan.name, 2, sweeps=8, like=bank)
    plan.first_bank(bank)
    plan.enable()
    rounds(2)
    plan.wait_records(plan.packets)

    # Five registers away from their reset values, then a reset while a tracked job of every tag runs
    plan.note(" five tracking registers away from their reset values")
    for name, value in RESET_SEGMENT_REGISTERS.items():
        plan.write(name, value)
    plan.segments[-1].setdefault("changes", []).append(
        {"packet": plan.packets, "fields": {control.TRACK_FIELD[name]: value
                                            for name, value in RESET_SEGMENT_REGISTERS.items()}})
    rounds(1)
    plan.wait_sent(plan.packets)
    plan.wait(int(gen.integers(1500, 3000)))
    plan.note(" reset with tracked jobs in flight; TRACK_GATE reads its reset value")
    plan.cmds.append("reset 6 1 %03x %x" % (REG["TRACK_GATE"], control.TRACK_RESET["TRACK_GATE"]))

    # Set ENABLE only, so the other five tracking registers must be at their reset values
    plan.setup({"TRACK_CTRL": TRACK_ON["TRACK_CTRL"]})
    bank = BankConfig(plan.name, 3, sweeps=8, like=bank)
    plan.first_bank(bank)
    plan.enable()
    rounds(3)


# Aborts of a full job table

ABORT_TABLE_DELAYS = [300, 1500, 3000, 4500, 6000, 8000, 11000]


def track_abort_table(plan):
    gen = plan.generator
    scenario = control.scenario_module()
    tags = tag_pool(gen, 4)
    directions = {tag: scenario.random_direction(gen, (20.0, 60.0)) for tag in tags}
    plan.setup(dict(TRACK_ON))
    bank = BankConfig(plan.name, 1, sweeps=8)
    plan.first_bank(bank)
    plan.enable()
    for _ in range(2):
        for tag in tags:
            tracked_packet(plan, bank, tag, directions[tag])
    plan.send()
    plan.wait_records(plan.packets)

    # Four tracked jobs back to back, an abort, then the next packet of every tag
    for delay in ABORT_TABLE_DELAYS:
        plan.note(" abort %d cycles after the TLAST of the fourth of four tracked jobs" % delay)
        for tag in tags:
            tracked_packet(plan, bank, tag, directions[tag])
        plan.send()
        plan.wait_sent(plan.packets)
        plan.wait(delay)
        plan.cmds.append("abort")
        plan.poll("STATUS", 0, STATUS_ABORT_BUSY)
        plan.enable()
        for tag in tags:
            tracked_packet(plan, bank, tag, directions[tag])
        plan.send()
        plan.wait_records(plan.packets)


# Writes while a first beat waits for its grant

STATUS_ACCEPTING = 1
STATUS_PKT_OPEN = 1 << 2
HELD_CHANGES = [{"TRACK_CTRL": TRACK_OFF["TRACK_CTRL"]}, {"TRACK_GATE": 0, "TRACK_MISSES": 0},
                {"TRACK_TIMEOUT": 0}]


def track_capture_held(plan):
    gen = plan.generator
    scenario = control.scenario_module()
    tags = tag_pool(gen, 4)
    directions = {tag: scenario.random_direction(gen, (20.0, 60.0)) for tag in tags}
    plan.setup(dict(TRACK_ON))
    changes = plan.segments[-1].setdefault("changes", [])
    bank = BankConfig(plan.name, 1, sweeps=8)
    plan.first_bank(bank)
    plan.enable()
    for tag in tags:
        tracked_packet(plan, bank, tag, directions[tag])
    plan.send()
    plan.wait_records(plan.packets)

    def change(values, packet):
        for name, value in values.items():
            plan.write(name, value)
        fields = {control.TRACK_FIELD[name]: value for name, value in values.items()}
        changes.append({"packet": packet, "fields": fields})

    def burst():
        """Four packets back to back from idle; the grant rule holds the fourth while two jobs wait for jac."""
        for tag in tags:
            tracked_packet(plan, bank, tag, directions[tag])
        plan.send()
        plan.wait_sent(plan.packets - 1)
        plan.poll("STATUS", 0, STATUS_ACCEPTING | STATUS_PKT_OPEN, 20000)

    # Writes seen by the held packet, which the engine has not granted yet
    for values in HELD_CHANGES:
        burst()
        plan.note(" %s written while the fourth packet waits for its grant" % ", ".join(values))
        change(values, plan.packets - 1)
        plan.read("STATUS", 0, STATUS_ACCEPTING | STATUS_PKT_OPEN)
        plan.wait_records(plan.packets)
        change({name: TRACK_ON[name] for name in values}, plan.packets)

    # An abort while the fourth packet waits; it is granted after ENABLE with the values written before
    burst()
    plan.note(" abort while the fourth packet waits, TRACK_CTRL.ENABLE cleared before CTRL.ENABLE is set")
    plan.cmds.append("abort")
    plan.poll("STATUS", 0, STATUS_ABORT_BUSY)
    change({"TRACK_CTRL": TRACK_OFF["TRACK_CTRL"]}, plan.packets - 1)
    plan.enable()
    plan.wait_records(plan.packets)
    change({"TRACK_CTRL": TRACK_ON["TRACK_CTRL"]}, plan.packets)
    for tag in tags:
        tracked_packet(plan, bank, tag, directions[tag])
    plan.send()


# Writers

def write(case, out_dir, seed):
    if case in ("track_reset", "track_abort_table", "track_capture_held"):
        plan = Plan(case + "_" + str(seed))
        {"track_reset": track_reset, "track_abort_table": track_abort_table,
         "track_capture_held": track_capture_held}[case](plan)
        plan.files(out_dir, mem_ready=80)
        return
    script = EdgeScript(case + "_" + str(seed))
    if case == "track_gain_edges":
        section = track_gain_edges(script)
        script.files(out_dir)
        check_gains_zero(script, section)
    elif case == "track_gate_edges":
        track_gate_edges(script)
        script.files(out_dir)
    elif case == "track_capture_in_flight":
        track_capture_in_flight(script)
        script.files(out_dir)
        capture_differs(script, seed)
    elif case == "track_enable_toggle":
        no_source, offset_error = track_enable_toggle(script)
        script.files(out_dir)
        status = (script.records[no_source][0] >> 16) & 0xFF
        require(status == ST["ST_NO_SOURCE"], script, "K's packet under THRESHOLD 0xFFFF has status 0x%02x" % status)
        status = (script.records[offset_error][0] >> 16) & 0xFF
        require(status == ST["ST_ERR_OFFSET"], script,
                "K's packet with a phase step of 0.45 has status 0x%02x" % status)
    elif case == "track_modes":
        track_modes(script)
        script.files(out_dir)
    elif case == "track_updates_saturate":
        track_updates_saturate(script)
        script.files(out_dir)
    elif case == "track_angle_corners":
        track_angle_corners(script)
        script.files(out_dir)
        check_corners(script)
    else:
        raise KeyError(case)
