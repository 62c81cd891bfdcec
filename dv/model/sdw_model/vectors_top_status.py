"""No-source, coherence-error and drop-mode cases of the top level"""

import math
import os

import numpy as np

from . import control, drift, pack, rng
from .vectors_top import PARAM_FIELD, REG, RING_BASE, Script, malformed
from .vectors_top_epochs import BankConfig, tag_pool

CASES = {
    "no_source": "noise-only packets and a threshold-mode count of zero in a plain bank, between solved packets",
    "no_source_smooth": "noise-only packets and a threshold-mode count of zero in a smoothing bank",
    "no_source_reset": "MDL no-source records with every parameter register at its reset value",
    "coherence_error": "reference samples of independent phase, two paths cancelling at the reference antenna, "
                       "the COHERENCE_MIN boundary and the order of the drift checks",
    "drop_mode": "a four-record ring in drop mode with no consumer, switches between stall and drop, "
                 "counters and interrupts",
}

ST = pack.STATUS
CTRL_ENABLE = 1
CTRL_THRESH_MODE = 1 << 3
CTRL_DROP_MODE = 1 << 4
IRQ_WATERMARK = 1 << 0
IRQ_DROP = 1 << 7
STATUS_RING_FULL = 1 << 8
STATUS_ABORT_BUSY = 1 << 9
THRESHOLD_NEVER = 0xFFFF
THRESHOLD_RESET = 0x0352
COHERENCE_RESET = 0x8000
OFFSET_RESET = 0x2666
OFFSET_ANY = 0xFFFF
MIN_COUNT_SOLVE = 0x0100
MIN_COUNT_HOLD = 0xFFFF
NOISE_SIGMA = 3000.0
REF_BEATS = range(3, 11)
NOISE_STATUS = ("ST_NO_SOURCE", "ST_OK")
NOISE_NO_SOURCE_MIN = 4
RESET_NO_SOURCE_MIN = 3
# Carrier offset of the reset case, kept small so that a step refined from noise stays inside OFFSET_MAX
RESET_OFFSET_RANGE = 0.02


class StatusScript(Script):
    """A model-checked script that also states the status every packet must get."""

    def __init__(self, name, smooth=False):
        super().__init__(name)
        self.ctx_monitor = True
        self.max_latency = 0
        self.generator = rng("top_status", name)
        self.bank = BankConfig(name, 0, smooth=smooth, sweeps=8, fov=30, pitch=1.0)
        self.tags = tag_pool(self.generator, 40)
        self.next_tag = 0
        self.timestamp = 5000
        self.intent = []
        self.no_source_min = NOISE_NO_SOURCE_MIN

    def start(self, consumer=64):
        self.setup(consumer=consumer)
        self.load_commit(0, self.bank)
        self.enable()

    def start_from_reset(self, consumer=64):
        """Ring, bank and ENABLE only, so every parameter keeps its reset value."""
        self.write("RING_BASE_LO", RING_BASE & 0xFFFFFFFF)
        self.write("RING_BASE_HI", RING_BASE >> 32)
        self.write("RING_SIZE", self.ring_log2)
        self.cmds.append("consumer %d" % consumer)
        self.load_commit(0, self.bank)
        self.enable()

    def new_tag(self):
        tag = self.tags[self.next_tag]
        self.next_tag += 1
        return tag

    def draw(self, tag=None, variant=0, **options):
        """A scenario packet of the bank, not yet sent."""
        options.setdefault("snr_db", float(self.generator.uniform(18, 30)))
        options.setdefault("cte_len", 20)
        options.setdefault("coherent", True)
        self.timestamp += 2000
        return control.scenario_module().random_cte(
            "top_status_" + self.name, len(self.entries) + 1000 * variant, error=self.bank.error,
            switching=self.bank.switching, dev_addr=self.new_tag() if tag is None else tag,
            timestamp=self.timestamp, **options)

    def aborted_packet(self, beats):
        """Queue a packet that an abort takes before its context lookup."""
        record, _ = self.engine.aborted(beats, lookup=False, written=False)
        self.entries.append((self.engine.seq - 1, record))
        self.intent.append("ST_ABORTED")
        for number, (tdata, tuser, tlast) in enumerate(beats):
            self.beats.append((tdata, tuser, tlast, 0))

    def send_packet(self, beats, status, gap=0):
        """Queue a packet whose model record must carry ``status``, or one of a tuple of them."""
        self.intent.append(status)
        self.packet(beats, gap)

    def send(self):
        self.cmds.append("send %d" % len(self.entries))

    def wait_records(self):
        self.cmds.append("wait_records %d" % len(self.entries))

    def read(self, register, value, mask=0xFFFFFFFF):
        self.cmds.append("read %03x %x %x" % (REG[register], value, mask))

    def poll(self, register, value, mask=0xFFFFFFFF, cycles=400000):
        self.cmds.append("poll %03x %x %x %d" % (REG[register], value, mask, cycles))

    def note(self, text):
        self.cmds.append("note  " + text)

    def param(self, register, value, **field):
        """A parameter write between packets whose records have all been seen."""
        self.write(register, value)
        self.engine.set_param(**field)

    def files(self, out_dir, **options):
        super().files(out_dir, **options)
        check_records(self)


