"""Randomized stress of the top level"""

import math

from . import control, ctx, pack, rng
from .vectors_top import HDR, IMAGE_BASE, PARAM_FIELD, REF, SW, REG, SETUP_PARAM, set_address
from .vectors_top_dual import IMAGE_STRIDE, SWEEP_DUAL, Path, Wiring, random_jones, synthesize
from .vectors_top_dual import bank_image as dual_bank_image
from .vectors_top_epochs import (CTRL_DRAIN, CTRL_ENABLE, LOAD_BUSY, STATUS_ABORT_BUSY, STATUS_DRAINED,
                                 BankConfig, Plan)
from .vectors_top_spread import ChannelScales, angle_between

CASES = {
    "stress": "random mix of good and malformed packets on single and dual banks, commits, aborts, resets, "
              "drain, drop mode, error responses, parameter writes in flight and backpressure",
    "stress_hop": "the session of top stress on the same seed with a scale table drawn for every bank, packets "
                  "on random channels, tags of one or two sources and SPREAD_GAIN rewritten like the parameters",
}

N_REF = 8
N_ELEM = 16
ANT_MASK = 0x1F
FLAG_MASK = HDR | REF | SW
RESET_VALUE = {"ID": 0x53445741, "FORGET_SHIFT": 3, "SPREAD_GAIN": 0x01A0}
CTRL_FORCE_ACC = 1 << 2
CTRL_THRESH_MODE = 1 << 3
CTRL_DROP_MODE = 1 << 4
IRQ_ALL = 0xFF
LOAD_CAUSE_BUS = 2 << 14
COMMIT_PENDING = 1 << 10
RING_LOG2 = [0, 1, 2, 3, 4, 6, 8, 10]
PARAM_CHOICES = {"FORGET_SHIFT": [1, 2, 4, 6, 8], "MIN_COUNT": [0x000, 0x200, 0x400], "AGE_LIMIT": [20000, 6000],
                 "THRESHOLD": [0x200, 0x500], "POWER_MIN": [0x40, 0x1000000, 0x3000000],
                 "OFFSET_MAX": [0x1000, 0x4000], "COHERENCE_MIN": [0x4000, 0xC000, 0xE000]}

# Read bursts of a bank image, of which the failed load refuses one (not the first
# few, so that a COMMIT written after the start still finds the bank LOADING).
# A dual image is 66 bursts, and the last few are left out in case the loader
# splits its first read.
IMAGE_BURSTS = range(3, 34)
DUAL_IMAGE_BURSTS = range(3, 64)

# Dual banks
DUAL_FIRST = 0.4
MODE_FLIP = 0.5
DUAL_ORDERS = ["blocks", "alternate", "random"]
DUAL_SHORT_SHARE = 0.12

# CTE lengths of each snapshot count, by slot duration in microseconds
LENGTHS = {
    1: {1: range(6, 10), 2: range(10, 14), 3: range(14, 18), 4: range(18, 21)},
    2: {1: range(10, 18), 2: range(18, 21)},
}
SHORT_LENGTHS = {1: range(2, 6), 2: range(2, 10)}

# CTE lengths of a dual packet by whole sweeps, then those of 17 to 31
# switched beats, a whole single sweep but too short for a dual one
DUAL_LENGTHS = {1: {1: range(10, 18), 2: range(18, 21)}, 2: {1: range(18, 21)}}
DUAL_SHORT_LENGTHS = {1: range(6, 10), 2: range(10, 18)}
DUAL_TOO_SHORT = {1: range(2, 10), 2: range(2, 18)}
BAD_LENGTHS = [0, 1] + list(range(21, 32))

MALFORMED = ["flags", "tlast_beat0", "tlast_beat1", "length_range", "too_short", "too_long", "ref_antenna",
             "unmapped", "repeated", "repeated_partial", "truncated", "saturated", "low_power", "incoherent",
             "offset", "header_index"]
SHORT = ["tlast_beat0", "tlast_beat1", "truncated_early"]

# Every seed holds each event at least once
EVENTS = ["commit_after_tlast", "commit_mid_packet", "commit_during_load", "commit_load_mid_packet", "abort",
          "abort_with_commit", "reset", "drain", "enable_toggle", "consumer_pause", "parameters", "burst_abort",
          "abort_in_drain", "abort_then_reset", "short_packets", "drop_phase", "write_error", "failed_load",
          "parameters_in_flight"]
EXTRA = 14
EXTRA_EVENTS = ["none", "none", "none", "wait_done", "reset", "abort", "commit_after_tlast", "commit_mid_packet",
                "commit_during_load", "drain", "parameters", "burst_abort", "short_packets", "drop_phase",
                "write_error", "failed_load", "parameters_in_flight"]


# Tracking registers of a tracked session, drawn at every set-up and rewritten
# like the job parameters. A timeout of 0xFFFFFFFF lets a stale stamp be predicted
# across the horizon instead of restarting the track.
TRACK_CHOICES = {"TRACK_GATE": [0x0800, 0x1000, 0x2000, 0x4000], "TRACK_MISSES": [0, 1, 2, 3, 7],
                 "TRACK_TIMEOUT": [20_000, 100_000, 2_000_000, 0xFFFFFFFF],
                 "TRACK_DT_MIN": [0, 1_000, 10_000, 100_000],
                 "TRACK_HORIZON": [5_000, 50_000, 1_000_000, 0xFFFFFF]}
TRACK_ALPHA = [0x20, 0x40, 0x80, 0xC0, 0xFF]
TRACK_BETA = [0x00, 0x10, 0x2B, 0x40]
TRACK_OFF_AT_SETUP = 0.1
TRACK_OFF_IN_REWRITE = 0.15
TRACK_IN_FLIGHT = 0.4

# Tag paths in degrees and degrees per second of timestamp
TAG_EL_RANGE = (15.0, 60.0)
TAG_SPEEDS = [0.0, 2.0, 20.0, 60.0]
OUTLIER_SHARE = 0.06
JUMP_SHARE = 0.03

# Runs of good packets of a few tags in a tracked session
TRACK_RUNS = 6
TRACK_RUN_INTERVALS = [2_000, 5_000, 10_000, 30_000]

