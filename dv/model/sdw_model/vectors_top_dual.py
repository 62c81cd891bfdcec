"""Dual-polarized cases of the top level"""

import math
import os

import numpy as np

from . import control, pack, rng
from .vectors_top import IMAGE_BASE, REG, Script
from .vectors_top_epochs import Plan, commit_by_kind, tag_pool
from .vectors_top_status import coherence_ratio

CASES = {
    "dual_single_packet": "one 160 us dual packet with 1 us slots through a dual bank, DUAL set in the record",
    "dual_map_blocks": "a four-packet burst and a steady stream of repeated tags, one feed after the other",
    "dual_map_alternate": "a four-packet burst and a steady stream of repeated tags, the two feeds in turn",
    "dual_map_random": "a four-packet burst and a steady stream of repeated tags, a new port order every sweep",
    "dual_pure_pol1": "pure polarization 1 against a polarization 0 reference port, then a polarization 1 one",
    "dual_coherent_smooth": "two coherent paths 90 and 0 degrees apart in polarization in a dual smoothing bank",
    "epoch_commits_dual": "50 commits alternating single and dual banks at random moments under tag traffic",
    "dual_orthogonal_ref": "packets orthogonal to the reference port between packets of the same tags",
    "dual_band_edges": "reference positions at both edges of every working band, single and dual, 1 and 2 us",
    "dual_errors": "repeated ports, short dual packets, the other reference feed, saturated trailing beats and "
                   "an unmapped index, each followed by a good packet",
    "single_image_release10": "a release 1.0 image in a single bank and packets of one to four snapshots",
    "dual_short_burst": "bursts of four of the shortest dual packets from idle in a dual smoothing bank, for latency",
}

ST = pack.STATUS
P = pack.param
NAMES = {code: name for name, code in ST.items()}

N_ELEM = P("N_ELEM")
N_ANT = P("N_ANT")
N_REF = P("N_REF")
N_CHAN = P("N_CHAN")
SWEEP_SINGLE = P("SWEEP_SINGLE")
SWEEP_DUAL = P("SWEEP_DUAL")
ANT_MASK = (1 << P("ANT_W")) - 1
HDR = 1 << P("TUSER_HDR_BIT")
SW = 1 << P("TUSER_SW_BIT")
REF = 1 << P("TUSER_REF_BIT")
BEAT_BYTES = P("AXI_DATA_W") // 8
DUAL_BIT = 1 << P("REC_DUAL_BIT")
REF_OUTSIDE_BIT = 1 << P("REC_REF_OUTSIDE_BIT")
RESTART_BIT = 1 << P("REC_CTX_RESTART_BIT")

# Dual images are 8,448 bytes, so images are placed 16 KB apart
IMAGE_STRIDE = 0x4000
TONE_STEP = 0.25
AMPLITUDE = 8000.0
SOLVED = ("ST_OK", "ST_NO_SOURCE")
NO_ESTIMATE = [code for name, code in ST.items() if 0x10 <= code <= 0x13] + [ST["ST_ERR_SAT"], ST["ST_ERR_POWER"]]

# A reference port must see a quarter of the source power for the accuracy target,
# and the stream cases keep to that population
REF_SHARE_MIN = 0.25


# Wiring of the antenna switch

class Wiring:
    """Ports behind the 32 antenna indices, the reference index, the port errors and the sweep order.

    A port is (element, polarization). A single bank has 16 ports of
    polarization 0 behind 16 of the indices. ``order`` is "blocks" (one feed
    after the other), "alternate" (the two feeds of an element in turn),
    "random" (one permutation of the 32 ports), "shuffled" (a new permutation
    every sweep) or "element" (the release 1.0 order, one permutation of the
    elements a packet).
    """

    def __init__(self, generator, dual, order="random", ref_pol=None, stray_pol=False):
        self.dual = bool(dual)
        self.order_kind = order
        self.sweep = SWEEP_DUAL if self.dual else SWEEP_SINGLE
        pols = 2 if self.dual else 1
        ports = [(elem, pol) for pol in range(pols) for elem in range(N_ELEM)]
        indices = [int(value) for value in generator.permutation(N_ANT)[:len(ports)]]
        self.antenna = {port: index for port, index in zip(ports, indices)}
        self.entries = [None] * N_ANT
        for port, index in self.antenna.items():
            self.entries[index] = port

        # Set stray polarization bits of a single bank, which it must ignore
        self.stray = [int(stray_pol and generator.random() < 0.5) for _ in range(N_ANT)]

        # Draw the per-port errors that the calibration removes
        self.error = np.stack([make_error(generator) for _ in range(2)])

        # Fix the sweep order of the bank and the reference port
        element_order = [int(value) for value in generator.permutation(N_ELEM)]
        second_order = [int(value) for value in generator.permutation(N_ELEM)]
        if order == "blocks":
            self.fixed = [(elem, 0) for elem in element_order] + [(elem, 1) for elem in second_order]
        elif order == "alternate":
            self.fixed = [(elem, pol) for elem in element_order for pol in range(2)]
        elif order == "random":
            everything = [(elem, pol) for pol in range(2) for elem in range(N_ELEM)]
            self.fixed = [everything[int(k)] for k in generator.permutation(SWEEP_DUAL)]
        else:
            self.fixed = None
        if ref_pol is None:
            ref_pol = int(generator.integers(pols))
        self.ref_port = (int(generator.integers(N_ELEM)), ref_pol)
        self.ref_ant = self.antenna[self.ref_port]

    def with_reference(self, port):
        """The same wiring with another reference port."""
        other = object.__new__(Wiring)
        other.__dict__.update(self.__dict__)
        other.ref_port = port
        other.ref_ant = self.antenna[port]
        return other

    def without(self, index):
        """The same wiring with one antenna index unmapped."""
        other = object.__new__(Wiring)
        other.__dict__.update(self.__dict__)
        other.entries = list(self.entries)
        other.entries[index] = None
        return other

    def ports(self, generator, n_sw):
        """The port of every switched beat of a packet."""
        out = []
        packet_order = [(int(elem), 0) for elem in generator.permutation(N_ELEM)]
        while len(out) < n_sw:
            if self.fixed is not None:
                out.extend(self.fixed)
            elif self.dual:
                everything = [(elem, pol) for pol in range(2) for elem in range(N_ELEM)]
                out.extend(everything[int(k)] for k in generator.permutation(SWEEP_DUAL))
            else:
                out.extend(packet_order)
        return out[:n_sw]

    def p0(self, ports):
        return ports[:self.sweep].index(self.ref_port)


