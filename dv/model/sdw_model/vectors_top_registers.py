"""Register cases of the top level"""

import copy

from . import control, pack, rng, track
from .vectors_top import IMAGE_BASE, IMAGE_STRIDE, REG, Bank, Script
from .vectors_top_epochs import tag_pool
from .vectors_top_track import BASIC_AGE_LIMIT, ROUND_US, WALK_CTRL, TrackScript, beat7

CASES = {
    "track_registers": "tracking register reset values, read-back with reserved bits, refused accesses beside them "
                       "and to every read-only register, VERSION, writes placed against grants and made with jobs "
                       "in flight, the top bit of every field, exact thresholds, and reset values after a reset",
    "spread_gain_register": "SPREAD_GAIN reset value, read-back with reserved bits, partial strobes refused, "
                            "and its value after a reset",
    "spread_gain_at_grant": "SPREAD_GAIN writes placed on both sides of the grants of a tag whose context spans "
                            "channels, each packet's source count telling which value it took",
    "load_busy_edges": "BANK_STATUS read back to back across the end of completed and failed loads of both banks, "
                       "a read placed on every cycle around the last read beat",
    "load_status_poll": "BANK_STATUS read back to back from each load start to its end, with errors on the "
                        "first, a middle and the last beat, a bad control word, starts refused while busy and "
                        "taken while LOAD_DONE or LOAD_ERR is set, and a reset in a load",
}

TRACK_REGISTERS = list(control.TRACK_FIELD)
WORD = 0xFFFFFFFF
PATTERNS = [WORD, 0, 0xA5A5A5A5, 0x5A5A5A5A]
ALPHA_LSB = pack.param("TRACK_CTRL_ALPHA_LSB")
BETA_LSB = pack.param("TRACK_CTRL_BETA_LSB")

# Read-only registers that reset to 0 and stay 0 until the first load and packet. STATUS is refused as
# well but not read back, because its bits follow the engine.
READ_ONLY_ZERO = ["EPOCH", "RING_HEAD", "RING_FULL_EVENTS", "RING_STALL_CYCLES", "RING_DROPS", "BANK_STATUS",
                  "PKT_COUNT", "REC_COUNT", "ERR_COUNT"]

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
    script.note("writes to the read-only registers, accesses beside the tracking registers and partial strobes "
                "are refused")
    script.write_error(REG["VERSION"], 0x00020003)
    script.write_error(REG["ID"], 0)
    for name in READ_ONLY_ZERO:
        script.write_error(REG[name], WORD)
    script.write_error(REG["STATUS"], WORD)
    for address in UNMAPPED:
        script.write_error(address, WORD)
        script.read_error(address)

    # Write zero where the reset value is not zero, so that any byte taken would show
    for name in TRACK_REGISTERS:
        for strobe in STROBES:
            script.write_strobe(name, WORD if control.TRACK_RESET[name] == 0 else 0, strobe)
    script.read("VERSION", control.VERSION_VALUE)
    script.read("ID", control.ID_VALUE)
    for name in READ_ONLY_ZERO:
        script.read(name, 0)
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


# Loads watched across their end

SINGLE_WORDS = 544
BURST_WORDS = 16
# Reads start this many beats before the last one, and their first access cycles must cover these
# offsets from the cycle of the last read beat
LOAD_LEAD = 8
LOAD_OFFSETS = (-3, 8)
LOAD_DELAYS = range(6)
BANK_LOAD_BUSY = 1 << 12
BANK_LOAD_BANK = 1 << 13
BANK_CAUSE_LSB = 14
CAUSE_BUS_ERROR = 2
IRQ_LOAD_DONE = 1 << 1
IRQ_LOAD_ERR = 1 << 2


