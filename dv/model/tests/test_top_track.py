#!/usr/bin/env python3
"""Self-tests of tracking in the whole-block model

Runs under pytest, or alone: python3 dv/model/tests/test_top_track.py
"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from sdw_model import control, pack, rng, top, track  # noqa: E402
from sdw_model import vectors_top  # noqa: E402,F401
from sdw_model.vectors_top_epochs import BankConfig, set_address  # noqa: E402

P = pack.param
ST = pack.STATUS


def state(record):
    return (record[7] >> P("REC7_STATE_LSB")) & 3


def updates(record):
    return (record[7] >> P("REC7_UPDATES_LSB")) & 0xFF


class Traffic:
    """Packets of a few tags, each from its own fixed direction, on one bank."""

    def __init__(self, name):
        generator = rng("test_top_track", name)
        self.scenario = control.scenario_module()
        self.bank = BankConfig(name, 1, sweeps=4)
        self.name = name
        self.draws = 0
        self.tags = {"A": (set_address(generator, 5), (30.0, 40.0)), "B": (set_address(generator, 9), (50.0, 200.0))}

    def beats(self, tag, timestamp):
        address, (el, az) = self.tags[tag]
        cte = self.scenario.random_cte("test_top_track_" + self.name, self.draws, error=self.bank.error,
                                       switching=self.bank.switching, sources=[self.scenario.Source(el, az, 1.0)],
                                       dev_addr=address, timestamp=timestamp, coherent=True, snr_db=25.0, cte_len=12)
        self.draws += 1
        return list(cte.beats)

    def engine(self, defer=False, enable=True):
        engine = top.Engine(defer=defer)
        engine.load(0, self.bank.image)
        engine.commit(0)
        if enable:
            engine.set_track(enable=1)
        return engine


def run(engine, steps):
    """Feed (kind, argument) steps; returns the records in packet order."""
    entries = []
    for kind, argument in steps:
        if kind == "packet":
            entries.append((engine.seq, engine.packet(argument)))
        elif kind == "aborted":
            record, _ = engine.aborted(argument, lookup=True, written=False)
            entries.append((engine.seq - 1, record))
        elif kind == "param":
            engine.set_param(**argument)
    solved = engine.finish() if engine.defer else {}
    return [record if record is not None else solved[seq] for seq, record in entries]


def test_registers_decode_and_reset_values():
    param = control.track_param()
    assert param == {"enable": 0, "alpha": 0x40, "beta": 0x10, "gate": 0x1000, "misses": 3, "timeout": 2_000_000,
                     "dt_min": 10_000, "horizon": 1_000_000}
    assert control.track_param(**{name: value for name, value in
                                  ((control.TRACK_FIELD[key], value) for key, value in
                                   control.track_registers(param).items())}) == param
    wide = control.track_param(track_ctrl=0xFFFFFFFF, track_gate=0x12345, track_misses=0x1F, track_dt_min=1 << 24)
    assert (wide["enable"], wide["alpha"], wide["beta"], wide["gate"], wide["misses"], wide["dt_min"]) == \
        (1, 0xFF, 0xFF, 0x2345, 0xF, 0)
    assert control.VERSION_VALUE == 0x0001_0002
    for name in control.TRACK_RESET:
        assert vectors_top.REG[name] == P("REG_" + name)


def test_beat7_layout():
    fields = {"residual": 0xBEEF, "updates": 0xA5, "peak": 2, "state": 3, "el": 0x2AB, "az": 0xE0F}
    word = control.track_word(fields)
    assert word == 0xE0F | (0x2AB << 16) | (3 << 26) | (2 << 28) | (0xA5 << 32) | (0xBEEF << 48)
    assert control.track_word(None) == 0


def test_tracking_off_leaves_beat7_zero():
    traffic = Traffic("off")
    records = run(traffic.engine(enable=False), [("packet", traffic.beats("A", 1000 * n)) for n in range(2)])
    assert all(record[7] == 0 for record in records)
    assert all((record[0] >> 16) & 0xFF == ST["ST_OK"] for record in records)


def test_deferred_order_equals_direct():
    traffic = Traffic("order")
    steps = [("packet", traffic.beats("A", 1000)), ("packet", traffic.beats("B", 2000)),
             ("packet", traffic.beats("A", 3000)), ("aborted", traffic.beats("A", 4000)),
             ("packet", traffic.beats("A", 5000)), ("param", {"track_ctrl": 0}),
             ("packet", traffic.beats("B", 6000)), ("param", {"track_ctrl": 1}),
             ("packet", traffic.beats("B", 7000))]
    direct = run(traffic.engine(defer=False), steps)
    deferred = run(traffic.engine(defer=True), steps)
    assert direct == deferred
    states = [state(record) for record in direct]
    assert states == [track.NEW, track.NEW, track.UPDATED, track.NONE, track.NEW, track.NONE, track.UPDATED]
    assert updates(direct[-1]) == 1


def test_wrap_and_reset_clear_tracks():
    traffic = Traffic("wrap")
    engine = traffic.engine()
    engine.packet(traffic.beats("A", 1000))
    engine.tracks.words[0]["epoch"] = 0
    engine.tracks.zero_epoch_bits[0] = True
    engine.tracks.valid_bits[0] = True
    engine.banks.epoch = 0xFFFF
    engine.load(1, traffic.bank.image)
    assert engine.commit(1) and engine.banks.epoch == 0
    assert not engine.tracks.valid(0)
    assert any(engine.tracks.valid(index) for index in range(track.N_TRACKS))
    engine.reset()
    assert not any(engine.tracks.valid(index) for index in range(track.N_TRACKS))
    assert engine.track_param == control.RESET_TRACK


def main():
    for name, function in sorted(globals().items()):
        if name.startswith("test_") and callable(function):
            function()
            print("PASS %s" % name)


if __name__ == "__main__":
    main()
