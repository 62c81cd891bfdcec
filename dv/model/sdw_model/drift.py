"""Carrier-offset removal and calibration of sdw_drift

``process`` takes the ingest beats of one job (samples and marker), the job
descriptor, the calibration table of the job's bank and the bank's DUAL bit,
and returns the drift-to-cov beats, the drift event and the calibration
addresses read. Phases are in turns: a 24-bit phase has 2**24 units a turn, a
30-bit one 2**30.
"""

from . import pack

ST = pack.STATUS
N_ELEM = pack.param("N_ELEM")
CAL_POL_ENTRIES = pack.param("CAL_POL_ENTRIES")
SWEEP_SINGLE = pack.param("SWEEP_SINGLE")
SWEEP_DUAL = pack.param("SWEEP_DUAL")

ATAN = [2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860, 10430, 5215,
        2608, 1304, 652, 326, 163, 81, 41, 20, 10, 5]
KINV = 39797
TONE_STEP = 16384
VEC_ITER = 20
ROT_ITER = 16
CANDIDATES = (0, -1, 1, -2, 2)

# Bridge weight G of single packets of two or more sweeps, by bridge size: (1 us, 2 us)
GAIN_TABLE = {1: (37, 149), 2: (67, 267), 3: (91, 365), 4: (111, 446)}

# Bridge weight G of every other packet, by (dual, slot_us): (bridge size 1, bridge size 2)
SWEEP_GAIN_TABLE = {(False, 1): (34, 56), (False, 2): (134, 223), (True, 1): (141, 243), (True, 2): (563, 973)}

# Working bands of the reference position p0, by (dual, slot_us): bit p0 set inside a band
REF_MASKS = {(False, 1): 0x0000_0FFF, (False, 2): 0x0000_0F3E, (True, 1): 0x01FF_0FFC, (True, 2): 0x0000_0000}


def _runs(mask):
    runs = []
    p0 = 0
    while mask >> p0:
        if mask >> p0 & 1:
            first = p0
            while mask >> p0 & 1:
                p0 += 1
            runs.append((first, p0 - 1))
        else:
            p0 += 1
    return runs


REF_BANDS = {key: _runs(mask) for key, mask in REF_MASKS.items()}


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def clamp(value, low, high):
    return max(low, min(high, value))


def vector(x, y):
    """CORDIC vectoring: (angle in 2**-24 turn, magnitude, pre-shift)."""
    u = abs(x) | abs(y)
    sh = 36 - (u.bit_length() - 1) if u else 0
    big_x = wrap(x << sh, 40)
    big_y = wrap(y << sh, 40)
    if big_x < 0:
        big_x, big_y, angle = -big_x, -big_y, 1 << 23
    else:
        angle = 0
    for i in range(VEC_ITER):
        if big_y >= 0:
            big_x, big_y, angle = big_x + (big_y >> i), big_y - (big_x >> i), angle + ATAN[i]
        else:
            big_x, big_y, angle = big_x - (big_y >> i), big_y + (big_x >> i), angle - ATAN[i]
        big_x, big_y, angle = wrap(big_x, 40), wrap(big_y, 40), angle % (1 << 24)
    return wrap(angle, 24), big_x, sh


def rotate(i, q, theta):
    """De-rotate a 16-bit sample by a 30-bit phase; 22-bit X, Y with 4 fraction bits and gain K."""
    phi = (-((theta + (1 << 5)) >> 6)) % (1 << 24)
    quadrant = ((phi + (1 << 21)) >> 22) % 4
    z = ((phi + (1 << 21)) % (1 << 22)) - (1 << 21)
    x0, y0 = i * 16, q * 16
    x, y = [(x0, y0), (-y0, x0), (-x0, -y0), (y0, -x0)][quadrant]
    for k in range(ROT_ITER):
        if z >= 0:
            x, y, z = x - (y >> k), y + (x >> k), z - ATAN[k]
        else:
            x, y, z = x + (y >> k), y - (x >> k), z + ATAN[k]
        x, y = wrap(x, 22), wrap(y, 22)
    return x, y