# Hopping session: scale table (first + 2c) / reference of each bank in MHz,
# channels of the packets, and SPREAD_GAIN values, one of them drawn at random
HOP_FIRST_MHZ = (2398.0, 2410.0)
HOP_REFERENCE_MHZ = (2402.0, 2480.0)
HOP_CHANNELS = 40
SPREAD_GAIN_VALUES = [0x0000, RESET_VALUE["SPREAD_GAIN"], None, 0xFFFF]
SPREAD_AT_SETUP = 0.6
SPREAD_IN_REWRITE = 0.5
SPREAD_IN_FLIGHT = 0.3
SPREAD_READ_AT_RESET = 0.3

# Tag sources of a hopping session, the second one at least SECOND_APART degrees
# from the first and weaker by one of the SECOND_POWER_DB steps
TWO_SOURCE_SHARE = 0.35
SECOND_APART = 20.0
SECOND_POWER_DB = [0.0, -3.0, -10.0, -20.0, -30.0]
HOP_JUMP_SHARE = 0.04


def reflect(value, low, high):
    """Fold a value into [low, high] as a path that bounces between the limits."""
    span = high - low
    phase = (value - low) % (2.0 * span)
    return low + (phase if phase <= span else 2.0 * span - phase)


class TagPaths:
    """A direction for each tag that moves with the timestamp, with outliers and jumps.

    Every draw comes from a generator of its own, so a session with tracking
    draws its traffic from the seed as the session without it does.
    """

    def __init__(self, name, tags, stamp):
        self.generator = rng("top_stress_tag_paths", name)
        self.paths = {}
        for tag in tags:
            self.paths[tag] = self.new_path(stamp)

    def new_path(self, stamp):
        generator = self.generator
        scenario = control.scenario_module()
        el, az = scenario.random_direction(generator, TAG_EL_RANGE)
        speed = float(generator.choice(TAG_SPEEDS))
        heading = float(generator.uniform(0.0, 2.0 * math.pi))
        return {"stamp": stamp, "el": el, "az": az, "el_rate": speed * math.sin(heading),
                "az_rate": speed * math.cos(heading)}

    def direction(self, tag, stamp):
        """(el, az, kind) of a packet of the tag stamped at ``stamp`` microseconds, kind moving, outlier or jump."""
        generator = self.generator
        draw = generator.random()
        if draw < JUMP_SHARE:
            self.paths[tag] = self.new_path(stamp)
            kind = "jump"
        elif draw < JUMP_SHARE + OUTLIER_SHARE:
            scenario = control.scenario_module()
            el, az = scenario.random_direction(generator, TAG_EL_RANGE)
            return el, az, "outlier"
        else:
            kind = "moving"
        path = self.paths[tag]
        seconds = (stamp - path["stamp"]) * 1e-6
        el = reflect(path["el"] + path["el_rate"] * seconds, *TAG_EL_RANGE)
        az = (path["az"] + path["az_rate"] * seconds) % 360.0
        return el, az, kind

    def registers(self, setup):
        """Tracking register values, ENABLE set unless the draw clears it."""
        generator = self.generator
        values = {name: int(generator.choice(choices)) for name, choices in TRACK_CHOICES.items()}
        off = generator.random() < (TRACK_OFF_AT_SETUP if setup else TRACK_OFF_IN_REWRITE)
        alpha = int(generator.choice(TRACK_ALPHA))
        beta = int(generator.choice(TRACK_BETA))
        values["TRACK_CTRL"] = control.track_registers(dict(control.RESET_TRACK, enable=int(not off), alpha=alpha,
                                                            beta=beta))["TRACK_CTRL"]
        return values

    def one_register(self):
        """One tracking register and a value for a write placed against a grant."""
        values = self.registers(setup=False)
        names = sorted(values)
        name = names[int(self.generator.integers(len(names)))]
        return name, values[name]


class HopBank:
    """A stress bank with the scale table of its own drawn scales in place of the default one."""

    def __init__(self, bank, scales):
        self.bank = bank
        self.scales = scales
        image = bytearray(bank.image)
        offset = pack.param("IMG_SCALE_OFS")
        for channel, word in enumerate(scales.scale_words()):
            image[offset + 2 * channel:offset + 2 * channel + 2] = (word & 0xFFFF).to_bytes(2, "little")
        self.image = bytes(image)

    def __getattr__(self, name):
        return getattr(self.__dict__["bank"], name)

    def scale(self, channel):
        return self.scales.scale(channel)

    def describe(self):
        return "%s, scales (%.2f + 2c) / %.2f" % (self.bank.describe(), self.scales.first_mhz,
                                                 self.scales.reference_mhz)


class Hopping:
    """Scale tables, channels, tag sources and SPREAD_GAIN values of a session with hopping channels.

    Every draw comes from a generator of its own, so the session keeps the
    events, banks and packet kinds of the seed's session without hopping.
    """

    def __init__(self, name, tags):
        self.generator = rng("top_stress_hop", name)
        self.sources = {tag: self.new_sources() for tag in tags}

    def new_sources(self):
        """First direction, and the second source (el, az, power) or None."""
        generator = self.generator
        scenario = control.scenario_module()
        first = scenario.random_direction(generator, TAG_EL_RANGE)
        if generator.random() >= TWO_SOURCE_SHARE:
            return first, None
        while True:
            el, az = scenario.random_direction(generator, TAG_EL_RANGE)
            if angle_between(el, az, *first) >= SECOND_APART:
                break
        power_db = float(generator.choice(SECOND_POWER_DB))
        return first, (el, az, 10.0 ** (power_db / 10.0))

    def bank(self, bank):
        generator = self.generator
        scales = ChannelScales(float(generator.uniform(*HOP_FIRST_MHZ)), float(generator.uniform(*HOP_REFERENCE_MHZ)))
        return HopBank(bank, scales)

    def channel(self):
        return int(self.generator.integers(HOP_CHANNELS))

    def direction(self, tag):
        """The tag's first direction, after a jump to new sources now and then."""
        if self.generator.random() < HOP_JUMP_SHARE:
            self.sources[tag] = self.new_sources()
        return self.sources[tag][0]

    def second(self, tag):
        return self.sources[tag][1]

    def spread_gain(self):
        value = SPREAD_GAIN_VALUES[int(self.generator.integers(len(SPREAD_GAIN_VALUES)))]
        return int(self.generator.integers(1 << 16)) if value is None else value


def with_beat(beats, position, tdata=None, tuser=None, tlast=None):
    old = beats[position]
    beats[position] = (old[0] if tdata is None else tdata, old[1] if tuser is None else tuser,
                       old[2] if tlast is None else tlast)


