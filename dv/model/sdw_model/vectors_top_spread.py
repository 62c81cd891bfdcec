"""Still tags whose contexts merge channels of different scales"""

import math

from . import control, rng
from .vectors_top import REG, Script
from .vectors_top_epochs import tag_pool

CASES = {
    "spread_settled_hop": "a still tag settled on channel 0 takes a packet on channel 39, scales (2402 + 2c) / 2480",
    "spread_alternating": "still tags alternating between channels 0 and 39 at FORGET_SHIFT 1, 2 and 3, "
                          "scales (2402 + 2c) / 2440",
    "spread_random_hops": "still tags on random data channels 20 ms apart, scales (2404 + 2c) / 2440",
}

AGE_LIMIT = 0x3FFF_FFFF
ANGLE_LIMIT = 0.25
SPREAD_GAIN_RESET = 0x01A0
DATA_CHANNELS = 37

# Bank scales and tags of each case: (first channel MHz, reference MHz, tag plans)
PLANS = {
    "spread_settled_hop": {"first_mhz": 2402.0, "reference_mhz": 2480.0, "tags": 3, "forget_shift": (3, 3, 3),
                           "interval_us": 5000, "check_from": 1},
    "spread_alternating": {"first_mhz": 2402.0, "reference_mhz": 2440.0, "tags": 3, "forget_shift": (1, 2, 3),
                           "interval_us": 1000, "check_from": 1},
    "spread_random_hops": {"first_mhz": 2404.0, "reference_mhz": 2440.0, "tags": 3, "forget_shift": (3, 3, 3),
                           "interval_us": 20000, "check_from": 3},
}


class ChannelScales:
    """Wavelength scales (first + 2c) / reference of the 64 channel indices."""

    def __init__(self, first_mhz, reference_mhz):
        self.first_mhz = first_mhz
        self.reference_mhz = reference_mhz

    def scale(self, channel):
        return (self.first_mhz + 2.0 * channel) / self.reference_mhz

    def scale_words(self):
        """The scale table of a bank image, in Q2.14."""
        scenario = control.scenario_module()
        return [scenario.to_fixed(self.scale(channel), scenario.SCALE_FRAC, 16) for channel in range(64)]


class SpreadBank(ChannelScales):
    """A bank whose channel c has the wavelength scale (first + 2c) / reference."""

    def __init__(self, name, first_mhz, reference_mhz, smooth=False):
        super().__init__(first_mhz, reference_mhz)
        scenario = control.scenario_module()
        generator = rng("top_spread_bank", name)
        self.switching = scenario.make_switching_map(generator)
        self.error = scenario.make_error(generator)
        self.image = scenario.bank_image(sweeps=8, fov_steps=30, ant_of_elem=self.switching[0],
                                         ref_ant=self.switching[1],
                                         cal_words=scenario.calibration_words(self.error), smooth=smooth,
                                         scales=self.scale_words())


def tag_packets(case, generator):
    """Channel, SNR and direction of every packet of one tag."""
    if case == "spread_settled_hop":
        direction = (60.0, float(generator.uniform(0.0, 360.0)))
        return direction, [(0, 40.0)] * 8 + [(39, 40.0)]
    if case == "spread_alternating":
        direction = (float(generator.uniform(45.0, 65.0)), float(generator.uniform(0.0, 360.0)))
        return direction, [(39 * (number % 2), 30.0) for number in range(8)]
    if case == "spread_random_hops":
        direction = (float(generator.uniform(20.0, 60.0)), float(generator.uniform(0.0, 360.0)))
        snr_db = float(generator.uniform(25.0, 35.0))
        return direction, [(int(generator.integers(DATA_CHANNELS)), snr_db) for _ in range(12)]
    raise KeyError(case)