def watched_load(script, bank_index, address, delay, error_burst=None, lead=LOAD_LEAD):
    """One load of the image at ``address`` with BANK_STATUS read back to back across its end."""
    failing = error_burst is not None
    script.write("LOAD_ADDR_LO", address & 0xFFFFFFF8)
    script.write("LOAD_ADDR_HI", address >> 32)
    if failing:
        script.cmds.append("read_error_after %d" % error_burst)
    start = SINGLE_WORDS - lead if lead else 0
    script.cmds.append("load_watch %d %d %d %d" % (bank_index, start, delay, int(failing)))

    # The bank's state, the loader's bank and the cause, then the interrupt source
    shift = 4 * bank_index
    fields = (7 << shift) | BANK_LOAD_BUSY | BANK_LOAD_BANK
    if failing:
        want = (bank_index * BANK_LOAD_BANK) | (CAUSE_BUS_ERROR << BANK_CAUSE_LSB)
        script.cmds.append("read %03x %x %x" % (REG["BANK_STATUS"], want, fields | (3 << BANK_CAUSE_LSB)))
        script.cmds.append("read %03x %x %x" % (REG["IRQ_STATUS"], IRQ_LOAD_ERR, IRQ_LOAD_DONE | IRQ_LOAD_ERR))
    else:
        want = (2 << shift) | (bank_index * BANK_LOAD_BANK)
        script.cmds.append("read %03x %x %x" % (REG["BANK_STATUS"], want, fields))
        script.cmds.append("read %03x %x %x" % (REG["IRQ_STATUS"], IRQ_LOAD_DONE, IRQ_LOAD_DONE | IRQ_LOAD_ERR))
    script.write("IRQ_STATUS", IRQ_LOAD_DONE | IRQ_LOAD_ERR)


def load_busy_edges(script):
    images = []
    for bank_index in range(2):
        bank = Bank(script.name, bank_index)
        address = IMAGE_BASE + IMAGE_STRIDE * bank_index
        if len(bank.image) != 8 * SINGLE_WORDS:
            raise RuntimeError("the image of bank %d has %d bytes" % (bank_index, len(bank.image)))
        for offset in range(0, len(bank.image), 8):
            script.mem[address + offset] = int.from_bytes(bank.image[offset:offset + 8], "little")
        images.append(address)

    # Every beat back to back, so the last burst's beats come one a cycle
    script.cmds.append("mem_ready 100")
    last_burst = SINGLE_WORDS // BURST_WORDS - 1
    for delay in LOAD_DELAYS:
        script.cmds.append("note  bank A loads, reads %d cycles after beat %d" % (delay, SINGLE_WORDS - LOAD_LEAD))
        watched_load(script, 0, images[0], delay)
        watched_load(script, 0, images[0], delay, error_burst=last_burst)
    for delay in LOAD_DELAYS[:3]:
        script.cmds.append("note  bank B loads, reads %d cycles after beat %d" % (delay, SINGLE_WORDS - LOAD_LEAD))
        watched_load(script, 1, images[1], delay)
        watched_load(script, 1, images[1], delay, error_burst=last_burst)
    script.cmds.append("load_offsets_check %d %d 0" % LOAD_OFFSETS)
    script.cmds.append("load_offsets_check %d %d 1" % LOAD_OFFSETS)

    # An error in an early burst, with the bursts issued after it still returning
    script.cmds.append("note  bank A fails on burst 5, read from the start")
    watched_load(script, 0, images[0], 0, error_burst=5, lead=0)
    script.cmds.append("note  bank A loads again after the failure")
    watched_load(script, 0, images[0], 1)


# Loads polled from their start

FREE = 0
READY = 2
ACTIVE = 3
CAUSE_NONE = 0
CAUSE_REFUSED = 1
CAUSE_CONTROL = 3
MIDDLE_BEAT = 300
LAST_BEAT = SINGLE_WORDS - 1
# Memory readiness of the three rounds, one per phase of the reads against the load
POLL_READY = (100, 70, 40)
# Reads into a load after which a refused start or a reset is placed
REFUSE_READS = 8
REFUSE_READS_SAME = 5
STOP_READS = 20
BAD_SWEEPS = 9
COMMIT_DONE = 1 << 3
# COMMIT_BANK keeps the bank of the last commit, and only a pending commit gives it a meaning
BANK_COMMIT_BANK = 1 << 11


def point(script, address):
    script.write("LOAD_ADDR_LO", address & 0xFFFFFFF8)
    script.write("LOAD_ADDR_HI", address >> 32)