# Packet shapes

def iq_word(i_value, q_value):
    return ((int(q_value) & 0xFFFF) << 16) | (int(i_value) & 0xFFFF)


def iq_values(tdata):
    i_value, q_value = tdata & 0xFFFF, tdata >> 16
    return (i_value - 0x10000 if i_value & 0x8000 else i_value,
            q_value - 0x10000 if q_value & 0x8000 else q_value)


def noise_from(beats, generator, first, sigma=NOISE_SIGMA):
    """The packet with the beats before first kept and every later sample white noise."""
    out = list(beats[:first])
    for tdata, tuser, tlast in beats[first:]:
        i_value, q_value = np.clip(np.round(sigma * generator.standard_normal(2)), -32000, 32000)
        out.append((iq_word(i_value, q_value), tuser, tlast))
    return out


def noise_switched(beats, generator, sigma=NOISE_SIGMA):
    """The packet with its header and reference samples kept and every switched sample white noise."""
    return noise_from(beats, generator, 11, sigma)


def noise_only(beats, generator, sigma=NOISE_SIGMA):
    """The packet's header and flags with every sample replaced by complex white noise."""
    return noise_from(beats, generator, 3, sigma)


def scrambled_reference(beats, generator):
    """The packet with each reference sample turned by its own random phase, magnitudes kept."""
    out = list(beats)
    for position in REF_BEATS:
        tdata, tuser, tlast = out[position]
        value = complex(*iq_values(tdata)) * np.exp(2j * math.pi * generator.random())
        out[position] = (iq_word(round(value.real), round(value.imag)), tuser, tlast)
    return out


def coherence_ratio(beats):
    """(M_z * KINV) >> sh_z and P_ref of the reference samples, as the drift specification forms them."""
    ref = [iq_values(beats[position][0]) for position in REF_BEATS]
    z_real = sum(ref[k][0] * ref[k - 1][0] + ref[k][1] * ref[k - 1][1] for k in range(1, 8))
    z_imag = sum(ref[k][1] * ref[k - 1][0] - ref[k][0] * ref[k - 1][1] for k in range(1, 8))
    _, magnitude, shift = drift.vector(z_real, z_imag)
    return (magnitude * drift.KINV) >> shift, sum(i * i + q * q for i, q in ref)


def cancelling_paths(script, tag):
    """Two equal coherent paths whose fields cancel at the reference antenna's element.

    The reference samples are then noise alone, whose ratio over eight samples
    can still reach the limit, so draws are repeated until one fails it.
    """
    scenario = control.scenario_module()
    ant_of_elem, ref_ant = script.bank.switching
    ref_elem = int(np.nonzero(ant_of_elem == ref_ant)[0][0])
    limit = script.engine.param["coherence_min"]
    for variant in range(1, 20):
        channel = int(script.generator.integers(40))
        first = scenario.random_direction(script.generator, (10.0, 70.0))
        second = (first[0], (first[1] + 25.0) % 360.0)
        scale = scenario.channel_scale(channel)
        field_first = scenario.steering(first[0], first[1], scale)[ref_elem]
        field_second = scenario.steering(second[0], second[1], scale)[ref_elem]
        phase = float(np.angle(-field_first / field_second))
        sources = [scenario.Source(first[0], first[1], 1.0), scenario.Source(second[0], second[1], 1.0)]
        cte = script.draw(tag, variant, sources=sources, path_phases=[phase], channel=channel, snr_db=25.0)
        value, power = coherence_ratio(cte.beats)
        if value < limit * power:
            print("%s: cancelling paths at %.1f and %.1f degrees azimuth, draw %d" % (
                script.name, first[1], second[1], variant))
            return cte
    raise RuntimeError("no draw of cancelling paths fails the coherence limit")