def make_error(generator, gain_sigma=0.1, phase_deg=30.0, delay_ns=0.2):
    """Complex errors of 64 channels x 16 elements of one feed: gain, phase and a delay across the band."""
    scenario = control.scenario_module()
    gain = np.clip(1.0 + gain_sigma * generator.standard_normal(N_ELEM), 0.75, 1.3)
    phase = np.radians(generator.uniform(-phase_deg, phase_deg, N_ELEM))
    delay = generator.uniform(-delay_ns, delay_ns, N_ELEM) * 1e-3
    table = np.empty((N_CHAN, N_ELEM), dtype=complex)
    for channel in range(N_CHAN):
        offset = 2.0 * math.pi * (scenario.channel_mhz(channel) - scenario.F_REF_MHZ) * delay
        table[channel] = gain * np.exp(1j * (phase + offset))
    return table


def calibration_word(value):
    scenario = control.scenario_module()
    inverse = 1.0 / value
    i_word = scenario.to_fixed(inverse.real, P("CAL_FRAC"), P("CAL_W")) & 0xFFFF
    q_word = scenario.to_fixed(inverse.imag, P("CAL_FRAC"), P("CAL_W")) & 0xFFFF
    return i_word | (q_word << 16)


# Bank images

def bank_image(wiring, sweeps=8, fov=30, smooth=False, pitch=1.0):
    """The image of a bank, 4,352 bytes for a single bank and 8,448 for a dual one."""
    scenario = control.scenario_module()
    size = P("IMG_DUAL_BYTES") if wiring.dual else P("IMG_BYTES")
    image = bytearray(size)
    control_word = ((sweeps & 0xF) | ((fov & 0x1F) << 8) | ((wiring.ref_ant & 0x1F) << 16)
                    | (int(smooth) << P("IMG_SMOOTH_BIT")) | (int(wiring.dual) << P("IMG_DUAL_BIT")))
    image[P("IMG_CTRL_OFS"):P("IMG_CTRL_OFS") + 8] = control_word.to_bytes(8, "little")

    # Geometry, subarray geometry and channel scales
    pos_x, pos_y = scenario.element_positions()
    words_x, words_y = scenario.geometry_words(pos_x * pitch, pos_y * pitch)
    for k in range(P("N_HALF")):
        word = (words_x[k] & 0xFFFF) | ((words_y[k] & 0xFFFF) << 16)
        image[P("IMG_GEOM_OFS") + 4 * k:P("IMG_GEOM_OFS") + 4 * k + 4] = word.to_bytes(4, "little")
    sub_x, sub_y = scenario.sub_geometry_words()
    for m in range(P("SUB_HALF")):
        word = (sub_x[m] & 0xFFFF) | ((sub_y[m] & 0xFFFF) << 16)
        image[P("IMG_SUB_OFS") + 4 * m:P("IMG_SUB_OFS") + 4 * m + 4] = word.to_bytes(4, "little")
    for channel, word in enumerate(scenario.scale_words()):
        image[P("IMG_SCALE_OFS") + 2 * channel:P("IMG_SCALE_OFS") + 2 * channel + 2] = word.to_bytes(2, "little")

    # Switching map
    for index, port in enumerate(wiring.entries):
        pol = wiring.stray[index] if port is None or not wiring.dual else port[1]
        byte = pol << P("IMG_MAP_POL_BIT")
        if port is not None:
            byte |= (1 << 7) | port[0]
        image[P("IMG_MAP_OFS") + index] = byte

    # Calibration of each feed
    for pol, base in enumerate((P("IMG_CAL_OFS"), P("IMG_CAL1_OFS"))):
        if pol and not wiring.dual:
            break
        for channel in range(N_CHAN):
            for elem in range(N_ELEM):
                entry = N_ELEM * channel + elem
                word = calibration_word(wiring.error[pol, channel, elem])
                image[base + 4 * entry:base + 4 * entry + 4] = word.to_bytes(4, "little")
    return bytes(image)


def image_beats(image):
    return len(image) // BEAT_BYTES


# Packets

def random_jones(generator, ref_pol=None, share_min=0.0):
    """A unit Jones vector uniform on the Poincare sphere, with at least ``share_min`` of the power on ``ref_pol``."""
    while True:
        value = generator.standard_normal(2) + 1j * generator.standard_normal(2)
        value /= np.linalg.norm(value)
        if ref_pol is None or abs(value[ref_pol]) ** 2 >= share_min:
            return value


def poincare_turn(jones, degrees):
    """A Jones vector ``degrees`` away on the Poincare sphere, so that the two correlate by cos(degrees / 2)."""
    half = math.radians(degrees) / 2.0
    orthogonal = np.array([-np.conj(jones[1]), np.conj(jones[0])])
    return math.cos(half) * np.asarray(jones) + math.sin(half) * orthogonal