def load_poll(script, bank, state, cause, delay, refuse=None, stop=None, error_beat=None):
    """One load polled from its start; the bank must end in ``state`` with LOAD_CAUSE ``cause``."""
    if error_beat is not None:
        script.cmds.append("read_error_beat %d" % error_beat)
    refuse_at, refuse_bank = refuse if refuse else (-1, 0)
    script.cmds.append("load_poll %d %d %d %d %d %d %d" % (bank, state, cause, delay, refuse_at, refuse_bank,
                                                          -1 if stop is None else stop))


def irq_load(script, value):
    script.cmds.append("read %03x %x %x" % (REG["IRQ_STATUS"], value, IRQ_LOAD_DONE | IRQ_LOAD_ERR))


def load_status_poll(script):
    images = []
    for bank_index in range(2):
        bank = Bank(script.name, bank_index)
        address = IMAGE_BASE + IMAGE_STRIDE * bank_index
        for offset in range(0, len(bank.image), 8):
            script.mem[address + offset] = int.from_bytes(bank.image[offset:offset + 8], "little")
        images.append(address)

    # The image of bank A with a sweep count outside 4 to 8
    bad = IMAGE_BASE + IMAGE_STRIDE * 2
    for offset in range(0, len(bank.image), 8):
        script.mem[bad + offset] = script.mem[images[0] + offset]
    script.mem[bad] = (script.mem[bad] & ~0xF) | BAD_SWEEPS

    for delay, ready in enumerate(POLL_READY):
        script.cmds.append("mem_ready %d" % ready)
        script.cmds.append("note  round %d, memory ready %d%%, reads start %d cycles late" % (delay, ready, delay))
        point(script, images[0])
        load_poll(script, 0, READY, CAUSE_NONE, delay)
        irq_load(script, IRQ_LOAD_DONE)
        script.cmds.append("note  bank A loaded again while LOAD_DONE is set")
        load_poll(script, 0, READY, CAUSE_NONE, delay)
        irq_load(script, IRQ_LOAD_DONE)
        script.write("IRQ_STATUS", IRQ_LOAD_DONE | IRQ_LOAD_ERR)

        script.cmds.append("note  bank B fails on the control word, then on beat %d while LOAD_ERR is set"
                           % MIDDLE_BEAT)
        point(script, images[1])
        load_poll(script, 1, FREE, CAUSE_BUS_ERROR, delay, error_beat=0)
        irq_load(script, IRQ_LOAD_ERR)
        load_poll(script, 1, FREE, CAUSE_BUS_ERROR, delay, error_beat=MIDDLE_BEAT)
        script.cmds.append("note  bank A fails on its last beat %d" % LAST_BEAT)
        point(script, images[0])
        load_poll(script, 0, FREE, CAUSE_BUS_ERROR, delay, error_beat=LAST_BEAT)
        irq_load(script, IRQ_LOAD_ERR)
        script.write("IRQ_STATUS", IRQ_LOAD_DONE | IRQ_LOAD_ERR)

        script.cmds.append("note  starts refused while the loader runs")
        point(script, images[1])
        load_poll(script, 1, READY, CAUSE_REFUSED, delay, refuse=(REFUSE_READS, 0))
        irq_load(script, IRQ_LOAD_DONE | IRQ_LOAD_ERR)
        script.write("IRQ_STATUS", IRQ_LOAD_DONE | IRQ_LOAD_ERR)
        point(script, images[0])
        load_poll(script, 0, FREE, CAUSE_BUS_ERROR, delay, refuse=(REFUSE_READS_SAME, 0), error_beat=400)
        irq_load(script, IRQ_LOAD_ERR)

        script.cmds.append("note  bad control word, alone and with an error on it")
        point(script, bad)
        load_poll(script, 0, FREE, CAUSE_CONTROL, delay)
        load_poll(script, 0, FREE, CAUSE_BUS_ERROR, delay, error_beat=0)
        irq_load(script, IRQ_LOAD_ERR)
        script.write("IRQ_STATUS", IRQ_LOAD_DONE | IRQ_LOAD_ERR)

    # A start of the active bank is refused with the loader idle, and the bank last loaded stays
    script.cmds.append("note  start of the active bank refused with the loader idle")
    script.write("COMMIT", 1)
    script.cmds.append("poll %03x %x %x 20000" % (REG["BANK_STATUS"], 0x300, 0x700))
    script.cmds.append("write_err %03x 3" % REG["LOAD_CTRL"])
    want = FREE | (ACTIVE << 4) | 0x300 | (CAUSE_REFUSED << BANK_CAUSE_LSB)
    script.cmds.append("read %03x %x %x" % (REG["BANK_STATUS"], want, 0xFFFFFFFF & ~BANK_COMMIT_BANK))
    irq_load(script, IRQ_LOAD_ERR)
    script.write("IRQ_STATUS", IRQ_LOAD_DONE | IRQ_LOAD_ERR | COMMIT_DONE)
    script.cmds.append("note  bank A loaded with bank B active")
    point(script, images[0])
    load_poll(script, 0, READY, CAUSE_NONE, 0)

    # Reset in a load, then loads of both banks from FREE
    script.cmds.append("note  reset in a load of the READY bank A")
    load_poll(script, 0, READY, CAUSE_NONE, 1, stop=STOP_READS)
    script.cmds.append("reset 4 2 %03x 0" % REG["BANK_STATUS"])
    script.cmds.append("read %03x 0 ffffffff" % REG["IRQ_STATUS"])
    script.cmds.append("read %03x 0 ffffffff" % REG["EPOCH"])
    point(script, images[1])
    load_poll(script, 1, READY, CAUSE_NONE, 1)
    point(script, images[0])
    load_poll(script, 0, READY, CAUSE_NONE, 2)
    irq_load(script, IRQ_LOAD_DONE)