# Record checks of the interface specification, applied to the model

def field(word, low, width):
    return (word >> low) & ((1 << width) - 1)


def check_records(script):
    """Every model record must carry its intended status and the fields the interface gives it."""
    if len(script.intent) != len(script.records):
        raise RuntimeError("%d packets with an intended status, %d records" % (len(script.intent),
                                                                               len(script.records)))
    names = {code: name for name, code in ST.items()}
    for number, (status, record) in enumerate(zip(script.intent, script.records)):
        got = field(record[0], 16, 8)
        allowed = status if isinstance(status, tuple) else (status,)
        if got not in [ST[name] for name in allowed]:
            raise RuntimeError("packet %d: model record has %s, the case needs %s" % (
                number, names.get(got, hex(got)), " or ".join(allowed)))
        n_src, n_snap = field(record[0], 24, 2), field(record[0], 26, 3)
        written, lookup = field(record[0], 30, 1), field(record[0], 60, 1)
        count = field(record[2], 32, 16)
        if got == ST["ST_NO_SOURCE"]:
            ok = (n_src == 0 and 1 <= n_snap <= 4 and written and lookup and count != 0
                  and record[3] == record[4] == record[5] == 0 and record[7] == 0)
        elif got >= 0x10:
            ok = (n_src == 0 and n_snap == 0 and not written and not lookup and count == 0
                  and field(record[0], 29, 1) == 0 and record[3:8] == [0] * 5)
        elif got == ST["ST_OK"]:
            ok = n_src >= 1 and written and lookup
        elif got == ST["ST_ABORTED"]:
            ok = (n_src == 0 and n_snap == 0 and field(record[0], 29, 1) == 0 and field(record[1], 48, 16) == 0
                  and count == 0 and record[3:8] == [0] * 5)
        else:
            ok = written and lookup and n_src == 0
        if not ok:
            raise RuntimeError("packet %d: model record %s breaks the interface record rules" % (
                number, " ".join("%016x" % word for word in record)))
    tally = {}
    for record in script.records:
        name = names[field(record[0], 16, 8)]
        tally[name] = tally.get(name, 0) + 1
    print("%s: model records %s" % (script.name, ", ".join("%s %d" % item for item in sorted(tally.items()))))

    # MDL can count a source in noise, so only most noise-only packets must have none
    noise = [field(record[0], 16, 8) for status, record in zip(script.intent, script.records)
             if status == NOISE_STATUS]
    if noise:
        empty = noise.count(ST["ST_NO_SOURCE"])
        print("%s: %d of %d noise-only packets without a source" % (script.name, empty, len(noise)))
        if empty < script.no_source_min:
            raise RuntimeError("only %d noise-only packets without a source, %d needed" % (
                empty, script.no_source_min))


def error_count(script):
    return sum(1 for status in script.intent if not isinstance(status, tuple) and ST[status] >= 0x10)


# Cases

