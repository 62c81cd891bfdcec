"""Vectors of the ingest unit testbench

Files of a case directory:

- ``in_axis.hex``: IQ port beats, one a line, the 41-bit value
  {tlast, tuser[7:0], tdata[31:0]} in 11 hex digits;
- ``alloc.hex``: one grant per packet in packet order, the 19-bit value
  {slot[1:0], seq[15:0], bank} in 5 hex digits;
- ``tab.hex``: ``sdw_bank_tab_t`` of bank 0, then bank 1;
- ``dual.hex``: ``sdw_bank_dual_t`` of bank 0, then bank 1;
- ``abort.hex``: axis line numbers (hex, ascending) before which an abort is
  pulsed; a listed line lies inside a packet after its first beat, and the
  rest of that packet is consumed with no samples and no marker, its header
  beats still captured;
- ``out_smp.hex``: expected ``sdw_ing_smp_t`` beats;
- ``out_hdr.hex``: expected ``sdw_hdr_evt_t`` events;
- ``out_close.hex``: expected close-event slots, one hex digit a line.

Packet j is granted slot j mod 4, sequence number j and the bank its case
names.
"""

import os

import numpy as np

from . import control, ingest, pack, rng

ST = pack.STATUS
N = pack.param("N_ELEM")
N_PORT = pack.param("N_PORT")
HDR = 1 << pack.param("TUSER_HDR_BIT")
REF = 1 << pack.param("TUSER_REF_BIT")
SW = 1 << pack.param("TUSER_SW_BIT")

CASES = {
    "scenario_packets": "packets of the scenario generator on the bank's map, 1 and 2 us slots",
    "good_packets": "synthetic packets at 1 and 2 us slots, every CTE length that gives 1 to 4 snapshots",
    "header_flags": "a header beat with a wrong flag, then a good packet",
    "header_short": "TLAST at beat 0 and at beat 1, each followed by a good packet",
    "length_range": "CTE length 1, 0, 21 and 31, then a good packet",
    "too_short": "CTE lengths 5 (1 us) and 9 (2 us): fewer than 16 switched samples",
    "too_long": "a packet with more beats than its length gives",
    "truncated": "TLAST at beat 2, in the reference period and in the second snapshot",
    "ref_antenna": "a reference beat with another antenna, and a bank whose reference antenna is unmapped",
    "unmapped_antenna": "a switched beat with an unmapped antenna index",
    "repeated_element": "an element repeated in a full snapshot and in the trailing partial snapshot",
    "wrong_flags_sample": "a switched beat flagged as reference and a reference beat flagged as switched",
    "bank_select": "packets alternating between banks with different maps",
    "abort_mid_packet": "aborts in the header, the reference period and the switched samples",
    "back_to_back": "twelve mixed good and bad packets back to back",
    "fuzz": "forty packets, each with up to three random faults (flags, TLAST, length, antenna, bank)",
    "very_long": "packets of 300 and 600 beats, past the 255 the beat position counts to, each followed by a good one",
    "dual_sweeps": "dual packets at every CTE length of one and two sweeps, 1 and 2 us slots",
    "dual_map_orders": "dual packets in element blocks, alternating feeds, one fixed and a new random order per sweep",
    "dual_too_short": "dual packets of 17 to 31 switched beats, and one below 16, each followed by a good one",
    "dual_repeated_port": "a port repeated in the first and in the second sweep, beside a good sweep with both feeds adjacent",
    "dual_repeated_port_trailing": "a port repeated in the trailing beats of one- and two-sweep packets and at TLAST",
    "dual_unmapped_port": "an unmapped index at the start and the end of a dual sweep",
    "dual_wrong_ref_port": "reference beats on the other feed of the reference element, and an unmapped reference port",
    "single_ignores_pol": "a single bank whose map sets polarization bits, and an element reached by two antennas",
    "trailing_forward": "one-sweep packets of both modes at every length, some followed by a one-beat packet",
    "mode_change": "dual jobs after single ones, each on its own bank, one and two sweeps",
    "dual_fuzz": "forty packets on a dual and a single bank, each with up to three random faults",
}

