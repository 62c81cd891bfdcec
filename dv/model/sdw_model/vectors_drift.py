"""Vectors of the drift unit testbench

Files of a case directory:

- ``in_smp.hex``: ingest-to-drift beats (``sdw_ing_smp_t``), every job ending
  with its marker;
- ``desc.hex``: one ``sdw_job_desc_t`` per job; job j carries tag
  {j mod 4, j mod 16} and its descriptor is presented at
  ``sched_all_desc[j mod 4]`` while the job is in the unit;
- ``dual.hex``: one ``sdw_bank_dual_t`` per job, presented at
  ``cfg_all_dual[bank]`` of the job's bank from the job's first line on;
- ``cal.hex``: 4096 ``sdw_cal_coef_t`` words, bank 0 entries 0 to 2047, then
  bank 1; entry address = 1024 * pol + 16 * channel + elem;
- ``abort.hex``: input line numbers (hex, ascending) before which an abort is
  pulsed, after every expected output of the earlier jobs has been seen; a
  listed line starts a job and the line before it is a sample of the cut job;
  a line with bit 30 set instead resets the unit in the cycle after the
  handshake of the line before it, with no wait for the earlier outputs;
- ``out_smp.hex``: expected ``sdw_cal_smp_t`` beats;
- ``out_evt.hex``: expected ``sdw_drift_evt_t`` events, one per job that is
  not cut by an abort;
- ``out_cal.hex``: expected ``sdw_cal_req_t`` calibration reads, in order.

Every expected value comes from ``drift.process``.  Single-bank packets come
from the scenario generator; dual packets are drawn here from one source with
a Jones vector, per-port errors and the sweep order of the case, and their
ingest beats follow the forwarding rule of ingest: the reference beats, the
beats of whole sweeps and, with exactly one whole sweep, the trailing beats.
"""

import math
import os

import numpy as np

from . import control, drift, ingest, pack, rng

ST = pack.STATUS
N = pack.param("N_ELEM")
N_REF = pack.param("N_REF")
N_PORT = pack.param("N_PORT")
N_ANT = pack.param("N_ANT")
CAL_POL_ENTRIES = pack.param("CAL_POL_ENTRIES")
SWEEP_SINGLE = pack.param("SWEEP_SINGLE")
SWEEP_DUAL = pack.param("SWEEP_DUAL")
CUT_AT_ONCE = 1 << 30
AMPLITUDE = 8000.0
TONE = 0.25

CASES = {
    "one_us_slots": "scenario packets with 1 us slots, 1 to 4 snapshots, 10 to 30 dB",
    "two_us_slots": "scenario packets with 2 us slots, 1 and 2 snapshots",
    "offset_wrap": "steps from 0.1 to 0.46 turn/us (offsets up to 0.21 from the tone) that wrap many turns",
    "ref_last": "2 us slots with the reference antenna last in the switching order (p0 = 15) and first",
    "saturation": "one sample at +32767, one at -32768, one reference at full scale, then a good packet",
    "all_zero": "an all-zero packet, then a good packet",
    "low_power": "reference power and switched power below POWER_MIN in turn, then a good packet",
    "power_floor_first": "the first job after reset with its reference power one step below POWER_MIN",
    "reset_after_ref": "a reset in the cycle after a reference sample, then a job one step below POWER_MIN",
    "offset_limit": "offsets from the tone beyond OFFSET_MAX in both directions, and within it",
    "incoherent": "reference samples of random phase, then a good packet",
    "ingest_error": "markers carrying ingest errors after some forwarded samples, then a good packet",
    "bank_select": "jobs alternating between banks with different calibration",
    "abort_mid_job": "aborts while receiving a job and before its marker, then good jobs",
    "back_to_back": "ten scenario packets back to back with random parameters",
    "stress": "twelve packets at 0 to 15 dB, any slot length and step, one or two sources",
    "step_clamp": "steps near half a turn per microsecond, whose estimates pass the 16-bit step limit both ways",
    "dual_one_us": "dual packets with 1 us slots, one and two whole sweeps, random orders, 10 to 30 dB",
    "dual_two_us": "dual packets with 2 us slots (one whole sweep and up to 5 trailing beats)",
    "trailing_pairs_single": "single-bank packets of one snapshot whose pairs reach into the trailing beats",
    "trailing_pairs_dual": "dual packets of one whole sweep with 2 to 30 trailing beats",
    "trailing_sat": "a saturated trailing beat in single and dual packets of one whole sweep, then good packets",
    "band_edges": "dual and single packets with the reference port at both edges of every working band",
    "mode_change": "dual jobs right after single ones, on two banks and on one bank that changes mode",
    "dual_orders": "element blocks, alternating feeds, random and changing sweep orders, reference first and last",
    "dual_power": "dual packets below POWER_MIN in the reference and in the switched beats, then good ones",
    "dual_cohere": "a source orthogonal to the reference port and random reference phases, then a good packet",
    "dual_offset_limit": "dual offsets beyond OFFSET_MAX in both directions and within it",
    "dual_ingest_error": "dual markers carrying ingest errors after some forwarded beats, then good packets",
    "dual_abort": "aborts and resets inside dual jobs, then good dual jobs",
    "dual_stress": "twelve dual and single packets at 0 to 15 dB, any slot length, step and order",
}


