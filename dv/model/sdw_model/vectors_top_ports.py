"""Interface-rule cases of the top level"""

import os

from . import rng
from .vectors_top import Bank, REG, Script
from .vectors_top_epochs import (CTRL_DRAIN, CTRL_ENABLE, STATUS_ABORT_BUSY, BankConfig, Plan, load_in_flight,
                                 tag_pool, traffic_into_packet)

CASES = {
    "drained_irq": "the DRAINED interrupt after a drain with jobs in flight and from idle, with its W1C clear",
    "param_at_grant": "parameter writes placed at four distances from a first beat, on both sides of the packet's grant",
    "abort_no_grant": "aborts under a sender that keeps offering packets, no grant until ENABLE is written",
    "iq_throughput": "four packets back to back from idle with tvalid always high, refused only in the drift hold",
    "iq_spaced_stream": "accumulate-only packets 400 cycles apart with tvalid always high inside each, no refused beat",
    "iq_tready_edges": "valid holes driven between clock edges, s_axis_tready changing only at an edge",
    "abort_lookup_edge": "aborts swept one cycle at a time across the context lookup of an accumulate-only job",
    "abort_at_grant": "aborts written a cycle before, in, a cycle after and two cycles after the cycle that takes a first beat",
    "commit_loading": "commits of a bank still loading under traffic, packets granted with the old bank during the load",
    "reset_ports": "three resets in traffic, each with an APB access, an IQ first beat and a stray B and R in the first cycle after",
    "ports_in_reset": "every ready and valid low through power-up and three resets in traffic, two of them asserted "
                      "again before the block leaves reset, up to the next load start",
    "epoch_wrap": "65,536 commits, with jobs of epoch 0xFFFF in flight at the wrap to epoch 0 (make epoch-wrap, outside CI)",
}

# Abort delays after a TLAST, swept across the context lookup and then past the write-back
LOOKUP_EDGE_STEPS = list(range(230, 290))
LOOKUP_EDGE_DELAYS = LOOKUP_EDGE_STEPS + list(range(296, 400, 8))
WRAP_LOOP_COMMITS = 65533

CTRL_FORCE_ACC = 4
IRQ_DRAINED = 1 << 5
STATUS_DRAINED = 1 << 1
MIN_COUNT_SOLVE = 0x0100
MIN_COUNT_HOLD = 0xFFFF

# Drift hold of the interface specification: a packet whose first beat comes within the window
# after the last beat of the packet before it may be refused, for at most the limit in all
HOLD_WINDOW = 180
HOLD_LIMIT = 200
# A packet of a burst from idle waits for its grant while two jobs ahead of it have not reached
# the Jacobi array, so only the first two are sure to be granted at once
GRANT_FREE = 2


class PortScript(Script):
    """A model-checked script with the commands of the interface cases."""

    def __init__(self, name):
        super().__init__(name)
        self.ctx_monitor = True
        self.generator = rng("top_ports", name)
        self.bank = Bank(name, 0)
        self.tags = tag_pool(self.generator, 24)
        self.next_tag = 0
        self.timestamp = 1000

    def start(self):
        self.setup()
        self.load_commit(0, self.bank)
        self.enable()

    def tag_packet(self, tag=None, gap=0, **options):
        first = len(self.beats)
        if tag is None:
            tag = self.tags[self.next_tag]
            self.next_tag += 1
        options.setdefault("snr_db", float(self.generator.uniform(15, 30)))
        options.setdefault("cte_len", 20)
        self.timestamp += 2000
        self.scenario_packet(self.bank, len(self.entries), dev_addr=tag, timestamp=self.timestamp, **options)
        tdata, tuser, tlast, _ = self.beats[first]
        self.beats[first] = (tdata, tuser, tlast, gap)

    def send(self):
        self.cmds.append("send %d" % len(self.entries))

    def wait_sent(self, count=None):
        self.cmds.append("wait_sent %d" % (len(self.entries) if count is None else count))

    def wait_records(self, count=None):
        self.cmds.append("wait_records %d" % (len(self.entries) if count is None else count))

    def read(self, register, value, mask=0xFFFFFFFF):
        self.cmds.append("read %03x %x %x" % (REG[register], value, mask))

    def irq(self, level):
        self.cmds.append("irq %d" % level)

    def write_at_grant(self, register, value, offset, **param):
        """One packet placed against a register write whose first access cycle
        comes ``offset`` cycles after the port takes its first beat. The packet
        is granted in the cycle after that, so it sees the write when the
        offset is 0 or less."""
        if offset <= 0:
            self.engine.set_param(**param)
        self.tag_packet()
        if offset > 0:
            self.engine.set_param(**param)
        self.cmds.append("write_at_grant %03x %x %d %d" % (REG[register], value, offset, len(self.entries)))


