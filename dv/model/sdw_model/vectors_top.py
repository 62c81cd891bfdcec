"""Vectors of the top-level testbench

Files of the verification document's top-level testbench table: iq.hex,
mem.hex, records.hex, expect.txt and cmd.txt.  Packets come from the scenario
generator with the switching map and element errors of the bank they are sent
under, and software commits banks only between packets whose records it has
seen, so the model's order is the engine's.
"""

import os

from . import control, pack, rng, top

REG = {name[4:]: value for name, value in pack.PARAMS.items() if name.startswith("REG_")}
REG.setdefault("BANK_STATUS", 0x054)
DEFER = True
IMAGE_BASE = 0x10000000
RING_BASE = 0x80000000
HDR = 1 << pack.param("TUSER_HDR_BIT")
SW = 1 << pack.param("TUSER_SW_BIT")
REF = 1 << pack.param("TUSER_REF_BIT")

CASES = {
    "single_packet": "one single-source packet, fresh context",
    "four_back_to_back": "four packets back to back from idle, latency limit 14000",
    "steady_stream": "twelve packets back to back with repeated tags, latency limit 14000",
    "error_packets": "every malformed and rejected packet kind, each followed by a good packet",
    "reconfig": "two banks with different maps and calibration, committed between packets",
    "ring_full_stall": "a four-record ring with a slow consumer",
}

SETUP_PARAM = {"OFFSET_MAX": 0x2666, "MIN_COUNT": 0x0100, "POWER_MIN": 0x100, "COHERENCE_MIN": 0x8000,
               "FORGET_SHIFT": 3, "AGE_LIMIT": 0x000F4240, "THRESHOLD": 0x0352}
PARAM_FIELD = {"OFFSET_MAX": "offset_max", "MIN_COUNT": "min_count", "POWER_MIN": "power_min",
               "COHERENCE_MIN": "coherence_min", "FORGET_SHIFT": "forget_shift", "AGE_LIMIT": "age_limit",
               "THRESHOLD": "threshold"}


class Bank:
    """A bank configuration: switching map, element errors and its image."""

    def __init__(self, name, index, sweeps=8):
        scenario = control.scenario_module()
        generator = rng("top_bank", name, index)
        self.switching = scenario.make_switching_map(generator)
        self.error = scenario.make_error(generator)
        self.image = scenario.bank_image(sweeps=sweeps, fov_steps=30, ant_of_elem=self.switching[0],
                                         ref_ant=self.switching[1],
                                         cal_words=scenario.calibration_words(self.error))


class Script:
    def __init__(self, name):
        self.name = name
        self.engine = top.Engine(defer=DEFER)
        self.cmds = []
        self.beats = []
        self.entries = []
        self.records = []
        self.mem = {}
        self.sent = 0
        self.ring_log2 = 6
        self.max_latency = 14000
        self.images = 0

    def write(self, register, value):
        self.cmds.append("write %03x %x" % (REG[register], value))

    def setup(self, consumer=64):
        self.write("RING_BASE_LO", RING_BASE & 0xFFFFFFFF)
        self.write("RING_BASE_HI", RING_BASE >> 32)
        self.write("RING_SIZE", self.ring_log2)
        for register, value in SETUP_PARAM.items():
            self.write(register, value)
            self.engine.set_param(**{PARAM_FIELD[register]: value})
        self.cmds.append("consumer %d" % consumer)

    def load_commit(self, bank_index, bank):
        address = IMAGE_BASE + 0x2000 * self.images
        self.images += 1
        for offset in range(0, len(bank.image), 8):
            self.mem[address + offset] = int.from_bytes(bank.image[offset:offset + 8], "little")
        self.write("LOAD_ADDR_LO", address & 0xFFFFFFF8)
        self.write("LOAD_ADDR_HI", address >> 32)
        self.write("LOAD_CTRL", 2 | bank_index)
        shift = 4 * bank_index
        self.cmds.append("poll %03x %x %x 200000" % (REG["BANK_STATUS"], 2 << shift, 7 << shift))
        self.write("COMMIT", bank_index)
        self.cmds.append("poll %03x %x %x 200000" % (REG["BANK_STATUS"], 0x100 | (bank_index << 9), 0x700))
        self.engine.load(bank_index, bank.image)
        self.engine.commit(bank_index)

    def enable(self):
        self.write("CTRL", 1)

    def packet(self, beats, gap=0):
        self.entries.append((self.engine.seq, self.engine.packet(beats)))
        for number, (tdata, tuser, tlast) in enumerate(beats):
            self.beats.append((tdata, tuser, tlast, gap if number == 0 else 0))

    def send_all(self):
        total = len(self.entries)
        self.cmds.append("send %d" % total)
        self.cmds.append("wait_records %d" % total)
        self.engine.settle()

    def scenario_packet(self, bank, index, **overrides):
        """A packet drawn on the bank's map and errors; a new address is drawn if the victim is ambiguous."""
        scenario = control.scenario_module()
        for attempt in range(20):
            options = dict(overrides)
            options.setdefault("coherent", True)
            cte = scenario.random_cte("top_" + self.name, 100 * index + attempt, error=bank.error,
                                      switching=bank.switching, **options)
            try:
                self.packet(list(cte.beats))
                return cte
            except top.AmbiguousVictim:
                self.engine.seq = (self.engine.seq - 1) & 0xFFFF
                if "dev_addr" in overrides:
                    raise
        raise RuntimeError("no unambiguous packet")

    def files(self, out_dir, allow_drops=0, stream_ready=100, mem_ready=80):
        self.cmds.append("end")
        with open(os.path.join(out_dir, "iq.hex"), "w") as handle:
            for tdata, tuser, tlast, gap in self.beats:
                handle.write("%08x %02x %d %d\n" % (tdata, tuser, tlast, gap))
        with open(os.path.join(out_dir, "mem.hex"), "w") as handle:
            for address in sorted(self.mem):
                handle.write("%010x %016x\n" % (address, self.mem[address]))
        solved = self.engine.finish()
        self.records = [record if record is not None else solved[seq] for seq, record in self.entries]
        with open(os.path.join(out_dir, "records.hex"), "w") as handle:
            for record in self.records:
                for word in record:
                    handle.write("%016x\n" % word)
        with open(os.path.join(out_dir, "expect.txt"), "w") as handle:
            handle.write("max_latency %d\nring_base %d\nring_log2 %d\nallow_drops %d\nwatchdog %d\n"
                         "stream_ready_percent %d\nmem_ready_percent %d\n"
                         % (self.max_latency, RING_BASE, self.ring_log2, allow_drops, 400000, stream_ready,
                            mem_ready))
        with open(os.path.join(out_dir, "cmd.txt"), "w") as handle:
            handle.write("\n".join(self.cmds) + "\n")