class DualBank:
    """A dual bank image drawn from the seed and bank number, its ports in one of three orders."""

    dual = True

    def __init__(self, name, index, smooth=False, like=None):
        generator = rng("top_stress_dual_bank", name, index)
        order = DUAL_ORDERS[int(generator.integers(len(DUAL_ORDERS)))]
        self.wiring = Wiring(generator, dual=True, order=order)

        # Keep the wiring and errors of a dual bank whose packets may arrive under this one
        if like is not None:
            self.wiring = like.wiring
        self.sweeps = int(generator.integers(4, 9))
        self.fov = int(generator.integers(1, 31))
        self.pitch = 1.0 if smooth else float(generator.choice([1.0, 0.96, 1.04]))
        self.smooth = bool(smooth)
        self.image = dual_bank_image(self.wiring, self.sweeps, self.fov, self.smooth, self.pitch)

    def describe(self):
        return "sweeps %d, fov %d, pitch %.2f, ref antenna %d, smooth %d, dual 1, order %s" % (
            self.sweeps, self.fov, self.pitch, self.wiring.ref_ant, self.smooth, self.wiring.order_kind)


def is_dual(bank):
    return bool(getattr(bank, "dual", False))


def layout(bank):
    """Mapped antenna indices, reference index and sweep length of a bank."""
    if is_dual(bank):
        return sorted(bank.wiring.antenna.values()), bank.wiring.ref_ant, SWEEP_DUAL
    return [int(antenna) for antenna in bank.switching[0]], int(bank.switching[1]), N_ELEM


class StressPlan(Plan):
    """The replayed plan with images 16 KB apart, since a dual image is 8,448 bytes."""

    def place(self, bank):
        address = IMAGE_BASE + IMAGE_STRIDE * self.images
        self.images += 1
        for offset in range(0, len(bank.image), 8):
            self.mem[address + offset] = int.from_bytes(bank.image[offset:offset + 8], "little")
        return address


def malform(generator, beats, bank, kind, slot_us):
    """A copy of a good packet's beats with one fault of the interface's packet checks."""
    beats = list(beats)
    n_sw = len(beats) - 3 - N_REF
    mapped, ref_ant, sweep = layout(bank)
    whole = n_sw // sweep
    unmapped = [antenna for antenna in range(32) if antenna not in mapped]

    def pick(low, high):
        return int(generator.integers(low, high))

    if kind == "flags":
        position = pick(0, len(beats))
        right = HDR if position < 3 else REF if position < 3 + N_REF else SW
        wrong = [flags for flags in (0, HDR, REF, SW, HDR | REF, HDR | SW, REF | SW, FLAG_MASK) if flags != right]
        with_beat(beats, position, tuser=(beats[position][1] & ANT_MASK) | wrong[pick(0, len(wrong))])
    elif kind == "tlast_beat0":
        beats = beats[:1]
        with_beat(beats, 0, tlast=1)
    elif kind == "tlast_beat1":
        beats = beats[:2]
        with_beat(beats, 1, tlast=1)
    elif kind in ("length_range", "too_short"):
        short = DUAL_TOO_SHORT if is_dual(bank) else SHORT_LENGTHS
        lengths = BAD_LENGTHS if kind == "length_range" else list(short[slot_us])
        length = lengths[pick(0, len(lengths))]
        with_beat(beats, 1, tdata=(beats[1][0] & ~(0x1F << 22)) | (length << 22))
    elif kind == "too_long":
        extra = pick(1, 6)
        with_beat(beats, len(beats) - 1, tlast=0)
        for _ in range(extra):
            beats.append((int(generator.integers(1 << 32)), SW | mapped[pick(0, len(mapped))], 0))
        with_beat(beats, len(beats) - 1, tlast=1)
    elif kind == "ref_antenna":
        position = pick(3, 3 + N_REF)
        others = [antenna for antenna in range(32) if antenna != ref_ant]
        with_beat(beats, position, tuser=REF | others[pick(0, len(others))])
    elif kind == "unmapped":
        position = pick(3 + N_REF, len(beats))
        with_beat(beats, position, tuser=SW | unmapped[pick(0, len(unmapped))])
    elif kind in ("repeated", "repeated_partial"):
        if kind == "repeated":
            start, size = 3 + N_REF + sweep * pick(0, whole), sweep
        else:
            start, size = 3 + N_REF + sweep * whole, n_sw - sweep * whole
        offset = pick(1, size)
        earlier = pick(0, offset)
        with_beat(beats, start + offset, tuser=beats[start + earlier][1])
    elif kind in ("truncated", "truncated_early"):
        position = pick(2, 10 + n_sw) if kind == "truncated" else pick(2, 5)
        beats = beats[:position + 1]
        with_beat(beats, position, tlast=1)
    elif kind == "saturated":
        # Include the trailing beats, which drift takes in a packet of one whole sweep
        last = 3 + N_REF + (n_sw if whole == 1 else sweep * whole)
        used = list(range(3, 3 + N_REF)) + list(range(3 + N_REF, last))
        position = used[pick(0, len(used))]
        value = [0x7FFF, 0x8000, 0x8001][pick(0, 3)]
        shift = 16 * pick(0, 2)
        with_beat(beats, position, tdata=(beats[position][0] & ~(0xFFFF << shift)) | (value << shift))
    elif kind == "low_power":
        for position in range(3, len(beats)):
            with_beat(beats, position, tdata=(pick(-3, 4) & 0xFFFF) | ((pick(-3, 4) & 0xFFFF) << 16))
    elif kind == "incoherent":
        for position in range(3, 3 + N_REF):
            angle = generator.uniform(0.0, 2.0 * math.pi)
            i_part = int(round(8000.0 * math.cos(angle)))
            q_part = int(round(8000.0 * math.sin(angle)))
            with_beat(beats, position, tdata=(i_part & 0xFFFF) | ((q_part & 0xFFFF) << 16))
    elif kind == "header_index":
        for position in range(3):
            with_beat(beats, position, tuser=HDR | pick(0, 32))
    return beats


