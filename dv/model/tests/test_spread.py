"""Self-tests of the spread limit on still tags that hop channels"""

import math
import os
import sys
import tempfile

import pytest

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))

from sdw_model import control, ctx, order, vectors_top  # noqa: E402

vectors_top_spread = vectors_top.vectors_top_spread


# Merged records of the three inputs

@pytest.mark.parametrize("case", list(vectors_top_spread.CASES))
def test_still_tag_counts_one_source(case):
    script, truth = vectors_top_spread.build(case, "model_test")
    with tempfile.TemporaryDirectory() as out_dir:
        script.files(out_dir)
    problems = vectors_top_spread.check(case, script.records, truth)
    for line in problems:
        print("  " + line)
    assert not problems


# Context scale range

def test_scale_range_follows_restart_and_merge():
    store = ctx.Store()
    job = {"dev_addr": 0x123456789ABC, "timestamp": 0, "epoch": 1, "n_snap": 4, **control.RESET_PARAM}
    entries = [0] * 136
    for index in ctx.DIAG:
        entries[index] = 1 << 20
    spreads = []
    for number, scale in enumerate((16000, 16300, 15900, 16100)):
        decision = store.lookup(dict(job, timestamp=1000 * number))
        spreads.append(store.merge_job(decision, entries, 0, scale, 3)[3])
    assert spreads == [0, 300, 400, 400]
    assert store.matrix[decision["ctx"]][3:] == (15900, 16300)

    # A restart takes the scale of its own packet only
    decision = store.lookup(dict(job, timestamp=1000 * 4 + control.RESET_PARAM["age_limit"] + 1))
    assert not decision["h"]
    assert store.merge_job(decision, entries, 0, 16200, 3)[3] == 0
    assert store.matrix[decision["ctx"]][3:] == (16200, 16200)


# Count limit against its definition

def test_spread_limit_floor():
    lam = [1 << 24] + [1 << 10] * 15
    spread = 515
    floor_db = 10 * math.log10(2 * 2 ** (0x01A0 / 256) * (spread / 16384) ** 2)
    print("spread 0.0315 at the reset gain: floor %.1f dB below lam(0)" % -floor_db)
    assert -23.0 < floor_db < -21.0
    for second_db, expected in ((-20.0, 2), (-24.0, 1)):
        eigvals = list(lam)
        eigvals[1] = int(lam[0] * 10 ** (second_db / 10))
        detail = order.source_count(eigvals, 64 << 8, 0, 0x352, spread=spread)
        print("second eigenvalue %.0f dB: MDL %d, limit %d, count %d" % (
            second_db, detail["d_test"], detail["limit"], detail["d"]))
        assert detail["d_test"] == 2 and detail["limit"] == expected and detail["d"] == expected
        assert order.source_count(eigvals, 64 << 8, 0, 0x352)["d"] == 2
