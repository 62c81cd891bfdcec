"""Job table entries, bank tables and register parameters

Builders for the side inputs every unit reads (``sched_all_desc`` entries,
``cfg_all_tab`` banks, calibration words) and the reset values of the
parameter registers.  Job j of a unit testbench uses table slot j mod 4 and
sequence number j, so its tag is {j mod 4, j mod 16}.
"""

from . import pack

P = pack.param

# Parameter register reset values
RESET_PARAM = {
    "forget_shift": 3,
    "min_count": 0x0100,
    "age_limit": 0x000F4240,
    "force_acc": 0,
    "src_threshold": 0,
    "threshold": 0x0352,
    "spread_gain": 0x01A0,
    "power_min": 0x100,
    "offset_max": 0x2666,
    "coherence_min": 0x8000,
}

# Limits the front vectors use
FRONT_PARAM = dict(RESET_PARAM)

# Tracking register reset values
TRACK_RESET = {
    "TRACK_CTRL": (0x40 << P("TRACK_CTRL_ALPHA_LSB")) | (0x10 << P("TRACK_CTRL_BETA_LSB")),
    "TRACK_GATE": 0x1000,
    "TRACK_MISSES": 3,
    "TRACK_TIMEOUT": 2_000_000,
    "TRACK_DT_MIN": 10_000,
    "TRACK_HORIZON": 1_000_000,
}
TRACK_FIELD = {"TRACK_CTRL": "track_ctrl", "TRACK_GATE": "track_gate", "TRACK_MISSES": "track_misses",
               "TRACK_TIMEOUT": "track_timeout", "TRACK_DT_MIN": "track_dt_min",
               "TRACK_HORIZON": "track_horizon"}

# Identification registers
ID_VALUE = P("SDW_ID")
VERSION_VALUE = P("SDW_VERSION")


def track_param(**registers):
    """sdw_track_param_t from tracking register values, keyed by their ``TRACK_FIELD`` names.

    A register left out keeps its reset value, and bits outside the fields
    are dropped as the register file drops them.
    """
    values = {TRACK_FIELD[name]: value for name, value in TRACK_RESET.items()}
    unknown = set(registers) - set(values)
    if unknown:
        raise KeyError("not a tracking register: %s" % ", ".join(sorted(unknown)))
    values.update(registers)
    ctrl = values["track_ctrl"]
    coef = (1 << P("TRACK_COEF_W")) - 1
    return {"enable": (ctrl >> P("TRACK_CTRL_ENABLE_BIT")) & 1,
            "alpha": (ctrl >> P("TRACK_CTRL_ALPHA_LSB")) & coef,
            "beta": (ctrl >> P("TRACK_CTRL_BETA_LSB")) & coef,
            "gate": values["track_gate"] & ((1 << P("TRACK_GATE_W")) - 1),
            "misses": values["track_misses"] & ((1 << P("TRACK_MISSES_W")) - 1),
            "timeout": values["track_timeout"] & ((1 << P("TS_W")) - 1),
            "dt_min": values["track_dt_min"] & ((1 << P("TRACK_DT_MIN_W")) - 1),
            "horizon": values["track_horizon"] & ((1 << P("TRACK_HORIZON_W")) - 1)}


def track_registers(param):
    """Register values that give a sdw_track_param_t, keyed by register name."""
    ctrl = ((param["enable"] << P("TRACK_CTRL_ENABLE_BIT")) | (param["alpha"] << P("TRACK_CTRL_ALPHA_LSB"))
            | (param["beta"] << P("TRACK_CTRL_BETA_LSB")))
    return {"TRACK_CTRL": ctrl,
            "TRACK_GATE": param["gate"], "TRACK_MISSES": param["misses"], "TRACK_TIMEOUT": param["timeout"],
            "TRACK_DT_MIN": param["dt_min"], "TRACK_HORIZON": param["horizon"]}


RESET_TRACK = track_param()


def job_tag(job):
    return {"slot": job % P("N_JOBS"), "seq": job % (1 << P("SEQ_TAG_W"))}


def make_param(**overrides):
    param = dict(FRONT_PARAM)
    param.update(overrides)
    return param


def make_desc(hdr, seq=0, bank=0, epoch=1, **param_overrides):
    """sdw_job_desc_t of one job."""
    return {"seq": seq & ((1 << P("SEQ_W")) - 1), "bank": bank, "epoch": epoch,
            "param": make_param(**param_overrides), "hdr": dict(hdr)}