class Stress:
    """One seed: the plan of the replay plus the traffic state of the generator."""

    def __init__(self, name, tracking=False, hopping=False):
        self.plan = StressPlan(name)
        self.generator = rng("top_stress", name)
        self.name = name
        generator = self.generator
        self.plan.ring_log2 = int(generator.choice(RING_LOG2))
        self.consumer = int(generator.choice([150, 1500, 3000, 6000]))
        self.consumer_partial = bool(generator.random() < 0.5)
        self.mid_cycle = bool(generator.random() < 0.3)
        self.uses_drops = False
        self.mem_ready = int(generator.integers(25, 101))
        self.stream_ready = int(generator.integers(50, 101))
        self.probe = int(generator.choice([40, 200, 800]))
        self.bank = None
        self.banks_made = 0
        self.pending_commit = False
        self.ctrl_bits = 0
        self.plan.enable = self.enable
        self.draws = 0
        self.now = int(generator.integers(1 << 32))
        self.age_limit = SETUP_PARAM["AGE_LIMIT"]
        self.order = []
        self.upcoming = None
        self.counts = {}

        # Put ten tags in two sets, five to a set so that lookups evict, and four tags alone in their sets
        sets = [int(value) for value in generator.permutation(ctx.SETS)[:6]]
        self.tags = [set_address(generator, sets[number % 2]) for number in range(10)]
        self.tags += [set_address(generator, target) for target in sets[2:]]
        self.paths = TagPaths(name, self.tags, self.now) if tracking else None
        self.hop = Hopping(name, self.tags) if hopping else None
        if self.hop is not None:
            for tag in self.tags:
                if self.hop.second(tag) is not None:
                    self.count("tags of two sources at the start")

    def count(self, key):
        self.counts[key] = self.counts.get(key, 0) + 1

    def new_bank(self):
        generator = self.generator
        self.banks_made += 1
        smooth = generator.random() < 0.3

        # Draw the mode, flipping it at half of the banks
        if self.bank is None:
            dual = generator.random() < DUAL_FIRST
        else:
            dual = is_dual(self.bank) != (generator.random() < MODE_FLIP)
        same_mode = self.bank is not None and is_dual(self.bank) == dual
        like = self.bank if same_mode and generator.random() < 0.5 else None
        if dual:
            bank = DualBank(self.name, self.banks_made, smooth=smooth, like=like)
            self.count("dual banks, %s order" % bank.wiring.order_kind)
        else:
            bank = BankConfig(self.name, self.banks_made, smooth=smooth, pitch=1.0 if smooth else None, like=like)
        if smooth:
            self.count("%s smoothing banks" % ("dual" if dual else "single"))
        if self.bank is not None and not same_mode:
            self.count("banks of the other mode")
        if self.hop is not None:
            bank = self.hop.bank(bank)
        return bank

    def enable(self):
        self.plan.write("CTRL", CTRL_ENABLE | self.ctrl_bits)

    def expect_irq(self, source, count=1):
        self.plan.segments[-1]["irq"][source] += count

    def draw_parameters(self):
        """Parameter registers and the FORCE_ACC and THRESH_MODE bits, drawn around their reset values."""
        generator = self.generator
        choices = PARAM_CHOICES

        # Keep each reset value half of the time
        param = {}
        for register, values in choices.items():
            param[register] = SETUP_PARAM[register]
            if generator.random() < 0.5:
                param[register] = int(values[int(generator.integers(len(values)))])
        self.age_limit = param["AGE_LIMIT"]
        bits = 0
        if generator.random() < 0.15:
            bits |= CTRL_FORCE_ACC
        if generator.random() < 0.3:
            bits |= CTRL_THRESH_MODE
        return param, bits

    # Segments

    def start_segment(self):
        """Ring, parameters drawn for this segment, a first bank, ENABLE and the background software."""
        generator = self.generator
        param, _ = self.draw_parameters()
        if self.paths is not None:
            param.update(self.paths.registers(setup=True))
        if self.hop is not None and self.hop.generator.random() < SPREAD_AT_SETUP:
            param["SPREAD_GAIN"] = self.hop.spread_gain()
            self.count("SPREAD_GAIN at set-up")
        self.ctrl_bits = 0
        self.plan.setup(param)
        size = 1 << self.plan.ring_log2
        mark = 0 if generator.random() < 0.3 else int(generator.integers(1, min(size, 6) + 1))
        self.plan.write("RING_WATERMARK", mark)
        self.plan.write("IRQ_ENABLE", IRQ_ALL)
        segment = self.plan.segments[-1]
        segment.update(changes=[], drop_ranges=[], watermark=mark, ring_log2=self.plan.ring_log2,
                       irq={"load_done": 0, "load_err": 0, "commit_err": 0, "drained": 0, "write_err": 0})
        self.plan.note(" stress segment: %s, watermark %d" % (", ".join("%s %d" % item for item in param.items()),
                                                             mark))
        self.bank = self.new_bank()
        self.plan.first_bank(self.bank, index=int(generator.integers(2)))
        self.expect_irq("load_done")
        self.plan.note(" epoch %d: %s" % (self.plan.epoch, self.bank.describe()))
        self.plan.enable()
        self.plan.cmds.append("consumer %d" % self.consumer)
        self.plan.cmds.append("probe %d" % self.probe)

    # Packets

    def next_tag(self):
        """The tag of this packet, with the tag of the next one drawn ahead."""
        if self.upcoming is None:
            self.upcoming = self.draw_tag()
        tag = self.upcoming
        self.order.append(tag)
        self.upcoming = self.draw_tag()
        return tag

    def draw_tag(self):
        generator = self.generator
        draw = generator.random()
        if self.order and draw < 0.25:
            self.count("adjacent same-tag pairs")
            return self.order[-1]
        if len(self.order) > 2 and draw < 0.6:
            recent = self.order[-8:]
            return recent[int(generator.integers(len(recent)))]
        return self.tags[int(generator.integers(len(self.tags)))]

    def packet(self, gap_allowed=True, kind=None, tag=None, step=None):
        """One packet drawn from the seed, or a good packet of a given tag ``step`` us after the last one."""
        generator = self.generator
        planned = tag is not None
        scenario = control.scenario_module()
        dual = is_dual(self.bank)
        slot_us = 1 if generator.random() < 0.6 else 2
        table = DUAL_LENGTHS[slot_us] if dual else LENGTHS[slot_us]
        snaps = int(generator.choice(sorted(table)))
        lengths = table[snaps]
        if dual and kind is None and not planned and generator.random() < DUAL_SHORT_SHARE:
            kind = "dual_short"
            lengths = DUAL_SHORT_LENGTHS[slot_us]
        cte_len = int(lengths[int(generator.integers(len(lengths)))])
        if not planned:
            tag = self.next_tag()

        # Step the clock, and stamp some packets older than the age limit, most
        # often one that another tag of its set follows, whose miss can then
        # evict this job's way while its write-back is pending
        self.now += int(generator.integers(50, 3000)) if step is None else step
        stamp = self.now
        same_set = (self.upcoming is not None and self.upcoming != tag
                    and ctx.set_index(self.upcoming) == ctx.set_index(tag))
        if generator.random() < (0.5 if same_set else 0.05):
            stamp -= self.age_limit + int(generator.integers(1, 3000))
            self.count("stale stamps before a miss in the set" if same_set else "stale stamps")
        if kind is None and not planned and generator.random() < 0.25:
            kind = MALFORMED[int(generator.integers(len(MALFORMED)))]
        direction = None
        if self.paths is not None:
            el, az, motion = self.paths.direction(tag, stamp)
            direction = (el, az)
            self.count("tracked packets, %s" % motion)
        elif self.hop is not None:
            direction = self.hop.direction(tag)
        if dual:
            beats = self.dual_beats(tag, stamp, cte_len, slot_us, kind, direction)
            self.finish_packet(beats, gap_allowed, kind, slot_us, dual, snaps)
            return
        options = {"coherent": True, "error": self.bank.error, "switching": self.bank.switching,
                   "dev_addr": tag, "timestamp": stamp & 0xFFFFFFFF, "cte_len": cte_len, "slot_us": slot_us}
        if kind == "offset":
            options["step"] = 0.25 + float(generator.choice([-1, 1])) * float(generator.uniform(0.16, 0.24))
        if direction is not None:
            options["sources"] = [scenario.Source(direction[0], direction[1], 1.0)]
        if self.bank.smooth and generator.random() < 0.5:
            base_el = float(generator.uniform(10.0, 50.0))
            base_az = float(generator.uniform(0.0, 360.0))
            if direction is not None:
                base_el, base_az = direction
            options["sources"] = [scenario.Source(base_el + 15.0 * path, (base_az + 40.0 * path) % 360.0, 1.0)
                                  for path in range(2)]
            options["snr_db"] = 20.0

        # Hop to a random channel under the bank's own scale, and add the tag's second source
        if self.hop is not None:
            channel = self.hop.channel()
            options.update(channel=channel, scale=self.bank.scale(channel))
            second = self.hop.second(tag)
            if second is not None and len(options["sources"]) == 1:
                options["sources"].append(scenario.Source(*second))
                self.count("packets of two sources")
        cte = scenario.random_cte("top_stress_" + self.name, self.draws, **options)
        self.draws += 1
        self.finish_packet(list(cte.beats), gap_allowed, kind, slot_us, dual, snaps)

    def dual_beats(self, tag, stamp, cte_len, slot_us, kind, direction=None):
        """The beats of a packet on the dual bank's wiring, one path or, in a smoothing bank, two coherent ones.

        A tracked session gives the direction of the tag, which takes the
        place of the drawn one after the same draws.
        """
        generator = self.generator
        scenario = control.scenario_module()
        wiring = self.bank.wiring
        draw = rng("top_stress_dual_packet", self.name, self.draws)
        self.draws += 1

        # Keep at least a quarter of the power on the reference feed in four packets of five
        share = 0.25 if generator.random() < 0.8 else 0.0
        jones = random_jones(draw, wiring.ref_port[1], share)
        el, az = scenario.random_direction(draw)
        if direction is not None:
            el, az = direction
        paths = [Path(el, az, jones)]
        options = {"cte_len": cte_len, "slot_us": slot_us, "snr_db": float(draw.uniform(10.0, 30.0))}
        if kind == "offset":
            options["step"] = 0.25 + float(generator.choice([-1, 1])) * float(generator.uniform(0.16, 0.24))
        if self.bank.smooth and generator.random() < 0.5:
            base_el = float(generator.uniform(10.0, 50.0))
            base_az = float(generator.uniform(0.0, 360.0))
            if direction is not None:
                base_el, base_az = direction
            paths = [Path(base_el + 15.0 * path, (base_az + 40.0 * path) % 360.0, jones) for path in range(2)]
            options["snr_db"] = 20.0

        # Hop to a random channel under the bank's own scale, and add the tag's second source
        if self.hop is not None:
            channel = self.hop.channel()
            options.update(channel=channel, scale=self.bank.scale(channel))
            second = self.hop.second(tag)
            if second is not None and len(paths) == 1:
                el, az, power = second
                paths.append(Path(el, az, random_jones(self.hop.generator, wiring.ref_port[1], share), power))
                self.count("packets of two sources")
        beats, _ = synthesize(draw, wiring, paths, tag, stamp & 0xFFFFFFFF, **options)
        return beats

    def finish_packet(self, beats, gap_allowed, kind, slot_us, dual, snaps):
        """Malform the packet if its kind says so, count it and queue it."""
        generator = self.generator
        _, _, sweep = layout(self.bank)
        mode = "dual " if dual else ""
        if kind == "dual_short":
            self.count("dual packets of 17 to 31 switched beats")
        elif kind is not None:
            n_sw = len(beats) - 3 - N_REF
            if kind == "repeated_partial" and n_sw - sweep * (n_sw // sweep) < 2:
                kind = "repeated"

            # Draw unmapped as repeated, since a dual bank maps every index
            if dual and kind == "unmapped":
                kind = "repeated"
            beats = malform(generator, beats, self.bank, kind, slot_us)
            self.count("malformed %s%s" % (mode, kind))
        elif dual:
            self.count("good dual %d sweep%s, %d us slots" % (snaps, "" if snaps == 1 else "s", slot_us))
        else:
            self.count("good %d snapshot%s, %d us slots" % (snaps, "" if snaps == 1 else "s", slot_us))

        # Leave a gap before some packets so the pipeline drains in part
        gap = 0
        if gap_allowed and generator.random() < 0.2:
            gap = int(generator.choice([int(generator.integers(1, 40)), int(generator.integers(40, 4000))]))
        self.plan.packet(beats, gap)

    def batch(self, low=1, high=6):
        first = self.plan.packets
        for _ in range(int(self.generator.integers(low, high))):
            self.packet()
        self.plan.send()
        return first

    def moment(self, first):
        """Wait until a random packet of the last batch is out, then a short, middle or long delay."""
        generator = self.generator
        plan = self.plan
        plan.wait_sent(first + int(generator.integers(0, plan.packets - first + 1)))
        ranges = [(0, 50), (50, 800), (800, 9000)]
        low, high = ranges[int(generator.integers(len(ranges)))]
        plan.wait(int(generator.integers(low, high)))

    # Events

    def commit(self, kind):
        generator = self.generator
        plan = self.plan
        index = 1 - plan.active
        bank = self.new_bank()
        plan.note(" stress %s, epoch %d: %s" % (kind, plan.epoch + 1, bank.describe()))
        plan.wait_free(index)
        last = plan.packets
        self.expect_irq("load_done")
        if kind == "commit_after_tlast":
            address = plan.start_load(index, bank)
            plan.wait_ready(index)
            plan.wait_sent(last)
            plan.wait(int(generator.integers(0, 4000)))
            plan.commit(index, address, bank)
            self.pending_commit = True
        elif kind == "commit_mid_packet":
            address = plan.start_load(index, bank)
            plan.wait_ready(index)
            self.batch(1, 3)
            plan.wait_sent(plan.packets - 1)
            plan.wait(int(generator.integers(0, 80)))
            plan.commit(index, address, bank)
            self.pending_commit = True
        elif kind == "commit_during_load":
            plan.wait_sent(last)
            plan.wait(int(generator.integers(0, 3000)))
            address = plan.start_load(index, bank)
            plan.wait(int(generator.integers(0, 300)))
            plan.commit(index, address, bank)
            plan.wait_epoch()
        else:
            self.batch(1, 3)
            plan.wait_sent(plan.packets - 1)
            address = plan.start_load(index, bank)
            plan.wait(int(generator.integers(0, 80)))
            plan.commit(index, address, bank)
            plan.wait_epoch()
        self.bank = bank
        self.count(kind)

    def settle_commit(self):
        if self.pending_commit:
            self.plan.wait_epoch()
            self.pending_commit = False

    def abort(self, first, with_commit):
        generator = self.generator
        plan = self.plan
        if with_commit:
            self.settle_commit()
            index = 1 - plan.active
            bank = self.new_bank()
            plan.wait_free(index)
            address = plan.start_load(index, bank)
            plan.wait_ready(index)
            self.expect_irq("load_done")
        self.moment(first)
        if with_commit:
            plan.commit(index, address, bank)
        plan.note(" stress abort")
        plan.cmds.append("abort")
        if generator.random() < 0.5:
            plan.poll("STATUS", 0, STATUS_ABORT_BUSY)
        plan.enable()
        if with_commit:
            plan.wait_epoch()
            self.bank = bank
        self.count("abort with a commit" if with_commit else "abort")

    def reset(self, first):
        generator = self.generator
        plan = self.plan
        self.settle_commit()
        register = self.reset_read("ID" if generator.random() < 0.5 else "FORGET_SHIFT")
        setup_offset = int(generator.integers(1, 3))
        if generator.random() < 0.4:
            # Reset while a bank loads
            plan.wait_free(1 - plan.active)
            plan.start_load(1 - plan.active, self.new_bank())
            plan.poll("BANK_STATUS", LOAD_BUSY, LOAD_BUSY)
            self.count("reset in a load")
        else:
            self.moment(first)
            self.count("reset in traffic")

        # Let the interrupt handler take what is pending, so that the part before the reset logs it
        plan.wait(20)
        plan.note(" stress reset")
        plan.cmds.append("reset %d %d %03x %x" % (int(generator.integers(1, 8)), setup_offset, REG[register],
                                                   RESET_VALUE[register]))
        self.start_segment()

    def reset_read(self, register):
        """The register read against the end of a reset, SPREAD_GAIN now and then in a hopping session."""
        if self.hop is not None and self.hop.generator.random() < SPREAD_READ_AT_RESET:
            self.count("SPREAD_GAIN read at a reset")
            return "SPREAD_GAIN"
        return register

    def drain(self, first):
        plan = self.plan
        self.moment(first)
        plan.note(" stress drain")
        plan.write("CTRL", CTRL_ENABLE | CTRL_DRAIN | self.ctrl_bits)
        plan.poll("STATUS", STATUS_DRAINED, STATUS_DRAINED | (7 << 3))
        plan.enable()
        self.expect_irq("drained")
        self.count("drain")

    def abort_in_drain(self, first):
        """DRAIN set at one moment and an abort at another, then both cleared."""
        plan = self.plan
        self.moment(first)
        plan.write("CTRL", CTRL_ENABLE | CTRL_DRAIN | self.ctrl_bits)
        plan.wait(int(self.generator.integers(0, 3000)))
        plan.note(" stress abort while draining")
        plan.cmds.append("abort")
        plan.poll("STATUS", STATUS_DRAINED, STATUS_DRAINED | (7 << 3))
        plan.enable()
        self.expect_irq("drained")
        self.count("abort while draining")

    def abort_then_reset(self, first):
        """An abort, then a reset while its ABORTED records may still retire."""
        generator = self.generator
        plan = self.plan
        self.settle_commit()
        self.moment(first)
        plan.note(" stress abort, then reset")
        plan.cmds.append("abort")
        plan.wait(int(generator.integers(0, 120)))
        register = self.reset_read("ID" if generator.random() < 0.5 else "FORGET_SHIFT")
        plan.cmds.append("reset %d %d %03x %x" % (int(generator.integers(1, 8)), int(generator.integers(1, 3)),
                                                   REG[register], RESET_VALUE[register]))
        self.start_segment()
        self.count("reset after an abort")

    def burst_abort(self):
        """A burst that fills the job table, with an abort soon after its last TLAST."""
        generator = self.generator
        plan = self.plan
        plan.cmds.append("stream_ready 100")
        first = plan.packets
        for _ in range(int(generator.integers(5, 9))):
            self.packet(gap_allowed=False)
        plan.send()
        plan.wait_sent(plan.packets - int(generator.integers(0, 3)))
        plan.wait(int(generator.integers(0, 400)))
        plan.note(" stress abort after a burst")
        plan.cmds.append("abort")
        if generator.random() < 0.5:
            plan.poll("STATUS", 0, STATUS_ABORT_BUSY)
        plan.enable()
        plan.cmds.append("stream_ready %d" % self.stream_ready)
        self.count("abort after a burst")
        return first

    def short_packets(self):
        """Packets of one to five beats among good ones, with the source always valid, then a commit or an abort.

        A first beat waits in the port stage with at most one more beat, so
        short packets put several packet boundaries into the stage at once.
        """
        generator = self.generator
        plan = self.plan
        with_commit = generator.random() < 0.5
        if with_commit:
            self.settle_commit()
            index = 1 - plan.active
            bank = self.new_bank()
            plan.wait_free(index)
            address = plan.start_load(index, bank)
            plan.wait_ready(index)
            self.expect_irq("load_done")
        plan.cmds.append("stream_ready 100")
        first = plan.packets
        for _ in range(int(generator.integers(4, 9))):
            short = SHORT[int(generator.integers(len(SHORT)))] if generator.random() < 0.6 else None
            self.packet(gap_allowed=False, kind=short)
        plan.send()
        plan.wait_sent(first + int(generator.integers(0, plan.packets - first + 1)))
        plan.wait(int(generator.integers(0, 30)))
        if with_commit:
            plan.note(" stress commit among short packets, epoch %d: %s" % (plan.epoch + 1, bank.describe()))
            plan.commit(index, address, bank)
            self.pending_commit = True
            self.bank = bank
        else:
            plan.note(" stress abort among short packets")
            plan.cmds.append("abort")
            if generator.random() < 0.5:
                plan.poll("STATUS", 0, STATUS_ABORT_BUSY)
            plan.enable()
        plan.cmds.append("stream_ready %d" % self.stream_ready)
        self.count("commit among short packets" if with_commit else "abort among short packets")

    def parameters(self):
        """New parameters while the engine is idle, so the replay knows the first packet that sees them."""
        plan = self.plan
        self.settle_commit()
        plan.wait_sent(plan.packets)
        plan.cmds.append("wait_done")
        age_limit = self.age_limit
        param, bits = self.draw_parameters()
        changed = {}
        writes = [(register, value) for register, value in param.items() if self.generator.random() < 0.5]

        # Put a SPREAD_GAIN write at a random place among the others
        if self.hop is not None and self.hop.generator.random() < SPREAD_IN_REWRITE:
            place = int(self.hop.generator.integers(len(writes) + 1))
            writes.insert(place, ("SPREAD_GAIN", self.hop.spread_gain()))
            self.count("SPREAD_GAIN changes")
        for register, value in writes:
            plan.write(register, value)
            changed[PARAM_FIELD[register]] = value
        if "age_limit" not in changed:
            self.age_limit = age_limit
        if self.paths is not None:
            for register, value in self.paths.registers(setup=False).items():
                if self.paths.generator.random() < 0.5:
                    plan.write(register, value)
                    changed[control.TRACK_FIELD[register]] = value
                    self.count("tracking register changes")
        self.ctrl_bits = bits
        changed["force_acc"] = int(bool(bits & CTRL_FORCE_ACC))
        changed["src_threshold"] = int(bool(bits & CTRL_THRESH_MODE))
        plan.enable()
        plan.segments[-1]["changes"].append({"packet": plan.packets, "fields": changed})
        plan.note(" stress parameters from packet %d: %s" % (plan.packets, ", ".join(
            "%s %d" % item for item in sorted(changed.items()))))
        self.count("parameter changes")

    def parameters_in_flight(self):
        """Parameter or CTRL writes placed against the first beats of packets while earlier jobs run.

        The writes are placed as in ``param_at_grant``, so the packet that
        first sees each one follows from the placement (Parameters).
        """
        generator = self.generator
        plan = self.plan
        self.settle_commit()
        self.batch(1, 4)
        for _ in range(int(generator.integers(1, 4))):
            placed = plan.packets
            plan.wait_sent(placed)
            self.packet(gap_allowed=False)
            registers = sorted(PARAM_CHOICES) + ["CTRL"]
            register = registers[int(generator.integers(len(registers)))]
            if register == "CTRL":
                _, bits = self.draw_parameters()
                value = CTRL_ENABLE | bits
                changed = {"force_acc": int(bool(bits & CTRL_FORCE_ACC)),
                           "src_threshold": int(bool(bits & CTRL_THRESH_MODE))}
            else:
                choices = PARAM_CHOICES[register] + [SETUP_PARAM[register]]
                value = int(choices[int(generator.integers(len(choices)))])
                changed = {PARAM_FIELD[register]: value}

            # Put a tracking register in place of some writes, after the same draws
            if self.paths is not None and self.paths.generator.random() < TRACK_IN_FLIGHT:
                register, value = self.paths.one_register()
                changed = {control.TRACK_FIELD[register]: value}
                self.count("tracking register writes in flight")
            elif self.hop is not None and self.hop.generator.random() < SPREAD_IN_FLIGHT:
                register, value = "SPREAD_GAIN", self.hop.spread_gain()
                changed = {PARAM_FIELD[register]: value}
                self.count("SPREAD_GAIN writes in flight")
            elif register == "CTRL":
                self.ctrl_bits = bits
            elif register == "AGE_LIMIT":
                self.age_limit = value

            # A write whose first access cycle is the cycle that takes the first beat is seen, one a cycle later is not
            offset = int(generator.integers(-1, 3))
            plan.cmds.append("write_at_grant %03x %x %d %d" % (REG[register], value, offset, plan.packets))
            first_seen = placed if offset <= 0 else placed + 1
            plan.segments[-1]["changes"].append({"packet": first_seen, "fields": changed})
            plan.note(" stress %s %x placed %d cycles after the first beat of packet %d, seen from packet %d"
                      % (register, value, offset, placed, first_seen))
        self.packet()
        plan.send()
        self.count("parameter writes in flight")

    def drop_phase(self):
        """DROP_MODE set from one idle engine to the next, with the consumer paused for a while."""
        generator = self.generator
        plan = self.plan
        self.settle_commit()
        plan.wait_sent(plan.packets)
        plan.cmds.append("wait_done")
        plan.note(" stress drop mode")
        self.ctrl_bits |= CTRL_DROP_MODE
        self.enable()
        pause = generator.random() < 0.7
        if pause:
            plan.cmds.append("consumer 0")
        first = plan.packets
        for _ in range(int(generator.integers(3, 9))):
            self.packet()
        plan.send()
        if pause:
            plan.wait_sent(first + int(generator.integers(0, plan.packets - first + 1)))
            plan.wait(int(generator.integers(0, 9000)))
            plan.cmds.append("consumer %d" % self.consumer)
        plan.wait_sent(plan.packets)
        plan.cmds.append("wait_done")
        self.ctrl_bits &= ~CTRL_DROP_MODE
        self.enable()
        plan.segments[-1]["drop_ranges"].append([first, plan.packets])
        self.uses_drops = True
        self.count("drop mode with the consumer paused" if pause else "drop mode")

    def write_error(self):
        """One or two record writes answered with SLVERR, each released by the interrupt handler."""
        generator = self.generator
        plan = self.plan
        errors = int(generator.integers(1, 3))
        plan.note(" stress %d write error response%s" % (errors, "" if errors == 1 else "s"))
        plan.cmds.extend(["write_error_next"] * errors)
        self.batch(1, 4)
        plan.wait_sent(plan.packets)
        plan.cmds.append("wait_done")
        self.expect_irq("write_err", errors)
        self.count("write error responses")

    def failed_load(self):
        """A load refused by a read error on a drawn burst, under traffic, with or without a COMMIT of it."""
        generator = self.generator
        plan = self.plan
        self.settle_commit()
        index = 1 - plan.active
        plan.wait_free(index)
        bank = self.new_bank()
        burst = int(generator.choice(DUAL_IMAGE_BURSTS if is_dual(bank) else IMAGE_BURSTS))
        with_commit = generator.random() < 0.5
        plan.note(" stress load of %s bank %d failing on read burst %d%s" % (
            "a dual" if is_dual(bank) else "a single", index, burst + 1, ", committed" if with_commit else ""))
        plan.cmds.append("read_error_after %d" % burst)
        plan.start_load(index, bank)
        if with_commit:
            plan.write("COMMIT", index)
        self.batch(1, 3)
        plan.poll("BANK_STATUS", LOAD_CAUSE_BUS, (3 << 14) | LOAD_BUSY | COMMIT_PENDING | (7 << (4 * index)))
        self.expect_irq("load_err")
        if with_commit:
            self.expect_irq("commit_err")
        self.count("failed load with a commit" if with_commit else "failed load")

    def track_run(self):
        """Good packets of one to three tags in turn, a few milliseconds apart, so that their tracks update."""
        paths = self.paths
        generator = paths.generator
        count = int(generator.integers(1, 4))
        tags = [self.tags[int(index)] for index in generator.permutation(len(self.tags))[:count]]
        rounds = int(generator.integers(3, 8))
        interval = int(generator.choice(TRACK_RUN_INTERVALS))
        self.plan.note(" stress track run: %d rounds of %d tags, %d us apart" % (rounds, count, interval))
        for _ in range(rounds):
            for tag in tags:
                self.packet(tag=tag, step=interval // count)
        self.plan.send()
        self.count("track runs")

    def enable_toggle(self, first):
        plan = self.plan
        self.moment(first)
        plan.write("CTRL", self.ctrl_bits)
        plan.wait(int(self.generator.integers(0, 3000)))
        plan.enable()
        self.count("ENABLE cleared and set")

    def consumer_pause(self):
        plan = self.plan
        plan.cmds.append("consumer 0")
        plan.wait(int(self.generator.integers(3000, 30000)))
        plan.cmds.append("consumer %d" % self.consumer)
        self.count("consumer paused")

    def run(self, extra):
        generator = self.generator
        plan = self.plan
        events = EVENTS + [EXTRA_EVENTS[int(generator.integers(len(EXTRA_EVENTS)))] for _ in range(extra)]
        events = [events[int(index)] for index in generator.permutation(len(events))]
        if self.paths is not None:
            for _ in range(TRACK_RUNS):
                events.insert(int(self.paths.generator.integers(len(events) + 1)), "track_run")
        if self.consumer_partial:
            plan.cmds.append("consumer_partial 1")
        if self.mid_cycle:
            plan.cmds.append("mid_cycle 1")
        self.start_segment()

        for event in events:
            # Vary the IQ valid gaps and the memory's ready share now and then
            if generator.random() < 0.3:
                plan.cmds.append("stream_ready %d" % int(generator.integers(40, 101)))
            if generator.random() < 0.3:
                plan.cmds.append("mem_ready %d" % int(generator.integers(20, 101)))

            if event.startswith("commit"):
                self.commit(event)
                continue
            if event == "parameters":
                self.parameters()
                continue
            if event == "burst_abort":
                self.burst_abort()
                continue
            if event == "short_packets":
                self.short_packets()
                continue
            if event == "parameters_in_flight":
                self.parameters_in_flight()
                continue
            if event == "drop_phase":
                self.drop_phase()
                continue
            if event == "write_error":
                self.write_error()
                continue
            if event == "failed_load":
                self.failed_load()
                continue
            if event == "track_run":
                self.track_run()
                continue
            first = self.batch()
            if event in ("abort", "abort_with_commit"):
                self.abort(first, event == "abort_with_commit")
            elif event == "reset":
                self.reset(first)
            elif event == "drain":
                self.drain(first)
            elif event == "enable_toggle":
                self.enable_toggle(first)
            elif event == "abort_in_drain":
                self.abort_in_drain(first)
            elif event == "abort_then_reset":
                self.abort_then_reset(first)
            elif event == "consumer_pause":
                self.consumer_pause()
            elif event == "wait_done":
                # Wait for the record of every packet sent, which a reset may have dropped
                plan.wait_sent(plan.packets)
                plan.cmds.append("wait_done")

        # Send the last traffic, and count drops up to the end
        self.batch(3, 6)
        plan.wait_sent(plan.packets)
        plan.cmds.append("wait_done")
        plan.note(" stress plan: %d packets, %s" % (plan.packets, ", ".join(
            "%s %d" % item for item in sorted(self.counts.items()))))


def write(case, out_dir, seed):
    if case not in CASES:
        raise KeyError(case)
    write_run(Stress("stress_" + str(seed), hopping=case == "stress_hop"), out_dir, seed)


def write_run(stress, out_dir, seed):
    """Draw the session of a seed and write its files."""
    stress.run(extra=EXTRA)
    plan = stress.plan
    print("stress %s: %d packets, %d segments" % (seed, plan.packets, len(plan.segments)))
    for key, value in sorted(stress.counts.items()):
        print("  %s: %d" % (key, value))

    # Grow the watchdog with the traffic, because every packet may wait for a slow consumer
    watchdog = 1_500_000 + plan.packets * (8_000 + stress.consumer)
    plan.files(out_dir, mem_ready=stress.mem_ready, stream_ready=stress.stream_ready, watchdog=watchdog)

    # The interrupt handler logs the flips in place of the COMMIT_DONE logger
    path = out_dir + "/expect.txt"
    with open(path) as handle:
        text = handle.read()
    text = text.replace("log_flips 1\n", "log_flips 0\n")
    text = text.replace("allow_drops 0\n", "allow_drops %d\n" % int(stress.uses_drops))
    with open(path, "w") as handle:
        handle.write(text + "check_counters 1\nirq_handler 1\nwrite_errors 1\n")