def drained_irq(script):
    script.start()
    script.write("IRQ_ENABLE", IRQ_DRAINED)
    script.irq(0)

    # Drain with three jobs in flight
    script.cmds.append("note  drain with jobs in flight")
    for _ in range(3):
        script.tag_packet()
    script.send()
    script.wait_sent()
    script.write("CTRL", CTRL_ENABLE | CTRL_DRAIN)
    script.irq(0)
    script.cmds.append("wait_irq")
    script.cmds.append("wait 2")
    script.cmds.append("records_now %d" % len(script.entries))
    script.irq(1)
    script.read("IRQ_STATUS", IRQ_DRAINED, IRQ_DRAINED)
    script.read("STATUS", STATUS_DRAINED, STATUS_DRAINED | (7 << 3))

    # Clear the bit while STATUS.DRAINED stays set
    script.write("IRQ_STATUS", IRQ_DRAINED)
    script.irq(0)
    script.read("IRQ_STATUS", 0, IRQ_DRAINED)
    script.read("STATUS", STATUS_DRAINED, STATUS_DRAINED)
    script.cmds.append("wait 500")
    script.irq(0)

    # Resume, then drain from idle
    script.cmds.append("note  drain from idle")
    script.write("CTRL", CTRL_ENABLE)
    script.read("STATUS", 0, STATUS_DRAINED)
    for _ in range(2):
        script.tag_packet()
    script.send()
    script.wait_records()
    script.irq(0)
    script.write("CTRL", CTRL_ENABLE | CTRL_DRAIN)
    script.cmds.append("wait_irq")
    script.read("IRQ_STATUS", IRQ_DRAINED, IRQ_DRAINED)
    script.write("IRQ_STATUS", IRQ_DRAINED)
    script.irq(0)

    # A masked source leaves the pin low
    script.cmds.append("note  drain with the source masked")
    script.write("IRQ_ENABLE", 0)
    script.write("CTRL", CTRL_ENABLE)
    script.tag_packet()
    script.send()
    script.wait_records()
    script.write("CTRL", CTRL_ENABLE | CTRL_DRAIN)
    script.cmds.append("poll %03x %x %x 20000" % (REG["STATUS"], STATUS_DRAINED, STATUS_DRAINED))
    script.read("IRQ_STATUS", IRQ_DRAINED, IRQ_DRAINED)
    script.irq(0)
    script.write("IRQ_ENABLE", IRQ_DRAINED)
    script.irq(1)
    script.write("IRQ_STATUS", IRQ_DRAINED)
    script.irq(0)
    script.write("CTRL", CTRL_ENABLE)
    script.tag_packet()
    script.send()
    script.wait_records()


def param_at_grant(script):
    script.start()

    # MIN_COUNT in the cycle that takes the first beat: the packet sees it and accumulates
    script.cmds.append("note  MIN_COUNT written in the cycle that takes the first beat")
    script.write_at_grant("MIN_COUNT", MIN_COUNT_HOLD, 0, min_count=MIN_COUNT_HOLD)
    script.tag_packet()
    script.send()
    script.wait_records()

    # In the grant cycle: the packet keeps the old value and solves
    script.cmds.append("note  MIN_COUNT written in the grant cycle")
    script.write_at_grant("MIN_COUNT", MIN_COUNT_SOLVE, 1, min_count=MIN_COUNT_SOLVE)
    script.tag_packet()
    script.send()
    script.wait_records()

    # A cycle before the first beat and a cycle after the grant
    script.cmds.append("note  MIN_COUNT written a cycle before the first beat")
    script.write_at_grant("MIN_COUNT", MIN_COUNT_HOLD, -1, min_count=MIN_COUNT_HOLD)
    script.tag_packet()
    script.send()
    script.wait_records()
    script.cmds.append("note  MIN_COUNT written a cycle after the grant")
    script.write_at_grant("MIN_COUNT", MIN_COUNT_SOLVE, 2, min_count=MIN_COUNT_SOLVE)
    script.tag_packet()
    script.send()
    script.wait_records()

    # FORCE_ACC and POWER_MIN at the two cycles around the boundary
    script.cmds.append("note  FORCE_ACC written in the grant cycle")
    script.write_at_grant("CTRL", CTRL_ENABLE | CTRL_FORCE_ACC, 1, force_acc=1)
    script.tag_packet()
    script.send()
    script.wait_records()
    script.cmds.append("note  POWER_MIN written in the cycle that takes the first beat")
    script.write("CTRL", CTRL_ENABLE)
    script.engine.set_param(force_acc=0)
    script.write_at_grant("POWER_MIN", 0x7FFFFFFF, 0, power_min=0x7FFFFFFF)
    script.tag_packet()
    script.send()
    script.wait_records()


