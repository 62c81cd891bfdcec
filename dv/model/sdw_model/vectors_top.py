"""Vectors of the top-level testbench

Files of the verification document's top-level testbench table: iq.hex,
mem.hex, records.hex, expect.txt and cmd.txt.  Packets come from the scenario
generator with the switching map and element errors of the bank they are sent
under, and software commits banks only between packets whose records it has
seen, so the model's order is the engine's.
"""

import os

from . import control, ctx, pack, rng, top

REG = {name[4:]: value for name, value in pack.PARAMS.items() if name.startswith("REG_")}
REG.setdefault("BANK_STATUS", 0x054)
DEFER = True
IMAGE_BASE = 0x10000000
# Place images 16 KB apart, so that two dual images of 8,448 bytes never overlap
IMAGE_STRIDE = 0x4000
RING_BASE = 0x80000000
HDR = 1 << pack.param("TUSER_HDR_BIT")
SW = 1 << pack.param("TUSER_SW_BIT")
REF = 1 << pack.param("TUSER_REF_BIT")

CASES = {
    "single_packet": "one single-source packet, fresh context",
    "four_back_to_back": "four packets back to back from idle, latency limit 14000",
    "steady_stream": "twelve packets back to back with repeated tags, latency limit 14000",
    "error_packets": "every malformed and rejected packet kind, each followed by a good packet",
    "reconfig": "two banks with different maps and calibration, committed between packets",
    "ring_full_stall": "a four-record ring with a slow consumer",
    "use_case_3": "256 tags overfilling their sets, back to back under ring and memory backpressure",
    "use_case_3_late": "use case 3 with packets stamped more than AGE_LIMIT in the past before a miss in their set",
    "zenith": "sources within 1.5 degree of zenith, fresh and merged contexts",
    "azimuth_wrap": "sources on both sides of azimuth 0/360, fresh and merged contexts",
    "evict_in_flight": "a miss evicts the way of the job just before it while that job's merge runs",
}

SETUP_PARAM = {"OFFSET_MAX": 0x2666, "MIN_COUNT": 0x0100, "POWER_MIN": 0x100, "COHERENCE_MIN": 0x8000,
               "FORGET_SHIFT": 3, "AGE_LIMIT": 0x000F4240, "THRESHOLD": 0x0352}
PARAM_FIELD = {"OFFSET_MAX": "offset_max", "MIN_COUNT": "min_count", "POWER_MIN": "power_min",
               "COHERENCE_MIN": "coherence_min", "FORGET_SHIFT": "forget_shift", "AGE_LIMIT": "age_limit",
               "THRESHOLD": "threshold", "SPREAD_GAIN": "spread_gain"}
REGISTER_FIELD = dict(PARAM_FIELD, **control.TRACK_FIELD)


class Bank:
    """A bank configuration: switching map, element errors and its image."""

    def __init__(self, name, index, sweeps=8):
        scenario = control.scenario_module()
        generator = rng("top_bank", name, index)
        self.switching = scenario.make_switching_map(generator)
        self.error = scenario.make_error(generator)
        self.image = scenario.bank_image(sweeps=sweeps, fov_steps=30, ant_of_elem=self.switching[0],
                                         ref_ant=self.switching[1],
                                         cal_words=scenario.calibration_words(self.error))


