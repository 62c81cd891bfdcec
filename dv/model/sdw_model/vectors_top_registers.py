"""Tracking register cases of the top level"""

import copy

from . import control, pack, track
from .vectors_top import REG
from .vectors_top_epochs import tag_pool
from .vectors_top_track import BASIC_AGE_LIMIT, ROUND_US, WALK_CTRL, TrackScript, beat7

CASES = {
    "track_registers": "tracking register reset values, read-back with reserved bits, refused accesses beside them, "
                       "VERSION, writes placed against grants and made with jobs in flight, the top bit of every "
                       "field, exact thresholds, and reset values after a reset",
}

TRACK_REGISTERS = list(control.TRACK_FIELD)
WORD = 0xFFFFFFFF
PATTERNS = [WORD, 0, 0xA5A5A5A5, 0x5A5A5A5A]
ALPHA_LSB = pack.param("TRACK_CTRL_ALPHA_LSB")
BETA_LSB = pack.param("TRACK_CTRL_BETA_LSB")

# Addresses beside the tracking registers that the map does not decode, and two not word aligned
UNMAPPED = [0x08C, 0x0A8, 0x0AC, 0x091, 0x096]
STROBES = [0x0, 0x1, 0x3, 0x7, 0xE, 0x8]

# Walk of each tag: degrees of elevation and azimuth a round, and the offset of a packet far off its track
WALK_STEP = (0.3, 1.0)
FAR_OFFSET = (25.0, 120.0)

# Per block: its tag's label, the register, the value the block runs with and the one it places against the
# grants. TRACK_MISSES runs its block at 7 on packets far from the track, so that each record misses and the
# limit decides its state.
GAINS = 1 | (0xE0 << ALPHA_LSB) | (0x08 << BETA_LSB)
BLOCKS = [
    ("gains", "TRACK_CTRL", WALK_CTRL, GAINS),
    ("enable", "TRACK_CTRL", WALK_CTRL, WALK_CTRL & ~1),
    ("gate", "TRACK_GATE", 0x1800, 0),
    ("misses", "TRACK_MISSES", 7, 0),
    ("timeout", "TRACK_TIMEOUT", 2_000_000, BASIC_AGE_LIMIT),
    ("dt_min", "TRACK_DT_MIN", 10_000, 0xFFFFFF),
    ("horizon", "TRACK_HORIZON", 1_000_000, 0),
]
FAR_BLOCKS = ("misses",)
EDGE = "edges"
TAGS = [block[0] for block in BLOCKS] + [EDGE]

# The top bit of every field alone, against the value with that bit lost
TOP_BITS = [
    ("ALPHA", "TRACK_CTRL", 1 | (0x80 << ALPHA_LSB) | (0x2B << BETA_LSB), 1 | (0x2B << BETA_LSB), False),
    ("BETA", "TRACK_CTRL", 1 | (0x80 << ALPHA_LSB) | (0x80 << BETA_LSB), 1 | (0x80 << ALPHA_LSB), False),
    ("TRACK_GATE", "TRACK_GATE", 0x8000, 0, False),
    ("TRACK_TIMEOUT", "TRACK_TIMEOUT", 0x80000000, 0, False),
    ("TRACK_DT_MIN", "TRACK_DT_MIN", 0x800000, 0, False),
    ("TRACK_HORIZON", "TRACK_HORIZON", 0x800000, 0, False),
    ("TRACK_MISSES", "TRACK_MISSES", 0x8, 0, True),
]


def read_back(name, value):
    """What a register reads after a write of ``value``, as the model's register file keeps it."""
    return control.track_registers(control.track_param(**{control.TRACK_FIELD[name]: value}))[name]


def writable(name):
    return read_back(name, WORD)


def with_reserved(name, value, pattern=0xC3C3C3C3):
    """``value`` with the register's reserved bits set from ``pattern``, which a write must ignore."""
    return value | (pattern & ~writable(name) & WORD)


def with_register(param, name, value):
    """sdw_track_param_t ``param`` with one register written."""
    registers = control.track_registers(param)
    registers[name] = value
    return control.track_param(**{control.TRACK_FIELD[key]: item for key, item in registers.items()})