def iq_throughput(script):
    script.start()

    # Four full-length packets from idle, then four of mixed lengths
    for lengths in ([20, 20, 20, 20], [12, 16, 20, 14]):
        script.cmds.append("note  four packets back to back, CTE lengths %s" % lengths)
        script.cmds.append("stalls_clear")
        before = len(script.beats)
        for length in lengths:
            script.tag_packet(cte_len=length)
        script.send()
        script.wait_sent()
        script.cmds.append("hold_check %d %d %d %d" % (len(script.beats) - before, HOLD_WINDOW, HOLD_LIMIT, GRANT_FREE))
        script.wait_records()


def iq_spaced_stream(script):
    """Accumulate-only jobs retire within a few hundred cycles, so a job entry
    is free and the datapath is idle at every first beat."""
    script.start()
    script.write("MIN_COUNT", MIN_COUNT_HOLD)
    script.engine.set_param(min_count=MIN_COUNT_HOLD)
    script.cmds.append("stalls_clear")
    before = len(script.beats)
    for length in (20, 12, 16, 20, 14, 18, 20, 20):
        script.tag_packet(cte_len=length, gap=400)
    script.send()
    script.wait_sent()
    script.cmds.append("stalls_check %d" % (len(script.beats) - before))
    script.wait_records()


def iq_tready_edges(script):
    script.start()
    script.cmds.append("mid_cycle 1")
    for ready in (60, 30, 90):
        script.cmds.append("note  valid holes between edges, %d%% of cycles offered" % ready)
        script.cmds.append("stream_ready %d" % ready)
        for _ in range(2):
            script.tag_packet()
        script.send()
        script.wait_records()
    script.cmds.append("stream_ready 100")
    for _ in range(2):
        script.tag_packet()
    script.send()
    script.wait_records()


def abort_no_grant(plan):
    generator = plan.generator
    tags = tag_pool(generator, 8)
    plan.setup()
    bank = BankConfig(plan.name, 1)
    plan.first_bank(bank)
    plan.enable()

    # Abort in a busy stream, wait with packets offered, then enable
    for round_number in range(4):
        first = plan.packets
        for _ in range(7):
            plan.scenario_packet(bank, tags[int(generator.integers(len(tags)))])
        plan.send()
        plan.wait_sent(first + 1 + round_number % 2)
        delay = int(generator.integers(0, 3000))
        plan.note(" abort %d cycles after a TLAST" % delay)
        plan.wait(delay)
        plan.cmds.append("abort")
        if round_number % 2:
            plan.poll("STATUS", 0, STATUS_ABORT_BUSY)
        plan.wait(int(generator.integers(500, 2000)))
        plan.cmds.append("guard_check 400")
        plan.enable()
        plan.wait_records(plan.packets)

    # Traffic after the last abort
    for tag in tags[:3]:
        plan.scenario_packet(bank, tag)
    plan.send()


def abort_lookup_edge(plan):
    """Each abort lands a cycle later than the one before, after the TLAST of
    an accumulate-only packet of one tag, and the tag's next packet shows
    whether its context was kept, invalidated or merged. Every packet is the
    same, because the time from TLAST to the lookup depends on the samples."""
    generator = plan.generator
    tag = tag_pool(generator, 1)[0]
    plan.setup({"MIN_COUNT": MIN_COUNT_HOLD})
    bank = BankConfig(plan.name, 1)
    plan.first_bank(bank)
    plan.enable()
    beats = list(plan.scenario_packet(bank, tag, cte_len=20).beats)
    plan.send()
    plan.wait_records(plan.packets)
    plan.extra["one_cycle_rounds"] = len(LOOKUP_EDGE_STEPS)
    for delay in LOOKUP_EDGE_DELAYS:
        plan.note(" abort %d cycles after the TLAST" % delay)
        plan.packet(beats)
        plan.send()
        plan.wait_sent(plan.packets)
        plan.wait(delay)
        plan.cmds.append("abort")
        plan.poll("STATUS", 0, STATUS_ABORT_BUSY)
        plan.enable()
        plan.packet(beats)
        plan.send()
        plan.wait_records(plan.packets)


