"""Spread limit at its gain, mode and restart edges"""

import types

from . import control, order, rng, top
from .vectors_top import REG, Script
from .vectors_top_dual import REF_SHARE_MIN, Path, Wiring, bank_image, poincare_turn, random_jones, synthesize
from .vectors_top_epochs import tag_pool
from .vectors_top_spread import AGE_LIMIT, SPREAD_GAIN_RESET, SpreadBank, decode
from .vectors_top_status import CTRL_ENABLE, CTRL_THRESH_MODE

CASES = {
    "spread_gain_edges": "hopping tags of one and two paths with SPREAD_GAIN 0, 1, 0xFFFF and the reset value "
                         "written between packets",
    "spread_smooth_dual": "hopping tags of one and two paths in a smoothing bank, a dual bank and a dual "
                          "smoothing bank",
    "spread_threshold_mode": "hopping tags of one and two paths with the threshold source count",
    "spread_reset_after_restart": "tags span channels 0 to 39, restart on a commit or an age-out, then stay "
                                  "on channel 20",
}

SPREAD_GAIN_MAX = 0xFFFF
GAIN_PHASES = (0, 1, SPREAD_GAIN_MAX, SPREAD_GAIN_RESET, 0)
HOP_CHANNELS = (0, 39)
SPAN_CHANNELS = (0, 13, 26, 39)
STILL_CHANNEL = 20

# Channel scales of 0.5 to 3.9, so that channels 0 and 39 give a spread of 3.4
WIDE_MHZ = (11.47, 22.94)
INTERVAL_US = 1000
RESTART_AGE_LIMIT = 1_000_000
SNR_DB = 40.0

# Second paths of the two-path tags: (power in dB, el and az offsets in degrees)
SECOND_PATHS = ((-21.0, 25.0, 60.0), (-25.0, 25.0, 60.0), (-30.0, 30.0, 90.0))


class CountEngine(top.Engine):
    """The whole-block model, keeping the eigenvalues of every solve job."""

    def _finish(self, job, solved):
        super()._finish(job, solved)
        job["eigvals"] = list(solved[1])


def count_at(job, spread, spread_gain):
    """D of a solve job for another scale range or gain, by the model's source count."""
    param = job["desc"]["param"]
    detail = order.source_count(job["eigvals"], job["count"], param["src_threshold"], param["threshold"],
                                job["tab"]["smooth"], spread=spread, spread_gain=spread_gain)
    return detail["d"]


def count_of(job):
    return count_at(job, job["spread"], job["desc"]["param"]["spread_gain"])


def count_without_limit(job):
    return count_at(job, 0, 0)


def lowered(job):
    return count_of(job) < count_without_limit(job)


