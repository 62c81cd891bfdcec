"""Reconfiguration, abort and reset cases of the top level"""

import json
import os

from . import control, rng
from .vectors_top import IMAGE_BASE, REG, RING_BASE, SETUP_PARAM

CASES = {
    "epoch_commits": "50 commits at random moments under tag traffic, banks differing in every field",
    "epoch_commits_smooth": "50 commits at random moments under tag traffic, every third bank in smoothing mode",
    "abort_drain": "aborts mid-EVD, in a record burst and between lookup and write-back, drain, commit before search",
    "abort_storm": "twelve aborts at random moments in back-to-back traffic with same-tag pairs, three with a commit pending",
    "failed_load_commit": "a commit of a loading bank whose load fails is dropped, then a good commit under traffic",
    "reset_traffic": "three resets in traffic (in a packet, in a load, in a record burst), each with a read as it ends",
    "smooth_paths": "two-path and three-path packets of one tag's tone in a smoothing bank",
    "smooth_commits": "a smoothing bank committed under traffic, then a non-smoothing bank",
}

RING_LOG2 = 10
WATCHDOG = 4_000_000
IRQ_LOAD_ERR = 1 << 2
IRQ_COMMIT_DONE = 1 << 3
IRQ_COMMIT_ERR = 1 << 4
STATUS_DRAINED = 1 << 1
STATUS_ABORT_BUSY = 1 << 9
LOAD_BUSY = 1 << 12
CTRL_ENABLE = 1
CTRL_DRAIN = 2
ID_VALUE = 0x53445741


def set_address(generator, target):
    """A random device address whose context set is ``target``."""
    address = int(generator.integers(1 << 48))
    rest = 0
    for shift in range(6, 48, 6):
        rest ^= (address >> shift) & 0x3F
    return (address & ~0x3F) | (rest ^ target)


def tag_pool(generator, count):
    """Addresses in distinct sets, so that no victim choice depends on timing."""
    sets = generator.permutation(64)[:count]
    return [set_address(generator, int(index)) for index in sets]


class BankConfig:
    """One bank image drawn from the case and epoch names."""

    def __init__(self, name, index, smooth=False, sweeps=None, fov=None, pitch=None, like=None):
        scenario = control.scenario_module()
        generator = rng("top_epochs_bank", name, index)
        self.switching = scenario.make_switching_map(generator)
        self.error = scenario.make_error(generator)

        # Keep the map and errors of a bank whose packets may arrive under this one
        if like is not None:
            self.switching, self.error = like.switching, like.error
        self.sweeps = int(generator.integers(4, 9)) if sweeps is None else sweeps
        self.fov = int(generator.integers(1, 31)) if fov is None else fov
        self.pitch = float(generator.choice([1.0, 0.96, 1.04])) if pitch is None else pitch
        self.smooth = bool(smooth)
        pos_x, pos_y = scenario.element_positions()
        self.image = scenario.bank_image(sweeps=self.sweeps, fov_steps=self.fov,
                                         ant_of_elem=self.switching[0], ref_ant=self.switching[1],
                                         cal_words=scenario.calibration_words(self.error),
                                         pos_x=pos_x * self.pitch, pos_y=pos_y * self.pitch,
                                         smooth=self.smooth)

    def describe(self):
        return "sweeps %d, fov %d, pitch %.2f, ref antenna %d, smooth %d" % (
            self.sweeps, self.fov, self.pitch, self.switching[1], self.smooth)