def abort_at_grant(plan):
    """The packet is aborted when the abort write's first access cycle is its
    grant (the cycle after the port takes its first beat) or later, and
    otherwise waits in the port stage for ENABLE and solves."""
    generator = plan.generator
    tags = tag_pool(generator, 4)
    plan.setup()
    bank = BankConfig(plan.name, 1)
    plan.first_bank(bank)
    plan.enable()
    placed = []
    for number, offset in enumerate((0, 1, -1, 2, 1, 0)):
        plan.note(" abort written %d cycles after the cycle that takes the first beat" % offset)
        plan.scenario_packet(bank, tags[number % len(tags)])
        placed.append([plan.packets - 1, int(offset >= 1)])
        plan.cmds.append("write_at_grant %03x 1 %d %d" % (REG["ABORT"], offset, plan.packets))
        plan.poll("STATUS", 0, STATUS_ABORT_BUSY)
        plan.enable()
        plan.scenario_packet(bank, tags[(number + 1) % len(tags)])
        plan.send()
        plan.wait_records(plan.packets)
    plan.extra["placed_aborts"] = placed


def commit_loading(plan):
    """A commit written right after the load start, with packets offered
    throughout; some must be granted while m_axi_rready shows the load."""
    generator = plan.generator
    tags = tag_pool(generator, 8)
    plan.setup()
    bank = BankConfig(plan.name, 1)
    plan.first_bank(bank)
    plan.enable()
    for round_number in range(3):
        index = 1 - plan.active
        next_bank = BankConfig(plan.name, 2 + round_number, like=bank)
        plan.wait_free(index)
        plan.note(" commit of a loading bank %d" % index)
        plan.cmds.append("load_grants_clear")
        first = plan.packets
        for _ in range(6):
            plan.scenario_packet(bank, tags[int(generator.integers(len(tags)))])
        plan.send()
        if round_number == 1:
            plan.wait_sent(first + 1)
        address = plan.start_load(index, next_bank)
        plan.commit(index, address, next_bank)
        plan.read("BANK_STATUS", (1 << (4 * index)) | (1 << 10) | (index << 11), (7 << (4 * index)) | (3 << 10))
        plan.wait_epoch()
        plan.cmds.append("load_grants_check 1")
        plan.wait_records(plan.packets)
        bank = next_bank
    for tag in tags[:3]:
        plan.scenario_packet(bank, tag)
    plan.send()


def reset_ports(plan):
    """Each reset leaves packets released, so the source offers a first beat
    in the first cycle after it, while the memory offers a stray B and R."""
    tags, bank = traffic_into_packet(plan, 10)

    # Reset with jobs in flight and a packet open, then a write in the first cycle after it
    plan.cmds.append("reset_ports 6 1 %03x %x" % (REG["FORGET_SHIFT"], 6))
    bank = BankConfig(plan.name, 2, like=bank)
    plan.restart(bank, tags[:3], 7, {"FORGET_SHIFT": 5})

    # Reset with a load running and jobs in flight, then a read in the first cycle after it
    plan.poll("REC_COUNT", 1, 0xFFFFFFFF)
    bank_next = load_in_flight(plan, bank)
    plan.cmds.append("reset_ports 3 0 %03x %x" % (REG["FORGET_SHIFT"], 3))
    plan.read("EPOCH", 0)
    plan.read("BANK_STATUS", 0)
    plan.restart(bank_next, tags[3:], 8, index=1)

    # Reset in a record burst, then a write in the first cycle after it
    plan.cmds.append("wait_aw")
    plan.cmds.append("reset_ports 4 1 %03x %x" % (REG["RING_WATERMARK"], 0x40))
    plan.restart(bank_next, tags[:2], 2)


def ports_in_reset(plan):
    """Each reset comes with an APB transfer in its access phase, which is held through it."""
    tags, bank = traffic_into_packet(plan, 8)

    # Reset inside a packet with jobs in flight
    plan.note(" reset inside a packet, a write held through it")
    plan.cmds.append("reset_watch 5 0 1 %03x %x" % (REG["FORGET_SHIFT"], 6))
    plan.read("BANK_STATUS", 0)
    bank = BankConfig(plan.name, 2, like=bank)
    plan.restart(bank, tags[:3], 6, {"FORGET_SHIFT": 5})

    # Reset with a load running and jobs in flight, asserted again one edge after its release
    plan.poll("REC_COUNT", 1, 0xFFFFFFFF)
    bank_next = load_in_flight(plan, bank)
    plan.note(" reset in a load, asserted again before the block leaves reset, a read held through it")
    plan.cmds.append("reset_watch 3 1 0 %03x %x" % (REG["FORGET_SHIFT"], 3))
    plan.read("BANK_STATUS", 0)
    plan.read("EPOCH", 0)
    plan.restart(bank_next, tags[3:], 6, index=1)

    # Reset while the writer waits for a write response, asserted again
    plan.cmds.append("wait_bready")
    plan.note(" reset with a write response awaited, asserted again, a write held through it")
    plan.cmds.append("reset_watch 2 1 1 %03x %x" % (REG["RING_WATERMARK"], 0x40))
    plan.restart(bank_next, tags[:2], 2)