# SPREAD_GAIN

SPREAD_GAIN_RESET = 0x01A0
SPREAD_GAIN_MASK = 0xFFFF
# Above 28 * 2^12 / 16 the spread term of a context with any spread exceeds the largest eigenvalue
SPREAD_GAIN_ONE = 0xFFFF
SPREAD_CHANNELS = (0, 39)
SPREAD_SOURCES = ((35.0, 60.0, 1.0), (50.0, 200.0, 0.25))


def spread_gain_register(script):
    script.cmds.append("note  SPREAD_GAIN reset value")
    script.cmds.append("read %03x %x ffffffff" % (REG["SPREAD_GAIN"], SPREAD_GAIN_RESET))

    # Write zero with each partial strobe, so any byte taken would show
    script.cmds.append("note  SPREAD_GAIN writes with partial strobes are refused")
    for strobe in STROBES:
        script.cmds.append("write_strobe %03x 0 %x" % (REG["SPREAD_GAIN"], strobe))
    script.cmds.append("read %03x %x ffffffff" % (REG["SPREAD_GAIN"], SPREAD_GAIN_RESET))

    script.cmds.append("note  SPREAD_GAIN patterns and a walking one, bits 31:16 read as zero")
    values = PATTERNS + [int(script.generator.integers(1 << 32)) for _ in range(2)]
    values += [1 << bit for bit in range(32)]
    for value in values:
        script.write("SPREAD_GAIN", value)
        script.cmds.append("read %03x %x ffffffff" % (REG["SPREAD_GAIN"], value & SPREAD_GAIN_MASK))

    # Its neighbours keep their values
    script.cmds.append("read %03x %x ffffffff" % (REG["COHERENCE_MIN"], control.RESET_PARAM["coherence_min"]))
    script.cmds.append("read %03x 0 ffffffff" % REG["PKT_COUNT"])

    script.cmds.append("note  reset with SPREAD_GAIN written, then its reset value")
    script.write("SPREAD_GAIN", 0xC3C3)
    script.cmds.append("reset 4 2 %03x %x" % (REG["SPREAD_GAIN"], SPREAD_GAIN_RESET))
    script.cmds.append("read %03x %x ffffffff" % (REG["SPREAD_GAIN"], SPREAD_GAIN_RESET))