class RegisterScript(TrackScript):
    """A model-checked script that also names records whose beat 7 must depend on a register's value."""

    def __init__(self, name):
        super().__init__(name)
        self.watchdog = 1_200_000
        self.probes = []
        self.walkers = {}

    def read_register(self, name, value):
        self.read(name, read_back(name, value))

    def write_error(self, address, value):
        self.cmds.append("write_err %03x %x" % (address, value))

    def write_strobe(self, name, value, strobe):
        self.cmds.append("write_strobe %03x %x %x" % (REG[name], value, strobe))

    def read_error(self, address, value=0):
        self.cmds.append("read_err %03x %x" % (address, value))

    def next_walk(self, block, far=False):
        """The beats of the next packet of the tag of ``block``, drawn but not yet sent."""
        tag, start, count = self.walkers[block]
        el = start[0] + WALK_STEP[0] * count
        az = start[1] + WALK_STEP[1] * count
        if far:
            el = (el + FAR_OFFSET[0] - 10.0) % 60.0 + 10.0
            az += FAR_OFFSET[1]
        self.walkers[block] = (tag, start, count + 1)
        scenario = control.scenario_module()
        cte = scenario.random_cte("top_track_" + self.name, len(self.entries), error=self.bank.error,
                                  switching=self.bank.switching, sources=[scenario.Source(el, az % 360.0, 1.0)],
                                  dev_addr=tag, timestamp=(1_000_000 + count * ROUND_US) & 0xFFFFFFFF,
                                  coherent=True, snr_db=25.0, cte_len=20)
        return (block, list(cte.beats))

    def send_walk(self, drawn, label, want=None):
        block, beats = drawn
        number = len(self.entries)
        self.labels[number] = "%s %s" % (block, label)
        if want is not None:
            self.wants[number] = (want, None)
        self.packet(beats)
        self.jobs[number] = self.engine.trace[-1]
        return number

    def walk_packet(self, block, label, want=None, far=False):
        return self.send_walk(self.next_walk(block, far), label, want)

    def settle(self):
        """Solve the deferred jobs now, so that a trial can start from the model's state."""
        solved = self.engine.finish()
        self.entries = [(seq, record if record is not None else solved[seq]) for seq, record in self.entries]

    def trial(self, drawn):
        """Beat 7 fields that a drawn packet gets under the parameters now in effect."""
        self.settle()
        engine = copy.deepcopy(self.engine)
        seq = engine.seq
        record = engine.packet(drawn[1])
        if record is None:
            record = engine.finish()[seq]
        return beat7(record)

    def probe(self, number, name, value):
        """Require record ``number`` or a later one to change if its job had seen ``name`` at ``value``."""
        self.probes.append((number, name, value))

    def files(self, out_dir, **options):
        super().files(out_dir, **options)
        check_probes(self)


def replay_beat7(jobs, altered=None):
    """Beat 7 of every job from a fresh track store, with job ``altered[0]`` given parameters ``altered[1]``."""
    store = track.TrackStore()
    words = []
    for number, job in enumerate(jobs):
        track_job = job["track_job"]
        if altered is not None and number == altered[0]:
            track_job = dict(track_job, param=altered[1])
        words.append(control.track_word(store.process(job["result"], job["desc"], track_job)))
    return words


def check_probes(script):
    """Fail unless each probed record, or one after it, differs under the register value it must not see."""
    jobs = [script.jobs[number] for number in range(len(script.entries))]
    if any("track_job" not in job for job in jobs):
        raise RuntimeError("%s: a packet did not reach the track unit" % script.name)
    actual = [record[7] for record in script.records]
    if replay_beat7(jobs) != actual:
        raise RuntimeError("%s: the replay of the tracks does not give the records' beat 7" % script.name)
    for number, name, value in script.probes:
        param = with_register(jobs[number]["track_job"]["param"], name, value)
        other = replay_beat7(jobs, (number, param))
        changed = [index for index in range(number, len(jobs)) if other[index] != actual[index]]
        if not changed:
            raise RuntimeError("%s: record %d (%s) is the same with %s at 0x%x, so the case cannot tell"
                               % (script.name, number, script.labels[number], name, value))
        first = beat7(script.records[changed[0]])
        print("%s: record %d (%s) with %s at 0x%x would change from record %d on (state %d az %d el %d there)"
              % (script.name, number, script.labels[number], name, value, changed[0], first["state"], first["az"],
                 first["el"]), flush=True)
    print("%s: %d probed records, each would differ under the other value" % (script.name, len(script.probes)),
          flush=True)


# Register file

def reset_values(script):
    script.note("reset values, ID and VERSION")
    script.read("ID", control.ID_VALUE)
    script.read("VERSION", control.VERSION_VALUE)
    for name in TRACK_REGISTERS:
        script.read(name, control.TRACK_RESET[name])


