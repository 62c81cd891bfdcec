"""Tracking register cases of the top level"""

from . import control, pack, track
from .vectors_top import REG
from .vectors_top_epochs import tag_pool
from .vectors_top_track import BASIC_AGE_LIMIT, ROUND_US, WALK_CTRL, TrackScript, beat7

CASES = {
    "track_registers": "tracking register reset values, read-back with reserved bits, decode errors beside them, "
                       "VERSION, writes placed against grants and made with jobs in flight, and reset values "
                       "after a reset",
}

FIELD_OF = {name: field[len("track_"):] for name, field in control.TRACK_FIELD.items()}
TRACK_REGISTERS = list(control.TRACK_FIELD)
WORD = 0xFFFFFFFF
PATTERNS = [WORD, 0, 0xA5A5A5A5, 0x5A5A5A5A]

# Addresses beside the tracking registers that the map does not decode, and two not word aligned
UNMAPPED = [0x08C, 0x0A8, 0x0AC, 0x091, 0x096]
STROBES = [0x0, 0x1, 0x3, 0x7, 0xE, 0x8]

# Walk of each tag: degrees of elevation and azimuth a round, and the offset of a packet far off its track
WALK_STEP = (0.3, 1.0)
FAR_OFFSET = (25.0, 120.0)

# Per block: its tag's label, the register, the value the block runs with and the one it places against the
# grants. TRACK_MISSES runs its block at 7 on packets far from the track, so that each record misses and the
# limit decides its state.
GAINS = 1 | (0xE0 << pack.param("TRACK_CTRL_ALPHA_LSB")) | (0x08 << pack.param("TRACK_CTRL_BETA_LSB"))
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
        self.watchdog = 900_000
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

    def walk_packet(self, name, label, want=None, far=False):
        """The next packet of the tag of block ``name``."""
        tag, start, count = self.walkers[name]
        el = start[0] + WALK_STEP[0] * count
        az = start[1] + WALK_STEP[1] * count
        if far:
            el = (el + FAR_OFFSET[0] - 10.0) % 60.0 + 10.0
            az += FAR_OFFSET[1]
        self.walkers[name] = (tag, start, count + 1)
        return self.tag_packet(tag, "%s %s" % (name, label), 1_000_000 + count * ROUND_US, direction=(el, az % 360.0),
                               want=want)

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


# Register file

def reset_values(script):
    script.note("reset values, ID and VERSION")
    script.read("ID", control.ID_VALUE)
    script.read("VERSION", control.VERSION_VALUE)
    for name in TRACK_REGISTERS:
        script.read(name, control.TRACK_RESET[name])


def read_only_and_decode(script):
    script.note("writes to ID and VERSION and to addresses beside the tracking registers are refused")
    script.write_error(REG["VERSION"], 0x00020003)
    script.write_error(REG["ID"], 0)
    for address in UNMAPPED:
        script.write_error(address, WORD)
        script.read_error(address)

    # Partial strobes are refused and change nothing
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
    tags = tag_pool(script.generator, len(BLOCKS))
    scenario = control.scenario_module()
    for (name, _, _, _), tag in zip(BLOCKS, tags):
        script.walkers[name] = (tag, scenario.random_direction(script.generator, (20.0, 55.0)), 0)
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
        for name, _, _, _ in BLOCKS:
            script.walk_packet(name, "warm-up %d" % number, want=track.NEW if number == 0 else track.UPDATED)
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


def reset_after_traffic(script):
    script.note("reset with every tracking register written, then the reset values")
    script.cmds.append("reset 4 2 %03x %x" % (REG["TRACK_CTRL"], control.TRACK_RESET["TRACK_CTRL"]))
    for name in TRACK_REGISTERS:
        script.read(name, control.TRACK_RESET[name])
    script.read("VERSION", control.VERSION_VALUE)


def track_registers(script):
    reset_values(script)
    read_only_and_decode(script)
    read_back_patterns(script)
    start_traffic(script)
    for block, name, value, other in BLOCKS:
        register_block(script, block, name, value, other)
    for block, (_, _, count) in script.walkers.items():
        print("%s: the tag of block %s sent %d packets" % (script.name, block, count), flush=True)
    reset_after_traffic(script)


def write(case, out_dir, seed):
    if case != "track_registers":
        raise KeyError(case)
    script = RegisterScript(case + "_" + str(seed))
    track_registers(script)
    script.files(out_dir)