def epoch_wrap(plan, param=None):
    """Commits up to epoch 0xFFFF, then a wrap to 0 with jobs of 0xFFFF in flight.

    Tags T and U have contexts of epoch 0xFFFF. One packet of each is granted
    just before the flip to 0, so their lookups come after it and must merge.
    The next packets of T and U, granted after the flip, must restart.
    """
    generator = plan.generator
    tag_t, tag_u, tag_v = tag_pool(generator, 3)
    plan.setup(param)
    bank = BankConfig(plan.name, 1)
    address = plan.start_load(0, bank)
    plan.wait_ready(0)
    plan.commit(0, address, bank)
    plan.wait_epoch()
    plan.enable()
    plan.scenario_packet(bank, tag_v)
    plan.send()
    plan.wait_records(plan.packets)

    # Commit the same image again and again without traffic
    plan.note(" %d commits" % WRAP_LOOP_COMMITS)
    plan.cmds.append("log_flips 0")
    plan.cmds.append("commit_loop %d" % WRAP_LOOP_COMMITS)
    for _ in range(WRAP_LOOP_COMMITS):
        plan.active = 1 - plan.active
        plan.epoch += 1
        plan.segments[-1]["commits"].append({"bank": plan.active, "address": address, "epoch": plan.epoch,
                                             "describe": bank.describe()})
    plan.write("IRQ_STATUS", 1 << 3)
    plan.cmds.append("log_flips 1")
    plan.wait_epoch()

    # Epoch 0xFFFF: contexts for T and U
    index = 1 - plan.active
    last = BankConfig(plan.name, 2, like=bank)
    plan.wait_free(index)
    address = plan.start_load(index, last)
    plan.wait_ready(index)
    plan.commit(index, address, last)
    plan.wait_epoch()
    for tag in (tag_t, tag_u, tag_t):
        plan.scenario_packet(last, tag)
    plan.send()
    plan.wait_records(plan.packets)

    # The wrap: commit while the packet of U arrives, then T and U again
    index = 1 - plan.active
    wrapped = BankConfig(plan.name, 3, like=bank)
    plan.wait_free(index)
    address = plan.start_load(index, wrapped)
    plan.wait_ready(index)
    plan.note(" wrap to epoch 0 with jobs of epoch 0xFFFF in flight")
    plan.scenario_packet(last, tag_t)
    plan.scenario_packet(last, tag_u)
    plan.send()
    plan.wait_sent(plan.packets - 1)
    plan.wait(20)
    plan.commit(index, address, wrapped)
    for tag in (tag_t, tag_u, tag_v, tag_t):
        plan.scenario_packet(wrapped, tag)
    plan.send()


def write(case, out_dir, seed):
    name = case + "_" + str(seed)
    plans = {"abort_no_grant": (abort_no_grant, 70), "abort_at_grant": (abort_at_grant, 80),
             "abort_lookup_edge": (abort_lookup_edge, 80), "commit_loading": (commit_loading, 25),
             "reset_ports": (reset_ports, 80), "ports_in_reset": (ports_in_reset, 80),
             "epoch_wrap": (epoch_wrap, 100)}
    if case in plans:
        writer, mem_ready = plans[case]
        plan = Plan(name)
        writer(plan)
        plan.files(out_dir, mem_ready=mem_ready, stream_ready=100,
                   watchdog=200_000_000 if case == "epoch_wrap" else None)
        if case == "ports_in_reset":
            with open(os.path.join(out_dir, "expect.txt"), "a") as handle:
                handle.write("reset_watch 1\n")
        return
    script = PortScript(name)
    if case == "drained_irq":
        drained_irq(script)
    elif case == "param_at_grant":
        param_at_grant(script)
    elif case == "iq_throughput":
        iq_throughput(script)
    elif case == "iq_spaced_stream":
        iq_spaced_stream(script)
    elif case == "iq_tready_edges":
        iq_tready_edges(script)
    else:
        raise KeyError(case)
    script.files(out_dir, mem_ready=90 if case.startswith("iq_") else 80)