def refused_accesses(script):
    script.note("writes to ID and VERSION, accesses beside the tracking registers and partial strobes are refused")
    script.write_error(REG["VERSION"], 0x00020003)
    script.write_error(REG["ID"], 0)
    for address in UNMAPPED:
        script.write_error(address, WORD)
        script.read_error(address)

    # Write zero where the reset value is not zero, so that any byte taken would show
    for name in TRACK_REGISTERS:
        for strobe in STROBES:
            script.write_strobe(name, WORD if control.TRACK_RESET[name] == 0 else 0, strobe)
    script.read("VERSION", control.VERSION_VALUE)
    script.read("ID", control.ID_VALUE)
    for name in TRACK_REGISTERS:
        script.read(name, control.TRACK_RESET[name])


def read_back_patterns(script):
    script.note("every tracking register written with patterns and read back, reserved bits as zero")
    for name in TRACK_REGISTERS:
        values = PATTERNS + [int(script.generator.integers(1 << 32)), 1 << int(script.generator.integers(32))]
        for value in values:
            script.write(name, value)
            script.read_register(name, value)

    # Walk a one across each register, so that a field placed at the wrong bit reads back wrongly
    for name in TRACK_REGISTERS:
        for bit in range(32):
            script.write(name, 1 << bit)
            script.read_register(name, 1 << bit)


# Traffic

def start_traffic(script):
    tags = tag_pool(script.generator, len(TAGS))
    scenario = control.scenario_module()
    for block, tag in zip(TAGS, tags):
        script.walkers[block] = (tag, scenario.random_direction(script.generator, (20.0, 55.0)), 0)
    script.setup()
    script.param("AGE_LIMIT", BASIC_AGE_LIMIT)

    # Write the walk's values with reserved bits set, which the records must ignore
    script.note("tracking registers written with reserved bits set")
    values = {name: with_reserved(name, value) for name, value in control.track_registers(
        dict(control.RESET_TRACK, enable=1)).items()}
    values["TRACK_CTRL"] = with_reserved("TRACK_CTRL", WALK_CTRL)
    for name, value in values.items():
        script.param(name, value)
        script.read_register(name, value)
    script.load_commit(0, script.bank)
    script.enable()

    # Two rounds of every tag, so each track has learnt a rate
    for number in range(2):
        script.note("warm-up round %d" % number)
        for block in TAGS:
            script.walk_packet(block, "warm-up %d" % number, want=track.NEW if number == 0 else track.UPDATED)
        script.send()
        script.wait_records()


def register_block(script, block, name, value, other):
    """Writes of one register placed against grants and made with a job in flight."""
    far = block in FAR_BLOCKS
    value = with_reserved(name, value)
    other = with_reserved(name, other, 0x3C3C3C3C)
    script.note("%s at 0x%x, placed writes of 0x%x" % (name, value, other))
    script.param(name, value)
    script.read_register(name, value)

    # A write in the grant cycle is not seen by the granted packet
    first = script.walk_packet(block, "write in the grant cycle", far=far)
    script.engine.set_param(**{control.TRACK_FIELD[name]: other})
    script.cmds.append("write_at_grant %03x %x 1 %d" % (REG[name], other, len(script.entries)))
    script.wait_records()
    script.read_register(name, other)
    script.probe(first, name, other)

    # A write in the cycle that takes the first beat is seen
    script.engine.set_param(**{control.TRACK_FIELD[name]: value})
    second = script.walk_packet(block, "write in the first-beat cycle", far=far)
    script.cmds.append("write_at_grant %03x %x 0 %d" % (REG[name], value, len(script.entries)))
    script.wait_records()
    script.read_register(name, value)
    script.probe(second, name, other)

    # A write after the TLAST leaves the job in flight with its value
    third = script.walk_packet(block, "write with the job in flight", far=far)
    script.send()
    script.cmds.append("wait_sent %d" % len(script.entries))
    script.write(name, other)
    script.engine.set_param(**{control.TRACK_FIELD[name]: other})
    script.read_register(name, other)
    script.cmds.append("records_now %d" % (len(script.entries) - 1))
    script.wait_records()
    script.probe(third, name, other)

    # The next job takes the new value
    fourth = script.walk_packet(block, "after the write", far=far)
    script.send()
    script.wait_records()
    script.probe(fourth, name, value)

    # Restore the value and let the track show it
    script.param(name, value)
    script.walk_packet(block, "restored")
    script.send()
    script.wait_records()


