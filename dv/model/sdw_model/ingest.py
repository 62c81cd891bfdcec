"""Packet parse, checks and forwarding of sdw_ingest

A packet is a list of AXI4-Stream beats (tdata, tuser, tlast).  ``parse``
returns the ingest-to-drift beats of the packet, its header event and its
status, exactly as the unit's ports carry them.
"""

from . import pack

P = pack.param
ST = pack.STATUS

HDR_BIT = P("TUSER_HDR_BIT")
SW_BIT = P("TUSER_SW_BIT")
REF_BIT = P("TUSER_REF_BIT")
ANT_MASK = (1 << P("ANT_W")) - 1
N_REF = P("N_REF")
N_ELEM = P("N_ELEM")
FLAGS_HEADER = 0b100
FLAGS_REFERENCE = 0b001
FLAGS_SWITCHED = 0b010


def flags(tuser):
    """(header, switch, reference) flags as a 3-bit value."""
    return (((tuser >> HDR_BIT) & 1) << 2) | (((tuser >> SW_BIT) & 1) << 1) | ((tuser >> REF_BIT) & 1)


def switched_count(cte_len, slot_2us):
    return 2 * cte_len - 3 if slot_2us else 4 * cte_len - 6


def is_dual(dual):
    return bool(dual is not None and dual["dual"])


def sweep_length(dual):
    """P: 16 beats a sweep in a single bank, 32 in a dual bank."""
    return P("SWEEP_DUAL") if is_dual(dual) else P("SWEEP_SINGLE")


def sweep_counts(n_sw, dual):
    """(W, N_SNAP) of a packet of ``n_sw`` switched beats in the bank's mode."""
    whole = n_sw // sweep_length(dual)
    return whole, (2 * whole if is_dual(dual) else whole)


def forwarded_count(n_sw, dual):
    """Switched beats ingest forwards: the whole sweeps, and every trailing beat when W = 1."""
    whole, _ = sweep_counts(n_sw, dual)
    return n_sw if whole == 1 else whole * sweep_length(dual)


def port_of(antenna, tab, dual):
    """(pol, elem) of an antenna index; the polarization bit reads as 0 in a single bank."""
    pol = dual["pol"][antenna] if is_dual(dual) else 0
    return pol, tab["map"][antenna]["elem"]


def split_iq(tdata):
    i = tdata & 0xFFFF
    q = (tdata >> 16) & 0xFFFF
    return (i - 0x10000 if i & 0x8000 else i), (q - 0x10000 if q & 0x8000 else q)


def header_fields(words):
    """sdw_hdr_t of the header words received (missing words read as zero)."""
    words = list(words) + [0] * (3 - len(words))
    return {
        "dev_addr": ((words[1] & 0xFFFF) << 32) | words[0],
        "channel": (words[1] >> P("HDR1_CHAN_LSB")) & ((1 << P("CHAN_W")) - 1),
        "cte_len": (words[1] >> P("HDR1_LEN_LSB")) & ((1 << P("CTE_LEN_W")) - 1),
        "slot_2us": (words[1] >> P("HDR1_SLOT_BIT")) & 1,
        "timestamp": words[2] & 0xFFFFFFFF,
    }


