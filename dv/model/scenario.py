"""CTE scenario generator"""

import math
import os
import sys
from dataclasses import dataclass, field

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from sdw_model import rng as named_rng  # noqa: E402

# Array and radio constants
N_ELEM = 16
N_HALF = 8
N_REF = 8
N_ANT = 32
N_POL = 2
N_PORT = N_POL * N_ELEM
F_REF_MHZ = 2480.0
TONE_TURNS_PER_US = 0.25
DUAL_BIT = 25
MAP_POL_BIT = 4
IMAGE_BYTES = 0x1100
DUAL_IMAGE_BYTES = 0x2100
CAL1_OFFSET = 0x1100
IQ_MAX = 32767
IQ_MIN = -32768

# Fixed-point formats of the bank tables (sdw_pkg)
POS_FRAC = 12
SCALE_FRAC = 14
CAL_FRAC = 14
CAL_W = 16

# TUSER and header layout (sdw_pkg)
TUSER_REF_BIT = 5
TUSER_SW_BIT = 6
TUSER_HDR_BIT = 7
HDR1_CHAN_LSB = 16
HDR1_LEN_LSB = 22
HDR1_SLOT_BIT = 27


def element_positions():
    """Return X, Y of the 16 elements in half-wavelengths at F_REF_MHZ."""
    index = np.arange(N_ELEM)
    return (index % 4) - 1.5, (index // 4) - 1.5


def channel_mhz(channel):
    """RF channel index to frequency: 2402 + 2 * channel MHz."""
    return 2402.0 + 2.0 * channel


def channel_scale(channel):
    return channel_mhz(channel) / F_REF_MHZ


def switched_count(cte_len, slot_us):
    return (8 * cte_len - 12) // (2 * slot_us)


def switched_time_us(n, slot_us):
    return 8.0 + (2 * np.asarray(n) + 1) * slot_us


def direction_uv(el_deg, az_deg):
    el = np.radians(el_deg)
    az = np.radians(az_deg)
    return np.sin(el) * np.cos(az), np.sin(el) * np.sin(az)


def steering(el_deg, az_deg, scale, pos_x=None, pos_y=None):
    """Complex steering vector of all 16 elements, exp(+j psi)."""
    if pos_x is None:
        pos_x, pos_y = element_positions()
    u, v = direction_uv(el_deg, az_deg)
    psi = math.pi * scale * (np.asarray(pos_x) * u + np.asarray(pos_y) * v)
    return np.exp(1j * psi)


def to_fixed(value, frac, bits):
    """Round to a signed fixed-point integer and saturate to the width."""
    word = int(np.round(value * (1 << frac)))
    return max(-(1 << (bits - 1)), min((1 << (bits - 1)) - 1, word))


@dataclass
class Source:
    """A path; ``jones`` is its unit Jones vector (h0, h1) on the two feeds of a dual array."""
    el: float
    az: float
    power: float = 1.0
    jones: tuple = None


@dataclass
class Cte:
    """One packet: inputs to the engine and the truth behind them."""
    sources: list
    channel: int
    cte_len: int
    slot_us: int
    dev_addr: int
    timestamp: int
    snr_db: float
    step: float
    phase0: float
    amplitude: float
    gain: np.ndarray
    error: np.ndarray
    cal: np.ndarray
    cal_words: np.ndarray
    ant_of_elem: np.ndarray
    ref_ant: int
    pattern: np.ndarray
    reference: np.ndarray
    switched: np.ndarray
    switched_elem: np.ndarray
    saturated: bool
    coherent: bool
    beats: list = field(default_factory=list)
    dual: bool = False
    ant_of_port: np.ndarray = None
    ref_port: int = None
    switched_port: np.ndarray = None
    cal_words_pol1: np.ndarray = None

    @property
    def scale(self):
        return channel_scale(self.channel)

    @property
    def n_switched(self):
        return len(self.switched)

    @property
    def n_snap(self):
        if self.dual:
            return 2 * (self.n_switched // N_PORT)
        return min(4, self.n_switched // N_ELEM)

    @property
    def ref_position(self):
        """p0: the reference port's place in the sweep."""
        period = N_PORT if self.dual else N_ELEM
        ports = self.switched_port if self.dual else self.switched_elem
        return int(np.nonzero(ports[:period] == (self.ref_port if self.dual else self.ref_elem))[0][0])

    @property
    def ref_elem(self):
        if self.dual:
            return self.ref_port % N_ELEM
        return int(np.nonzero(self.ant_of_elem == self.ref_ant)[0][0])

    def ref_share(self):
        """Share of the source power that the reference feed receives (first source)."""
        jones = self.sources[0].jones
        if not self.dual or jones is None:
            return 1.0
        return float(abs(jones[self.ref_port // N_ELEM]) ** 2)

    def switched_times(self):
        return switched_time_us(np.arange(self.n_switched), self.slot_us)


def make_error(generator, gain_sigma=0.1, phase_deg=30.0, delay_ns=0.2):
    """Return per-channel, per-element complex errors (64 x 16)."""
    gain = np.clip(1.0 + gain_sigma * generator.standard_normal(N_ELEM), 0.75, 1.3)
    phase = np.radians(generator.uniform(-phase_deg, phase_deg, N_ELEM))
    delay = generator.uniform(-delay_ns, delay_ns, N_ELEM) * 1e-3
    table = np.empty((64, N_ELEM), dtype=complex)
    for channel in range(64):
        offset = 2.0 * math.pi * (channel_mhz(channel) - F_REF_MHZ) * delay
        table[channel] = gain * np.exp(1j * (phase + offset))
    return table


def calibration_words(error):
    """Q2.14 inverse of the element errors: (64, 16, 2) array of (i, q)."""
    inverse = 1.0 / error
    words = np.empty(error.shape + (2,), dtype=np.int64)
    for index in np.ndindex(error.shape):
        words[index + (0,)] = to_fixed(inverse[index].real, CAL_FRAC, CAL_W)
        words[index + (1,)] = to_fixed(inverse[index].imag, CAL_FRAC, CAL_W)
    return words


def make_switching_map(generator):
    """Return ant_of_elem (16 antenna indices) and the reference antenna."""
    antennas = generator.permutation(N_ANT)[:N_ELEM]
    ref_ant = int(antennas[generator.integers(N_ELEM)])
    return antennas.astype(np.int64), ref_ant


def bank_map(ant_of_elem):
    """Switching map as 32 (valid, elem) entries indexed by antenna."""
    table = [(0, 0)] * N_ANT
    for elem, antenna in enumerate(ant_of_elem):
        table[int(antenna)] = (1, elem)
    return table


def geometry_words(pos_x=None, pos_y=None):
    """Positions of elements 0 to 7 in Q4.12 half-wavelengths."""
    if pos_x is None:
        pos_x, pos_y = element_positions()
    return ([to_fixed(pos_x[k], POS_FRAC, 16) for k in range(N_HALF)],
            [to_fixed(pos_y[k], POS_FRAC, 16) for k in range(N_HALF)])


def scale_words():
    """Channel wavelength scale in Q2.14 for the 64 channel indices."""
    return [to_fixed(channel_scale(channel), SCALE_FRAC, 16) for channel in range(64)]


def make_cte(generator, sources, channel=None, cte_len=20, slot_us=1, snr_db=20.0,
             step=None, offset_range=0.1, amplitude=8000.0, coherent=False, error=None,
             switching=None, dev_addr=None, timestamp=None, noiseless=False, pattern=None, path_phases=None,
             scale=None):
    """Draw one packet.

    ``sources`` is a list of Source.  Unset fields are drawn from
    ``generator``: the channel (0 to 39), the offset step (tone plus a uniform
    carrier offset within +-offset_range turns per us), the element errors
    and the switching map.  ``scale`` replaces the channel's wavelength scale
    in the steering vectors, for a bank whose scale table differs from
    ``scale_words``.
    """
    if channel is None:
        channel = int(generator.integers(40))
    if step is None:
        step = TONE_TURNS_PER_US + generator.uniform(-offset_range, offset_range)
    if error is None:
        error = make_error(generator)
    if switching is None:
        switching = make_switching_map(generator)
    if dev_addr is None:
        dev_addr = int(generator.integers(1 << 48))
    if timestamp is None:
        timestamp = int(generator.integers(1 << 32))
    ant_of_elem, ref_ant = switching
    if pattern is None:
        pattern = generator.permutation(N_ELEM)
    pattern = np.asarray(pattern, dtype=np.int64)
    phase0 = generator.uniform(0.0, 2.0 * math.pi)
    if scale is None:
        scale = channel_scale(channel)
    n_sw = switched_count(cte_len, slot_us)

    # Source amplitudes and per-snapshot phases
    powers = np.array([source.power for source in sources], dtype=float)
    amps = np.sqrt(powers / powers.max())
    n_groups = n_sw // N_ELEM + 1
    if path_phases is not None:
        coherent = True
        phases = np.tile(np.concatenate([[0.0], np.asarray(path_phases, dtype=float)]), (n_groups, 1))
    elif coherent:
        phases = np.tile(generator.uniform(0, 2 * math.pi, len(sources)), (n_groups, 1))
    else:
        phases = generator.uniform(0, 2 * math.pi, (n_groups, len(sources)))
    phases[:, 0] = 0.0

    # Reference samples on the reference antenna, first source direction
    ref_elem = int(np.nonzero(ant_of_elem == ref_ant)[0][0])
    t_ref = np.arange(N_REF, dtype=float)
    ref_gain = error[channel, ref_elem]
    vectors = [steering(source.el, source.az, scale) for source in sources]
    ref_field = sum(amps[s] * np.exp(1j * phases[0, s]) * vectors[s][ref_elem] for s in range(len(sources)))
    reference = ref_gain * ref_field * np.exp(1j * (phase0 + 2 * math.pi * step * t_ref))

    # Switched samples
    index = np.arange(n_sw)
    switched_elem = pattern[index % N_ELEM]
    t_sw = switched_time_us(index, slot_us)
    group = index // N_ELEM
    signal = np.zeros(n_sw, dtype=complex)
    for s in range(len(sources)):
        signal += amps[s] * np.exp(1j * phases[group, s]) * vectors[s][switched_elem]
    switched = error[channel, switched_elem] * signal * np.exp(1j * (phase0 + 2 * math.pi * step * t_sw))

    # Noise and quantization
    full = np.concatenate([reference, switched]) * amplitude
    if not noiseless:
        sigma = amplitude * 10.0 ** (-snr_db / 20.0) / math.sqrt(2.0)
        full = full + sigma * (generator.standard_normal(full.size) + 1j * generator.standard_normal(full.size))
    i_part = np.round(full.real)
    q_part = np.round(full.imag)
    saturated = bool(np.any(i_part >= IQ_MAX) or np.any(i_part <= IQ_MIN)
                     or np.any(q_part >= IQ_MAX) or np.any(q_part <= IQ_MIN))
    i_part = np.clip(i_part, IQ_MIN, IQ_MAX).astype(np.int64)
    q_part = np.clip(q_part, IQ_MIN, IQ_MAX).astype(np.int64)
    samples = i_part + 1j * q_part

    cte = Cte(sources=list(sources), channel=channel, cte_len=cte_len, slot_us=slot_us, dev_addr=dev_addr,
              timestamp=timestamp, snr_db=snr_db, step=step, phase0=phase0, amplitude=amplitude,
              gain=np.abs(error[channel]), error=error, cal=1.0 / error, cal_words=calibration_words(error),
              ant_of_elem=ant_of_elem, ref_ant=ref_ant, pattern=pattern, reference=samples[:N_REF],
              switched=samples[N_REF:], switched_elem=switched_elem, saturated=saturated, coherent=coherent)
    cte.beats = iq_beats(cte)
    return cte


# Dual-polarized arrays

def random_jones(generator):
    """Unit Jones vector of a polarization uniform on the Poincare sphere.

    The Stokes component s1 is uniform on -1 to 1, so the share of feed 0,
    (1 + s1) / 2, is uniform on 0 to 1.
    """
    s1 = generator.uniform(-1.0, 1.0)
    phase = generator.uniform(0.0, 2.0 * math.pi)
    return (math.sqrt((1.0 + s1) / 2.0), math.sqrt((1.0 - s1) / 2.0) * complex(math.cos(phase), math.sin(phase)))


def jones_from_share(share, phase=0.0):
    """Jones vector with ``share`` of the power on feed 0."""
    return (math.sqrt(share), math.sqrt(1.0 - share) * complex(math.cos(phase), math.sin(phase)))


def make_port_error(generator, gain_sigma=0.1, phase_deg=30.0, delay_ns=0.2):
    """Return per-channel, per-port complex errors (64 x 32), port = 16 * pol + elem."""
    gain = np.clip(1.0 + gain_sigma * generator.standard_normal(N_PORT), 0.75, 1.3)
    phase = np.radians(generator.uniform(-phase_deg, phase_deg, N_PORT))
    delay = generator.uniform(-delay_ns, delay_ns, N_PORT) * 1e-3
    table = np.empty((64, N_PORT), dtype=complex)
    for channel in range(64):
        offset = 2.0 * math.pi * (channel_mhz(channel) - F_REF_MHZ) * delay
        table[channel] = gain * np.exp(1j * (phase + offset))
    return table


SWEEP_ORDERS = ("blocks", "alternating", "random", "balanced")

# Element order of each feed whose switching times have zero first moment along both array axes
# (rows and columns of the 4x4 grid), so a residual offset step adds no linear phase across the array
BALANCED_ELEMENTS = (11, 14, 1, 8, 6, 7, 0, 12, 4, 5, 15, 3, 13, 2, 10, 9)


def sweep_order(kind, generator=None):
    """Ports of one sweep: element blocks (all of polarization 0, then 1), alternating feeds, random, or balanced blocks."""
    if kind == "blocks":
        return np.arange(N_PORT, dtype=np.int64)
    if kind == "alternating":
        return np.array([N_ELEM * (n % 2) + n // 2 for n in range(N_PORT)], dtype=np.int64)
    if kind == "random":
        return generator.permutation(N_PORT).astype(np.int64)
    if kind == "balanced":
        return np.array(list(BALANCED_ELEMENTS) + [N_ELEM + elem for elem in BALANCED_ELEMENTS], dtype=np.int64)
    raise ValueError("unknown sweep order %r" % kind)


def make_dual_switching(generator, order="random", ref_port=None, ref_position=None):
    """Return (ant_of_port, ref_ant, pattern) of a dual bank.

    ``pattern`` is the port order of every sweep.  With ``ref_position`` the
    reference port sits at that place in the sweep: the port already there,
    or ``ref_port`` swapped into it.
    """
    ant_of_port = generator.permutation(N_ANT).astype(np.int64)
    pattern = sweep_order(order, generator)
    if ref_position is not None:
        if ref_port is not None:
            where = int(np.nonzero(pattern == ref_port)[0][0])
            pattern[where], pattern[ref_position] = pattern[ref_position], pattern[where]
        ref_port = int(pattern[ref_position])
    elif ref_port is None:
        ref_port = int(generator.integers(N_PORT))
    return ant_of_port, int(ant_of_port[ref_port]), pattern


def dual_cal_words(error):
    """Q2.14 inverse of the port errors: two (64, 16, 2) tables, polarization 0 then 1."""
    words = calibration_words(error)
    return words[:, :N_ELEM], words[:, N_ELEM:]


def make_dual_cte(generator, sources, channel=None, cte_len=20, slot_us=1, snr_db=20.0, step=None,
                  offset_range=0.1, amplitude=8000.0, coherent=False, error=None, switching=None, dev_addr=None,
                  timestamp=None, noiseless=False, path_phases=None):
    """Draw one packet of a dual-polarized array.

    Like ``make_cte``, with a Jones vector per source (drawn uniform on the
    Poincare sphere when unset), per-port errors (64 x 32) and the switching
    of ``make_dual_switching``.  The SNR counts the whole source power
    against the noise of one port.
    """
    if channel is None:
        channel = int(generator.integers(40))
    if step is None:
        step = TONE_TURNS_PER_US + generator.uniform(-offset_range, offset_range)
    if error is None:
        error = make_port_error(generator)
    if switching is None:
        switching = make_dual_switching(generator)
    if dev_addr is None:
        dev_addr = int(generator.integers(1 << 48))
    if timestamp is None:
        timestamp = int(generator.integers(1 << 32))
    sources = [source if source.jones is not None else
               Source(source.el, source.az, source.power, random_jones(generator)) for source in sources]
    ant_of_port, ref_ant, pattern = switching
    ant_of_port = np.asarray(ant_of_port, dtype=np.int64)
    pattern = np.asarray(pattern, dtype=np.int64)
    ref_port = int(np.nonzero(ant_of_port == ref_ant)[0][0])
    phase0 = generator.uniform(0.0, 2.0 * math.pi)
    scale = channel_scale(channel)
    n_sw = switched_count(cte_len, slot_us)

    # Source amplitudes, feeds and per-sweep phases
    powers = np.array([source.power for source in sources], dtype=float)
    amps = np.sqrt(powers / powers.max())
    feeds = np.array([[complex(value) for value in source.jones] for source in sources])
    feeds /= np.linalg.norm(feeds, axis=1, keepdims=True)
    n_groups = n_sw // N_PORT + 1
    if path_phases is not None:
        coherent = True
        phases = np.tile(np.concatenate([[0.0], np.asarray(path_phases, dtype=float)]), (n_groups, 1))
    elif coherent:
        phases = np.tile(generator.uniform(0, 2 * math.pi, len(sources)), (n_groups, 1))
    else:
        phases = generator.uniform(0, 2 * math.pi, (n_groups, len(sources)))
    phases[:, 0] = 0.0
    vectors = [steering(source.el, source.az, scale) for source in sources]

    # Reference samples on the reference port
    ref_pol, ref_elem = divmod(ref_port, N_ELEM)
    t_ref = np.arange(N_REF, dtype=float)
    ref_field = sum(amps[s] * np.exp(1j * phases[0, s]) * feeds[s, ref_pol] * vectors[s][ref_elem]
                    for s in range(len(sources)))
    reference = error[channel, ref_port] * ref_field * np.exp(1j * (phase0 + 2 * math.pi * step * t_ref))

    # Switched samples
    index = np.arange(n_sw)
    switched_port = pattern[index % N_PORT]
    pol, elem = switched_port // N_ELEM, switched_port % N_ELEM
    t_sw = switched_time_us(index, slot_us)
    group = index // N_PORT
    signal = np.zeros(n_sw, dtype=complex)
    for s in range(len(sources)):
        signal += amps[s] * np.exp(1j * phases[group, s]) * feeds[s, pol] * vectors[s][elem]
    switched = error[channel, switched_port] * signal * np.exp(1j * (phase0 + 2 * math.pi * step * t_sw))

    # Noise and quantization
    full = np.concatenate([reference, switched]) * amplitude
    if not noiseless:
        sigma = amplitude * 10.0 ** (-snr_db / 20.0) / math.sqrt(2.0)
        full = full + sigma * (generator.standard_normal(full.size) + 1j * generator.standard_normal(full.size))
    i_part = np.round(full.real)
    q_part = np.round(full.imag)
    saturated = bool(np.any(i_part >= IQ_MAX) or np.any(i_part <= IQ_MIN)
                     or np.any(q_part >= IQ_MAX) or np.any(q_part <= IQ_MIN))
    i_part = np.clip(i_part, IQ_MIN, IQ_MAX).astype(np.int64)
    q_part = np.clip(q_part, IQ_MIN, IQ_MAX).astype(np.int64)
    samples = i_part + 1j * q_part

    words0, words1 = dual_cal_words(error)
    cte = Cte(sources=list(sources), channel=channel, cte_len=cte_len, slot_us=slot_us, dev_addr=dev_addr,
              timestamp=timestamp, snr_db=snr_db, step=step, phase0=phase0, amplitude=amplitude,
              gain=np.abs(error[channel]), error=error, cal=1.0 / error, cal_words=words0,
              ant_of_elem=ant_of_port[:N_ELEM], ref_ant=ref_ant, pattern=pattern, reference=samples[:N_REF],
              switched=samples[N_REF:], switched_elem=elem, saturated=saturated, coherent=coherent, dual=True,
              ant_of_port=ant_of_port, ref_port=ref_port, switched_port=switched_port, cal_words_pol1=words1)
    cte.beats = iq_beats(cte)
    return cte


def random_dual_cte(name, index=0, n_sources=1, **overrides):
    """Draw the dual packet ``index`` of the scenario named ``name``, as ``random_cte`` does."""
    generator = named_rng("scenario_dual", name, index)
    sources = overrides.pop("sources", None)
    el_range = overrides.pop("el_range", (0.0, 90.0))
    if sources is None:
        sources = []
        for _ in range(n_sources):
            el, az = random_direction(generator, el_range)
            sources.append(Source(el, az, 1.0, random_jones(generator)))
    snr = overrides.pop("snr_db", None)
    if snr is None:
        snr = float(generator.uniform(10.0, 30.0))
    return make_dual_cte(generator, sources, snr_db=snr, **overrides)


def iq_word(value):
    i_part = int(value.real) & 0xFFFF
    q_part = int(value.imag) & 0xFFFF
    return (q_part << 16) | i_part


def header_words(cte):
    slot_flag = 1 if cte.slot_us == 2 else 0
    beat1 = ((cte.dev_addr >> 32) & 0xFFFF) | (cte.channel << HDR1_CHAN_LSB) \
        | (cte.cte_len << HDR1_LEN_LSB) | (slot_flag << HDR1_SLOT_BIT)
    return [cte.dev_addr & 0xFFFFFFFF, beat1, cte.timestamp & 0xFFFFFFFF]


def iq_beats(cte):
    """Return the packet as (tdata, tuser, tlast) tuples."""
    beats = [(word, 1 << TUSER_HDR_BIT, 0) for word in header_words(cte)]
    for value in cte.reference:
        beats.append((iq_word(value), (1 << TUSER_REF_BIT) | cte.ref_ant, 0))
    if cte.dual:
        antennas = cte.ant_of_port[cte.switched_port]
    else:
        antennas = cte.ant_of_elem[cte.switched_elem]
    for value, antenna in zip(cte.switched, antennas):
        beats.append((iq_word(value), (1 << TUSER_SW_BIT) | int(antenna), 0))
    last = beats[-1]
    beats[-1] = (last[0], last[1], 1)
    return beats


def truth_snapshots(cte):
    """Snapshots (16 x n_snap) rebuilt in double precision for the truth path.

    Every switched sample is de-rotated with the true offset step (not an
    estimate from the reference samples) and calibrated with the exact
    inverse of the element error (not the Q2.14 table), so the truth shares
    neither the design's offset estimate nor its rounding.
    """
    t_sw = cte.switched_times()
    rotated = cte.switched * np.exp(-1j * 2 * math.pi * cte.step * t_sw)
    n_snap = cte.n_snap
    snapshots = np.zeros((N_ELEM, n_snap), dtype=complex)
    if cte.dual:
        calibrated = rotated * cte.cal[cte.channel, cte.switched_port]
        for n in range(n_snap * N_ELEM):
            snapshots[cte.switched_elem[n], 2 * (n // N_PORT) + cte.switched_port[n] // N_ELEM] = calibrated[n]
        return snapshots
    calibrated = rotated * cte.cal[cte.channel, cte.switched_elem]
    for n in range(n_snap * N_ELEM):
        snapshots[cte.switched_elem[n], n // N_ELEM] = calibrated[n]
    return snapshots


def random_direction(generator, el_range=(0.0, 90.0)):
    """Direction uniform on the sphere cap between the elevation limits."""
    low, high = np.cos(np.radians(el_range[1])), np.cos(np.radians(el_range[0]))
    el = float(np.degrees(np.arccos(generator.uniform(low, high))))
    return el, float(generator.uniform(0.0, 360.0))


def random_cte(name, index=0, n_sources=1, **overrides):
    """Draw the packet ``index`` of the scenario named ``name``.

    One source at a random direction, 10 to 30 dB SNR, random channel,
    offset, element errors and switching map, unless overridden.
    """
    generator = named_rng("scenario", name, index)
    sources = overrides.pop("sources", None)
    el_range = overrides.pop("el_range", (0.0, 90.0))
    if sources is None:
        sources = []
        for _ in range(n_sources):
            el, az = random_direction(generator, el_range)
            sources.append(Source(el, az, 1.0))
    snr = overrides.pop("snr_db", None)
    if snr is None:
        snr = float(generator.uniform(10.0, 30.0))
    return make_cte(generator, sources, snr_db=snr, **overrides)


# Walking tag

WALK_HEIGHT_M = 2.5
WALK_SPEED_M_S = 1.5
WALK_START_M = (0.05, -4.5)
WALK_END_M = (0.05, 4.5)
WALK_INTERVAL_US = 100000
BURST_GAP_US = 600


def position_direction(x, y, height):
    """(el, az) in degrees of a tag at (x, y) metres in the array axes, ``height`` metres below the array."""
    el = math.degrees(math.atan2(math.hypot(x, y), height))
    az = math.degrees(math.atan2(y, x)) % 360.0
    return el, 0.0 if az > 360.0 - 1e-9 else az


def walk_times(start=WALK_START_M, end=WALK_END_M, speed=WALK_SPEED_M_S, interval_us=WALK_INTERVAL_US,
               burst=1, burst_gap_us=BURST_GAP_US):
    """Packet times in microseconds from the start of a straight walk, ``burst`` packets every interval."""
    duration_us = math.hypot(end[0] - start[0], end[1] - start[1]) / speed * 1e6
    bursts = int(math.floor(duration_us / interval_us + 1e-9)) + 1
    return [interval_us * n + burst_gap_us * k for n in range(bursts) for k in range(burst)]


def walk_ctes(name, start=WALK_START_M, end=WALK_END_M, speed=WALK_SPEED_M_S, height=WALK_HEIGHT_M,
              interval_us=WALK_INTERVAL_US, burst=1, burst_gap_us=BURST_GAP_US, snr_db=20.0, error=None,
              switching=None, start_us=None, count=None):
    """Packets of one tag walking a straight line below the array, in time order.

    The tag sends ``burst`` packets ``burst_gap_us`` apart every
    ``interval_us``, and each packet's source is the tag's direction at the
    packet's own time, as a plane wave. The device address and the first
    timestamp come from ``name``, and everything else of packet n (channel,
    offset, switch pattern, noise) from ``name`` and n. The last burst's
    later packets lie a little past ``end``. ``count`` keeps the first
    packets only.
    """
    generator = named_rng("scenario_walk", name)
    dev_addr = int(generator.integers(1 << 48))
    if start_us is None:
        start_us = int(generator.integers(1 << 31))
    times = walk_times(start, end, speed, interval_us, burst, burst_gap_us)
    if count is not None:
        times = times[:count]
    length = math.hypot(end[0] - start[0], end[1] - start[1])
    ctes = []
    for index, time_us in enumerate(times):
        travelled = speed * time_us * 1e-6 / length
        x = start[0] + travelled * (end[0] - start[0])
        y = start[1] + travelled * (end[1] - start[1])
        el, az = position_direction(x, y, height)
        packet_generator = named_rng("scenario_walk", name, index)
        ctes.append(make_cte(packet_generator, [Source(el, az, 1.0)], snr_db=snr_db, error=error,
                             switching=switching, dev_addr=dev_addr, timestamp=(start_us + time_us) % (1 << 32)))
    return ctes


def short_walk_ctes(name, count=20, burst=1, error=None, switching=None, snr_db=20.0):
    """About ``count`` packets of the walk centred under the zenith, for a top-level case.

    The segment is cut so that one burst falls where the line passes closest
    to the zenith and crosses azimuth 0, near the middle of the packets.
    """
    bursts = max(1, count // burst)
    step_m = WALK_SPEED_M_S * WALK_INTERVAL_US * 1e-6
    before = bursts // 2
    start = (WALK_START_M[0], -before * step_m)
    end = (WALK_START_M[0], (bursts - 1 - before) * step_m)
    return walk_ctes(name, start=start, end=end, burst=burst, snr_db=snr_db, error=error, switching=switching,
                     count=bursts * burst)


def sub_geometry_words():
    """Q4.12 positions of subarray elements 0 to 3 from the centre of a 3x3 half-wavelength subarray."""
    words_x = [int(round(((m % 3) - 1) * 4096)) for m in range(4)]
    words_y = [int(round(((m // 3) - 1) * 4096)) for m in range(4)]
    return words_x, words_y


def bank_image(cte=None, sweeps=8, fov_steps=30, ant_of_elem=None, ref_ant=None, cal_words=None,
               pos_x=None, pos_y=None, smooth=False, ant_of_port=None, cal_words_pol1=None, scales=None):
    """Bank image bytes for the table loader: 4,352, or 8,448 for a dual bank.

    Layout of the bank image table in the port specification: control word,
    geometry of elements 0 to 7 in Q4.12, 64 channel scales in Q2.14, the
    switching map and the Q2.14 calibration of 64 channels x 16 elements.
    ``scales`` gives the 64 scale words in place of ``scale_words``.  A
    dual bank (``ant_of_port`` given, or a dual ``cte``) sets DUAL, puts the
    polarization in bit 4 of the map bytes and appends the polarization 1
    table.
    """
    if cte is not None and cte.dual:
        ant_of_port = cte.ant_of_port if ant_of_port is None else ant_of_port
        cal_words_pol1 = cte.cal_words_pol1 if cal_words_pol1 is None else cal_words_pol1
    if cte is not None:
        ant_of_elem = cte.ant_of_elem if ant_of_elem is None else ant_of_elem
        ref_ant = cte.ref_ant if ref_ant is None else ref_ant
        cal_words = cte.cal_words if cal_words is None else cal_words
    dual = ant_of_port is not None
    image = bytearray(DUAL_IMAGE_BYTES if dual else IMAGE_BYTES)
    control = (sweeps & 0xF) | ((fov_steps & 0x1F) << 8) | ((ref_ant & 0x1F) << 16) | (int(smooth) << 24) \
        | (int(dual) << DUAL_BIT)
    image[0:8] = control.to_bytes(8, "little")
    words_x, words_y = geometry_words(pos_x, pos_y)
    for k in range(N_HALF):
        word = (words_x[k] & 0xFFFF) | ((words_y[k] & 0xFFFF) << 16)
        image[0x008 + 4 * k:0x00C + 4 * k] = word.to_bytes(4, "little")
    sub_x, sub_y = sub_geometry_words()
    for m in range(4):
        word = (sub_x[m] & 0xFFFF) | ((sub_y[m] & 0xFFFF) << 16)
        image[0x028 + 4 * m:0x02C + 4 * m] = word.to_bytes(4, "little")
    for channel, word in enumerate(scale_words() if scales is None else scales):
        image[0x040 + 2 * channel:0x042 + 2 * channel] = word.to_bytes(2, "little")
    if dual:
        for port, antenna in enumerate(ant_of_port):
            image[0x0C0 + int(antenna)] = 0x80 | ((port // N_ELEM) << MAP_POL_BIT) | (port % N_ELEM)
    else:
        for antenna, (valid, elem) in enumerate(bank_map(ant_of_elem)):
            image[0x0C0 + antenna] = (valid << 7) | elem
    tables = [(0x100, cal_words)] + ([(CAL1_OFFSET, cal_words_pol1)] if dual else [])
    for base, words in tables:
        for channel in range(64):
            for elem in range(N_ELEM):
                entry = 16 * channel + elem
                i_word, q_word = (int(x) & 0xFFFF for x in words[channel, elem])
                image[base + 4 * entry:base + 4 + 4 * entry] = (i_word | (q_word << 16)).to_bytes(4, "little")
    return bytes(image)