def make_hdr(dev_addr=0x0000C0FFEE01, channel=0, cte_len=20, slot_2us=0, timestamp=0):
    return {"dev_addr": dev_addr, "channel": channel, "cte_len": cte_len, "slot_2us": slot_2us,
            "timestamp": timestamp & 0xFFFFFFFF}


def default_positions():
    """Q4.12 positions of elements 0 to 7 of the 4x4 half-wavelength array."""
    pos_x = [int(round(((k % 4) - 1.5) * (1 << P("POS_FRAC")))) for k in range(P("N_HALF"))]
    pos_y = [int(round(((k // 4) - 1.5) * (1 << P("POS_FRAC")))) for k in range(P("N_HALF"))]
    return pos_x, pos_y


def default_scales():
    """Q2.14 wavelength scale of the 64 channel indices, as the scenario generator's bank image holds them."""
    return [int(word) for word in scenario_module().scale_words()]


def default_sub_positions():
    """Q4.12 positions of subarray elements 0 to 3 from the subarray centre."""
    sub_x = [int(round(((m % 3) - 1) * (1 << P("POS_FRAC")))) for m in range(P("SUB_HALF"))]
    sub_y = [int(round(((m // 3) - 1) * (1 << P("POS_FRAC")))) for m in range(P("SUB_HALF"))]
    return sub_x, sub_y


def make_tab(ant_of_elem=None, ref_ant=0, sweeps=8, el_steps=30, pos=None, scales=None, smooth=0, sub=None,
             ant_of_port=None):
    """sdw_bank_tab_t with the switching map given as the antenna index of each element.

    A dual bank gives ``ant_of_port`` instead: the antenna index of each port
    16 * pol + elem.  Its polarization bits go to ``make_dual``.
    """
    entries = [{"valid": 0, "elem": 0} for _ in range(P("N_ANT"))]
    if ant_of_port is not None:
        for port, antenna in enumerate(ant_of_port):
            entries[int(antenna)] = {"valid": 1, "elem": port % P("N_ELEM")}
    else:
        if ant_of_elem is None:
            ant_of_elem = list(range(P("N_ELEM")))
        for elem, antenna in enumerate(ant_of_elem):
            entries[int(antenna)] = {"valid": 1, "elem": elem}
    pos_x, pos_y = pos if pos is not None else default_positions()
    sub_x, sub_y = sub if sub is not None else default_sub_positions()
    return {"sweeps": sweeps, "el_steps": el_steps, "smooth": int(smooth), "ref_ant": int(ref_ant),
            "map": entries, "pos_x": list(pos_x), "pos_y": list(pos_y), "sub_x": list(sub_x),
            "sub_y": list(sub_y),
            "scale": list(scales) if scales is not None else default_scales()}


def make_dual(ant_of_port=None, dual=1, pol=None):
    """sdw_bank_dual_t: the DUAL bit and the polarization bit of every antenna index.

    ``pol`` gives the 32 map bits directly; otherwise antenna ``ant_of_port[p]``
    carries polarization p // 16 and unmapped antennas read 0.
    """
    bits = [0] * P("N_ANT")
    if pol is not None:
        bits = [int(bit) for bit in pol]
    elif ant_of_port is not None:
        for port, antenna in enumerate(ant_of_port):
            bits[int(antenna)] = port // P("N_ELEM")
    return {"dual": int(dual), "pol": bits}


SINGLE = {"dual": 0, "pol": [0] * P("N_ANT")}


def cal_address(pol, channel, elem):
    """Calibration address {pol, channel, elem}."""
    return pol * P("CAL_POL_ENTRIES") + channel * P("N_ELEM") + elem


def unity_cal():
    """Calibration of one bank: 2048 (i, q) words equal to 1.0 in Q2.14."""
    return [(1 << P("CAL_FRAC"), 0)] * P("CAL_ENTRIES")


def cal_from_words(words, words_pol1=None):
    """Flatten (64, 16, 2) arrays of calibration words to 2048 (i, q) pairs at {pol, channel, elem}.

    Without ``words_pol1`` (a single bank) the polarization 1 half is zero,
    because a single bank never reads it.
    """
    def flat(table):
        return [(int(table[a // P("N_ELEM")][a % P("N_ELEM")][0]), int(table[a // P("N_ELEM")][a % P("N_ELEM")][1]))
                for a in range(P("CAL_POL_ENTRIES"))]

    second = flat(words_pol1) if words_pol1 is not None else [(0, 0)] * P("CAL_POL_ENTRIES")
    return flat(words) + second


def cal_lines(cal):
    """sdw_cal_coef_t hex lines of one bank's calibration."""
    return [pack.hex_line("sdw_cal_coef_t", {"i": i, "q": q}) for i, q in cal]


def scenario_module():
    """The scenario generator of dv/model (imported from the folder above this package)."""
    import importlib
    import os
    import sys
    folder = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    if folder not in sys.path:
        sys.path.insert(0, folder)
    return importlib.import_module("scenario")


def scenario_job(name, index, job, bank=0, epoch=1, param=None, **cte_overrides):
    """One realistic packet of the scenario generator as a job.

    Returns (cte, tab, desc, cal): the scenario packet (its ``beats`` are the
    IQ port beats), the bank table, the job descriptor and the calibration of
    the bank.  A single-source packet is drawn with a continuous tone
    (``coherent=True``), because a transmitter's phase does not jump between
    snapshots.
    """
    from . import ingest

    scenario = scenario_module()

    if cte_overrides.get("n_sources", 1) == 1 and "sources" not in cte_overrides:
        cte_overrides.setdefault("coherent", True)
    cte = scenario.random_cte(name, index, **cte_overrides)
    tab = make_tab(cte.ant_of_elem, cte.ref_ant)
    hdr = ingest.header_fields([beat[0] for beat in cte.beats[:3]])
    desc = make_desc(hdr, seq=job, bank=bank, epoch=epoch, **(param or {}))
    return cte, tab, desc, cal_from_words(cte.cal_words)


def dual_scenario_job(name, index, job, bank=0, epoch=1, param=None, **cte_overrides):
    """One packet of the dual scenario generator as a job.

    Returns (cte, tab, dual, desc, cal): the packet, the bank table and
    polarization table, the job descriptor and the 2,048-word calibration.
    """
    from . import ingest

    scenario = scenario_module()
    if cte_overrides.get("n_sources", 1) == 1 and "sources" not in cte_overrides:
        cte_overrides.setdefault("coherent", True)
    cte = scenario.random_dual_cte(name, index, **cte_overrides)
    tab = make_tab(ref_ant=cte.ref_ant, ant_of_port=cte.ant_of_port)
    hdr = ingest.header_fields([beat[0] for beat in cte.beats[:3]])
    desc = make_desc(hdr, seq=job, bank=bank, epoch=epoch, **(param or {}))
    return cte, tab, make_dual(cte.ant_of_port), desc, cal_from_words(cte.cal_words, cte.cal_words_pol1)


# Bank images

def image_dual(image):
    """DUAL bit of the control word, which returns first from memory."""
    return (int.from_bytes(image[P("IMG_CTRL_OFS"):P("IMG_CTRL_OFS") + 8], "little") >> P("IMG_DUAL_BIT")) & 1


def image_length(image):
    """Bytes the loader reads: 4,352 with DUAL clear, 8,448 with it set."""
    return P("IMG_DUAL_BYTES") if image_dual(image) else P("IMG_BYTES")


def image_tables(image):
    """(tab, cal, ok) of a bank image (4,352 bytes, or 8,448 with DUAL set).

    Bytes past the end of ``image`` read as zero, as memory behind a short
    buffer would in a test.
    """
    image = bytes(image) + bytes(max(0, image_length(image) - len(image)))

    def word(offset, size):
        return int.from_bytes(image[offset:offset + size], "little")

    def signed16(value):
        return value - 0x10000 if value & 0x8000 else value

    control_word = word(P("IMG_CTRL_OFS"), 8)
    sweeps = control_word & 0xF
    el_steps = (control_word >> 8) & 0x1F
    ok = P("SWEEP_MIN") <= sweeps <= P("SWEEP_MAX") and 1 <= el_steps <= 30
    pos_x = [signed16(word(P("IMG_GEOM_OFS") + 4 * k, 2)) for k in range(P("N_HALF"))]
    pos_y = [signed16(word(P("IMG_GEOM_OFS") + 4 * k + 2, 2)) for k in range(P("N_HALF"))]
    sub_x = [signed16(word(P("IMG_SUB_OFS") + 4 * m, 2)) for m in range(P("SUB_HALF"))]
    sub_y = [signed16(word(P("IMG_SUB_OFS") + 4 * m + 2, 2)) for m in range(P("SUB_HALF"))]
    scales = [word(P("IMG_SCALE_OFS") + 2 * ch, 2) for ch in range(P("N_CHAN"))]
    entries = []
    for antenna in range(P("N_ANT")):
        byte = image[P("IMG_MAP_OFS") + antenna]
        entries.append({"valid": byte >> 7, "elem": byte & 0xF})
    tab = {"sweeps": sweeps, "el_steps": el_steps, "smooth": (control_word >> P("IMG_SMOOTH_BIT")) & 1,
           "ref_ant": (control_word >> 16) & 0x1F, "map": entries, "pos_x": pos_x, "pos_y": pos_y,
           "sub_x": sub_x, "sub_y": sub_y, "scale": scales}
    dual = image_dual(image)
    cal = []
    for pol, base in enumerate((P("IMG_CAL_OFS"), P("IMG_CAL1_OFS"))):
        for entry in range(P("CAL_POL_ENTRIES")):
            if pol and not dual:
                cal.append((0, 0))
                continue
            value = word(base + 4 * entry, 4)
            cal.append((signed16(value & 0xFFFF), signed16(value >> 16)))
    return tab, cal, ok


def image_dual_table(image):
    """sdw_bank_dual_t of a bank image: DUAL and bit 4 of every map byte (kept even in a single bank)."""
    return make_dual(dual=image_dual(image),
                     pol=[(image[P("IMG_MAP_OFS") + antenna] >> P("IMG_MAP_POL_BIT")) & 1
                          for antenna in range(P("N_ANT"))])


# Records

def track_word(fields):
    """Record beat 7 from sdw_track_fields_t; zero without a track update."""
    if fields is None:
        return 0
    return ((fields["az"] << P("REC7_AZ_LSB")) | (fields["el"] << P("REC7_EL_LSB"))
            | (fields["state"] << P("REC7_STATE_LSB")) | (fields["peak"] << P("REC7_PEAK_LSB"))
            | (fields["updates"] << P("REC7_UPDATES_LSB")) | (fields["residual"] << P("REC7_RESIDUAL_LSB")))


def record_words(desc, stat, result=None, track=None):
    """Eight 64-bit record words of a retired job; ``track`` holds the fields of beat 7."""
    hdr = desc["hdr"]
    n_src = result["n_src"] if result is not None else 0
    w0 = (desc["seq"] | (stat["status"] << 16) | (n_src << 24) | (stat["n_snap"] << 26)
          | (stat["ctx_restart"] << 29) | (stat["ctx_written"] << 30) | (desc["bank"] << 31)
          | (stat.get("ctx_lookup", 0) << P("REC_CTX_LOOKUP_BIT"))
          | (stat.get("dual", 0) << P("REC_DUAL_BIT")) | (stat.get("ref_outside", 0) << P("REC_REF_OUTSIDE_BIT"))
          | (desc["epoch"] << 32) | (hdr["channel"] << 48) | (hdr["cte_len"] << 54) | (hdr["slot_2us"] << 59))
    w1 = hdr["dev_addr"] | ((stat["offset_step"] & 0xFFFF) << 48)
    w2 = hdr["timestamp"] | (stat["count"] << 32)
    peaks = [0, 0, 0]
    w6 = 0
    if result is not None:
        for rank in range(n_src):
            peak = result["peak"][rank]
            peaks[rank] = peak["az"] | (peak["el"] << 16) | (peak["cost"] << 32)
        quality = result["quality"]
        w6 = ((quality["log2_lmax"] & 0xFFFF) | ((quality["log2_lnext"] & 0xFFFF) << 16)
              | ((quality["log2_noise"] & 0xFFFF) << 32) | ((quality["mdl_margin"] & 0xFFFF) << 48))
    return [w0, w1, w2] + peaks + [w6, track_word(track)]

class Banks:
    """Banks A and B, their load and commit, and the epoch."""

    def __init__(self):
        self.tabs = [None, None]
        self.cals = [None, None]
        self.duals = [None, None]
        self.ready = [False, False]
        self.active = None
        self.epoch = 0

    def load(self, bank, image):
        """Load an image; returns False for a bad control word (the bank stays FREE)."""
        if bank == self.active:
            return False
        tab, cal, ok = image_tables(image)
        self.ready[bank] = ok
        if ok:
            self.tabs[bank], self.cals[bank], self.duals[bank] = tab, cal, image_dual_table(image)
        return ok

    def commit(self, bank):
        """Flip to a READY bank at a packet boundary; the epoch counts every flip and wraps at 2^16."""
        if not self.ready[bank] or bank == self.active:
            return False
        self.active = bank
        self.ready[bank] = False
        self.epoch = (self.epoch + 1) & 0xFFFF
        return True


# Ring arithmetic

def ring_address(base, size_log2, head):
    return base + 64 * (head % (1 << size_log2))


def ring_full(head, tail, size_log2):
    return (head - tail) % (1 << 32) == 1 << size_log2


def tail_write_ok(new_tail, tail, head):
    """A RING_TAIL write is accepted when it moves TAIL forward by at most the occupancy."""
    return (new_tail - tail) % (1 << 32) <= (head - tail) % (1 << 32)