def one_packet(script, label, name, value, other, want=None, far=False, drawn=None):
    """One edge packet under ``name`` at ``value``, probed against ``other``; the old value is written back."""
    before = control.track_registers(script.engine.track_param)[name]
    script.param(name, value)
    number = script.send_walk(drawn or script.next_walk(EDGE, far), label, want)
    script.send()
    script.wait_records()
    script.param(name, before)
    script.probe(number, name, other)
    return number


def field_top_bits(script):
    """Each field at its top bit alone, so that a job that lost the bit would show it."""
    script.note("the top bit of every field alone")
    for label, name, value, other, far in TOP_BITS:
        one_packet(script, "top bit of %s" % label, name, value, other, far=far)


def thresholds(script):
    """Thresholds set exactly at the gap or distance that a record meets, and one below or above it."""
    script.note("TRACK_GATE at the distance of the next record and one below it")
    script.walk_packet(EDGE, "back on the walk")
    script.send()
    script.wait_records()
    drawn = script.next_walk(EDGE)
    residual = script.trial(drawn)["residual"]
    if not 1 <= residual < 0xFFFF:
        raise RuntimeError("%s: the gate edge meets a distance of %d" % (script.name, residual))
    one_packet(script, "gate at the distance %d" % residual, "TRACK_GATE", residual, residual - 1,
               want=track.UPDATED, drawn=drawn)
    drawn = script.next_walk(EDGE)
    residual = script.trial(drawn)["residual"]
    one_packet(script, "gate one below the distance %d" % residual, "TRACK_GATE", residual - 1, residual,
               want=track.COASTED, drawn=drawn)
    script.walk_packet(EDGE, "back on the walk")
    script.send()
    script.wait_records()

    # Gaps of one round, the timeout at the gap and one below, the shortest rate gap at the gap and one above
    script.note("TRACK_TIMEOUT and TRACK_DT_MIN at the gap of one round and one off it")
    one_packet(script, "timeout at the gap", "TRACK_TIMEOUT", ROUND_US, ROUND_US - 1, want=track.UPDATED)
    one_packet(script, "timeout one below the gap", "TRACK_TIMEOUT", ROUND_US - 1, ROUND_US, want=track.NEW)
    script.walk_packet(EDGE, "after the restart", want=track.UPDATED)
    script.send()
    script.wait_records()
    one_packet(script, "shortest rate gap at the gap", "TRACK_DT_MIN", ROUND_US, ROUND_US + 1, want=track.UPDATED)
    one_packet(script, "shortest rate gap one above the gap", "TRACK_DT_MIN", ROUND_US + 1, ROUND_US,
               want=track.UPDATED)
    script.walk_packet(EDGE, "rate shows", want=track.UPDATED)
    script.send()
    script.wait_records()

    # Two misses coast and the third restarts
    script.note("TRACK_MISSES 2 on three packets far from the track")
    script.param("TRACK_MISSES", 2)
    for number, want in enumerate([track.COASTED, track.COASTED, track.NEW]):
        script.walk_packet(EDGE, "far %d with two misses allowed" % number, want=want, far=True)
    script.send()
    script.wait_records()
    script.probe(len(script.entries) - 1, "TRACK_MISSES", 3)
    script.param("TRACK_MISSES", control.TRACK_RESET["TRACK_MISSES"])


def reset_after_traffic(script):
    script.note("reset with every tracking register written, then the reset values")
    script.cmds.append("reset 4 2 %03x %x" % (REG["TRACK_CTRL"], control.TRACK_RESET["TRACK_CTRL"]))
    for name in TRACK_REGISTERS:
        script.read(name, control.TRACK_RESET[name])
    script.read("VERSION", control.VERSION_VALUE)


def track_registers(script):
    reset_values(script)
    refused_accesses(script)
    read_back_patterns(script)
    start_traffic(script)
    for block, name, value, other in BLOCKS:
        register_block(script, block, name, value, other)
    field_top_bits(script)
    thresholds(script)
    for block, (_, _, count) in script.walkers.items():
        print("%s: the tag of block %s sent %d packets" % (script.name, block, count), flush=True)
    reset_after_traffic(script)


def write(case, out_dir, seed):
    if case != "track_registers":
        raise KeyError(case)
    script = RegisterScript(case + "_" + str(seed))
    track_registers(script)
    script.files(out_dir)