class Path:
    """One path of a tag's tone: direction, power and polarization."""

    def __init__(self, el, az, jones, power=1.0):
        self.el = el
        self.az = az
        self.jones = np.asarray(jones, dtype=complex)
        self.power = power


def synthesize(generator, wiring, paths, dev_addr, timestamp, channel=None, cte_len=20, slot_us=1, snr_db=20.0,
               step=None, path_phases=None, ports=None, scale=None):
    """The IQ beats of one packet and the port of each switched beat.

    Paths are one transmitter's tone, so their relative phases hold for the
    whole packet. Reference sample k is taken at k us and switched sample n
    at 8 + (2n + 1) * slot_us us. ``scale`` replaces the channel's default
    wavelength scale, for a bank with a scale table of its own.
    """
    scenario = control.scenario_module()
    if channel is None:
        channel = int(generator.integers(40))
    if step is None:
        step = TONE_STEP + generator.uniform(-0.1, 0.1)
    n_sw = scenario.switched_count(cte_len, slot_us)
    if ports is None:
        ports = wiring.ports(generator, n_sw)
    phase0 = generator.uniform(0.0, 2.0 * math.pi)
    if path_phases is None:
        path_phases = generator.uniform(0.0, 2.0 * math.pi, len(paths))
        path_phases[0] = 0.0
    powers = np.array([path.power for path in paths])
    amplitudes = np.sqrt(powers / powers.max())
    if scale is None:
        scale = scenario.channel_scale(channel)
    steering = [scenario.steering(path.el, path.az, scale) for path in paths]

    def field(port):
        elem, pol = port
        total = sum(amplitudes[k] * np.exp(1j * path_phases[k]) * paths[k].jones[pol] * steering[k][elem]
                    for k in range(len(paths)))
        return wiring.error[pol, channel, elem] * total

    # Reference and switched samples
    times = [float(k) for k in range(N_REF)] + [8.0 + (2 * n + 1) * slot_us for n in range(n_sw)]
    fields = [field(wiring.ref_port)] * N_REF + [field(port) for port in ports]
    samples = np.array(fields) * np.exp(1j * (phase0 + 2.0 * math.pi * step * np.array(times))) * AMPLITUDE
    sigma = AMPLITUDE * 10.0 ** (-snr_db / 20.0) / math.sqrt(2.0)
    samples = samples + sigma * (generator.standard_normal(samples.size) + 1j * generator.standard_normal(samples.size))
    i_part = np.clip(np.round(samples.real), -32768, 32767).astype(np.int64)
    q_part = np.clip(np.round(samples.imag), -32768, 32767).astype(np.int64)

    # Header and sample beats
    slot_flag = 1 if slot_us == 2 else 0
    beat1 = (((dev_addr >> 32) & 0xFFFF) | (channel << P("HDR1_CHAN_LSB")) | (cte_len << P("HDR1_LEN_LSB"))
             | (slot_flag << P("HDR1_SLOT_BIT")))
    beats = [(dev_addr & 0xFFFFFFFF, HDR, 0), (beat1, HDR, 0), (timestamp & 0xFFFFFFFF, HDR, 0)]
    for k in range(N_REF):
        beats.append((iq_word(i_part[k], q_part[k]), REF | wiring.ref_ant, 0))
    for n, port in enumerate(ports):
        beats.append((iq_word(i_part[N_REF + n], q_part[N_REF + n]), SW | wiring.antenna[port], 0))
    beats[-1] = (beats[-1][0], beats[-1][1], 1)
    return beats, ports


def iq_word(i_value, q_value):
    return ((int(q_value) & 0xFFFF) << 16) | (int(i_value) & 0xFFFF)


def with_antenna(beats, position, antenna):
    tdata, tuser, tlast = beats[position]
    out = list(beats)
    out[position] = (tdata, (tuser & ~ANT_MASK) | antenna, tlast)
    return out


# Top-level script of the dual cases

class DualScript(Script):
    """A model-checked script whose packets state the status and flags their records must carry."""

    def __init__(self, name):
        super().__init__(name)
        self.ctx_monitor = True
        self.generator = rng("top_dual", name)
        self.tags = tag_pool(self.generator, 48)
        self.next_tag = 0
        self.timestamp = 3000
        self.intent = []
        self.notes = []
        self.check_counters = False

    def new_tag(self):
        tag = self.tags[self.next_tag % len(self.tags)]
        self.next_tag += 1
        return tag

    def note(self, text):
        self.cmds.append("note  " + text)

    def load_commit_image(self, bank_index, image):
        """Load an image of either size, check the beats the loader read, and commit it."""
        address = IMAGE_BASE + IMAGE_STRIDE * self.images
        self.images += 1
        for offset in range(0, len(image), BEAT_BYTES):
            self.mem[address + offset] = int.from_bytes(image[offset:offset + BEAT_BYTES], "little")
        self.cmds.append("read_beats_clear")
        self.write("LOAD_ADDR_LO", address & 0xFFFFFFF8)
        self.write("LOAD_ADDR_HI", address >> 32)
        self.write("LOAD_CTRL", 2 | bank_index)
        shift = 4 * bank_index
        self.cmds.append("poll %03x %x %x 200000" % (REG["BANK_STATUS"], 2 << shift, 7 << shift))
        self.cmds.append("read_beats_check %d" % image_beats(image))
        self.write("COMMIT", bank_index)
        self.cmds.append("poll %03x %x %x 200000" % (REG["BANK_STATUS"], 0x100 | (bank_index << 9), 0x700))
        if not self.engine.load(bank_index, image):
            raise RuntimeError("the model refuses a bank image of %d bytes" % len(image))
        if not self.engine.commit(bank_index):
            raise RuntimeError("the model refuses the commit of bank %d" % bank_index)
        self.active = bank_index

    def commit_next(self, image):
        """Load the other bank once its jobs are gone and commit it."""
        self.wait_records()
        index = 1 - self.active
        self.cmds.append("poll %03x 0 %x 200000" % (REG["BANK_STATUS"], 7 << (4 * index)))
        self.load_commit_image(index, image)

    def start(self, image):
        self.setup()
        self.active = None
        self.load_commit_image(0, image)
        self.enable()

    def send_packet(self, beats, status, flags=None, gap=0):
        """Queue a packet whose record must carry ``status`` (a name or a tuple of names)."""
        self.intent.append((status, flags or {}))
        self.packet(beats, gap)

    def draw(self, wiring, paths, status, tag=None, flags=None, gap=0, **options):
        self.timestamp += 1500
        options.setdefault("snr_db", float(self.generator.uniform(15, 30)))
        beats, ports = synthesize(self.generator, wiring, paths, self.new_tag() if tag is None else tag,
                                  self.timestamp, **options)
        self.send_packet(beats, status, flags, gap)
        return beats, ports

    def send(self):
        self.cmds.append("send %d" % len(self.entries))

    def wait_records(self):
        self.cmds.append("wait_records %d" % len(self.entries))

    def files(self, out_dir, **options):
        super().files(out_dir, **options)
        if self.check_counters:
            with open(os.path.join(out_dir, "expect.txt"), "a") as handle:
                handle.write("check_counters 1\n")
        check_intent(self)


