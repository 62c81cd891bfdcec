#!/usr/bin/env python3
"""Track vectors against the independent reference

Usage:
    track_reference_check.py DIR...

Replays the records and events of every track vector folder through the
independent reference of the track arithmetic (dv/model/tests) and compares
beat 7 of every record that leaves with track_out.hex. Prints one line a
folder and a PASS or FAIL line at the end.
"""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "tests"))

from sdw_model import control, pack  # noqa: E402
import track_independent_reference as ref  # noqa: E402


def replay(folder):
    """Beat 7 of every record that leaves, from the written files and the independent reference alone."""
    inputs = pack.read_hex(os.path.join(folder, "track_in.hex"), "sdw_result_t")
    descs = pack.read_hex(os.path.join(folder, "track_desc.hex"), "sdw_job_desc_t")
    jobs = pack.read_hex(os.path.join(folder, "track_job.hex"), "sdw_track_job_t")
    events = {}
    with open(os.path.join(folder, "track_events.txt")) as handle:
        for line in handle:
            words = line.split()
            events.setdefault(int(words[0]), []).append((words[1], [int(word) for word in words[2:]]))
    store = ref.Store()
    beats = []
    for n in range(len(inputs) + 1):
        dropped = False
        for kind, arguments in events.get(n, []):
            if kind == "abort":
                store.clear(arguments)
            elif kind == "abort_inside":
                store.clear(arguments[1:])
                dropped = True
            elif kind == "wrap":
                store.epoch_wrap()
            elif kind == "idle_sweeps":
                for _ in range(2 if arguments[0] >= 2 else 0):
                    store.sweep()
            elif kind == "sweep":
                store.sweep()
            elif kind == "reset":
                store.reset()
            elif kind != "drain":
                raise ValueError("unknown event %s" % kind)
        if n == len(inputs) or dropped:
            continue
        result, desc, job = inputs[n], descs[n], jobs[n]
        param = job["param"]
        params = ref.Params(ctrl=param["enable"] | param["alpha"] << 8 | param["beta"] << 16, gate=param["gate"],
                            misses=param["misses"], timeout=param["timeout"], dt_min=param["dt_min"],
                            horizon=param["horizon"])
        if not param["enable"] or result["n_src"] == 0:
            beats.append(0)
            continue
        peaks = [(peak["az"], peak["el"]) for peak in result["peak"][:result["n_src"]]]
        beats.append(store.update(job["index"], desc["hdr"]["dev_addr"], desc["epoch"], desc["hdr"]["timestamp"],
                                  peaks, params).beat7())
    return beats


def main():
    folders = sys.argv[1:]
    if not folders:
        print("REFERENCE FAILED: no vector folder given")
        return 1
    failed = 0
    records = 0
    for folder in folders:
        try:
            expected = [control.track_word(row["fields"])
                        for row in pack.read_hex(os.path.join(folder, "track_out.hex"), "sdw_track_result_t")]
            beats = replay(folder)
        except (OSError, ValueError, KeyError, AssertionError) as error:
            print("FAIL %s: %s" % (folder, error))
            failed += 1
            continue
        records += len(beats)
        first = next((n for n, (got, want) in enumerate(zip(beats, expected)) if got != want), None)
        if len(beats) != len(expected) or first is not None:
            print("FAIL %s: %d records, %d expected, first difference at output %s"
                  % (folder, len(beats), len(expected), first))
            failed += 1
        else:
            print("pass %s: %d records" % (folder, len(beats)))
    print("REFERENCE %s: %d folders, %d records, %d folders differ"
          % ("PASSED" if not failed else "FAILED", len(folders), records, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