class Script:
    def __init__(self, name):
        self.name = name
        self.engine = top.Engine(defer=DEFER)
        self.cmds = []
        self.beats = []
        self.entries = []
        self.records = []
        self.mem = {}
        self.sent = 0
        self.ring_log2 = 6
        self.max_latency = 14000
        self.images = 0
        self.ctx_monitor = False
        self.max_solve_interval = 0
        self.watchdog = 400000

    def write(self, register, value):
        self.cmds.append("write %03x %x" % (REG[register], value))

    def setup(self, consumer=64):
        self.write("RING_BASE_LO", RING_BASE & 0xFFFFFFFF)
        self.write("RING_BASE_HI", RING_BASE >> 32)
        self.write("RING_SIZE", self.ring_log2)
        for register, value in SETUP_PARAM.items():
            self.write(register, value)
            self.engine.set_param(**{PARAM_FIELD[register]: value})
        self.cmds.append("consumer %d" % consumer)

    def load_commit(self, bank_index, bank):
        address = IMAGE_BASE + IMAGE_STRIDE * self.images
        self.images += 1
        for offset in range(0, len(bank.image), 8):
            self.mem[address + offset] = int.from_bytes(bank.image[offset:offset + 8], "little")
        self.write("LOAD_ADDR_LO", address & 0xFFFFFFF8)
        self.write("LOAD_ADDR_HI", address >> 32)
        self.write("LOAD_CTRL", 2 | bank_index)
        shift = 4 * bank_index
        self.cmds.append("poll %03x %x %x 200000" % (REG["BANK_STATUS"], 2 << shift, 7 << shift))
        self.write("COMMIT", bank_index)
        self.cmds.append("poll %03x %x %x 200000" % (REG["BANK_STATUS"], 0x100 | (bank_index << 9), 0x700))
        self.engine.load(bank_index, bank.image)
        self.engine.commit(bank_index)

    def enable(self):
        self.write("CTRL", 1)

    def packet(self, beats, gap=0):
        self.entries.append((self.engine.seq, self.engine.packet(beats)))
        for number, (tdata, tuser, tlast) in enumerate(beats):
            self.beats.append((tdata, tuser, tlast, gap if number == 0 else 0))

    def send_all(self):
        total = len(self.entries)
        self.cmds.append("send %d" % total)
        self.cmds.append("wait_records %d" % total)

    def scenario_packet(self, bank, index, **overrides):
        """A packet drawn on the bank's map and errors."""
        options = dict(overrides)
        options.setdefault("coherent", True)
        cte = control.scenario_module().random_cte("top_" + self.name, 100 * index, error=bank.error,
                                                   switching=bank.switching, **options)
        self.packet(list(cte.beats))
        return cte

    def files(self, out_dir, allow_drops=0, stream_ready=100, mem_ready=80):
        self.cmds.append("end")
        with open(os.path.join(out_dir, "iq.hex"), "w") as handle:
            for tdata, tuser, tlast, gap in self.beats:
                handle.write("%08x %02x %d %d\n" % (tdata, tuser, tlast, gap))
        with open(os.path.join(out_dir, "mem.hex"), "w") as handle:
            for address in sorted(self.mem):
                handle.write("%010x %016x\n" % (address, self.mem[address]))
        solved = self.engine.finish()
        self.records = [record if record is not None else solved[seq] for seq, record in self.entries]
        with open(os.path.join(out_dir, "records.hex"), "w") as handle:
            for record in self.records:
                for word in record:
                    handle.write("%016x\n" % word)
        with open(os.path.join(out_dir, "expect.txt"), "w") as handle:
            handle.write("max_latency %d\nring_base %d\nring_log2 %d\nallow_drops %d\nwatchdog %d\n"
                         "stream_ready_percent %d\nmem_ready_percent %d\n"
                         % (self.max_latency, RING_BASE, self.ring_log2, allow_drops, self.watchdog, stream_ready,
                            mem_ready))
            if self.max_solve_interval:
                handle.write("max_solve_interval %d\ncontiguous_sequence 1\n" % self.max_solve_interval)
            if self.ctx_monitor:
                handle.write("ctx_writes %d\n" % len(self.engine.writebacks))
        if self.ctx_monitor:
            with open(os.path.join(out_dir, "ctx_writes.hex"), "w") as handle:
                for index, *context in self.engine.writebacks:
                    words = matrix_words(*context)
                    handle.write("%02x %s\n" % (index, " ".join("%064x" % word for word in words)))
        with open(os.path.join(out_dir, "cmd.txt"), "w") as handle:
            handle.write("\n".join(self.cmds) + "\n")