class Plan:
    """Software script, IQ stream and memory of one case, and the commits the checker replays."""

    def __init__(self, name):
        self.name = name
        self.generator = rng("top_epochs", name)
        self.cmds = []
        self.beats = []
        self.mem = {}
        self.segments = []
        self.packets = 0
        self.images = 0
        self.active = None
        self.epoch = 0
        self.timestamp = 1000
        self.draws = 0
        self.extra = {}
        self.ring_log2 = RING_LOG2

    # Register traffic

    def write(self, register, value):
        self.cmds.append("write %03x %x" % (REG[register], value))

    def read(self, register, value, mask=0xFFFFFFFF):
        self.cmds.append("read %03x %x %x" % (REG[register], value, mask))

    def poll(self, register, value, mask, cycles=400000):
        self.cmds.append("poll %03x %x %x %d" % (REG[register], value, mask, cycles))

    def note(self, text):
        self.cmds.append("note " + text)

    def wait(self, cycles):
        self.cmds.append("wait %d" % cycles)

    def setup(self, param=None):
        """Ring, parameters and the flip interrupt; starts a segment of the replay."""
        values = dict(SETUP_PARAM)
        values.update(param or {})
        self.write("RING_BASE_LO", RING_BASE & 0xFFFFFFFF)
        self.write("RING_BASE_HI", RING_BASE >> 32)
        self.write("RING_SIZE", self.ring_log2)
        for register, value in values.items():
            self.write(register, value)
        self.write("IRQ_ENABLE", IRQ_COMMIT_DONE)
        self.segments.append({"param": values, "commits": []})
        self.active = None
        self.epoch = 0

    def enable(self):
        self.write("CTRL", CTRL_ENABLE)

    # Banks

    def place(self, bank):
        address = IMAGE_BASE + 0x2000 * self.images
        self.images += 1
        for offset in range(0, len(bank.image), 8):
            self.mem[address + offset] = int.from_bytes(bank.image[offset:offset + 8], "little")
        return address

    def wait_free(self, index):
        self.poll("BANK_STATUS", 0, 7 << (4 * index))

    def start_load(self, index, bank):
        address = self.place(bank)
        self.write("LOAD_ADDR_LO", address & 0xFFFFFFF8)
        self.write("LOAD_ADDR_HI", address >> 32)
        self.write("LOAD_CTRL", 2 | index)
        return address

    def wait_ready(self, index):
        self.poll("BANK_STATUS", 2 << (4 * index), 7 << (4 * index))

    def commit(self, index, address, bank):
        self.write("COMMIT", index)
        self.epoch += 1
        self.active = index
        self.segments[-1]["commits"].append({"bank": index, "address": address, "epoch": self.epoch,
                                             "describe": bank.describe()})

    def wait_epoch(self):
        self.poll("EPOCH", self.epoch, 0xFFFF)
        self.poll("BANK_STATUS", 0x100 | (self.active << 9), 0x300)

    def first_bank(self, bank, index=0):
        address = self.start_load(index, bank)
        self.wait_ready(index)
        self.commit(index, address, bank)
        self.wait_epoch()

    def restart(self, bank, tags, count, param=None, index=0):
        """Set up after a reset, commit the first bank and send ``count`` packets, cycling through ``tags``."""
        self.setup(param)
        self.first_bank(bank, index=index)
        self.enable()
        for number in range(count):
            self.scenario_packet(bank, tags[number % len(tags)])
        self.send()

    # Packets

    def packet(self, beats, gap=0):
        for number, (tdata, tuser, tlast) in enumerate(beats):
            self.beats.append((tdata, tuser, tlast, gap if number == 0 else 0))
        self.packets += 1

    def scenario_packet(self, bank, tag, **overrides):
        scenario = control.scenario_module()
        cte_len = overrides.pop("cte_len", int(self.generator.choice([12, 16, 20, 20])))
        options = {"coherent": True, "error": bank.error, "switching": bank.switching, "dev_addr": tag,
                   "timestamp": self.timestamp, "cte_len": cte_len}
        options.update(overrides)
        cte = scenario.random_cte("top_epochs_" + self.name, self.draws, **options)
        self.draws += 1
        self.timestamp += 1500
        self.packet(list(cte.beats))
        return cte

    def send(self):
        self.cmds.append("send %d" % self.packets)

    def wait_sent(self, count):
        self.cmds.append("wait_sent %d" % count)

    def wait_records(self, count):
        self.cmds.append("wait_records %d" % count)

    # Files

    def files(self, out_dir, mem_ready=80, stream_ready=100, watchdog=None):
        self.cmds.append("end")
        with open(os.path.join(out_dir, "iq.hex"), "w") as handle:
            for tdata, tuser, tlast, gap in self.beats:
                handle.write("%08x %02x %d %d\n" % (tdata, tuser, tlast, gap))
        with open(os.path.join(out_dir, "mem.hex"), "w") as handle:
            for address in sorted(self.mem):
                handle.write("%010x %016x\n" % (address, self.mem[address]))

        # Expected records come from the replay, so the file the testbench reads stays empty
        open(os.path.join(out_dir, "records.hex"), "w").close()
        with open(os.path.join(out_dir, "expect.txt"), "w") as handle:
            handle.write("max_latency 0\nring_base %d\nring_log2 %d\nallow_drops 0\nwatchdog %d\n"
                         "stream_ready_percent %d\nmem_ready_percent %d\nreplay 1\nlog_flips 1\n"
                         % (RING_BASE, self.ring_log2, watchdog or WATCHDOG, stream_ready, mem_ready))
        with open(os.path.join(out_dir, "cmd.txt"), "w") as handle:
            handle.write("\n".join(self.cmds) + "\n")
        with open(os.path.join(out_dir, "replay.json"), "w") as handle:
            json.dump({"case": self.name, "segments": self.segments, **self.extra}, handle, indent=1)