def no_source(script):
    """Noise-only packets under an open coherence and offset limit, then a threshold that nothing passes."""
    script.start()
    script.note("solved packet under the reset parameters")
    script.send_packet(script.draw().beats, "ST_OK")
    script.send()
    script.wait_records()

    # Send noise alone at every snapshot count and both slot lengths
    script.note("noise-only packets, COHERENCE_MIN 0 and OFFSET_MAX 0xFFFF")
    script.param("COHERENCE_MIN", 0, coherence_min=0)
    script.param("OFFSET_MAX", OFFSET_ANY, offset_max=OFFSET_ANY)
    repeated = script.new_tag()
    for cte_len, slot_us, tag in ((6, 1, None), (10, 1, None), (14, 1, repeated), (20, 1, None),
                                  (20, 2, None), (20, 1, repeated)):
        cte = script.draw(tag, cte_len=cte_len, slot_us=slot_us)
        script.send_packet(noise_only(cte.beats, script.generator), NOISE_STATUS)
    script.send_packet(script.draw().beats, "ST_OK")
    script.send()
    script.wait_records()
    script.param("COHERENCE_MIN", COHERENCE_RESET, coherence_min=COHERENCE_RESET)
    script.param("OFFSET_MAX", OFFSET_RESET, offset_max=OFFSET_RESET)

    # Count in threshold mode with a threshold that no eigenvalue passes, then with the reset one
    script.note("threshold mode, THRESHOLD 0xFFFF")
    script.write("CTRL", CTRL_ENABLE | CTRL_THRESH_MODE)
    script.engine.set_param(src_threshold=1)
    script.param("THRESHOLD", THRESHOLD_NEVER, threshold=THRESHOLD_NEVER)
    for cte_len in (20, 12):
        script.send_packet(script.draw(cte_len=cte_len, snr_db=30.0).beats, "ST_NO_SOURCE")
    script.send()
    script.wait_records()
    script.note("threshold mode, reset THRESHOLD")
    script.param("THRESHOLD", THRESHOLD_RESET, threshold=THRESHOLD_RESET)
    script.send_packet(script.draw(snr_db=30.0).beats, "ST_OK")
    script.send()
    script.wait_records()
    script.write("CTRL", CTRL_ENABLE)
    script.engine.set_param(src_threshold=0)
    script.read("REC_COUNT", len(script.entries))
    script.read("ERR_COUNT", 0)


def no_source_reset(script):
    """Noise in the switched samples only, so the reference passes drift under its reset limits."""
    script.start_from_reset()
    script.read("CTRL", CTRL_ENABLE)
    for register, name in PARAM_FIELD.items():
        script.read(register, control.RESET_PARAM[name])

    # Send switched noise behind a clean reference at every snapshot count, a tag twice
    script.note("switched samples of noise behind a clean reference, reset parameters")
    repeated = script.new_tag()
    for cte_len, slot_us, tag in ((20, 1, None), (14, 1, repeated), (6, 1, None), (20, 2, None),
                                  (20, 1, repeated)):
        cte = script.draw(tag, cte_len=cte_len, slot_us=slot_us, offset_range=RESET_OFFSET_RANGE)
        script.send_packet(noise_switched(cte.beats, script.generator), NOISE_STATUS)
    script.send_packet(script.draw().beats, "ST_OK")
    script.send()
    script.wait_records()
    script.read("REC_COUNT", len(script.entries))
    script.read("ERR_COUNT", 0)
    script.no_source_min = RESET_NO_SOURCE_MIN


def coherence_error(script):
    script.start()
    first, second, third = script.new_tag(), script.new_tag(), script.new_tag()

    # Give the first tag a context, then scramble the reference of a new tag
    script.note("reference samples of independent phase")
    script.send_packet(script.draw(first).beats, "ST_OK")
    script.send_packet(scrambled_reference(script.draw(second).beats, script.generator), "ST_ERR_COHERE")
    script.send_packet(script.draw(second, cte_len=14).beats, "ST_OK")

    # Cancel two paths at the reference antenna on the tag that holds a context
    script.note("two coherent paths cancelling at the reference antenna")
    script.send_packet(cancelling_paths(script, first).beats, "ST_ERR_COHERE")
    script.send_packet(script.draw(first).beats, "ST_OK")

    # Fail the drift checks that come before coherence
    script.note("scrambled reference with a saturated sample, and one below POWER_MIN")
    beats = scrambled_reference(script.draw(third).beats, script.generator)
    script.send_packet(malformed(beats, "saturated"), "ST_ERR_SAT")
    weak = script.draw(third, snr_db=30.0, amplitude=4.0).beats
    script.send_packet(scrambled_reference(weak, script.generator), "ST_ERR_POWER")
    script.send()
    script.wait_records()

    # Send one packet on both sides of the COHERENCE_MIN boundary
    cte = script.draw(third, snr_db=12.0)
    value, power = coherence_ratio(cte.beats)
    limit = value // power
    script.note("COHERENCE_MIN one step above the packet's ratio")
    script.param("COHERENCE_MIN", limit + 1, coherence_min=limit + 1)
    script.send_packet(cte.beats, "ST_ERR_COHERE")
    script.send()
    script.wait_records()
    script.note("COHERENCE_MIN at the packet's ratio")
    script.param("COHERENCE_MIN", limit, coherence_min=limit)
    script.send_packet(cte.beats, "ST_OK")
    script.send()
    script.wait_records()
    script.param("COHERENCE_MIN", COHERENCE_RESET, coherence_min=COHERENCE_RESET)
    print("%s: boundary packet ratio %d / %d, COHERENCE_MIN %d fails and %d passes" % (
        script.name, value, power, limit + 1, limit))
    script.read("PKT_COUNT", len(script.entries))
    script.read("REC_COUNT", len(script.entries))
    script.read("ERR_COUNT", error_count(script))