class Tags:
    """Still tags in distinct sets, every other one with a weaker second path."""

    def __init__(self, case, generator, count):
        self.addresses = tag_pool(generator, count)
        self.paths = []
        for number in range(count):
            el = float(generator.uniform(20.0, 45.0))
            az = float(generator.uniform(0.0, 360.0))
            paths = [(el, az, 0.0)]
            if number % 2 == 0:
                power_db, el_offset, az_offset = SECOND_PATHS[(number // 2) % len(SECOND_PATHS)]
                paths.append((el + el_offset, (az + az_offset) % 360.0, power_db))
            self.paths.append(paths)
            print("%s: tag %d: %s" % (case, number, ", ".join("el %.1f az %.1f at %.0f dB" % path
                                                              for path in paths)), flush=True)
        self.sent = [0] * count

    def two_paths(self, address):
        return len(self.paths[self.addresses.index(address)]) == 2


def new_case(case, seed, tag_count, smooth=False):
    """The script, generator, bank and tags that every case starts from."""
    script = Script(case + "_" + str(seed))
    script.engine = CountEngine(defer=True)
    script.ctx_monitor = True
    script.setup()
    script.write("AGE_LIMIT", AGE_LIMIT)
    script.engine.set_param(age_limit=AGE_LIMIT)
    generator = rng("top_spread_edges", case, seed)
    bank = SpreadBank(script.name, 2402.0, 2480.0, smooth=smooth)
    tags = Tags(case, generator, tag_count)
    return script, generator, bank, tags


def set_gain(script, value):
    script.write("SPREAD_GAIN", value)
    script.engine.set_param(spread_gain=value)
    script.cmds.append("read %03x %x ffffffff" % (REG["SPREAD_GAIN"], value))


def load_next(script, index, image):
    """Load and commit a bank once its earlier jobs are gone."""
    script.cmds.append("poll %03x 0 %x 200000" % (REG["BANK_STATUS"], 7 << (4 * index)))
    script.load_commit(index, types.SimpleNamespace(image=image))


def spread_packet(script, bank, tags, number, channel, timestamp):
    """One packet of a tag on a SpreadBank, its paths incoherent between snapshots."""
    scenario = control.scenario_module()
    sources = [scenario.Source(el, az, 10.0 ** (power_db / 10.0)) for el, az, power_db in tags.paths[number]]
    cte = scenario.random_cte("top_" + script.name, 1000 * number + tags.sent[number], error=bank.error,
                              switching=bank.switching, sources=sources, channel=channel,
                              scale=bank.scale(channel), snr_db=SNR_DB, dev_addr=tags.addresses[number],
                              timestamp=timestamp & 0xFFFFFFFF, coherent=len(sources) == 1)
    tags.sent[number] += 1
    script.packet(list(cte.beats))


def hop_round(script, bank, tags, timestamp, packets, channels=HOP_CHANNELS):
    """Send ``packets`` packets of every tag in turn, each tag stepping through ``channels``."""
    for _ in range(packets):
        for number in range(len(tags.addresses)):
            channel = channels[tags.sent[number] % len(channels)]
            spread_packet(script, bank, tags, number, channel, timestamp)
            timestamp += INTERVAL_US
    script.send_all()
    return timestamp


def dual_round(script, wiring, tags, timestamp, packets, generator):
    """Send the tags through a dual bank, the second path turned 90 degrees in polarization."""
    jones = [random_jones(generator, wiring.ref_port[1], REF_SHARE_MIN) for _ in tags.addresses]
    for step in range(packets):
        for number, address in enumerate(tags.addresses):
            paths = [Path(el, az, jones[number] if index == 0 else poincare_turn(jones[number], 90.0),
                          10.0 ** (power_db / 10.0))
                     for index, (el, az, power_db) in enumerate(tags.paths[number])]
            beats, _ = synthesize(generator, wiring, paths, address, timestamp,
                                  channel=HOP_CHANNELS[step % len(HOP_CHANNELS)], snr_db=SNR_DB)
            script.packet(beats)
            timestamp += INTERVAL_US
    script.send_all()
    return timestamp


# Record and job pairs

def solved_jobs(script, first=0, last=None):
    """(record number, record fields, model job) of the solve jobs of records ``first`` to ``last`` - 1."""
    last = len(script.records) if last is None else last
    out = []
    for number, (record, job) in enumerate(zip(script.records, script.engine.trace)):
        if first <= number < last and "eigvals" in job:
            out.append((number, decode(record), job))
    return out


def summary(case, label, jobs):
    limited = [item for item in jobs if lowered(item[2])]
    from_two = [item for item in limited if count_without_limit(item[2]) == 2]
    print("%s: %s: %d solve jobs, %d with the count lowered by the limit, %d of them from two" % (
        case, label, len(jobs), len(limited), len(from_two)), flush=True)
    return limited, from_two


# Cases

def spread_gain_edges(case, seed):
    script, generator, bank, tags = new_case(case, seed, 6)
    script.load_commit(0, bank)
    script.enable()

    # Settle every context on both channels at the reset gain
    timestamp = hop_round(script, bank, tags, int(generator.integers(1 << 20)), 4)
    phases = [(SPREAD_GAIN_RESET, 0, len(script.entries), False)]

    # Write each gain between the packets of the same contexts
    for gain in GAIN_PHASES:
        first = len(script.entries)
        set_gain(script, gain)
        timestamp = hop_round(script, bank, tags, timestamp, 2)
        phases.append((gain, first, len(script.entries), False))

    # Take the widest spread with the strongest gain, which needs the full width of R
    wide = SpreadBank(script.name + "_wide", *WIDE_MHZ)
    load_next(script, 1, wide.image)
    for gain in (SPREAD_GAIN_MAX, 0):
        first = len(script.entries)
        set_gain(script, gain)
        timestamp = hop_round(script, wide, tags, timestamp, 3)
        phases.append((gain, first, len(script.entries), True))
    return script, {"phases": phases, "tags": tags}


def check_gain_edges(case, script, info):
    problems = []
    for gain, first, last, wide in info["phases"]:
        label = "SPREAD_GAIN 0x%04X%s from record %d" % (gain, " in the wide bank" if wide else "", first)
        jobs = solved_jobs(script, first, last)
        limited, from_two = summary(case, label, jobs)
        if not from_two:
            problems.append("%s: no count of two lowered by the limit" % label)

        # Expect one source wherever the floor lies above lam(0)
        if wide or gain == SPREAD_GAIN_MAX:
            for number, _, job in jobs:
                expected = min(count_without_limit(job), 1) if job["spread"] else count_without_limit(job)
                if count_of(job) != expected:
                    problems.append("record %d: count %d, %d expected" % (number, count_of(job), expected))
        if wide:
            continue

        # Show that a gain of 0 still limits, and more weakly than the reset value
        if gain == 0:
            weaker = [number for number, _, job in jobs
                      if count_of(job) > count_at(job, job["spread"], SPREAD_GAIN_RESET)]
            print("%s: %s: %d records counted higher than at the reset gain" % (case, label, len(weaker)),
                  flush=True)
            if not weaker:
                problems.append("%s: no record whose count differs from the reset gain" % label)

        # Show that the strongest gain lowers a second path that gain 0 counts
        if gain == SPREAD_GAIN_MAX:
            second = [number for number, _, job in jobs
                      if info["tags"].two_paths(job["desc"]["hdr"]["dev_addr"])
                      and count_at(job, job["spread"], 0) == 2 and count_of(job) == 1]
            print("%s: %s: %d two-path records counted two at gain 0 and one here" % (case, label, len(second)),
                  flush=True)
            if not second:
                problems.append("%s: no two-path record lowered from two to one" % label)
    return problems


def spread_threshold_mode(case, seed):
    script, generator, bank, tags = new_case(case, seed, 6)
    script.load_commit(0, bank)
    script.write("CTRL", CTRL_ENABLE | CTRL_THRESH_MODE)
    script.engine.set_param(src_threshold=1)
    hop_round(script, bank, tags, int(generator.integers(1 << 20)), 6)
    return script, {}


def check_threshold_mode(case, script, info):
    jobs = solved_jobs(script)
    limited, from_two = summary(case, "threshold mode", jobs)
    problems = []
    if any(not job["desc"]["param"]["src_threshold"] for _, _, job in jobs):
        problems.append("a solve job ran with the MDL count")
    if not from_two:
        problems.append("no threshold count of two lowered by the limit")
    return problems


def spread_reset_after_restart(case, seed):
    script, generator, bank, tags = new_case(case, seed, 4)
    script.write("AGE_LIMIT", RESTART_AGE_LIMIT)
    script.engine.set_param(age_limit=RESTART_AGE_LIMIT)
    script.load_commit(0, bank)
    script.enable()
    steps = []

    # Span the band, restart on a commit, stay on one channel
    timestamp = hop_round(script, bank, tags, int(generator.integers(1 << 20)), 6, SPAN_CHANNELS)
    steps.append(("span", len(script.entries)))
    load_next(script, 1, bank.image)
    timestamp = hop_round(script, bank, tags, timestamp, 4, (STILL_CHANNEL,))
    steps.append(("commit", len(script.entries)))

    # Span the band again, restart by age, stay on one channel
    timestamp = hop_round(script, bank, tags, timestamp, 6, SPAN_CHANNELS)
    steps.append(("span", len(script.entries)))
    hop_round(script, bank, tags, timestamp + RESTART_AGE_LIMIT + 1, 4, (STILL_CHANNEL,))
    steps.append(("age-out", len(script.entries)))
    return script, {"steps": steps, "tags": len(tags.addresses)}


def check_reset_after_restart(case, script, info):
    problems = []
    first = 0
    span = 0
    for label, last in info["steps"]:
        jobs = solved_jobs(script, first, last)
        limited, _ = summary(case, "%s from record %d" % (label, first), jobs)
        if label == "span":
            span = max(job["spread"] for _, _, job in jobs)
            if not limited:
                problems.append("%s from record %d: no count lowered by the limit" % (label, first))
            first = last
            continue

        # Expect the first record of each tag to restart, and no range after it
        restarts = [number for number, fields, _ in jobs if fields["restart"]]
        if restarts != list(range(first, first + info["tags"])):
            problems.append("%s: restarts in records %s" % (label, restarts))
        if any(job["spread"] for _, _, job in jobs):
            problems.append("%s: a context on one channel has a scale range after its restart" % label)

        # Show that a range kept from before the restart would change a count
        kept = [number for number, _, job in jobs
                if count_at(job, span, job["desc"]["param"]["spread_gain"]) != count_of(job)]
        print("%s: %s: %d records whose count the range of %d kept from before the restart would change" % (
            case, label, len(kept), span), flush=True)
        if not kept:
            problems.append("%s: no record that a range kept from before the restart would change" % label)
        first = last
    return problems


def spread_smooth_dual(case, seed):
    script, generator, bank, tags = new_case(case, seed, 6, smooth=True)
    script.load_commit(0, bank)
    script.enable()
    timestamp = hop_round(script, bank, tags, int(generator.integers(1 << 20)), 6)
    parts = [("smoothing bank", 0, len(script.entries))]

    # Send the same tags through a dual bank, then a dual smoothing bank
    for index, smooth, label in ((1, False, "dual bank"), (0, True, "dual smoothing bank")):
        wiring = Wiring(generator, dual=True, order="random")
        load_next(script, index, bank_image(wiring, smooth=smooth))
        first = len(script.entries)
        timestamp = dual_round(script, wiring, tags, timestamp, 6, generator)
        parts.append((label, first, len(script.entries)))
    return script, {"parts": parts}


def check_smooth_dual(case, script, info):
    problems = []
    for label, first, last in info["parts"]:
        jobs = solved_jobs(script, first, last)
        limited, from_two = summary(case, label, jobs)
        if not from_two:
            problems.append("%s: no count of two lowered by the limit" % label)
        smooth = "smoothing" in label
        dual = "dual" in label
        if any(bool(job["tab"]["smooth"]) != smooth or bool(job["stat"]["dual"]) != dual for _, _, job in jobs):
            problems.append("%s: a solve job in another mode" % label)
    return problems


BUILDERS = {
    "spread_gain_edges": (spread_gain_edges, check_gain_edges),
    "spread_smooth_dual": (spread_smooth_dual, check_smooth_dual),
    "spread_threshold_mode": (spread_threshold_mode, check_threshold_mode),
    "spread_reset_after_restart": (spread_reset_after_restart, check_reset_after_restart),
}


def write(case, out_dir, seed):
    builder, checker = BUILDERS[case]
    script, info = builder(case, seed)
    script.files(out_dir)
    problems = checker(case, script, info)
    print("%s: %d problems" % (case, len(problems)), flush=True)
    if problems:
        raise RuntimeError("%s: the model's records miss the case's edges:\n  %s" % (case, "\n  ".join(problems)))