def malformed(beats, kind):
    """A copy of a good packet's beats with one fault."""
    beats = list(beats)

    def set_beat(position, tdata=None, tuser=None, tlast=None):
        old = beats[position]
        beats[position] = (old[0] if tdata is None else tdata, old[1] if tuser is None else tuser,
                           old[2] if tlast is None else tlast)

    if kind == "header":
        set_beat(1, tuser=HDR | SW)
    elif kind == "length":
        set_beat(1, tdata=(beats[1][0] & ~(0x1F << 22)) | (25 << 22))
    elif kind == "truncated":
        beats = beats[:40]
        set_beat(39, tlast=1)
    elif kind == "antenna":
        set_beat(5, tuser=REF | ((beats[5][1] + 1) & 0x1F))
    elif kind == "saturated":
        set_beat(30, tdata=(beats[30][0] & 0xFFFF0000) | 0x7FFF)
    elif kind == "all_zero":
        beats = beats[:3] + [(0, tuser, tlast) for _, tuser, tlast in beats[3:]]
    return beats

# Context write-back words

GROUPS = pack.param("CTX_GROUPS")
GROUP_ENTRIES = pack.param("CTX_GROUP_ENTRIES")
ZSUM_LSB = 144
SMIN_LSB = 192
SMAX_LSB = 208
EXPONENT_LSB = 240


def matrix_words(entries, exponent, zsum, smin, smax):
    """The matrix RAM words of one context, group 0 first."""
    words = []
    for group in range(GROUPS):
        word = 0
        for lane in range(GROUP_ENTRIES):
            number = GROUP_ENTRIES * group + lane
            if number < len(entries):
                word |= (entries[number] & ((1 << pack.param("MANT_W")) - 1)) << (pack.param("MANT_W") * lane)
        if group == GROUPS - 1:
            word |= (zsum & ((1 << ctx.ZSUM_W) - 1)) << ZSUM_LSB
            word |= smin << SMIN_LSB
            word |= smax << SMAX_LSB
            word |= (exponent & ((1 << pack.param("EXP_W")) - 1)) << EXPONENT_LSB
        words.append(word)
    return words


# Use case 3: many tags, sustained

UC3_TAGS = 256
UC3_USED_SETS = 51
UC3_AGE_LIMIT = 3000
UC3_RING_LOG2 = 0
UC3_CONSUMER = 3000
UC3_MEM_READY = 40
UC3_SOLVE_INTERVAL = 8000
UC3_CI_PACKETS = 96
UC3_LATE = 0.5


def set_address(generator, target):
    """A random 48-bit device address whose context set is ``target``."""
    base = int(generator.integers(1 << 42)) << 6
    return base | (target ^ ctx.set_index(base))