# Use case 2

def commit_by_kind(plan, kind, index, last, bank):
    """Load a bank and commit it at the moment that the commit kind names."""
    if kind == "ready_after_tlast":
        address = plan.start_load(index, bank)
        plan.wait_ready(index)
        plan.wait_sent(last)
        plan.wait(int(plan.generator.integers(0, 6000)))
        plan.commit(index, address, bank)
    elif kind == "ready_mid_packet":
        address = plan.start_load(index, bank)
        plan.wait_ready(index)
        plan.wait_sent(last - 1)
        plan.wait(int(plan.generator.integers(0, 80)))
        plan.commit(index, address, bank)
    elif kind == "during_load":
        plan.wait_sent(last)
        plan.wait(int(plan.generator.integers(0, 6000)))
        address = plan.start_load(index, bank)
        plan.wait(int(plan.generator.integers(0, 300)))
        plan.commit(index, address, bank)
        plan.wait_epoch()
    else:
        plan.wait_sent(last - 1)
        address = plan.start_load(index, bank)
        plan.wait(int(plan.generator.integers(0, 80)))
        plan.commit(index, address, bank)
        plan.wait_epoch()


def epoch_commits(plan, commits=50, smooth_every=0):
    kinds = ["ready_after_tlast", "ready_mid_packet", "during_load", "load_mid_packet"]
    tags = tag_pool(plan.generator, 8)
    plan.setup()
    bank = BankConfig(plan.name, 1)
    plan.first_bank(bank)
    plan.note(" epoch 1: " + bank.describe())
    plan.enable()

    for epoch in range(2, commits + 1):
        # Release this epoch's batch
        for _ in range(int(plan.generator.integers(2, 5))):
            plan.scenario_packet(bank, tags[int(plan.generator.integers(len(tags)))])
        plan.send()
        last = plan.packets

        # Load the other bank once its old jobs have gone, and commit it
        index = 1 - plan.active
        if smooth_every and epoch % smooth_every == 0:
            bank = BankConfig(plan.name, epoch, smooth=True, pitch=1.0)
        else:
            bank = BankConfig(plan.name, epoch)
        kind = kinds[int(plan.generator.integers(len(kinds)))]
        plan.note(" epoch %d by %s: %s" % (epoch, kind, bank.describe()))
        plan.wait_free(index)
        commit_by_kind(plan, kind, index, last, bank)

    # Send the last epoch's traffic
    for _ in range(3):
        plan.scenario_packet(bank, tags[int(plan.generator.integers(len(tags)))])
    plan.send()


# Abort and drain