DUAL_CASES = [name for name in CASES if name.startswith("dual_")] + ["single_ignores_pol", "trailing_forward",
                                                                      "mode_change"]

FAULTS = ["flag", "tlast", "antenna", "length", "port", "early_tlast"]


def grant(job, bank=0):
    return {"slot": job % 4, "seq": job, "bank": bank}


def fixed_tab(generator):
    """A bank with a random one-to-one map and reference antenna."""
    ant_of_elem = [int(a) for a in generator.permutation(32)[:N]]
    return control.make_tab(ant_of_elem, ant_of_elem[int(generator.integers(N))]), ant_of_elem


def dual_bank(generator):
    """A dual bank: every antenna index reaches one port 16 * pol + elem, random reference port.

    Returns (tab, dual, ant_of_port).
    """
    ant_of_port = [int(a) for a in generator.permutation(N_PORT)]
    ref_ant = ant_of_port[int(generator.integers(N_PORT))]
    tab = control.make_tab(ref_ant=ref_ant, ant_of_port=ant_of_port)
    return tab, control.make_dual(ant_of_port=ant_of_port), ant_of_port


def random_sweep(generator):
    return [(int(port) // N, int(port) % N) for port in generator.permutation(N_PORT)]


def block_sweep(generator, first_pol=0):
    return [(pol, int(elem)) for pol in (first_pol, 1 - first_pol) for elem in generator.permutation(N)]


def alternate_sweep(generator, first_pol=0):
    return [(pol, int(elem)) for elem in generator.permutation(N) for pol in (first_pol, 1 - first_pol)]


def make_dual_packet(bank, generator, cte_len=20, slot_2us=0, sweep=None, amplitude=6000):
    """A synthetic dual packet: ``sweep(k)`` gives the 32 ports of sweep k, a new random order by default."""
    tab, _, ant_of_port = bank
    n_sw = ingest.switched_count(cte_len, slot_2us)
    addr = int(generator.integers(1 << 48))
    words = [addr & 0xFFFFFFFF,
             ((addr >> 32) & 0xFFFF) | (int(generator.integers(64)) << 16) | ((cte_len & 0x1F) << 22)
             | (slot_2us << 27), int(generator.integers(1 << 32))]
    beats = [(w, HDR, 0) for w in words]
    for _ in range(8):
        beats.append((iq(generator, amplitude), REF | tab["ref_ant"], 0))
    orders = []
    for n in range(max(n_sw, 0)):
        if n % N_PORT == 0:
            orders.append(sweep(n // N_PORT) if sweep is not None else random_sweep(generator))
        pol, elem = orders[-1][n % N_PORT]
        beats.append((iq(generator, amplitude), SW | ant_of_port[N * pol + elem], 0))
    last = beats[-1]
    beats[-1] = (last[0], last[1], 1)
    return beats


def antenna_of(bank, pol, elem):
    return bank[2][N * pol + elem]


def port_at(bank, beats, position):
    """(pol, elem) the switched beat at ``position`` reaches."""
    antenna = beats[position][1] & 0x1F
    return bank[2].index(antenna) // N, bank[2].index(antenna) % N


def make_packet(tab_info, generator, cte_len=20, slot_2us=0, pattern=None, amplitude=6000):
    """A synthetic packet on the given map: header, 8 reference beats, switched beats."""
    tab, ant_of_elem = tab_info
    n_sw = ingest.switched_count(cte_len, slot_2us)
    addr = int(generator.integers(1 << 48))
    words = [addr & 0xFFFFFFFF,
             ((addr >> 32) & 0xFFFF) | (int(generator.integers(64)) << 16) | ((cte_len & 0x1F) << 22)
             | (slot_2us << 27), int(generator.integers(1 << 32))]
    beats = [(w, HDR, 0) for w in words]
    for _ in range(8):
        beats.append((iq(generator, amplitude), REF | tab["ref_ant"], 0))
    order = list(pattern) if pattern is not None else [int(e) for e in generator.permutation(N)]
    for n in range(max(n_sw, 0)):
        beats.append((iq(generator, amplitude), SW | ant_of_elem[order[n % N]], 0))
    last = beats[-1]
    beats[-1] = (last[0], last[1], 1)
    return beats


def iq(generator, amplitude):
    i = int(generator.integers(-amplitude, amplitude + 1)) & 0xFFFF
    q = int(generator.integers(-amplitude, amplitude + 1)) & 0xFFFF
    return (q << 16) | i


def set_beat(beats, position, tdata=None, tuser=None, tlast=None):
    old = beats[position]
    beats[position] = (old[0] if tdata is None else tdata, old[1] if tuser is None else tuser,
                       old[2] if tlast is None else tlast)


def truncate(beats, position):
    """Cut the packet so TLAST is at ``position``."""
    beats = beats[:position + 1]
    set_beat(beats, position, tlast=1)
    return beats


def build(case, seed):
    """Return (tabs, duals, packets, aborts).

    Packets are (beats, grant); aborts map packet index to beat position.
    """
    if case in DUAL_CASES:
        return build_dual(case, seed)
    generator = rng("ingest", case, seed)
    info = [fixed_tab(generator), fixed_tab(generator)]
    tabs = [info[0][0], info[1][0]]
    duals = [control.SINGLE, control.SINGLE]
    packets = []
    aborts = {}

    def good(**kw):
        return make_packet(info[0], generator, **kw)

    if case == "scenario_packets":
        scenario = control.scenario_module()
        ant_of_elem = np.array(info[0][1], dtype=np.int64)
        for index in range(8):
            slot_us = 1 + index % 2
            cte_len = int(generator.integers(6 if slot_us == 1 else 10, 21))
            cte = scenario.random_cte("ingest_" + str(seed), index, switching=(ant_of_elem, tabs[0]["ref_ant"]),
                                      cte_len=cte_len, slot_us=slot_us)
            packets.append(list(cte.beats))
    elif case == "good_packets":
        for slot_2us, lengths in ((0, range(6, 21)), (1, range(10, 21))):
            for cte_len in lengths:
                packets.append(good(cte_len=cte_len, slot_2us=slot_2us))
    elif case == "header_flags":
        for position, tuser in ((0, 0), (1, HDR | SW), (2, HDR | REF), (0, HDR | REF)):
            beats = good()
            set_beat(beats, position, tuser=tuser)
            packets.append(beats)
        packets.append(good(cte_len=7))
    elif case == "header_short":
        packets.append(truncate(good(), 0))
        packets.append(good(cte_len=6))
        packets.append(truncate(good(), 1))
        packets.append(good(cte_len=8, slot_2us=0))
    elif case == "length_range":
        for cte_len in (1, 0, 21, 31):
            beats = good()
            set_beat(beats, 1, tdata=(beats[1][0] & ~(0x1F << 22)) | (cte_len << 22))
            packets.append(beats)
        packets.append(good(cte_len=12, slot_2us=1))
    elif case == "too_short":
        packets.append(good(cte_len=5, slot_2us=0))
        packets.append(good(cte_len=9, slot_2us=1))
        packets.append(good(cte_len=2, slot_2us=1))
        packets.append(good(cte_len=6, slot_2us=0))
    elif case == "too_long":
        beats = good(cte_len=7)
        set_beat(beats, len(beats) - 1, tlast=0)
        beats += [(iq(generator, 100), SW | info[0][1][0], 0), (iq(generator, 100), SW | info[0][1][1], 1)]
        packets.append(beats)
        packets.append(good(cte_len=7))
    elif case == "truncated":
        packets.append(truncate(good(), 2))
        packets.append(truncate(good(), 6))
        packets.append(truncate(good(), 11 + 20))
        packets.append(truncate(good(cte_len=20), 11 + 72))
        packets.append(good(cte_len=10))
    elif case == "ref_antenna":
        beats = good()
        set_beat(beats, 7, tuser=REF | ((info[0][0]["ref_ant"] + 1) % 32))
        packets.append(beats)
        packets.append(good())
        # Bank 1 with its reference antenna unmapped
        unmapped = next(a for a in range(32) if not tabs[1]["map"][a]["valid"])
        tabs[1] = dict(tabs[1], ref_ant=unmapped)
        beats = make_packet((tabs[1], info[1][1]), generator)
        packets.append((beats, 1))
        packets.append(good(cte_len=9))
    elif case == "unmapped_antenna":
        unmapped = next(a for a in range(32) if not tabs[0]["map"][a]["valid"])
        beats = good()
        set_beat(beats, 11 + 37, tuser=SW | unmapped)
        packets.append(beats)
        beats = good()
        set_beat(beats, 11, tuser=SW | unmapped)
        packets.append(beats)
        packets.append(good())
    elif case == "repeated_element":
        pattern = [int(e) for e in generator.permutation(N)]
        beats = good(pattern=pattern)
        set_beat(beats, 11 + 16 + 9, tuser=SW | info[0][1][pattern[3]])
        packets.append(beats)
        beats = good(cte_len=20, pattern=pattern)
        set_beat(beats, 11 + 64 + 8, tuser=SW | info[0][1][pattern[0]])
        packets.append(beats)
        packets.append(good(cte_len=20))
    elif case == "wrong_flags_sample":
        beats = good()
        set_beat(beats, 20, tuser=REF | (beats[20][1] & 0x1F))
        packets.append(beats)
        beats = good()
        set_beat(beats, 4, tuser=SW | tabs[0]["ref_ant"])
        packets.append(beats)
        packets.append(good())
    elif case == "bank_select":
        for job in range(6):
            bank = job % 2
            packets.append((make_packet(info[bank], generator, cte_len=int(generator.integers(6, 21))), bank))
        beats = make_packet(info[1], generator)
        packets.append((beats, 0))
    elif case == "abort_mid_packet":
        packets.append(good())
        for position in (1, 2, 6, 11, 30, 75):
            packets.append(good())
            aborts[len(packets) - 1] = position
            packets.append(good(cte_len=int(generator.integers(6, 21))))
    elif case == "back_to_back":
        makers = [
            lambda: good(cte_len=int(generator.integers(6, 21))),
            lambda: truncate(good(), int(generator.integers(2, 40))),
            lambda: good(cte_len=4),
            lambda: good(slot_2us=1, cte_len=int(generator.integers(10, 21))),
        ]
        for _ in range(12):
            packets.append(makers[int(generator.integers(len(makers)))]())
    elif case == "very_long":
        # Good header and reference beats, then switched beats far past the length
        beats = good(cte_len=20)
        set_beat(beats, len(beats) - 1, tlast=0)
        while len(beats) < 300:
            beats.append((iq(generator, 3000), SW | info[0][1][len(beats) % N], 0))
        set_beat(beats, len(beats) - 1, tlast=1)
        packets.append(beats)
        packets.append(good(cte_len=6))
        # A header error at beat 0, then 600 beats that carry header, reference and switched flags
        beats = [(int(generator.integers(1 << 32)), (HDR, REF, SW)[n % 3] | int(generator.integers(32)), 0)
                 for n in range(600)]
        set_beat(beats, 0, tuser=SW)
        set_beat(beats, len(beats) - 1, tlast=1)
        packets.append(beats)
        packets.append(good(cte_len=13, slot_2us=1))
    elif case == "fuzz":
        for _ in range(40):
            bank = int(generator.integers(2))
            slot_2us = int(generator.integers(2))
            beats = make_packet(info[bank], generator, cte_len=int(generator.integers(2, 21)), slot_2us=slot_2us)
            for _ in range(int(generator.integers(0, 4))):
                position = int(generator.integers(len(beats)))
                fault = int(generator.integers(5))
                if fault == 0:
                    set_beat(beats, position, tuser=beats[position][1] ^ (1 << int(generator.integers(5, 8))))
                elif fault == 1 and position >= 1:
                    beats = truncate(beats, position)
                elif fault == 2:
                    set_beat(beats, position, tuser=(beats[position][1] & 0xE0) | int(generator.integers(32)))
                elif fault == 3:
                    set_beat(beats, 1, tdata=beats[1][0] ^ (1 << int(generator.integers(16, 28))))
                else:
                    set_beat(beats, position, tlast=1)
            # A TLAST inside the list ends the packet there
            end = next(n for n, beat in enumerate(beats) if beat[2])
            packets.append((beats[:end + 1], bank))
    else:
        raise KeyError(case)

    return tabs, duals, number_jobs(packets), aborts


def number_jobs(packets):
    jobs = []
    for job, item in enumerate(packets):
        beats, bank = item if isinstance(item, tuple) else (item, 0)
        jobs.append((beats, grant(job, bank)))
    return jobs


def build_dual(case, seed):
    """Cases of the dual-polarized banks; bank 0 is dual unless the case says otherwise."""
    generator = rng("ingest", case, seed)
    banks = [dual_bank(generator), dual_bank(generator)]
    packets = []
    aborts = {}

    def good(bank=0, **kw):
        return (make_dual_packet(banks[bank], generator, **kw), bank)

    if case == "dual_sweeps":
        for slot_2us, lengths in ((0, range(10, 21)), (1, range(18, 21))):
            for cte_len in lengths:
                packets.append(good(cte_len=cte_len, slot_2us=slot_2us))
    elif case == "dual_map_orders":
        fixed = random_sweep(generator)
        makers = [lambda k: block_sweep(generator, 0), lambda k: block_sweep(generator, 1),
                  lambda k: alternate_sweep(generator, 0), lambda k: alternate_sweep(generator, 1),
                  lambda k: fixed, None]
        for maker in makers:
            for cte_len in (20, 12):
                packets.append(good(cte_len=cte_len, sweep=maker))
    elif case == "dual_too_short":
        for cte_len, slot_2us in ((9, 0), (6, 0), (17, 1), (10, 1), (5, 0), (13, 1)):
            packets.append(good(cte_len=cte_len, slot_2us=slot_2us))
            packets.append(good(cte_len=int(generator.integers(10, 21))))
    elif case == "dual_repeated_port":
        beats, bank = good()
        beats[11 + 20] = (beats[11 + 20][0], beats[11 + 3][1], 0)
        packets.append((beats, bank))
        beats, bank = good()
        beats[11 + 63] = (beats[11 + 63][0], beats[11 + 40][1], 0)
        packets.append((beats, bank))
        # Both feeds of an element back to back are two ports
        packets.append(good(sweep=lambda k: alternate_sweep(generator)))
        beats, bank = good(cte_len=12)
        beats[11 + 33] = (beats[11 + 33][0], beats[11 + 32][1], 0)
        packets.append((beats, bank))
        packets.append(good(cte_len=15))
    elif case == "dual_repeated_port_trailing":
        # One sweep: the trailing beats before the repeat are forwarded
        beats, bank = good(cte_len=12)
        beats[11 + 37] = (beats[11 + 37][0], beats[11 + 33][1], 0)
        packets.append((beats, bank))
        # Two sweeps: the trailing beats are checked only
        beats, bank = good(cte_len=20)
        beats[11 + 71] = (beats[11 + 71][0], beats[11 + 64][1], 0)
        packets.append((beats, bank))
        # The repeat at TLAST
        beats, bank = good(cte_len=11)
        beats[-1] = (beats[-1][0], beats[11 + 32][1], 1)
        packets.append((beats, bank))
        packets.append(good(cte_len=11))
    elif case == "dual_unmapped_port":
        unmapped = antenna_of(banks[1], 1, 5)
        banks[1][0]["map"][unmapped] = {"valid": 0, "elem": 0}
        packets.append(good(bank=1, sweep=lambda k: [(1, 5)] + [p for p in random_sweep(generator) if p != (1, 5)]))
        packets.append(good())
        packets.append(good(bank=1, cte_len=12,
                            sweep=lambda k: [p for p in random_sweep(generator) if p != (1, 5)] + [(1, 5)]))
        packets.append(good(cte_len=14))
    elif case == "dual_wrong_ref_port":
        tab = banks[0][0]
        ref_port = banks[0][2].index(tab["ref_ant"])
        other_feed = banks[0][2][(ref_port + N) % N_PORT]
        beats, bank = good()
        beats[3 + 4] = (beats[3 + 4][0], REF | other_feed, 0)
        packets.append((beats, bank))
        beats, bank = good(cte_len=12)
        beats[3] = (beats[3][0], REF | ((tab["ref_ant"] + 1) % 32), 0)
        packets.append((beats, bank))
        packets.append(good())
        # Bank 1 with its reference port unmapped
        banks[1][0]["map"][banks[1][0]["ref_ant"]] = {"valid": 0, "elem": 0}
        packets.append(good(bank=1))
        packets.append(good(cte_len=16))
    elif case == "single_ignores_pol":
        # Bank 0 single, its map's polarization bits random; antenna ``extra`` reaches element 7 too
        tab, ant_of_elem = fixed_tab(generator)
        extra = next(a for a in range(32) if not tab["map"][a]["valid"])
        tab["map"][extra] = {"valid": 1, "elem": 7}
        pol_bits = [int(b) for b in generator.integers(0, 2, size=32)]
        pol_bits[extra] = 1 - pol_bits[ant_of_elem[7]]
        banks[0] = (tab, control.make_dual(dual=0, pol=pol_bits), None)
        for cte_len, slot_2us in ((20, 0), (7, 0), (13, 1), (12, 0)):
            packets.append((make_packet((tab, ant_of_elem), generator, cte_len=cte_len, slot_2us=slot_2us), 0))
        # Element 7 twice in one snapshot, through antennas with different polarization bits
        pattern = [int(e) for e in generator.permutation(N)]
        beats = make_packet((tab, ant_of_elem), generator, pattern=pattern)
        position = 11 + 16 + (pattern.index(7) + 1) % N
        beats[position] = (beats[position][0], SW | extra, 0)
        packets.append((beats, 0))
        packets.append((make_packet((tab, ant_of_elem), generator, cte_len=9), 0))
    elif case == "trailing_forward":
        tab, ant_of_elem = fixed_tab(generator)
        banks[1] = (tab, control.SINGLE, None)
        lengths = [(1, 6, 0), (1, 7, 0), (1, 8, 0)] + [(1, n, 1) for n in range(10, 18)] + \
                  [(0, n, 0) for n in range(10, 18)] + [(0, n, 1) for n in range(18, 21)]
        for index, (bank, cte_len, slot_2us) in enumerate(lengths):
            if bank == 1:
                packets.append((make_packet((tab, ant_of_elem), generator, cte_len=cte_len, slot_2us=slot_2us), 1))
            else:
                packets.append(good(cte_len=cte_len, slot_2us=slot_2us))
            # A one-beat packet right behind the held marker
            if index % 4 == 1:
                packets.append((truncate(make_packet((tab, ant_of_elem), generator), 0), 1))
            if index % 4 == 3:
                packets.append((truncate(make_packet((tab, ant_of_elem), generator), 1), 1))
    elif case == "mode_change":
        tab, ant_of_elem = fixed_tab(generator)
        banks[0] = (tab, control.SINGLE, None)
        for job in range(12):
            cte_len = int(generator.integers(6, 21)) if job % 2 == 0 else int(generator.integers(10, 21))
            if job % 2 == 0:
                packets.append((make_packet((tab, ant_of_elem), generator, cte_len=cte_len), 0))
            else:
                packets.append(good(bank=1, cte_len=cte_len))
    elif case == "dual_fuzz":
        tab, ant_of_elem = fixed_tab(generator)
        pol_bits = [int(b) for b in generator.integers(0, 2, size=32)]
        banks[1] = (tab, control.make_dual(dual=0, pol=pol_bits), None)
        for _ in range(40):
            bank = int(generator.integers(2))
            slot_2us = int(generator.integers(2))
            cte_len = int(generator.integers(2, 21)) if generator.integers(3) == 0 else int(generator.integers(10, 21))
            if bank == 0:
                beats, _ = good(cte_len=cte_len, slot_2us=slot_2us)
            else:
                beats = make_packet((tab, ant_of_elem), generator, cte_len=cte_len, slot_2us=slot_2us)
            for _ in range(int(generator.integers(0, 4))):
                position = int(generator.integers(len(beats)))
                fault = FAULTS[int(generator.integers(len(FAULTS)))]
                if fault == "flag":
                    set_beat(beats, position, tuser=beats[position][1] ^ (1 << int(generator.integers(5, 8))))
                elif fault == "tlast" and position >= 1:
                    beats = truncate(beats, position)
                elif fault == "antenna":
                    set_beat(beats, position, tuser=(beats[position][1] & 0xE0) | int(generator.integers(32)))
                elif fault == "length":
                    set_beat(beats, 1, tdata=beats[1][0] ^ (1 << int(generator.integers(16, 28))))
                elif fault == "port" and position >= 12:
                    # Another beat's antenna, often a repeat of a port in the same sweep
                    source = int(generator.integers(11, position))
                    set_beat(beats, position, tuser=beats[source][1])
                else:
                    set_beat(beats, position, tlast=1)
            # A TLAST inside the list ends the packet there
            end = next(n for n, beat in enumerate(beats) if beat[2])
            packets.append((beats[:end + 1], bank))
    else:
        raise KeyError(case)

    tabs = [bank[0] for bank in banks]
    duals = [bank[1] for bank in banks]
    return tabs, duals, number_jobs(packets), aborts


def write(case, out_dir, seed):
    tabs, duals, jobs, aborts = build(case, seed)
    axis = []
    abort_lines = []
    statuses = []
    samples = []
    headers = []
    closes = []
    for index, (beats, grant_value) in enumerate(jobs):
        tab = tabs[grant_value["bank"]]
        dual = duals[grant_value["bank"]]
        if index in aborts:
            position = aborts[index]
            abort_lines.append(len(axis) + position)
            forwarded, hdr_event = ingest.parse_aborted(beats, position, tab, grant_value["slot"], grant_value["seq"],
                                                        dual)
            samples.extend(forwarded)
            headers.append(hdr_event)
        else:
            out, hdr_event, status = ingest.parse(beats, tab, grant_value["slot"], grant_value["seq"], dual)
            statuses.append(status)
            samples.extend(out)
            headers.append(hdr_event)
        closes.append(grant_value["slot"])
        axis.extend(beats)

    with open(os.path.join(out_dir, "in_axis.hex"), "w") as handle:
        for tdata, tuser, tlast in axis:
            handle.write("%011x\n" % ((tlast << 40) | (tuser << 32) | tdata))
    with open(os.path.join(out_dir, "alloc.hex"), "w") as handle:
        for _, value in jobs:
            handle.write("%05x\n" % ((value["slot"] << 17) | ((value["seq"] & 0xFFFF) << 1) | value["bank"]))
    pack.write_hex(os.path.join(out_dir, "tab.hex"), "sdw_bank_tab_t", tabs)
    pack.write_hex(os.path.join(out_dir, "dual.hex"), "sdw_bank_dual_t", duals)
    with open(os.path.join(out_dir, "abort.hex"), "w") as handle:
        for line in abort_lines:
            handle.write("%x\n" % line)
    pack.write_hex(os.path.join(out_dir, "out_smp.hex"), "sdw_ing_smp_t", samples)
    pack.write_hex(os.path.join(out_dir, "out_hdr.hex"), "sdw_hdr_evt_t", headers)
    with open(os.path.join(out_dir, "out_close.hex"), "w") as handle:
        for slot in closes:
            handle.write("%x\n" % slot)
    names = {code: name for name, code in ST.items()}
    print("ingest %s: banks %s, %d packets, %d output beats, statuses %s" % (
        case, "/".join("dual" if d["dual"] else "single" for d in duals), len(jobs), len(samples),
        " ".join(names.get(code, hex(code)) for code in statuses)))