def spread_gain_at_grant(script):
    """Placed writes as in param_at_grant, on packets whose source count depends on SPREAD_GAIN."""
    if "spread_gain" not in control.RESET_PARAM:
        raise RuntimeError("the model has no SPREAD_GAIN parameter")
    scenario = control.scenario_module()
    sources = [scenario.Source(el, az, amplitude) for el, az, amplitude in SPREAD_SOURCES]
    tag = script.tags[0]
    script.start()

    # Spread the tag's context over two channels
    script.cmds.append("note  a context spread over channels %d and %d" % SPREAD_CHANNELS)
    placed = []

    def packet(number, value):
        options = dict(sources=sources, coherent=False, snr_db=25.0,
                       channel=SPREAD_CHANNELS[number % 2])
        placed.append((len(script.entries), value))
        return options

    for number in range(2):
        script.tag_packet(tag, **packet(number, SPREAD_GAIN_RESET))
    script.send()
    script.wait_records()

    # Writes at offsets 0 and -1 are seen by the placed packet, at 1 and 2 they are not
    number = 2
    for offset, value, other in ((0, SPREAD_GAIN_ONE, SPREAD_GAIN_RESET), (1, SPREAD_GAIN_RESET, SPREAD_GAIN_ONE),
                                 (-1, SPREAD_GAIN_ONE, SPREAD_GAIN_RESET), (2, SPREAD_GAIN_RESET, SPREAD_GAIN_ONE)):
        script.cmds.append("note  SPREAD_GAIN 0x%x written %d cycles after the first beat is taken" % (value, offset))
        seen = value if offset <= 0 else other
        options = packet(number, seen)
        if offset <= 0:
            script.engine.set_param(spread_gain=value)
        script.tag_packet(tag, **options)
        if offset > 0:
            script.engine.set_param(spread_gain=value)
        script.cmds.append("write_at_grant %03x %x %d %d" % (REG["SPREAD_GAIN"], value, offset, len(script.entries)))
        script.wait_records()
        number += 1

        # The packet after it takes the new value
        script.tag_packet(tag, **packet(number, value))
        script.send()
        script.wait_records()
        number += 1
    script.cmds.append("read %03x %x ffffffff" % (REG["SPREAD_GAIN"], SPREAD_GAIN_RESET))
    return placed


def check_source_counts(script, placed):
    """Fail unless every packet under SPREAD_GAIN_ONE counts one source and every other counts two or more."""
    for number, value in placed:
        record = script.records[number]
        n_src = (record[0] >> 24) & 3
        status = (record[0] >> 16) & 0xFF
        wanted = (1,) if value == SPREAD_GAIN_ONE else (2, 3)
        if status != pack.STATUS["ST_OK"] or n_src not in wanted:
            raise RuntimeError("%s: packet %d under SPREAD_GAIN 0x%x has status 0x%02x and %d peaks in the model, "
                               "%s wanted, so the case cannot tell the two values" % (
                                   script.name, number, value, status, n_src, " or ".join(map(str, wanted))))
    print("%s: %d packets, each with the source count of the SPREAD_GAIN it was granted with" % (
        script.name, len(placed)), flush=True)


def write(case, out_dir, seed):
    if case == "spread_gain_register":
        script = Script(case + "_" + str(seed))
        script.generator = rng("top_registers", case, seed)
        spread_gain_register(script)
        script.files(out_dir)
        return
    if case == "spread_gain_at_grant":
        from .vectors_top_ports import PortScript
        script = PortScript(case + "_" + str(seed))
        placed = spread_gain_at_grant(script)
        script.files(out_dir)
        check_source_counts(script, placed)
        return
    if case == "load_busy_edges":
        script = Script(case + "_" + str(seed))
        load_busy_edges(script)
        script.files(out_dir)
        return
    if case == "load_status_poll":
        script = Script(case + "_" + str(seed))
        load_status_poll(script)
        script.files(out_dir)
        return
    if case != "track_registers":
        raise KeyError(case)
    script = RegisterScript(case + "_" + str(seed))
    track_registers(script)
    script.files(out_dir)