def use_case_3(script, bank, generator, count, late=0.0):
    """Back-to-back packets of 256 tags, five or six tags to every set in use.

    256 tags cannot overfill all 64 sets, so 51 sets are used and 13 stay
    empty. The next new tag is dealt from a deck ordered set by set, so the
    tags of one set arrive close together and evict each other. With
    probability ``late``, a packet followed by another tag of its set is
    stamped more than AGE_LIMIT in the past, so that tag's miss can evict its
    way while its merge is still running.
    """
    scenario = control.scenario_module()
    sets = [int(value) for value in generator.permutation(ctx.SETS)[:UC3_USED_SETS]]
    tags = [set_address(generator, sets[number % UC3_USED_SETS]) for number in range(UC3_TAGS)]
    if len(set(tags)) != UC3_TAGS:
        raise RuntimeError("two tags drew one address")
    directions = [scenario.random_direction(generator) for _ in range(UC3_TAGS)]
    by_set = [[number for number in range(UC3_TAGS) if number % UC3_USED_SETS == index]
              for index in range(UC3_USED_SETS)]

    # Deal tags, with adjacent pairs and recent repeats
    deck = []
    recent = []
    order = []
    for _ in range(count):
        draw = generator.random()
        if order and draw < 0.2:
            tag = order[-1]
        elif len(recent) > 1 and draw < 0.45:
            tag = recent[int(generator.integers(len(recent)))]
        else:
            if not deck:
                for index in generator.permutation(UC3_USED_SETS):
                    deck.extend(int(number) for number in generator.permutation(by_set[index]))
            tag = deck.pop(0)
        order.append(tag)
        if tag in recent:
            recent.remove(tag)
        recent = (recent + [tag])[-12:]

    # Draw the packets
    timestamp = int(generator.integers(1 << 20))
    kinds = {}
    for index, tag in enumerate(order):
        timestamp += int(generator.integers(150, 400))
        stamp = timestamp
        following = order[index + 1] if index + 1 < count else tag
        same_set = following != tag and following % UC3_USED_SETS == tag % UC3_USED_SETS
        if same_set and generator.random() < late:
            stamp -= UC3_AGE_LIMIT + int(generator.integers(1, 500))
        kind = lookup_kind(script.engine, tags[tag], stamp & 0xFFFFFFFF)
        kinds[kind] = kinds.get(kind, 0) + 1
        el, az = directions[tag]
        cte = scenario.random_cte("top_" + script.name, index, error=bank.error, switching=bank.switching,
                                  sources=[scenario.Source(el, az, 1.0)], dev_addr=tags[tag],
                                  timestamp=stamp & 0xFFFFFFFF, coherent=True)
        script.packet(list(cte.beats))
        if (index + 1) % 100 == 0:
            print("use case 3: %d of %d packets drawn" % (index + 1, count), flush=True)
    hits = sum(1 for entry in script.engine.trace if not entry["stat"]["ctx_restart"])
    pairs = sum(1 for first, second in zip(order, order[1:]) if first == second)
    print("use case 3: %d packets of %d tags, %d merges, %d restarts, %d adjacent same-tag pairs" % (
        count, len(set(order)), hits, count - hits, pairs), flush=True)
    print("use case 3: lookups %s" % ", ".join("%s %d" % item for item in sorted(kinds.items())), flush=True)
    return kinds


def lookup_kind(engine, address, timestamp):
    """How the model's next lookup of ``address`` will choose its way."""
    store = engine.store
    job = {"dev_addr": address, "timestamp": timestamp, "epoch": engine.banks.epoch,
           "age_limit": engine.param["age_limit"]}
    way, matched = store.choose(job)
    if matched:
        return "matched"
    index = ctx.set_index(address)
    if not store.valid[4 * index + way]:
        return "invalid_way"
    if engine.writebacks and engine.writebacks[-1][0] == 4 * index + way:
        return "previous_job_way"
    return "stale_victim" if store._stale(index, way, job) else "lru_victim"


def use_case_3_script(name, count, late=0.0):
    """A script of ``count`` use case 3 packets, checked for loss, rate and latency."""
    script = Script(name)
    generator = rng("top", "use_case_3", name)
    bank = Bank(script.name, 0)
    script.ring_log2 = UC3_RING_LOG2
    script.ctx_monitor = True
    script.max_solve_interval = UC3_SOLVE_INTERVAL
    script.watchdog = 100000 + 20000 * count
    script.setup(consumer=UC3_CONSUMER)
    script.write("AGE_LIMIT", UC3_AGE_LIMIT)
    script.engine.set_param(age_limit=UC3_AGE_LIMIT)
    script.load_commit(0, bank)
    script.enable()
    kinds = use_case_3(script, bank, generator, count, late)
    if late and not kinds.get("previous_job_way"):
        raise RuntimeError("no lookup evicts the way of the job before it")
    script.send_all()

    # Require real ring backpressure and no loss
    script.cmds.append("read_min %03x 1" % REG["RING_FULL_EVENTS"])
    script.cmds.append("read_min %03x 1" % REG["RING_STALL_CYCLES"])
    script.cmds.append("read %03x 0 ffffffff" % REG["RING_DROPS"])
    return script