def build(case, seed):
    """The script of a case and, for every packet, (tag, packet number, true direction)."""
    plan = PLANS[case]
    script = Script(case + "_" + str(seed))
    script.ctx_monitor = True
    generator = rng("top_spread", case, seed)
    bank = SpreadBank(script.name, plan["first_mhz"], plan["reference_mhz"])
    script.setup()
    script.write("AGE_LIMIT", AGE_LIMIT)
    script.engine.set_param(age_limit=AGE_LIMIT)
    script.cmds.append("read %03x %x ffffffff" % (REG["SPREAD_GAIN"], SPREAD_GAIN_RESET))
    script.load_commit(0, bank)
    script.enable()

    # Send each tag's packets after the records of the tag before it
    scenario = control.scenario_module()
    truth = []
    addresses = tag_pool(generator, plan["tags"])
    timestamp = int(generator.integers(1 << 20))
    for tag, address in enumerate(addresses):
        script.write("FORGET_SHIFT", plan["forget_shift"][tag])
        script.engine.set_param(forget_shift=plan["forget_shift"][tag])
        (el, az), packets = tag_packets(case, generator)
        print("%s: tag %d at el %.2f az %.2f, FORGET_SHIFT %d, channels %s" % (
            case, tag, el, az, plan["forget_shift"][tag], " ".join(str(channel) for channel, _ in packets)),
            flush=True)
        for number, (channel, snr_db) in enumerate(packets):
            cte = scenario.random_cte("top_" + script.name, 100 * tag + number, error=bank.error,
                                      switching=bank.switching, sources=[scenario.Source(el, az, 1.0)],
                                      channel=channel, scale=bank.scale(channel), snr_db=snr_db,
                                      dev_addr=address, timestamp=timestamp & 0xFFFFFFFF, coherent=True)
            script.packet(list(cte.beats))
            truth.append((tag, number, el, az))
            timestamp += plan["interval_us"]
        script.send_all()
    return script, truth


def angle_between(el1, az1, el2, az2):
    """Great-circle distance in degrees, elevation from zenith."""
    def unit(el, az):
        el, az = math.radians(el), math.radians(az)
        return (math.sin(el) * math.cos(az), math.sin(el) * math.sin(az), math.cos(el))

    dot = sum(a * b for a, b in zip(unit(el1, az1), unit(el2, az2)))
    return math.degrees(math.acos(max(-1.0, min(1.0, dot))))


def decode(record):
    """Status, N_SRC, restart flag and peak 0 (degrees) of a record."""
    w0, peak = record[0], record[3]
    return {"status": (w0 >> 16) & 0xFF, "n_src": (w0 >> 24) & 0x3, "restart": (w0 >> 29) & 1,
            "el": ((peak >> 16) & 0xFFFF) / 10.0, "az": (peak & 0xFFFF) / 10.0}


def check(case, records, truth):
    """Problems of the merged records checked by the case: N_SRC 1 and peak 0 within ANGLE_LIMIT."""
    ok_status = control.pack.STATUS["ST_OK"]
    problems = []
    worst = 0.0
    for record, (tag, number, el, az) in zip(records, truth):
        if number < PLANS[case]["check_from"]:
            continue
        fields = decode(record)
        error = angle_between(fields["el"], fields["az"], el, az)
        label = "tag %d packet %d" % (tag, number + 1)
        if fields["status"] != ok_status or fields["restart"]:
            problems.append("%s: status 0x%02x restart %d, a solved merge expected" % (
                label, fields["status"], fields["restart"]))
        elif fields["n_src"] != 1:
            problems.append("%s: N_SRC %d" % (label, fields["n_src"]))
        elif error > ANGLE_LIMIT:
            problems.append("%s: peak 0 at el %.1f az %.1f, %.2f degrees from the source" % (
                label, fields["el"], fields["az"], error))
        else:
            worst = max(worst, error)
    print("%s: %d records checked, worst peak error %.3f degrees, %d problems" % (
        case, sum(1 for item in truth if item[1] >= PLANS[case]["check_from"]), worst, len(problems)), flush=True)
    return problems


def write(case, out_dir, seed):
    script, truth = build(case, seed)
    script.files(out_dir)
    problems = check(case, script.records, truth)
    if problems:
        raise RuntimeError("%s: the model's records miss the case's bounds:\n  %s" % (case, "\n  ".join(problems)))