def abort_drain(plan):
    generator = plan.generator
    target = int(generator.integers(64))
    crowd = [set_address(generator, target) for _ in range(5)]
    others = [address for address in tag_pool(generator, 8) if address & 0x3F != target][:4]
    plan.setup()
    bank = BankConfig(plan.name, 1, sweeps=8)
    plan.first_bank(bank)
    plan.enable()

    # Fill one set with four tags
    plan.note(" fill set %d" % target)
    for address in crowd[:4]:
        plan.scenario_packet(bank, address)
    plan.send()
    plan.wait_records(plan.packets)

    # Abort mid-EVD, then resume
    plan.note(" abort mid-EVD")
    plan.scenario_packet(bank, crowd[3])
    plan.scenario_packet(bank, others[0])
    plan.send()
    plan.wait_sent(plan.packets - 1)
    plan.wait(1500)
    plan.cmds.append("abort")
    plan.poll("STATUS", 0, STATUS_ABORT_BUSY)
    plan.enable()
    plan.scenario_packet(bank, others[1])
    plan.send()
    plan.wait_records(plan.packets)

    # Abort at several delays around the lookup, each time followed by a miss in the set
    for round_number, delay in enumerate([20, 60, 100, 140, 180, 240, 300, 400]):
        victim = crowd[round_number % 4]
        newcomer = set_address(generator, target)
        plan.note(" abort %d cycles after TLAST" % delay)
        plan.scenario_packet(bank, victim)
        plan.send()
        plan.wait_sent(plan.packets)
        plan.wait(delay)
        plan.cmds.append("abort")
        plan.poll("STATUS", 0, STATUS_ABORT_BUSY)
        plan.enable()
        plan.scenario_packet(bank, newcomer)
        plan.scenario_packet(bank, victim)
        plan.send()
        plan.wait_records(plan.packets)

    # Abort with a record burst in flight
    plan.note(" abort in a record burst")
    for address in others[:3]:
        plan.scenario_packet(bank, address)
    plan.send()
    plan.cmds.append("wait_aw")
    plan.cmds.append("abort")
    plan.poll("STATUS", 0, STATUS_ABORT_BUSY)
    plan.enable()
    plan.scenario_packet(bank, others[3])
    plan.send()
    plan.wait_records(plan.packets)

    # Drain under traffic and request a commit while draining
    plan.note(" drain with a commit pending")
    bank_b = BankConfig(plan.name, 2, sweeps=8, like=bank)
    address = plan.start_load(1, bank_b)
    plan.wait_ready(1)
    for address_tag in others[:3]:
        plan.scenario_packet(bank, address_tag)
    plan.send()
    plan.wait_sent(plan.packets - 2)
    plan.write("CTRL", CTRL_ENABLE | CTRL_DRAIN)
    plan.commit(1, address, bank_b)
    plan.wait_epoch()
    plan.poll("STATUS", STATUS_DRAINED, STATUS_DRAINED | (7 << 3))
    plan.enable()
    plan.wait_records(plan.packets)

    # Commit between a job's EVD and its search
    plan.note(" commit between EVD and search")
    bank_c = BankConfig(plan.name, 3, sweeps=8)
    plan.wait_free(0)
    address = plan.start_load(0, bank_c)
    plan.wait_ready(0)
    plan.scenario_packet(bank_b, others[0])
    plan.send()
    plan.wait_sent(plan.packets)
    plan.wait(3300)
    plan.commit(0, address, bank_c)
    for address_tag in [others[0], others[1], crowd[0]]:
        plan.scenario_packet(bank_c, address_tag)
    plan.send()