class Job:
    def __init__(self, samples, desc, dual=None):
        self.samples = samples
        self.desc = desc
        self.dual = dual if dual is not None else {"dual": 0, "pol": [0] * N_ANT}

    @property
    def is_dual(self):
        return bool(self.dual["dual"])


# Calibration tables

def cal_words_table(words):
    """(i, q) pairs of one polarization, address 16 * channel + elem, from a (64, 16, 2) array."""
    return [(int(words[a // N][a % N][0]), int(words[a // N][a % N][1])) for a in range(CAL_POL_ENTRIES)]


def bank_cal(words0, words1=None):
    """Calibration of one bank: polarization 0 then polarization 1."""
    table0 = cal_words_table(words0)
    table1 = cal_words_table(words1) if words1 is not None else [(1 << pack.param("CAL_FRAC"), 0)] * CAL_POL_ENTRIES
    return table0 + table1


def bank_error(seed, bank, pol=0):
    """Element errors shared by every packet of one bank and polarization."""
    return control.scenario_module().make_error(rng("drift_bank", seed, bank, pol))


# Single-bank packets

def with_pol(samples):
    return [dict(smp, pol=smp.get("pol", 0)) for smp in samples]


def forward_single(cte, tag, job):
    """Ingest beats of a well-formed single-bank packet, trailing beats included when it has one snapshot."""
    n_sw = len(cte.switched)
    whole = n_sw // N
    snaps = min(whole, pack.param("SNAP_MAX"))
    keep = n_sw if whole == 1 else N * snaps
    ref_elem = int(np.nonzero(cte.ant_of_elem == cte.ref_ant)[0][0])
    out = []
    for k, value in enumerate(cte.reference):
        out.append(beat(tag, snaps, 1, k, 0, ref_elem, value))
    for n in range(keep):
        out.append(beat(tag, snaps, 0, n, 0, int(cte.switched_elem[n]), cte.switched[n]))
    out.append(marker(tag, snaps))
    return out


def beat(tag, snaps, ref_smp, index, pol, elem, value):
    return {"tag": dict(tag), "eop": 0, "err": ST["ST_OK"], "n_snap": snaps, "ref_smp": ref_smp,
            "index": index, "pol": pol, "elem": elem, "q": int(value.imag), "i": int(value.real)}


def marker(tag, snaps, err="ST_OK"):
    return {"tag": dict(tag), "eop": 1, "err": ST[err], "n_snap": snaps if err == "ST_OK" else 0,
            "ref_smp": 0, "index": 0, "pol": 0, "elem": 0, "q": 0, "i": 0}


def scenario(seed, index, job, bank=0, param=None, trailing=False, **overrides):
    """Ingest output and descriptor of a scenario packet, with the calibration of its bank."""
    scenario_gen = control.scenario_module()
    overrides.setdefault("error", bank_error(seed, bank))
    if overrides.get("n_sources", 1) == 1 and "sources" not in overrides:
        overrides.setdefault("coherent", True)
    cte = scenario_gen.random_cte("drift_" + str(seed), index, **overrides)
    tab = control.make_tab(cte.ant_of_elem, cte.ref_ant)
    hdr = ingest.header_fields([beat_[0] for beat_ in cte.beats[:3]])
    desc = control.make_desc(hdr, seq=job, bank=bank, **(param or {}))
    tag = control.job_tag(job)
    if trailing:
        samples = forward_single(cte, tag, job)
    else:
        samples, _, _ = ingest.parse(cte.beats, tab, tag["slot"], job)
    return Job(with_pol(samples), desc), bank_cal(cte.cal_words)


# Dual packets

def sweep_order(generator, kind, p0=None, ref_port=None):
    """One sweep of 32 ports (elem, pol) in the order of ``kind``, with ``ref_port`` at ``p0`` if given."""
    if kind == "blocks":
        first = int(generator.integers(2))
        order = [(int(e), first) for e in generator.permutation(N)] + \
                [(int(e), 1 - first) for e in generator.permutation(N)]
    elif kind == "alternating":
        first = int(generator.integers(2))
        order = []
        for e in generator.permutation(N):
            order += [(int(e), first), (int(e), 1 - first)]
    else:
        order = [(int(p) % N, int(p) // N) for p in generator.permutation(N_PORT)]
    if ref_port is not None and p0 is not None:
        order.remove(ref_port)
        order.insert(p0, ref_port)
    return order


def jones(generator, ref_share=None, ref_pol=0):
    """Unit Jones vector (h0, h1), uniform on the Poincare sphere or with the reference share given."""
    share = float(generator.uniform(0.0, 1.0)) if ref_share is None else ref_share
    phase = float(generator.uniform(0.0, 2.0 * math.pi))
    mags = [math.sqrt(share), math.sqrt(1.0 - share)]
    if ref_pol == 1:
        mags.reverse()
    return np.array([mags[0], mags[1] * np.exp(1j * phase)])


def dual_packet(generator, tag, seed, bank, cte_len=20, slot_us=1, snr_db=20.0, step=None, kind="random",
                p0=None, ref_port=None, change=False, ref_share=None, amplitude=AMPLITUDE, noiseless=False,
                channel=None, orders=None):
    """Ingest beats, header fields and reference port of one dual packet.

    ``kind`` sets the sweep order, ``change`` draws a new order for every sweep,
    ``orders`` gives every sweep's order outright.
    """
    scenario_gen = control.scenario_module()
    if channel is None:
        channel = int(generator.integers(40))
    if step is None:
        step = TONE + float(generator.uniform(-0.1, 0.1))
    if ref_port is None:
        ref_port = (int(generator.integers(N)), int(generator.integers(2)))
    n_sw = scenario_gen.switched_count(cte_len, slot_us)
    whole = n_sw // SWEEP_DUAL
    snaps = 2 * whole
    keep = n_sw if whole == 1 else SWEEP_DUAL * whole
    sweeps = -(-n_sw // SWEEP_DUAL)
    if orders is None:
        orders = [sweep_order(generator, kind, p0, ref_port)]
        for _ in range(1, sweeps):
            if change:
                orders.append(sweep_order(generator, kind, p0 if generator.integers(2) else None, ref_port))
            else:
                orders.append(list(orders[0]))
    ports = [orders[n // SWEEP_DUAL][n % SWEEP_DUAL] for n in range(n_sw)]

    # Source, errors and tone
    el, az = scenario_gen.random_direction(generator)
    vector = scenario_gen.steering(el, az, scenario_gen.channel_scale(channel))
    errors = [bank_error(seed, bank, pol) for pol in range(2)]
    h = jones(generator, ref_share, ref_port[1])
    phase0 = float(generator.uniform(0.0, 2.0 * math.pi))

    def field(elem, pol, t):
        return errors[pol][channel, elem] * h[pol] * vector[elem] * np.exp(1j * (phase0 + 2 * math.pi * step * t))

    values = [field(ref_port[0], ref_port[1], float(k)) for k in range(N_REF)]
    values += [field(e, p, float(scenario_gen.switched_time_us(n, slot_us))) for n, (e, p) in enumerate(ports)]
    full = np.array(values) * amplitude
    if not noiseless:
        sigma = amplitude * 10.0 ** (-snr_db / 20.0) / math.sqrt(2.0)
        full = full + sigma * (generator.standard_normal(full.size) + 1j * generator.standard_normal(full.size))
    full = np.clip(np.round(full.real), -32768, 32767) + 1j * np.clip(np.round(full.imag), -32768, 32767)

    out = [beat(tag, snaps, 1, k, ref_port[1], ref_port[0], full[k]) for k in range(N_REF)]
    for n in range(keep):
        out.append(beat(tag, snaps, 0, n, ports[n][1], ports[n][0], full[N_REF + n]))
    out.append(marker(tag, snaps))
    hdr = control.make_hdr(dev_addr=int(generator.integers(1 << 48)), channel=channel, cte_len=cte_len,
                           slot_2us=int(slot_us == 2), timestamp=int(generator.integers(1 << 32)))
    cal = bank_cal(scenario_gen.calibration_words(errors[0]), scenario_gen.calibration_words(errors[1]))
    return out, hdr, cal


def dual_table(generator):
    """sdw_bank_dual_t of a dual bank (the polarization bits are ingest's and drift never reads them)."""
    return {"dual": 1, "pol": [int(b) for b in generator.integers(0, 2, N_ANT)]}


def set_iq(job, where, i, q):
    job.samples[where] = dict(job.samples[where], i=i, q=q)


def sample_positions(job, ref=None):
    return [k for k, smp in enumerate(job.samples[:-1]) if ref is None or smp["ref_smp"] == ref]


def build(case, seed):
    generator = rng("drift", case, seed)
    jobs = []
    banks = [None, None]
    aborts = {}
    at_once = set()

    def add(index, bank=0, param=None, **overrides):
        job, cal = scenario(seed, index, len(jobs), bank=bank, param=param, **overrides)
        banks[bank] = cal
        jobs.append(job)
        return job

    def add_dual(bank=1, param=None, **options):
        # Keep a quarter of the power or more at the reference port unless the case sets the share
        options.setdefault("ref_share", float(generator.uniform(0.25, 1.0)))
        number = len(jobs)
        tag = control.job_tag(number)
        samples, hdr, cal = dual_packet(generator, tag, seed, bank, **options)
        desc = control.make_desc(hdr, seq=number, bank=bank, **(param or {}))
        banks[bank] = cal
        job = Job(samples, desc, dual_table(generator))
        jobs.append(job)
        return job

    if case == "one_us_slots":
        for index, cte_len in enumerate((6, 10, 14, 20, 20, 17)):
            add(index, cte_len=cte_len, slot_us=1, snr_db=float(generator.uniform(10, 30)))
    elif case == "two_us_slots":
        for index, cte_len in enumerate((10, 14, 20, 18, 12)):
            add(index, cte_len=cte_len, slot_us=2, snr_db=float(generator.uniform(10, 30)))
    elif case == "offset_wrap":
        for index, step in enumerate((0.1, 0.4, 0.25, 0.12, 0.38, 0.2, 0.3, 0.46)):
            add(index, step=step, cte_len=20, slot_us=1 + index % 2, snr_db=25.0, param={"offset_max": 0x3800})
    elif case == "ref_last":
        scenario_gen = control.scenario_module()
        for index, position in enumerate((15, 0, 15, 7)):
            switching = scenario_gen.make_switching_map(rng("drift_ref_last", seed, index))
            ref_elem = int(list(switching[0]).index(switching[1]))
            pattern = [int(e) for e in generator.permutation(N) if e != ref_elem]
            pattern.insert(position, ref_elem)
            add(100 + index, cte_len=20, slot_us=2, snr_db=20.0, pattern=pattern, switching=switching)
    elif case == "saturation":
        job = add(0)
        set_iq(job, 20, 32767, 5)
        job = add(1)
        set_iq(job, 40, 100, -32768)
        job = add(2)
        set_iq(job, 3, -32767, 0)
        add(3)
    elif case == "all_zero":
        job = add(0)
        for where in range(len(job.samples) - 1):
            set_iq(job, where, 0, 0)
        add(1)
    elif case == "low_power":
        job = add(0, amplitude=8.0, noiseless=True)
        job = add(1)
        for where, smp in enumerate(job.samples[:-1]):
            if smp["ref_smp"]:
                set_iq(job, where, smp["i"] >> 10, smp["q"] >> 10)
        job = add(2)
        for where, smp in enumerate(job.samples[:-1]):
            if not smp["ref_smp"]:
                set_iq(job, where, smp["i"] >> 10, smp["q"] >> 10)
        add(3)
    elif case == "power_floor_first":
        job = add(0, snr_db=30.0)
        for where, smp in enumerate(job.samples[:-1]):
            if not smp["ref_smp"]:
                set_iq(job, where, smp["i"] * 2, smp["q"] * 2)
        p_ref = sum(smp["i"] ** 2 + smp["q"] ** 2 for smp in job.samples[:-1] if smp["ref_smp"])
        job.desc["param"] = dict(job.desc["param"], power_min=p_ref // 8 + 1)
        add(1)
    elif case == "reset_after_ref":
        job = add(0, snr_db=30.0)
        refs = [where for where, smp in enumerate(job.samples[:-1]) if smp["ref_smp"]]
        aborts[0] = refs[3] + 1
        at_once.add(0)
        job = add(1, snr_db=30.0)
        for where, smp in enumerate(job.samples[:-1]):
            if not smp["ref_smp"]:
                set_iq(job, where, smp["i"] * 2, smp["q"] * 2)
        p_ref = sum(smp["i"] ** 2 + smp["q"] ** 2 for smp in job.samples[:-1] if smp["ref_smp"])
        job.desc["param"] = dict(job.desc["param"], power_min=p_ref // 8 + 1)
        add(2)
    elif case == "offset_limit":
        add(0, step=0.45, param={"offset_max": 0x2000}, snr_db=30.0)
        add(1, step=0.05, param={"offset_max": 0x2000}, snr_db=30.0)
        add(2, step=0.35, param={"offset_max": 0x2000}, snr_db=30.0)
        add(3, step=0.26, param={"offset_max": 0x0800}, snr_db=30.0)
        add(4, step=0.30, param={"offset_max": 0x0800}, snr_db=30.0)
    elif case == "incoherent":
        job = add(0)
        for where, smp in enumerate(job.samples[:-1]):
            if smp["ref_smp"]:
                set_iq(job, where, int(generator.integers(-8000, 8000)), int(generator.integers(-8000, 8000)))
        add(1)
        add(2, step=0.5, snr_db=30.0)
    elif case == "ingest_error":
        for index, status in enumerate(("ST_ERR_TRUNC", "ST_ERR_ANTENNA", "ST_ERR_LENGTH")):
            job = add(index)
            keep = int(generator.integers(0, 40))
            job.samples = job.samples[:keep] + [marker(job.samples[-1]["tag"], 0, status)]
        add(3)
    elif case == "bank_select":
        for index in range(6):
            add(index, bank=index % 2)
    elif case == "abort_mid_job":
        add(0)
        add(1)
        aborts[1] = 30
        add(2)
        add(3)
        aborts[3] = 8 + 64
        add(4, cte_len=8)
    elif case == "back_to_back":
        for index in range(10):
            slot_us = 1 + int(generator.integers(2))
            add(index, slot_us=slot_us, cte_len=int(generator.integers(6 if slot_us == 1 else 10, 21)),
                snr_db=float(generator.uniform(10, 30)))
    elif case == "stress":
        for index in range(12):
            slot_us = 1 + int(generator.integers(2))
            add(index, slot_us=slot_us, cte_len=int(generator.integers(6 if slot_us == 1 else 10, 21)),
                snr_db=float(generator.uniform(0, 15)), step=float(generator.uniform(0.02, 0.48)),
                n_sources=1 + int(generator.integers(2)), param={"offset_max": 0x3FFF, "coherence_min": 0x2000})
    elif case == "step_clamp":
        limit = {"offset_max": 0x3FFF}
        for index, step in enumerate((0.5, 0.4995, 0.5005, 0.499)):
            for slot_us in (1, 2):
                add(300 + 2 * index + slot_us, param=limit, step=step, cte_len=20, slot_us=slot_us, snr_db=30.0)
                add_dual(param=limit, step=step, cte_len=20, slot_us=slot_us, snr_db=30.0, ref_share=0.9)
        add(320)
    elif case == "dual_one_us":
        for cte_len in (10, 12, 15, 17, 18, 19, 20, 20):
            add_dual(cte_len=cte_len, slot_us=1, snr_db=float(generator.uniform(10, 30)))
    elif case == "dual_two_us":
        for cte_len in (18, 19, 20, 20, 19, 18):
            add_dual(cte_len=cte_len, slot_us=2, snr_db=float(generator.uniform(10, 30)))
    elif case == "trailing_pairs_single":
        for index, (cte_len, slot_us) in enumerate(((6, 1), (7, 1), (8, 1), (9, 1), (10, 2), (13, 2), (17, 2))):
            add(index, cte_len=cte_len, slot_us=slot_us, snr_db=float(generator.uniform(10, 30)), trailing=True)
    elif case == "trailing_pairs_dual":
        for cte_len in (10, 11, 13, 14, 16, 17):
            add_dual(cte_len=cte_len, slot_us=1, snr_db=float(generator.uniform(15, 30)))
    elif case == "trailing_sat":
        job = add(0, cte_len=7, slot_us=1, trailing=True)
        set_iq(job, sample_positions(job, 0)[-1], 32767, 0)
        add(1, cte_len=7, slot_us=1, trailing=True)
        job = add_dual(cte_len=14, slot_us=1)
        set_iq(job, sample_positions(job, 0)[-2], -5, -32768)
        add_dual(cte_len=14, slot_us=1)
        job = add_dual(cte_len=20, slot_us=2)
        set_iq(job, sample_positions(job, 0)[-1], -32767, 100)
        add_dual(cte_len=20, slot_us=2)
    elif case == "band_edges":
        for dual_mode, slot_us, cte_len in ((1, 1, 20), (1, 1, 14), (1, 2, 20), (0, 1, 20), (0, 2, 20)):
            for p0 in band_edge_positions(dual_mode, slot_us):
                if dual_mode:
                    add_dual(cte_len=cte_len, slot_us=slot_us, snr_db=25.0, p0=p0, ref_share=0.8)
                else:
                    pattern, switching = ref_at(generator, seed, len(jobs), p0)
                    add(200 + len(jobs), cte_len=cte_len, slot_us=slot_us, snr_db=25.0, pattern=pattern,
                        switching=switching)
    elif case == "mode_change":
        add(0, bank=0, cte_len=20)
        add_dual(bank=1, cte_len=20)
        add(1, bank=0, cte_len=6, trailing=True)
        add_dual(bank=1, cte_len=12)
        add(2, bank=0, cte_len=14, slot_us=2, trailing=True)
        add_dual(bank=1, cte_len=19, slot_us=2)
        # One bank that changes mode between jobs
        add(3, bank=1, cte_len=20)
        add_dual(bank=1, cte_len=20)
        add(4, bank=1, cte_len=9, trailing=True)
        add_dual(bank=1, cte_len=15)
    elif case == "dual_orders":
        for kind in ("blocks", "alternating", "random"):
            add_dual(cte_len=20, kind=kind, snr_db=25.0)
            add_dual(cte_len=14, kind=kind, snr_db=25.0)
        add_dual(cte_len=20, kind="random", change=True, snr_db=25.0)
        add_dual(cte_len=15, kind="random", change=True, snr_db=25.0)
        add_dual(cte_len=20, kind="random", change=True, p0=31, snr_db=25.0)
        add_dual(cte_len=20, kind="blocks", p0=0, snr_db=25.0)
        add_dual(cte_len=20, kind="alternating", p0=31, slot_us=2, snr_db=25.0)
        ref_port = (3, 1)
        first = sweep_order(generator, "random", 4, ref_port)
        second = sweep_order(generator, "random", 20, ref_port)
        add_dual(cte_len=20, orders=[first, second, list(first)], ref_port=ref_port, snr_db=25.0)
    elif case == "dual_power":
        job = add_dual(cte_len=20, amplitude=8.0, noiseless=True)
        job = add_dual(cte_len=20)
        for where in sample_positions(job, 1):
            set_iq(job, where, job.samples[where]["i"] >> 10, job.samples[where]["q"] >> 10)
        job = add_dual(cte_len=14)
        for where in sample_positions(job, 0):
            set_iq(job, where, job.samples[where]["i"] >> 10, job.samples[where]["q"] >> 10)
        job = add_dual(cte_len=14)
        whole = SWEEP_DUAL
        for where in sample_positions(job, 0)[whole:]:
            set_iq(job, where, job.samples[where]["i"] >> 10, job.samples[where]["q"] >> 10)
        add_dual(cte_len=20)
    elif case == "dual_cohere":
        add_dual(cte_len=20, ref_share=0.0, snr_db=30.0)
        job = add_dual(cte_len=20)
        for where in sample_positions(job, 1):
            set_iq(job, where, int(generator.integers(-8000, 8000)), int(generator.integers(-8000, 8000)))
        add_dual(cte_len=20, ref_share=1.0, snr_db=30.0)
    elif case == "dual_offset_limit":
        for step, limit in ((0.45, 0x2000), (0.05, 0x2000), (0.35, 0x2000), (0.26, 0x0800), (0.30, 0x0800)):
            add_dual(cte_len=20, step=step, param={"offset_max": limit}, snr_db=30.0, ref_share=0.9)
        add_dual(cte_len=20, step=0.40, slot_us=2, param={"offset_max": 0x1000}, snr_db=30.0, ref_share=0.9)
    elif case == "dual_ingest_error":
        for status in ("ST_ERR_LENGTH", "ST_ERR_ANTENNA", "ST_ERR_TRUNC", "ST_ERR_ANTENNA"):
            job = add_dual(cte_len=int(generator.integers(10, 21)))
            keep = int(generator.integers(0, len(job.samples)))
            job.samples = job.samples[:keep] + [marker(job.samples[-1]["tag"], 0, status)]
        add_dual(cte_len=20)
    elif case == "dual_abort":
        add_dual(cte_len=20)
        add_dual(cte_len=20)
        aborts[1] = 40
        add_dual(cte_len=14)
        add_dual(cte_len=16)
        aborts[3] = N_REF + 50
        at_once.add(3)
        add_dual(cte_len=20)
        add(0, bank=0, cte_len=8, trailing=True)
    elif case == "dual_stress":
        for index in range(12):
            slot_us = 1 + int(generator.integers(2))
            step = float(generator.uniform(0.05, 0.45))
            param = {"offset_max": 0x3FFF, "coherence_min": 0x2000}
            if generator.integers(3):
                add_dual(cte_len=int(generator.integers(10 if slot_us == 1 else 18, 21)), slot_us=slot_us,
                         snr_db=float(generator.uniform(0, 15)), step=step, param=param,
                         kind=("blocks", "alternating", "random")[int(generator.integers(3))],
                         change=bool(generator.integers(2)), ref_share=None)
            else:
                add(index, bank=0, slot_us=slot_us, cte_len=int(generator.integers(5 if slot_us == 1 else 10, 21)),
                    snr_db=float(generator.uniform(0, 15)), step=step, param=param, trailing=True)
    else:
        raise KeyError(case)
    banks = [bank if bank is not None else bank_cal_unity() for bank in banks]
    return jobs, banks, aborts, at_once


def bank_cal_unity():
    return [(1 << pack.param("CAL_FRAC"), 0)] * (2 * CAL_POL_ENTRIES)


def band_edge_positions(dual_mode, slot_us):
    """Reference positions at and next to the edges of the working bands of one mode."""
    length = SWEEP_DUAL if dual_mode else SWEEP_SINGLE
    bands = drift_bands(dual_mode, slot_us, length)
    positions = set()
    for low, high in bands:
        for p0 in (low - 1, low, high, high + 1):
            if 0 <= p0 < length:
                positions.add(p0)
    if not positions:
        positions = {0, length - 1}
    return sorted(positions)


def drift_bands(dual_mode, slot_us, length):
    """Working bands (first, last) of the reference position from the drift model, whole sweep if it has none."""
    bands = getattr(drift, "REF_BANDS", None)
    if bands is None:
        return [(0, length - 1)]
    return list(bands[(dual_mode, slot_us)])


def ref_at(generator, seed, index, p0):
    """Switching map and element pattern of a single bank with the reference element at position p0."""
    switching = control.scenario_module().make_switching_map(rng("drift_ref_at", seed, index))
    ref_elem = int(list(switching[0]).index(switching[1]))
    pattern = [int(e) for e in generator.permutation(N) if e != ref_elem]
    pattern.insert(p0, ref_elem)
    return pattern, switching


def process(job, cal):
    """Expected drift output of one job from the model."""
    return drift.process(job.samples, job.desc, cal, dual=job.is_dual)


def write(case, out_dir, seed):
    jobs, banks, aborts, at_once = build(case, seed)
    stream = []
    abort_lines = []
    out = []
    events = []
    requests = []
    for index, job in enumerate(jobs):
        if index in aborts:
            abort_lines.append((len(stream) + aborts[index]) | (CUT_AT_ONCE if index in at_once else 0))
            stream.extend(job.samples[:aborts[index]])
            continue
        stream.extend(job.samples)
        bank = job.desc["bank"]
        beats, event, _, addresses = process(job, lambda a, b=bank: banks[b][a])
        out.extend(beats)
        events.append(event)
        requests.extend({"bank": bank, "addr": a} for a in addresses)

    # Job descriptors stay indexed by job, cut jobs included
    pack.write_hex(os.path.join(out_dir, "in_smp.hex"), "sdw_ing_smp_t", stream)
    pack.write_hex(os.path.join(out_dir, "desc.hex"), "sdw_job_desc_t", [job.desc for job in jobs])
    pack.write_hex(os.path.join(out_dir, "dual.hex"), "sdw_bank_dual_t", [job.dual for job in jobs])
    with open(os.path.join(out_dir, "cal.hex"), "w") as handle:
        for bank in banks:
            handle.write("\n".join(control.cal_lines(bank)) + "\n")
    with open(os.path.join(out_dir, "abort.hex"), "w") as handle:
        for line in abort_lines:
            handle.write("%x\n" % line)
    pack.write_hex(os.path.join(out_dir, "out_smp.hex"), "sdw_cal_smp_t", out)
    pack.write_hex(os.path.join(out_dir, "out_evt.hex"), "sdw_drift_evt_t", events)
    pack.write_hex(os.path.join(out_dir, "out_cal.hex"), "sdw_cal_req_t", requests)