def check_intent(script):
    """Every model record carries its intended status and flags."""
    if len(script.intent) != len(script.records):
        raise RuntimeError("%d packets with an intended status, %d records" % (len(script.intent),
                                                                               len(script.records)))
    tally = {}
    for number, ((status, flags), record) in enumerate(zip(script.intent, script.records)):
        got = (record[0] >> 16) & 0xFF
        allowed = status if isinstance(status, tuple) else (status,)
        if got not in [ST[name] for name in allowed]:
            raise RuntimeError("%s packet %d: the model record has %s, the case needs %s" % (
                script.name, number, NAMES.get(got, hex(got)), " or ".join(allowed)))
        for name, bit in (("dual", DUAL_BIT), ("ref_outside", REF_OUTSIDE_BIT), ("restart", RESTART_BIT)):
            if name in flags and bool(record[0] & bit) != bool(flags[name]):
                raise RuntimeError("%s packet %d: the model record has %s %d, the case needs %d" % (
                    script.name, number, name.upper(), bool(record[0] & bit), flags[name]))
        if (got in NO_ESTIMATE or got == ST["ST_ABORTED"]) and record[0] & REF_OUTSIDE_BIT:
            raise RuntimeError("%s packet %d: the model sets REF_OUTSIDE in a record that drift did not estimate"
                               % (script.name, number))
        key = NAMES.get(got, hex(got))
        tally[key] = tally.get(key, 0) + 1
    dual = sum(1 for record in script.records if record[0] & DUAL_BIT)
    outside = sum(1 for record in script.records if record[0] & REF_OUTSIDE_BIT)
    print("%s: model records %s; %d with DUAL, %d with REF_OUTSIDE" % (
        script.name, ", ".join("%s %d" % item for item in sorted(tally.items())), dual, outside), flush=True)
    for text in script.notes:
        print("%s: %s" % (script.name, text), flush=True)


def one_path(generator, ref_pol=None, share_min=REF_SHARE_MIN, el_range=(0.0, 80.0)):
    scenario = control.scenario_module()
    el, az = scenario.random_direction(generator, el_range)
    return [Path(el, az, random_jones(generator, ref_pol, share_min))]


# Cases

def dual_single_packet(script):
    wiring = Wiring(script.generator, dual=True)
    script.start(bank_image(wiring))
    script.draw(wiring, one_path(script.generator, wiring.ref_port[1]), "ST_OK", flags={"dual": 1, "restart": 1},
                cte_len=20, slot_us=1, snr_db=25.0)
    script.send()
    script.wait_records()


BURST_PACKETS = 4
STREAM_PACKETS = 12
STREAM_TAGS = 5
STREAM_GAP = 3000
HOLD_WINDOW = 180
HOLD_LIMIT = 200
# A packet of a burst from idle waits for its grant while two jobs ahead of it have not reached
# the Jacobi array, so only the first two are sure to be granted at once
GRANT_FREE = 2


def dual_map_stream(script, order):
    """Four packets back to back from idle, then a steady stream of repeated tags.

    The burst fills the job table without overfilling it, so every refused
    beat must lie in the drift hold. The stream leaves 3,000 cycles after
    each packet, more than a solve takes, so no beat may be refused at all.
    """
    wiring = Wiring(script.generator, dual=True, order=order)

    # Switch the reference port inside a working band where the order is fixed
    if wiring.fixed is not None:
        inside = [p0 for low, high in working_bands()[(1, 1)] for p0 in range(low, high + 1)]
        wiring = wiring.with_reference(wiring.fixed[inside[int(script.generator.integers(len(inside)))]])
    script.start(bank_image(wiring))
    tags = [script.new_tag() for _ in range(STREAM_TAGS)]

    def tag():
        return tags[int(script.generator.integers(STREAM_TAGS))]

    # Burst from idle
    script.note("%d packets back to back, %s order" % (BURST_PACKETS, order))
    script.cmds.append("stalls_clear")
    first = len(script.beats)
    for _ in range(BURST_PACKETS):
        script.draw(wiring, one_path(script.generator, wiring.ref_port[1]), SOLVED, flags={"dual": 1}, tag=tag(),
                    cte_len=20, slot_us=1)
    script.send()
    script.cmds.append("wait_sent %d" % len(script.entries))
    script.cmds.append("hold_check %d %d %d %d" % (len(script.beats) - first, HOLD_WINDOW, HOLD_LIMIT, GRANT_FREE))
    script.wait_records()

    # Steady stream
    script.note("%d packets %d cycles apart, lengths 10 to 20, %s order" % (STREAM_PACKETS, STREAM_GAP, order))
    script.cmds.append("stalls_clear")
    first = len(script.beats)
    for _ in range(STREAM_PACKETS):
        script.draw(wiring, one_path(script.generator, wiring.ref_port[1]), SOLVED, flags={"dual": 1}, tag=tag(),
                    cte_len=int(script.generator.integers(10, 21)), slot_us=1, gap=STREAM_GAP)
    script.send()
    script.cmds.append("wait_sent %d" % len(script.entries))
    script.cmds.append("stalls_check %d" % (len(script.beats) - first))
    script.wait_records()