def parse(beats, tab, slot, seq, dual=None):
    """Return (samples, hdr_event, status) of one packet.

    ``beats`` ends with the TLAST beat; ``tab`` is the sdw_bank_tab_t and
    ``dual`` the sdw_bank_dual_t of the job's bank (None reads as a single
    bank); ``slot`` and ``seq`` come from the grant.
    """
    tag = {"slot": slot, "seq": seq & ((1 << P("SEQ_TAG_W")) - 1)}
    period = sweep_length(dual)
    status = ST["ST_OK"]
    out = []
    header_words = []
    p_last = None
    snaps = 0
    forwarded = 0
    seen = set()
    ref_entry = tab["map"][tab["ref_ant"]]
    ref_pol, _ = port_of(tab["ref_ant"], tab, dual)

    for position, (tdata, tuser, tlast) in enumerate(beats):
        if position < 3:
            header_words.append(tdata)
        if status != ST["ST_OK"]:
            continue
        antenna = tuser & ANT_MASK
        error = None

        # Expected flags of the position
        if position < 3:
            expected = FLAGS_HEADER
        elif position < 3 + N_REF:
            expected = FLAGS_REFERENCE
        else:
            expected = FLAGS_SWITCHED
        if flags(tuser) != expected or (tlast and position < 2):
            error = ST["ST_ERR_HEADER"]

        # Length fields of beat 1
        if error is None and position == 1:
            cte_len = (tdata >> P("HDR1_LEN_LSB")) & ((1 << P("CTE_LEN_W")) - 1)
            slot_2us = (tdata >> P("HDR1_SLOT_BIT")) & 1
            if cte_len < P("CTE_LEN_MIN") or cte_len > P("CTE_LEN_MAX"):
                error = ST["ST_ERR_LENGTH"]
            else:
                n_sw = switched_count(cte_len, slot_2us)
                if n_sw < period:
                    error = ST["ST_ERR_LENGTH"]
                else:
                    _, snaps = sweep_counts(n_sw, dual)
                    forwarded = forwarded_count(n_sw, dual)
                    p_last = 10 + n_sw

        # Too many beats
        if error is None and p_last is not None and position == p_last and not tlast:
            error = ST["ST_ERR_LENGTH"]

        # Antenna checks
        sample = None
        if error is None and 3 <= position < 3 + N_REF:
            if antenna != tab["ref_ant"] or not ref_entry["valid"]:
                error = ST["ST_ERR_ANTENNA"]
            else:
                sample = (1, position - 3, ref_pol, ref_entry["elem"])
        elif error is None and position >= 3 + N_REF:
            n = position - 3 - N_REF
            pol, elem = port_of(antenna, tab, dual)
            if n % period == 0:
                seen = set()
            if not tab["map"][antenna]["valid"] or (pol, elem) in seen:
                error = ST["ST_ERR_ANTENNA"]
            else:
                seen.add((pol, elem))
                if n < forwarded:
                    sample = (0, n, pol, elem)

        # Early TLAST
        if error is None and tlast and p_last is not None and 2 <= position < p_last:
            error = ST["ST_ERR_TRUNC"]

        if error is not None:
            status = error
            continue

        # Forward the sample; a good TLAST beat of a one-sweep packet goes out ahead of the marker
        if sample is not None:
            i, q = split_iq(tdata)
            out.append({"tag": dict(tag), "eop": 0, "err": ST["ST_OK"], "n_snap": snaps, "ref_smp": sample[0],
                        "index": sample[1], "pol": sample[2], "elem": sample[3], "q": q, "i": i})

    out.append({"tag": dict(tag), "eop": 1, "err": status, "n_snap": snaps if status == ST["ST_OK"] else 0,
                "ref_smp": 0, "index": 0, "pol": 0, "elem": 0, "q": 0, "i": 0})
    hdr_event = {"slot": slot, "hdr": header_fields(header_words)}
    return out, hdr_event, status


def parse_aborted(beats, position, tab, slot, seq, dual=None):
    """Return (samples, hdr_event) of a packet whose abort comes before beat ``position``.

    Samples stop at the abort and no marker follows.  The header event keeps
    every header beat of the packet, also those that arrive after the abort.
    """
    forwarded, _, _ = parse(beats[:position] + [(0, 0, 1)], tab, slot, seq, dual)
    samples = [sample for sample in forwarded if not sample["eop"]]
    end = next((n for n, beat in enumerate(beats) if beat[2]), len(beats) - 1)
    hdr_event = {"slot": slot, "hdr": header_fields([beat[0] for beat in beats[:min(3, end + 1)]])}
    return samples, hdr_event