# Angle corners and eviction in flight

def fixed_packet(script, bank, index, el, az, **options):
    scenario = control.scenario_module()
    options.setdefault("snr_db", 28.0)
    cte = scenario.random_cte("top_" + script.name, index, error=bank.error, switching=bank.switching,
                              sources=[scenario.Source(el, az, 1.0)], coherent=True, **options)
    script.packet(list(cte.beats))
    return cte


def angle_corner(script, bank, generator, directions):
    """A fresh tag for each direction, then one tag merged over every direction in turn."""
    number = 0
    for el, az in directions:
        fixed_packet(script, bank, number, el, az, timestamp=1000 * number)
        number += 1
    address = int(generator.integers(1 << 48))
    for el, az in directions:
        fixed_packet(script, bank, number, el, az, dev_addr=address, timestamp=1000 * number)
        number += 1
    script.send_all()


def evict_in_flight(script, bank, generator):
    """Tag A's way is the only stale way when the next job misses in its set.

    A's packet carries a timestamp more than AGE_LIMIT before the evicting
    packet's, so A is stale for that lookup although it was looked up just
    before. Three solve jobs go first to keep jac busy, so A's write-back is
    still waiting on jac when the evicting lookup is made. A second set does
    the same after a same-tag pair, then A's tag returns and restarts.
    """
    age_limit = SETUP_PARAM["AGE_LIMIT"]
    now = 3 * age_limit
    number = 0
    for target in [int(value) for value in generator.permutation(ctx.SETS)[:2]]:
        others = [set_address(generator, target) for _ in range(3)]
        victim = set_address(generator, target)
        intruder = set_address(generator, target)
        plan = [(others[0], now), (others[1], now + 10), (others[2], now + 20), (victim, now - age_limit - 50)]
        if number:
            plan.append((victim, now - age_limit - 40))
        plan += [(intruder, now + 30), (victim, now - age_limit - 30), (others[0], now + 40)]
        for address, timestamp in plan:
            el, az = control.scenario_module().random_direction(generator)
            fixed_packet(script, bank, number, el, az, dev_addr=address, timestamp=timestamp % (1 << 32),
                         snr_db=float(generator.uniform(15, 30)))
            number += 1
        now += 1000
    script.send_all()