def noise_reference(script, wiring, paths, tag=None, **options):
    """Draw a packet whose reference port sees no signal until its noise fails the coherence limit.

    Noise alone reaches the limit over eight samples in about one draw in
    ten, so draws are repeated, as the coherence error case of the release
    1.0 tests does.
    """
    limit = script.engine.param["coherence_min"]
    options.setdefault("snr_db", 25.0)
    for attempt in range(20):
        script.timestamp += 1500
        beats, _ = synthesize(script.generator, wiring, paths, script.new_tag() if tag is None else tag,
                              script.timestamp, **options)
        value, power = coherence_ratio(beats)
        if value < limit * power:
            if attempt:
                script.notes.append("a noise reference took %d draws to fail the coherence limit" % (attempt + 1))
            return beats
    raise RuntimeError("no draw of a noise reference fails the coherence limit")


def dual_pure_pol1(script):
    scenario = control.scenario_module()
    wiring = Wiring(script.generator, dual=True, order="random", ref_pol=0)
    script.start(bank_image(wiring))
    tag = script.new_tag()

    # Reference on polarization 0: no signal reaches it
    script.note("pure polarization 1, reference port on polarization 0")
    for _ in range(4):
        el, az = scenario.random_direction(script.generator, (10.0, 70.0))
        beats = noise_reference(script, wiring, [Path(el, az, [0.0, 1.0])], tag=tag)
        script.send_packet(beats, "ST_ERR_COHERE", {"dual": 1})
    script.draw(wiring, one_path(script.generator, 0), "ST_OK", tag=tag, flags={"dual": 1, "restart": 1}, snr_db=25.0)
    script.send()

    # Same source, reference moved to a polarization 1 port, so the polarization 0 snapshots carry noise only
    script.note("pure polarization 1, reference port on polarization 1")
    moved = wiring.with_reference((int(script.generator.integers(N_ELEM)), 1))
    script.commit_next(bank_image(moved))
    for number in range(6):
        el, az = scenario.random_direction(script.generator, (10.0, 70.0))
        script.draw(moved, [Path(el, az, [0.0, 1.0])], SOLVED, tag=tag,
                    flags={"dual": 1, "restart": int(number == 0)}, snr_db=float(script.generator.uniform(10, 30)))
    script.send()
    script.wait_records()


def dual_orthogonal_ref(script):
    """Each tag solves, then sends a packet orthogonal to the reference port, then one between the feeds.

    The orthogonal packet leaves the context untouched, so the tag's next
    packet merges as if it had not come, and a fresh tag's restarts.
    """
    scenario = control.scenario_module()
    wiring = Wiring(script.generator, dual=True, order="alternate", ref_pol=0)
    script.start(bank_image(wiring))
    for number in range(4):
        tag = script.new_tag()
        el, az = scenario.random_direction(script.generator, (10.0, 70.0))
        if number % 2:
            script.draw(wiring, [Path(el, az, [1.0, 0.0])], "ST_OK", tag=tag, flags={"dual": 1, "restart": 1},
                        snr_db=30.0)
        beats = noise_reference(script, wiring, [Path(el, az, [0.0, 1.0])], tag=tag, snr_db=30.0)
        script.send_packet(beats, "ST_ERR_COHERE", {"dual": 1})
        between = np.array([1.0, np.exp(2j * math.pi * script.generator.random())]) / math.sqrt(2.0)
        script.draw(wiring, [Path(el, az, between)], "ST_OK", tag=tag,
                    flags={"dual": 1, "restart": int(number % 2 == 0)}, snr_db=30.0)
    script.send()
    script.wait_records()