def sweep_length(dual):
    return SWEEP_DUAL if dual else SWEEP_SINGLE


def whole_sweeps(snaps, dual):
    return snaps // 2 if dual else snaps


def reference_position(ports, ref_port, dual):
    """Position p0 of the reference port in the first sweep."""
    return ports[:sweep_length(dual)].index(ref_port)


def ref_outside(p0, dual, slot_us):
    return 0 if REF_MASKS[(bool(dual), slot_us)] >> p0 & 1 else 1


def bridge_gain(bridge_size, snaps, dual, slot_us):
    if not dual and snaps >= 2:
        return GAIN_TABLE[bridge_size][slot_us - 1]
    return SWEEP_GAIN_TABLE[(bool(dual), slot_us)][bridge_size - 1]


def estimate(ref, sw, elems, e_ref, snaps, slot_us, pols=None, ref_pol=0, dual=False):
    """Return (d30, a_z, M_z, sh_z) from the stored samples of a job.

    ``sw`` holds every switched sample received, the trailing ones of a
    packet of one whole sweep included, and ``pols`` their polarizations
    (all 0 when omitted).
    """
    period = sweep_length(dual)
    sweeps = whole_sweeps(snaps, dual)
    lam = 4 + slot_us + (1 if dual else 0)
    pols = pols if pols is not None else [0] * len(elems)
    ports = list(zip(pols, elems))
    ref_port = (ref_pol, e_ref)
    end = period * sweeps if sweeps >= 2 else len(sw)

    # Reference phase step
    zr = zi = 0
    for k in range(1, 8):
        ai, aq = ref[k]
        bi, bq = ref[k - 1]
        zr += ai * bi + aq * bq
        zi += aq * bi - ai * bq
    a_z, m_z, sh_z = vector(zr, zi)

    # Same-port pairs one sweep apart
    wr_ = wi = 0
    c_w = 0
    for n in range(period, end):
        if ports[n] == ports[n - period]:
            ai, aq = sw[n]
            bi, bq = sw[n - period]
            wr_ += ai * bi + aq * bq
            wi += aq * bi - ai * bq
            c_w += 1
    if sweeps < 1 or c_w == 0:
        return a_z * (1 << 6), a_z, m_z, sh_z

    # Bridge from the reference period to the reference port's switched samples
    a_w = vector(wr_, wi)[0]
    p0 = ports[:period].index(ref_port)
    bridge = [s for s in range((end - p0 + period - 1) // period) if ports[period * s + p0] == ref_port]
    rr = ri = 0
    for k in range(8):
        x, y = rotate(ref[k][0], ref[k][1], ((2 * k - 7) * a_z * (1 << 5)) % (1 << 30))
        rr += x
        ri += y
    br = bi_ = 0
    for s in bridge:
        x, y = rotate(sw[period * s + p0][0], sw[period * s + p0][1], (s * a_w * (1 << 6)) % (1 << 30))
        br += x
        bi_ += y
    a_r = vector(rr, ri)[0]
    a_b = vector(br, bi_)[0]
    beta = wrap(a_b - a_r, 24)

    # Whole turns over one sweep period
    d1 = a_z * (1 << lam) - a_w
    m0 = (d1 + (1 << 23)) >> 24
    n_ratio = 9 + (4 * p0 + 2) * slot_us
    nu = lam + 1
    gain = bridge_gain(len(bridge), snaps, dual, slot_us)
    best = None
    for c in CANDIDATES:
        m = m0 + c
        e1 = d1 - m * (1 << 24)
        pred = ((a_w + m * (1 << 24)) * n_ratio) >> nu
        e2 = wrap(beta - pred, 24)
        c1 = e1 >> 12
        c2 = e2 >> 9
        cost = c1 * c1 + ((gain * c2 * c2) >> 6)
        if best is None or cost < best[0]:
            best = (cost, m)
    m = best[1]
    return (a_w * (1 << 6) + m * (1 << 30)) >> lam, a_z, m_z, sh_z


def calibrate(x, y, coef):
    """Calibration multiply, gain removal and rounding to 16-bit I and Q."""
    ci, cq = coef
    pr = x * ci - y * cq
    pj = x * cq + y * ci
    sr = pr >> 8
    sj = pj >> 8
    i = clamp((sr * KINV + (1 << 25)) >> 26, -32768, 32767)
    q = clamp((sj * KINV + (1 << 25)) >> 26, -32768, 32767)
    return i, q


def process(samples, desc, cal, dual=False):
    """One job through drift.

    ``samples`` are the job's sdw_ing_smp_t beats ending with the marker,
    ``desc`` its sdw_job_desc_t, ``cal`` a callable from the address
    1024 * pol + 16 * channel + elem to (ci, cq) for the job's bank, and
    ``dual`` the DUAL bit of that bank.  Returns (cov beats, drift event,
    status, calibration addresses).
    """
    marker = samples[-1]
    tag = marker["tag"]
    param = desc["param"]
    slot_us = 2 if desc["hdr"]["slot_2us"] else 1
    snaps = marker["n_snap"]
    ref_beats = [s for s in samples[:-1] if s["ref_smp"]]
    sw_beats = [s for s in samples[:-1] if not s["ref_smp"]]
    ref = [(s["i"], s["q"]) for s in ref_beats]
    sw = [(s["i"], s["q"]) for s in sw_beats]
    elems = [s["elem"] for s in sw_beats]
    pols = [s.get("pol", 0) for s in sw_beats]
    e_ref = ref_beats[0]["elem"] if ref_beats else 0
    pol_ref = ref_beats[0].get("pol", 0) if ref_beats else 0
    whole = 16 * snaps

    # Receive sums
    p_ref = sum(i * i + q * q for i, q in ref)
    p_sw = sum(i * i + q * q for i, q in sw[:whole])
    sat = any(abs(v) >= 32767 for pair in ref + sw for v in pair)

    # Status and step
    status = ST["ST_OK"]
    step16 = 0
    d30 = 0
    outside = 0
    if marker["err"] != ST["ST_OK"]:
        status = marker["err"]
    elif sat:
        status = ST["ST_ERR_SAT"]
    elif p_ref < 8 * param["power_min"] or p_sw < whole * param["power_min"]:
        status = ST["ST_ERR_POWER"]
    else:
        d30, a_z, m_z, sh_z = estimate(ref, sw, elems, e_ref, snaps, slot_us, pols, pol_ref, dual)
        step16 = clamp((d30 + (1 << 13)) >> 14, -32767, 32767)
        p0 = reference_position(list(zip(pols, elems)), (pol_ref, e_ref), dual)
        outside = ref_outside(p0, dual, slot_us)
        if ((m_z * KINV) >> sh_z) < param["coherence_min"] * p_ref:
            status = ST["ST_ERR_COHERE"]
        elif abs(step16 - TONE_STEP) > param["offset_max"]:
            status = ST["ST_ERR_OFFSET"]
    event = {"slot": tag["slot"], "offset_step": step16, "ref_outside": outside}

    # De-rotation and calibration of the whole sweeps
    out = []
    addresses = []
    if status == ST["ST_OK"]:
        channel = desc["hdr"]["channel"]
        for n in range(whole):
            theta = (d30 * (8 + (2 * n + 1) * slot_us)) % (1 << 30)
            x, y = rotate(sw[n][0], sw[n][1], theta)
            address = CAL_POL_ENTRIES * pols[n] + channel * N_ELEM + elems[n]
            addresses.append(address)
            i, q = calibrate(x, y, cal(address))
            out.append({"tag": dict(tag), "eop": 0, "err": ST["ST_OK"], "n_snap": snaps, "pol": pols[n],
                        "elem": elems[n], "q": q, "i": i})
    out.append({"tag": dict(tag), "eop": 1, "err": status, "n_snap": snaps if status == ST["ST_OK"] else 0,
                "pol": 0, "elem": 0, "q": 0, "i": 0})
    return out, event, status, addresses