def abort_storm(plan, rounds=12):
    generator = plan.generator
    tags = tag_pool(generator, 4)
    plan.setup()
    bank = BankConfig(plan.name, 1)
    plan.first_bank(bank)
    plan.enable()

    for round_number in range(rounds):
        # Ready the other bank on every fourth round, to commit it just before the abort
        with_commit = round_number % 4 == 3
        if with_commit:
            index = 1 - plan.active
            next_bank = BankConfig(plan.name, 10 + round_number, like=bank)
            plan.wait_free(index)
            address = plan.start_load(index, next_bank)
            plan.wait_ready(index)

        # Send packets back to back, each tag twice in a row
        first = plan.packets
        for pair in range(int(generator.integers(2, 4))):
            tag = tags[int(generator.integers(len(tags)))]
            plan.scenario_packet(bank, tag)
            plan.scenario_packet(bank, tag)
        plan.send()

        # Abort somewhere in the batch, and on odd rounds enable again while aborted jobs retire
        plan.wait_sent(first + int(generator.integers(1, plan.packets - first + 1)))
        delay = int(generator.integers(0, 9000))
        plan.note(" abort %d cycles after a TLAST" % delay)
        plan.wait(delay)
        if with_commit:
            plan.commit(index, address, next_bank)
        plan.cmds.append("abort")
        if round_number % 2 == 0:
            plan.poll("STATUS", 0, STATUS_ABORT_BUSY)
        plan.enable()
        if with_commit:
            plan.wait_epoch()
            bank = next_bank

    # Send traffic after the last abort
    for tag in tags:
        plan.scenario_packet(bank, tag)
    plan.send()


def failed_load_commit(plan):
    tags = tag_pool(plan.generator, 4)
    plan.setup()
    bank = BankConfig(plan.name, 1)
    plan.first_bank(bank)
    plan.enable()
    for index in range(3):
        plan.scenario_packet(bank, tags[index])
    plan.send()

    # Commit a bank whose load ends in a read error on its 21st burst
    plan.wait_sent(1)
    broken = BankConfig(plan.name, 2, like=bank)
    plan.cmds.append("read_error_after 20")
    address = plan.start_load(1, broken)
    plan.write("COMMIT", 1)
    plan.poll("BANK_STATUS", 2 << 14, (3 << 14) | LOAD_BUSY | (1 << 10) | (7 << 4))
    plan.read("IRQ_STATUS", IRQ_LOAD_ERR | IRQ_COMMIT_ERR, IRQ_LOAD_ERR | IRQ_COMMIT_ERR | IRQ_COMMIT_DONE)
    plan.write("IRQ_STATUS", IRQ_LOAD_ERR | IRQ_COMMIT_ERR)
    plan.read("EPOCH", plan.epoch, 0xFFFF)
    for index in range(3):
        plan.scenario_packet(bank, tags[index])
    plan.send()

    # Load the same image again and commit it inside a packet
    plan.wait_records(plan.packets - 1)
    address = plan.start_load(1, broken)
    plan.wait_ready(1)
    plan.scenario_packet(bank, tags[3])
    plan.send()
    plan.wait_sent(plan.packets - 1)
    plan.wait(int(plan.generator.integers(0, 60)))
    plan.commit(1, address, broken)
    for index in range(4):
        plan.scenario_packet(broken, tags[index])
    plan.send()


# Reset in traffic

def traffic_into_packet(plan, count):
    """Send ``count`` packets of three tags on a first bank and wait until a packet is open with
    jobs in flight. Returns the six tags of the case and the bank."""
    tags = tag_pool(plan.generator, 6)
    bank = BankConfig(plan.name, 1)
    plan.restart(bank, tags[:3], count, {"FORGET_SHIFT": 4})
    plan.wait_records(2)
    plan.wait_sent(4)
    plan.wait(int(plan.generator.integers(20, 60)))
    return tags, bank


def load_in_flight(plan, bank):
    """Start a load of bank 1 like ``bank`` and wait until LOAD_BUSY is seen."""
    bank_next = BankConfig(plan.name, 3, like=bank)
    plan.start_load(1, bank_next)
    plan.poll("BANK_STATUS", LOAD_BUSY, LOAD_BUSY)
    return bank_next