def dual_coherent_smooth(script):
    scenario = control.scenario_module()
    wiring = Wiring(script.generator, dual=True, order="random")
    image = bank_image(wiring, sweeps=8, fov=30, smooth=True)
    script.start(image)
    for number in range(8):
        base_el = float(script.generator.uniform(15.0, 50.0))
        base_az = float(script.generator.uniform(0.0, 360.0))
        first = random_jones(script.generator, wiring.ref_port[1], REF_SHARE_MIN)
        second = poincare_turn(first, 90.0 if number % 2 == 0 else 0.0)
        paths = [Path(base_el, base_az, first), Path(base_el + 12.0, (base_az + 40.0) % 360.0, second)]
        script.draw(wiring, paths, SOLVED, flags={"dual": 1}, snr_db=20.0, cte_len=20)
    script.send()
    script.wait_records()

    # Refuse a model that gives the same records with SMOOTH clear
    plain = bytearray(image)
    plain[P("IMG_SMOOTH_BIT") // 8] &= ~(1 << (P("IMG_SMOOTH_BIT") % 8))
    script.smooth_check = bytes(plain)


def smoothing_differs(script):
    from . import top
    engine = top.Engine()
    engine.set_param(**{key: value for key, value in script.engine.param.items()})
    engine.load(0, script.smooth_check)
    engine.commit(0)
    plain = []
    for beats in packets_of(script):
        plain.append(engine.packet(beats))
    return any(got is not None and want is not None and got[3:7] != want[3:7]
               for got, want in zip(plain, script.records))


def packets_of(script):
    packets, current = [], []
    for tdata, tuser, tlast, _ in script.beats:
        current.append((tdata, tuser, tlast))
        if tlast:
            packets.append(current)
            current = []
    return packets


def dual_errors(script):
    """Every dual packet fault, each followed by a good packet of its tag."""
    wiring = Wiring(script.generator, dual=True, order="shuffled")
    script.start(bank_image(wiring))
    script.check_counters = True

    def path():
        return one_path(script.generator, wiring.ref_port[1])

    def faulty(status, change, tag, **options):
        script.timestamp += 1500
        options.setdefault("snr_db", 25.0)
        beats, ports = synthesize(script.generator, wiring, path(), tag, script.timestamp, **options)
        script.send_packet(change(beats, ports), status, {"dual": 1})

    def good(tag):
        script.draw(wiring, path(), "ST_OK", tag=tag, flags={"dual": 1}, snr_db=25.0)

    # Port repeated in a whole sweep and in the trailing partial sweep
    for position, cte_len, label in ((5, 20, "first sweep"), (SWEEP_DUAL + 31, 20, "second sweep"),
                                     (2 * SWEEP_DUAL + 6, 20, "trailing sweep at W = 2"),
                                     (SWEEP_DUAL + 3, 12, "trailing sweep at W = 1")):
        script.note("port repeated in the %s" % label)
        tag = script.new_tag()
        start = (position // SWEEP_DUAL) * SWEEP_DUAL

        def repeat(beats, ports, position=position, start=start):
            return with_antenna(beats, 3 + N_REF + position, wiring.antenna[ports[start + 1]])
        faulty("ST_ERR_ANTENNA", repeat, tag, cte_len=cte_len)
        good(tag)

    # Dual packets too short for one sweep
    for cte_len, slot_us in ((9, 1), (17, 2), (6, 1)):
        script.note("dual packet of length %d with %d us slots, below one sweep" % (cte_len, slot_us))
        tag = script.new_tag()
        faulty("ST_ERR_LENGTH", lambda beats, ports: beats, tag, cte_len=cte_len, slot_us=slot_us)
        good(tag)

    # Reference beat on the other feed of the reference element
    script.note("a reference beat on the other feed of the reference element")
    tag = script.new_tag()
    other_feed = wiring.antenna[(wiring.ref_port[0], 1 - wiring.ref_port[1])]
    position = 3 + int(script.generator.integers(N_REF))
    faulty("ST_ERR_ANTENNA", lambda beats, ports: with_antenna(beats, position, other_feed), tag)
    good(tag)

    # Saturated trailing beat: drift reads the trailing beats only at W = 1
    for cte_len, status in ((12, "ST_ERR_SAT"), (20, SOLVED)):
        script.note("saturated trailing beat, length %d" % cte_len)
        tag = script.new_tag()
        n_sw = control.scenario_module().switched_count(cte_len, 1)
        position = 3 + N_REF + n_sw - 2

        def saturate(beats, ports, position=position):
            out = list(beats)
            tdata, tuser, tlast = out[position]
            out[position] = ((tdata & 0xFFFF0000) | 0x7FFF, tuser, tlast)
            return out
        faulty(status, saturate, tag, cte_len=cte_len)
        good(tag)
    script.send()

    # A bank with one index unmapped, so one port is never reached
    script.note("a dual bank with one antenna index unmapped")
    missing = [index for index in range(N_ANT) if index != wiring.ref_ant][int(script.generator.integers(N_ANT - 1))]
    script.commit_next(bank_image(wiring.without(missing)))
    tag = script.new_tag()
    faulty("ST_ERR_ANTENNA", lambda beats, ports: beats, tag)
    script.send()
    script.commit_next(bank_image(wiring))
    good(tag)
    good(tag)
    script.send()
    script.wait_records()


def dual_short_burst(script):
    """Four of the shortest dual packets at a time, the latency case of the dual mode.

    Short packets end soon after the grant, so the fourth job's latency holds
    three solves ahead of it almost whole. Smoothing, eight sweeps and the
    full field of view make each solve as long as a bank allows.
    """
    wiring = Wiring(script.generator, dual=True, order="shuffled")
    script.start(bank_image(wiring, sweeps=8, fov=30, smooth=True))
    for cte_len, slot_us in ((10, 1), (18, 2), (10, 1)):
        script.note("four dual packets of length %d with %d us slots back to back" % (cte_len, slot_us))
        script.cmds.append("stalls_clear")
        first = len(script.beats)
        for _ in range(BURST_PACKETS):
            script.draw(wiring, one_path(script.generator, wiring.ref_port[1]), SOLVED, flags={"dual": 1},
                        cte_len=cte_len, slot_us=slot_us)
        script.send()
        script.cmds.append("wait_sent %d" % len(script.entries))
        script.cmds.append("hold_check %d %d %d %d" % (len(script.beats) - first, HOLD_WINDOW, HOLD_LIMIT, GRANT_FREE))
        script.wait_records()


# Release 1.0 image in a single bank

RELEASE10_FILE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tests", "cases",
                              "single_image_release10.hex")
RELEASE10_SHAPES = [(20, 1), (20, 1), (12, 1), (16, 2), (20, 2), (8, 1), (6, 1), (14, 2), (20, 1), (10, 1),
                    (18, 1), (20, 2)]


def release10_script(name):
    """Single-bank packets of release 1.0 shapes; those of one snapshot take the new trailing pairs."""
    script = DualScript(name)
    wiring = Wiring(script.generator, dual=False, order="element")
    image = bank_image(wiring)
    if len(image) != P("IMG_BYTES"):
        raise RuntimeError("a release 1.0 image must be %d bytes" % P("IMG_BYTES"))
    script.start(image)
    tags = [script.new_tag() for _ in range(4)]
    scenario = control.scenario_module()
    # Keep one-snapshot packets on a tag of their own, because their records change and so would a merge
    for number, (cte_len, slot_us) in enumerate(RELEASE10_SHAPES):
        el, az = scenario.random_direction(script.generator, (0.0, 80.0))
        whole = scenario.switched_count(cte_len, slot_us) >= 2 * SWEEP_SINGLE
        script.draw(wiring, [Path(el, az, [1.0, 0.0])], SOLVED, tag=tags[number % 3] if whole else tags[3],
                    flags={"dual": 0}, cte_len=cte_len, slot_us=slot_us)
    script.send()
    script.wait_records()
    return script


def release10_whole_sweeps(script):
    """Packet numbers with two snapshots or more, whose records release 1.1 keeps."""
    scenario = control.scenario_module()
    return [number for number, (cte_len, slot_us) in enumerate(RELEASE10_SHAPES)
            if scenario.switched_count(cte_len, slot_us) >= 2 * SWEEP_SINGLE]


def read_release10(seed):
    if not os.path.exists(RELEASE10_FILE):
        raise RuntimeError("missing %s" % RELEASE10_FILE)
    records = {}
    with open(RELEASE10_FILE) as handle:
        for line in handle:
            items = line.split("#", 1)[0].split()
            if not items:
                continue
            if items[0] != seed:
                continue
            records[int(items[1])] = [int(word, 16) for word in items[2:]]
    if not records:
        raise RuntimeError("%s holds no release 1.0 records for seed %s" % (RELEASE10_FILE, seed))
    return records


def check_release10(script, seed):
    """Records of packets of two snapshots or more equal release 1.0's, apart from the new REF_OUTSIDE flag.

    A record whose source count the spread limit lowered differs from release
    1.0 by design and is left out.
    """
    golden = read_release10(seed)
    limited = {job["desc"]["seq"] for job in script.engine.trace if job.get("spread_limited")}
    whole = release10_whole_sweeps(script)
    numbers = [number for number in whole if script.records[number][0] & 0xFFFF not in limited]
    for number in numbers:
        if number not in golden:
            raise RuntimeError("no release 1.0 record of packet %d" % number)
        got = list(script.records[number])
        got[0] &= ~REF_OUTSIDE_BIT
        if got != golden[number]:
            for beat, (new, old) in enumerate(zip(got, golden[number])):
                if new != old:
                    print("%s: packet %d beat %d is %016x, release 1.0 %016x" % (script.name, number, beat, new,
                                                                                 old))
            raise RuntimeError("packet %d of two snapshots or more differs from release 1.0" % number)
    changed = [number for number in range(len(RELEASE10_SHAPES)) if number not in whole
               and number in golden and script.records[number] != golden[number]]
    print("%s: %d records of two snapshots or more equal release 1.0 and %d are left out for the spread limit; "
          "%d of the %d one-snapshot records changed"
          % (script.name, len(numbers), len(whole) - len(numbers), len(changed), len(RELEASE10_SHAPES) - len(whole)),
          flush=True)


def release10_lines(seed, out_dir):
    """Lines of the release 1.0 record file for one seed: seed, packet number and eight record words."""
    script = release10_script("single_image_release10_" + seed)
    script.files(out_dir)
    return ["%s %d %s" % (seed, number, " ".join("%016x" % word for word in record))
            for number, record in enumerate(script.records)]


# Commits between single and dual banks under traffic

class ModeBank:
    """A single or dual bank of the replayed commit case."""

    def __init__(self, name, index, dual, smooth=False):
        generator = rng("top_dual_bank", name, index)
        order = ["blocks", "alternate", "random", "shuffled"][int(generator.integers(4))] if dual else "element"
        self.wiring = Wiring(generator, dual=dual, order=order, stray_pol=not dual)
        self.sweeps = int(generator.integers(4, 9))
        self.fov = int(generator.integers(1, 31))
        self.pitch = 1.0 if smooth else float(generator.choice([1.0, 0.96, 1.04]))
        self.smooth = bool(smooth)
        self.dual = bool(dual)
        self.image = bank_image(self.wiring, self.sweeps, self.fov, self.smooth, self.pitch)

    def describe(self):
        return "sweeps %d, fov %d, pitch %.2f, ref antenna %d, smooth %d, dual %d, order %s" % (
            self.sweeps, self.fov, self.pitch, self.wiring.ref_ant, self.smooth, self.dual, self.wiring.order_kind)


class ModePlan(Plan):
    """The replayed plan with images 16 KB apart, the latency of every record and the beats of every load checked."""

    def setup(self, param=None):
        super().setup(param)
        self.segments[-1]["ring_log2"] = self.ring_log2

    def start_load(self, index, bank):
        self.cmds.append("read_beats_clear")
        self.loading = image_beats(bank.image)
        return super().start_load(index, bank)

    def check_load(self):
        self.cmds.append("read_beats_check %d" % self.loading)

    def wait_ready(self, index):
        super().wait_ready(index)
        self.check_load()

    def wait_epoch(self):
        super().wait_epoch()
        self.check_load()

    def place(self, bank):
        address = IMAGE_BASE + IMAGE_STRIDE * self.images
        self.images += 1
        for offset in range(0, len(bank.image), BEAT_BYTES):
            self.mem[address + offset] = int.from_bytes(bank.image[offset:offset + BEAT_BYTES], "little")
        return address

    def mode_packet(self, bank, tag):
        cte_len, slot_us = [(12, 1), (16, 1), (20, 1), (20, 1), (20, 2)][int(self.generator.integers(5))]
        paths = one_path(self.generator, bank.wiring.ref_port[1] if bank.dual else 0)
        beats, _ = synthesize(self.generator, bank.wiring, paths, tag, self.timestamp, cte_len=cte_len,
                              slot_us=slot_us, snr_db=float(self.generator.uniform(12, 30)))
        self.timestamp += 1500
        self.packet(beats)


def epoch_commits_dual(plan, commits=50):
    kinds = ["ready_after_tlast", "ready_mid_packet", "during_load", "load_mid_packet"]
    tags = tag_pool(plan.generator, 8)
    plan.setup()
    bank = ModeBank(plan.name, 1, dual=False)
    plan.first_bank(bank)
    plan.note(" epoch 1: " + bank.describe())
    plan.enable()
    for epoch in range(2, commits + 1):
        # Release this epoch's batch
        for _ in range(int(plan.generator.integers(2, 5))):
            plan.mode_packet(bank, tags[int(plan.generator.integers(len(tags)))])
        plan.send()
        last = plan.packets

        # Commit a bank of the other mode at a moment of the drawn kind
        index = 1 - plan.active
        dual = epoch % 2 == 0
        bank = ModeBank(plan.name, epoch, dual=dual, smooth=epoch % 6 == 0)
        kind = kinds[int(plan.generator.integers(len(kinds)))]
        plan.note(" epoch %d by %s: %s" % (epoch, kind, bank.describe()))
        plan.wait_free(index)
        commit_by_kind(plan, kind, index, last, bank)

    # Send the last epoch's traffic
    for _ in range(3):
        plan.mode_packet(bank, tags[int(plan.generator.integers(len(tags)))])
    plan.send()


# Working bands of the drift specification

def working_bands():
    """{(dual, slot_us): [(first p0, last p0), ...]}, the working bands of the drift unit specification.

    The table is copied here rather than read from the drift model, so that
    the model's REF_OUTSIDE is checked against the specification.
    """
    return {(0, 1): [(0, 11)], (0, 2): [(1, 5), (8, 11)], (1, 1): [(2, 11), (16, 24)], (1, 2): []}


def dual_band_edges(script):
    """The reference port at the first and last position of every band and one position outside it.

    A mode and slot length without a band gets its first and last positions,
    both outside.
    """
    scenario = control.scenario_module()
    bands = working_bands()
    for number, dual in enumerate((1, 0)):
        wiring = Wiring(script.generator, dual=dual, order="random" if dual else "element")
        if number == 0:
            script.start(bank_image(wiring))
        else:
            script.send()
            script.commit_next(bank_image(wiring))
        for slot_us in (1, 2):
            places = []
            for low, high in bands[(dual, slot_us)]:
                places += [low, low - 1, high, high + 1]
            if not bands[(dual, slot_us)]:
                places = [0, wiring.sweep - 1]
            for p0 in sorted({place for place in places if 0 <= place < wiring.sweep}):
                outside = int(not any(low <= p0 <= high for low, high in bands[(dual, slot_us)]))
                script.note("%s bank, %d us slots, reference port at position %d, %s the bands" % (
                    "dual" if dual else "single", slot_us, p0, "outside" if outside else "inside"))
                ports = placed_ports(script.generator, wiring, scenario.switched_count(20, slot_us), p0)
                paths = one_path(script.generator, wiring.ref_port[1]) if dual else [
                    Path(*scenario.random_direction(script.generator, (0.0, 80.0)), [1.0, 0.0])]
                script.draw(wiring, paths, SOLVED, flags={"dual": dual, "ref_outside": outside}, cte_len=20,
                            slot_us=slot_us, snr_db=28.0, ports=ports)
    script.send()
    script.wait_records()


def placed_ports(generator, wiring, n_sw, p0):
    """A port order, one permutation repeated every sweep, with the reference port at position p0."""
    ports = [(elem, pol) for pol in range(2 if wiring.dual else 1) for elem in range(N_ELEM)]
    order = [ports[int(k)] for k in generator.permutation(len(ports))]
    order.remove(wiring.ref_port)
    order.insert(p0, wiring.ref_port)
    return (order * (n_sw // len(order) + 1))[:n_sw]


def write(case, out_dir, seed):
    name = case + "_" + str(seed)
    if case == "epoch_commits_dual":
        plan = ModePlan(name)
        epoch_commits_dual(plan)
        plan.files(out_dir, mem_ready=60, stream_ready=90)
        return
    if case == "single_image_release10":
        script = release10_script(name)
        script.files(out_dir)
        check_release10(script, str(seed))
        return
    script = DualScript(name)
    script.max_latency = 14000
    if case == "dual_single_packet":
        dual_single_packet(script)
    elif case.startswith("dual_map_"):
        dual_map_stream(script, {"blocks": "blocks", "alternate": "alternate", "random": "shuffled"}[case[9:]])
    elif case == "dual_pure_pol1":
        dual_pure_pol1(script)
    elif case == "dual_orthogonal_ref":
        dual_orthogonal_ref(script)
    elif case == "dual_coherent_smooth":
        dual_coherent_smooth(script)
    elif case == "dual_band_edges":
        dual_band_edges(script)
    elif case == "dual_errors":
        dual_errors(script)
    elif case == "dual_short_burst":
        dual_short_burst(script)
    else:
        raise KeyError(case)
    script.files(out_dir, mem_ready=90 if case.startswith("dual_map_") else 80)
    if case == "dual_coherent_smooth" and not smoothing_differs(script):
        raise RuntimeError("the model gives the same peaks with SMOOTH clear, so it has no dual smoothing mode "
                           "to check against")
