"""Vectors of the drift unit testbench

Files of a case directory:

- ``in_smp.hex``: ingest-to-drift beats (``sdw_ing_smp_t``), every job ending
  with its marker;
- ``desc.hex``: one ``sdw_job_desc_t`` per job; job j carries tag
  {j mod 4, j mod 16} and its descriptor is presented at
  ``sched_all_desc[j mod 4]`` while the job is in the unit;
- ``cal.hex``: 2048 ``sdw_cal_coef_t`` words, bank 0 entries 0 to 1023, then
  bank 1; entry address = channel * 16 + elem;
- ``abort.hex``: input line numbers (hex, ascending) before which an abort is
  pulsed, after every expected output of the earlier jobs has been seen; a
  listed line starts a job and the line before it is a sample of the cut job;
  a line with bit 30 set instead resets the unit in the cycle after the
  handshake of the line before it, with no wait for the earlier outputs;
- ``out_smp.hex``: expected ``sdw_cal_smp_t`` beats;
- ``out_evt.hex``: expected ``sdw_drift_evt_t`` events, one per job that is
  not cut by an abort;
- ``out_cal.hex``: expected ``sdw_cal_req_t`` calibration reads, in order.
"""

import os

from . import control, drift, ingest, pack, rng

ST = pack.STATUS
N = pack.param("N_ELEM")
CUT_AT_ONCE = 1 << 30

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
}


class Job:
    def __init__(self, samples, desc):
        self.samples = samples
        self.desc = desc


def bank_error(seed, bank):
    """Element errors shared by every packet of one bank."""
    return control.scenario_module().make_error(rng("drift_bank", seed, bank))


def scenario(seed, index, job, bank=0, param=None, **overrides):
    """Ingest output and descriptor of a scenario packet, with the calibration of its bank."""
    overrides.setdefault("error", bank_error(seed, bank))
    cte, tab, desc, cal = control.scenario_job("drift_" + str(seed), index, job, bank=bank, param=param,
                                               **overrides)
    tag = control.job_tag(job)
    samples, _, _ = ingest.parse(cte.beats, tab, tag["slot"], job)
    return Job(samples, desc), cal


def set_iq(job, where, i, q):
    job.samples[where] = dict(job.samples[where], i=i, q=q)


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
            marker = dict(job.samples[-1], err=ST[status], n_snap=0)
            job.samples = job.samples[:keep] + [marker]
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
    else:
        raise KeyError(case)
    banks = [bank if bank is not None else control.unity_cal() for bank in banks]
    return jobs, banks, aborts, at_once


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
        beats, event, _, addresses = drift.process(job.samples, job.desc, lambda a, b=bank: banks[b][a])
        out.extend(beats)
        events.append(event)
        requests.extend({"bank": bank, "addr": a} for a in addresses)

    # Job descriptors stay indexed by job, cut jobs included
    pack.write_hex(os.path.join(out_dir, "in_smp.hex"), "sdw_ing_smp_t", stream)
    pack.write_hex(os.path.join(out_dir, "desc.hex"), "sdw_job_desc_t", [job.desc for job in jobs])
    with open(os.path.join(out_dir, "cal.hex"), "w") as handle:
        for bank in banks:
            handle.write("\n".join(control.cal_lines(bank)) + "\n")
    with open(os.path.join(out_dir, "abort.hex"), "w") as handle:
        for line in abort_lines:
            handle.write("%x\n" % line)
    pack.write_hex(os.path.join(out_dir, "out_smp.hex"), "sdw_cal_smp_t", out)
    pack.write_hex(os.path.join(out_dir, "out_evt.hex"), "sdw_drift_evt_t", events)
    pack.write_hex(os.path.join(out_dir, "out_cal.hex"), "sdw_cal_req_t", requests)