def reset_traffic(plan):
    tags, bank = traffic_into_packet(plan, 6)

    # Reset inside a packet with jobs in flight, and read with the setup phase in the first cycle after it
    plan.cmds.append("reset 6 2 %03x %x" % (REG["FORGET_SHIFT"], SETUP_PARAM["FORGET_SHIFT"]))
    bank = BankConfig(plan.name, 2, like=bank)
    plan.restart(bank, tags[:3], 4, {"FORGET_SHIFT": 5})

    # Reset during a bank load, and read with the access phase in the first cycle after it
    plan.wait_records(4)
    bank_next = load_in_flight(plan, bank)
    plan.cmds.append("reset 3 1 %03x %x" % (REG["FORGET_SHIFT"], SETUP_PARAM["FORGET_SHIFT"]))
    plan.read("ID", ID_VALUE)
    plan.read("EPOCH", 0)
    plan.read("BANK_STATUS", 0)
    plan.restart(bank_next, tags[3:], 3, index=1)

    # Reset in a record burst, so the memory must drop the burst
    plan.cmds.append("wait_aw")
    plan.cmds.append("reset 4 2 %03x %x" % (REG["ID"], ID_VALUE))
    plan.restart(bank_next, tags[:2], 2)


# Smoothing

def smooth_paths(plan):
    scenario = control.scenario_module()
    plan.setup()
    bank = BankConfig(plan.name, 1, smooth=True, sweeps=8, fov=30, pitch=1.0)
    plan.first_bank(bank)
    plan.enable()
    tags = tag_pool(plan.generator, 12)
    for index in range(12):
        paths = 2 if index < 6 else 3
        base_el = float(plan.generator.uniform(15.0, 50.0))
        base_az = float(plan.generator.uniform(0.0, 360.0))
        sources = [scenario.Source(base_el + 12.0 * path, (base_az + 40.0 * path) % 360.0, 1.0)
                   for path in range(paths)]
        plan.scenario_packet(bank, tags[index], sources=sources, snr_db=20.0, cte_len=20)
    plan.send()


def smooth_commits(plan):
    tags = tag_pool(plan.generator, 4)
    plan.setup()
    plain = BankConfig(plan.name, 1, sweeps=8, pitch=1.0)
    plan.first_bank(plain)
    plan.enable()
    for index in range(3):
        plan.scenario_packet(plain, tags[index % 2])
    plan.send()

    # Commit a smoothing bank while the plain jobs run
    smooth = BankConfig(plan.name, 2, smooth=True, sweeps=8, pitch=1.0)
    address = plan.start_load(1, smooth)
    plan.wait_ready(1)
    plan.wait_sent(plan.packets - 1)
    plan.wait(int(plan.generator.integers(0, 80)))
    plan.commit(1, address, smooth)
    for index in range(4):
        plan.scenario_packet(smooth, tags[index % 2])
    plan.send()

    # Return to a plain bank under traffic
    plain_again = BankConfig(plan.name, 3, sweeps=6, pitch=1.0)
    plan.wait_free(0)
    address = plan.start_load(0, plain_again)
    plan.wait_ready(0)
    plan.wait_sent(plan.packets)
    plan.wait(int(plan.generator.integers(0, 4000)))
    plan.commit(0, address, plain_again)
    for index in range(3):
        plan.scenario_packet(plain_again, tags[index % 2])
    plan.send()


def write(case, out_dir, seed):
    plan = Plan(case + "_" + str(seed))
    if case == "epoch_commits":
        epoch_commits(plan)
    elif case == "epoch_commits_smooth":
        epoch_commits(plan, smooth_every=3)
    elif case == "abort_drain":
        abort_drain(plan)
    elif case == "abort_storm":
        abort_storm(plan)
    elif case == "failed_load_commit":
        failed_load_commit(plan)
    elif case == "reset_traffic":
        reset_traffic(plan)
    elif case == "smooth_paths":
        smooth_paths(plan)
    elif case == "smooth_commits":
        smooth_commits(plan)
    else:
        raise KeyError(case)

    # Thin the IQ stream and slow the memory where timing is the point of the case
    if case.startswith("epoch_commits") or case == "abort_storm":
        plan.files(out_dir, mem_ready=60, stream_ready=90)
    else:
        plan.files(out_dir, mem_ready=40 if case == "abort_drain" else 80)