def malformed(beats, kind):
    """A copy of a good packet's beats with one fault."""
    beats = list(beats)

    def set_beat(position, tdata=None, tuser=None, tlast=None):
        old = beats[position]
        beats[position] = (old[0] if tdata is None else tdata, old[1] if tuser is None else tuser,
                           old[2] if tlast is None else tlast)

    if kind == "header":
        set_beat(1, tuser=HDR | SW)
    elif kind == "length":
        set_beat(1, tdata=(beats[1][0] & ~(0x1F << 22)) | (25 << 22))
    elif kind == "truncated":
        beats = beats[:40]
        set_beat(39, tlast=1)
    elif kind == "antenna":
        set_beat(5, tuser=REF | ((beats[5][1] + 1) & 0x1F))
    elif kind == "saturated":
        set_beat(30, tdata=(beats[30][0] & 0xFFFF0000) | 0x7FFF)
    elif kind == "all_zero":
        beats = beats[:3] + [(0, tuser, tlast) for _, tuser, tlast in beats[3:]]
    return beats


def write(case, out_dir, seed):
    script = Script(case + "_" + str(seed))
    generator = rng("top", case, seed)
    bank_a = Bank(script.name, 0)
    if case == "ring_full_stall":
        script.ring_log2 = 2
        script.max_latency = 0
    script.setup(consumer=20000 if case == "ring_full_stall" else 64)
    script.load_commit(0, bank_a)
    script.enable()

    if case == "single_packet":
        script.scenario_packet(bank_a, 0, snr_db=25.0)
        script.send_all()
    elif case in ("four_back_to_back", "ring_full_stall"):
        for index in range(4 if case == "four_back_to_back" else 10):
            script.scenario_packet(bank_a, index, snr_db=float(generator.uniform(10, 30)))
        script.send_all()
    elif case == "steady_stream":
        addresses = [int(generator.integers(1 << 48)) for _ in range(5)]
        for index in range(12):
            address = addresses[int(generator.integers(len(addresses)))]
            script.scenario_packet(bank_a, index, dev_addr=address, timestamp=1000 * index,
                                   snr_db=float(generator.uniform(10, 30)))
        script.send_all()
    elif case == "error_packets":
        kinds = ["header", "length", "truncated", "antenna", "saturated", "all_zero", "offset"]
        for index, kind in enumerate(kinds):
            if kind == "offset":
                script.scenario_packet(bank_a, 2 * index, step=0.25 + 0.2)
            else:
                cte = control.scenario_module().random_cte("top_" + script.name, 2 * index + 1000,
                                                           error=bank_a.error, switching=bank_a.switching,
                                                           coherent=True)
                script.packet(malformed(cte.beats, kind))
            script.scenario_packet(bank_a, 2 * index + 1)
        script.send_all()
    elif case == "reconfig":
        bank_b = Bank(script.name, 1, sweeps=6)
        for index in range(2):
            script.scenario_packet(bank_a, index)
        script.send_all()
        script.load_commit(1, bank_b)
        for index in range(2, 4):
            script.scenario_packet(bank_b, index)
        script.send_all()
        bank_c = Bank(script.name, 2, sweeps=4)
        script.load_commit(0, bank_c)
        for index in range(4, 6):
            script.scenario_packet(bank_c, index)
        script.send_all()
    else:
        raise KeyError(case)
    script.files(out_dir)


# Reconfiguration, abort, reset and smoothing cases, checked by replay of the records
from . import vectors_top_epochs  # noqa: E402

CASES.update(vectors_top_epochs.CASES)
write_script_case = write


def write(case, out_dir, seed):
    if case in vectors_top_epochs.CASES:
        vectors_top_epochs.write(case, out_dir, seed)
    else:
        write_script_case(case, out_dir, seed)