def write(case, out_dir, seed):
    if case in ("use_case_3", "use_case_3_late"):
        late = UC3_LATE if case == "use_case_3_late" else 0.0
        use_case_3_script(case + "_" + str(seed), UC3_CI_PACKETS, late).files(out_dir, mem_ready=UC3_MEM_READY)
        return
    script = Script(case + "_" + str(seed))
    script.ctx_monitor = True
    generator = rng("top", case, seed)
    bank_a = Bank(script.name, 0)
    if case == "ring_full_stall":
        script.ring_log2 = 2
        script.max_latency = 0
    script.setup(consumer=20000 if case == "ring_full_stall" else 64)
    script.load_commit(0, bank_a)
    script.enable()

    if case == "single_packet":
        script.scenario_packet(bank_a, 0, snr_db=25.0)
        script.send_all()
    elif case in ("four_back_to_back", "ring_full_stall"):
        for index in range(4 if case == "four_back_to_back" else 10):
            script.scenario_packet(bank_a, index, snr_db=float(generator.uniform(10, 30)))
        script.send_all()
    elif case == "steady_stream":
        addresses = [int(generator.integers(1 << 48)) for _ in range(5)]
        for index in range(12):
            address = addresses[int(generator.integers(len(addresses)))]
            script.scenario_packet(bank_a, index, dev_addr=address, timestamp=1000 * index,
                                   snr_db=float(generator.uniform(10, 30)))
        script.send_all()
    elif case == "error_packets":
        kinds = ["header", "length", "truncated", "antenna", "saturated", "all_zero", "offset"]
        for index, kind in enumerate(kinds):
            if kind == "offset":
                script.scenario_packet(bank_a, 2 * index, step=0.25 + 0.2)
            else:
                cte = control.scenario_module().random_cte("top_" + script.name, 2 * index + 1000,
                                                           error=bank_a.error, switching=bank_a.switching,
                                                           coherent=True)
                script.packet(malformed(cte.beats, kind))
            script.scenario_packet(bank_a, 2 * index + 1)
        script.send_all()
    elif case == "reconfig":
        bank_b = Bank(script.name, 1, sweeps=6)
        for index in range(2):
            script.scenario_packet(bank_a, index)
        script.send_all()
        script.load_commit(1, bank_b)
        for index in range(2, 4):
            script.scenario_packet(bank_b, index)
        script.send_all()
        bank_c = Bank(script.name, 2, sweeps=4)
        script.load_commit(0, bank_c)
        for index in range(4, 6):
            script.scenario_packet(bank_c, index)
        script.send_all()
    elif case == "zenith":
        angle_corner(script, bank_a, generator, [(0.0, 0.0), (0.3, 127.0), (0.8, 250.0), (1.5, 33.0)])
    elif case == "azimuth_wrap":
        angle_corner(script, bank_a, generator, [(40.0, 359.9), (40.0, 0.1), (55.0, 359.6), (55.0, 0.4),
                                                 (30.0, 358.8), (30.0, 1.2)])
    elif case == "evict_in_flight":
        evict_in_flight(script, bank_a, generator)
    else:
        raise KeyError(case)
    script.files(out_dir)


# Reconfiguration, abort, reset and smoothing cases, checked by replay of the records
from . import vectors_top_epochs  # noqa: E402
from . import vectors_top_ports  # noqa: E402
from . import vectors_top_status  # noqa: E402
from . import vectors_top_stress  # noqa: E402
from . import vectors_top_track  # noqa: E402
from . import vectors_top_registers  # noqa: E402
from . import vectors_top_track_edges  # noqa: E402
from . import vectors_top_spread  # noqa: E402
from . import vectors_top_spread_edges  # noqa: E402

CASES.update(vectors_top_epochs.CASES)
CASES.update(vectors_top_ports.CASES)
CASES.update(vectors_top_status.CASES)
CASES.update(vectors_top_stress.CASES)
CASES.update(vectors_top_track.CASES)
CASES.update(vectors_top_registers.CASES)
CASES.update(vectors_top_track_edges.CASES)
CASES.update(vectors_top_spread.CASES)
CASES.update(vectors_top_spread_edges.CASES)
write_script_case = write


def write(case, out_dir, seed):
    if case in vectors_top_epochs.CASES:
        vectors_top_epochs.write(case, out_dir, seed)
    elif case in vectors_top_ports.CASES:
        vectors_top_ports.write(case, out_dir, seed)
    elif case in vectors_top_status.CASES:
        vectors_top_status.write(case, out_dir, seed)
    elif case in vectors_top_stress.CASES:
        vectors_top_stress.write(case, out_dir, seed)
    elif case in vectors_top_track.CASES:
        vectors_top_track.write(case, out_dir, seed)
    elif case in vectors_top_registers.CASES:
        vectors_top_registers.write(case, out_dir, seed)
    elif case in vectors_top_track_edges.CASES:
        vectors_top_track_edges.write(case, out_dir, seed)
    elif case in vectors_top_spread.CASES:
        vectors_top_spread.write(case, out_dir, seed)
    elif case in vectors_top_spread_edges.CASES:
        vectors_top_spread_edges.write(case, out_dir, seed)
    else:
        write_script_case(case, out_dir, seed)