def drop_mode(script):
    """A four-record ring that software frees only between phases."""
    script.ring_log2 = 2
    script.start(consumer=0)
    script.write("IRQ_ENABLE", IRQ_DROP)
    script.write("RING_WATERMARK", 3)
    script.write("CTRL", CTRL_ENABLE | CTRL_DROP_MODE)
    script.cmds.append("irq 0")

    # Fill the ring
    script.note("four records fill the ring in drop mode")
    for status in ("ST_OK", "ST_OK", "ST_ERR_HEADER", "ST_OK"):
        beats = script.draw().beats
        script.send_packet(malformed(beats, "header") if status == "ST_ERR_HEADER" else beats, status)
    script.send()
    script.wait_records()
    script.read("RING_HEAD", 4)
    script.read("RING_DROPS", 0)
    script.read("STATUS", STATUS_RING_FULL, STATUS_RING_FULL)
    script.read("IRQ_STATUS", IRQ_WATERMARK, IRQ_WATERMARK | IRQ_DROP)
    script.cmds.append("irq 0")

    # Send packets back to back, every record dropped
    script.note("six packets back to back, every record dropped")
    for status in ("ST_OK", "ST_ERR_LENGTH", "ST_OK", "ST_ERR_SAT", "ST_OK", "ST_ERR_ANTENNA"):
        beats = script.draw().beats
        kinds = {"ST_ERR_LENGTH": "length", "ST_ERR_SAT": "saturated", "ST_ERR_ANTENNA": "antenna"}
        script.send_packet(malformed(beats, kinds[status]) if status in kinds else beats, status)
    script.send()
    script.poll("REC_COUNT", len(script.entries))
    script.cmds.append("irq 1")
    script.read("RING_DROPS", 6)
    script.read("RING_HEAD", 4)
    script.read("PKT_COUNT", len(script.entries))
    script.read("ERR_COUNT", error_count(script))
    script.read("IRQ_STATUS", IRQ_DROP | IRQ_WATERMARK, IRQ_DROP | IRQ_WATERMARK)
    script.write("IRQ_STATUS", IRQ_DROP | IRQ_WATERMARK)
    script.cmds.append("irq 0")
    script.read("IRQ_STATUS", IRQ_WATERMARK, IRQ_DROP | IRQ_WATERMARK)

    # Take spaced accumulate-only packets without a refused beat while their records drop
    script.note("accumulate-only packets 400 cycles apart, every record dropped, no refused beat")
    script.param("MIN_COUNT", MIN_COUNT_HOLD, min_count=MIN_COUNT_HOLD)
    script.cmds.append("stalls_clear")
    before = len(script.beats)
    for cte_len in (20, 12, 16, 20, 14, 20):
        script.send_packet(script.draw(cte_len=cte_len).beats, "ST_ACCUMULATED", gap=400)
    script.send()
    script.cmds.append("wait_sent %d" % len(script.entries))
    script.cmds.append("stalls_check %d" % (len(script.beats) - before))
    script.poll("REC_COUNT", len(script.entries))
    script.read("RING_DROPS", 12)
    script.read("RING_HEAD", 4)
    script.cmds.append("irq 1")
    script.write("IRQ_STATUS", IRQ_DROP)
    script.cmds.append("irq 0")
    script.param("MIN_COUNT", MIN_COUNT_SOLVE, min_count=MIN_COUNT_SOLVE)

    # Abort two packets well before their lookups, so both ABORTED records meet the full ring
    script.note("abort inside the second of two packets, ring full in drop mode")
    for _ in range(2):
        script.aborted_packet(script.draw().beats)
    script.send()
    script.cmds.append("wait_sent %d" % (len(script.entries) - 1))
    script.cmds.append("wait 20")
    script.cmds.append("abort")
    script.read("CTRL", CTRL_DROP_MODE, 0x1F)
    script.poll("STATUS", 0, STATUS_ABORT_BUSY)
    script.poll("REC_COUNT", len(script.entries))
    script.read("RING_DROPS", 14)
    script.read("RING_HEAD", 4)
    script.read("ERR_COUNT", error_count(script))
    script.cmds.append("irq 1")
    script.write("IRQ_STATUS", IRQ_DROP)
    script.cmds.append("irq 0")
    script.write("CTRL", CTRL_ENABLE | CTRL_DROP_MODE)

    # Empty the ring in stall mode, so four records are written and the fifth waits
    script.note("stall mode, ring emptied, six packets")
    script.write("CTRL", CTRL_ENABLE)
    script.write("RING_TAIL", 4)
    script.read("IRQ_STATUS", 0, IRQ_DROP)
    script.write("IRQ_STATUS", IRQ_WATERMARK)
    script.read("IRQ_STATUS", 0, IRQ_WATERMARK)
    stalled = len(script.entries) + 4
    for status in ("ST_OK", "ST_ERR_TRUNC", "ST_OK", "ST_OK", "ST_OK", "ST_ERR_HEADER"):
        beats = script.draw().beats
        kinds = {"ST_ERR_TRUNC": "truncated", "ST_ERR_HEADER": "header"}
        script.send_packet(malformed(beats, kinds[status]) if status in kinds else beats, status)
    script.send()
    script.cmds.append("wait_records %d" % stalled)
    script.cmds.append("poll_min %03x 2000 200000" % REG["RING_STALL_CYCLES"])
    script.read("REC_COUNT", stalled)
    script.read("RING_DROPS", 14)
    script.read("RING_HEAD", 8)
    script.read("RING_FULL_EVENTS", 1)
    script.cmds.append("irq 0")

    # Set drop mode while the fifth record waits, so it and the sixth are dropped
    script.note("drop mode set while a record waits on the full ring")
    script.write("CTRL", CTRL_ENABLE | CTRL_DROP_MODE)
    script.poll("REC_COUNT", len(script.entries))
    script.read("RING_DROPS", 16)
    script.read("RING_HEAD", 8)
    script.read("RING_FULL_EVENTS", 1)
    script.cmds.append("irq 1")
    script.write("IRQ_STATUS", IRQ_DROP | IRQ_WATERMARK)
    script.cmds.append("irq 0")

    # Free the ring so that the next records are written again
    script.note("ring freed in drop mode, two records written")
    script.write("RING_TAIL", 8)
    for _ in range(2):
        script.send_packet(script.draw().beats, "ST_OK")
    script.send()
    script.wait_records()
    script.read("RING_HEAD", 10)
    script.read("RING_DROPS", 16)
    script.read("PKT_COUNT", len(script.entries))
    script.read("REC_COUNT", len(script.entries))
    script.read("ERR_COUNT", error_count(script))
    script.cmds.append("irq 0")
    script.dropped = 16


def write(case, out_dir, seed):
    script = StatusScript(case + "_" + str(seed), smooth=case == "no_source_smooth")
    script.dropped = 0
    if case in ("no_source", "no_source_smooth"):
        no_source(script)
    elif case == "no_source_reset":
        no_source_reset(script)
    elif case == "coherence_error":
        coherence_error(script)
    elif case == "drop_mode":
        drop_mode(script)
    else:
        raise KeyError(case)
    script.files(out_dir, allow_drops=int(script.dropped != 0))
    if script.dropped:
        with open(os.path.join(out_dir, "expect.txt"), "a") as handle:
            handle.write("dropped_records %d\n" % script.dropped)
