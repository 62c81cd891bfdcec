#!/usr/bin/env python3
"""Replay of top-level records under their epochs"""

import argparse
import bisect
import functools
import json
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

from sdw_model import control, order, pack, top, track  # noqa: E402
from sdw_model.vectors_top import REGISTER_FIELD, matrix_words  # noqa: E402

ST = pack.STATUS
P = pack.param
RECORD_BEATS = 8
IMAGE_WORDS = P("IMG_BEATS")
DUAL_IMAGE_WORDS = P("IMG_DUAL_BEATS")
ABORT_RELEASE = 64
ABORT_CYCLE = 2
EPOCHS = 1 << 16

# Parse each bank image once, since the epoch-wrap case commits the same two
# images tens of thousands of times
control.image_tables = functools.lru_cache(maxsize=16)(control.image_tables)

# A flip is logged one to three cycles after it happens, when irq is seen.
# A packet is granted after the cycle in which the port took its first beat
# and before the cycle in which it took beat 2, so its epoch lies between the
# flips surely before the first and those not surely after the second.
FLIP_SLACK = 8

# A packet with no later beat taken before the next reset or the end has no
# upper bound on its grant
NEVER = float("inf")

# Latency limit of the interface specification (section Drift hold and latency)
LATENCY_LIMIT = 14000

# Cycles added on each side of a full-ring interval and a write error, since
# the testbench logs TAIL writes and write responses a cycle or two late
LATENCY_MARGIN = 8

# A packet shorter than this can have its TLAST taken into the port stage before its grant
TIMED_BEATS = 3

IRQ_BITS = {"watermark": 0, "load_done": 1, "load_err": 2, "commit_done": 3, "commit_err": 4, "drained": 5,
            "write_err": 6, "drop": 7}
CTRL_DROP_MODE = 1 << 4


class Failure(Exception):
    pass


class TrackCensus:
    """Outcome of every track update of the model, and why a track started again.

    A tag's track restarts when the tag held a track before, in this reset
    segment or an earlier one. The cause is taken from the slot's state just
    before the update, in the order of the ownership rule.
    """

    STARTS = ["started", "misses", "timeout", "commit", "abort", "eviction", "reset", "epoch wrap"]

    def __init__(self):
        self.owner = {}
        self.counts = {}

    def watch(self, engine, segment):
        store = engine.tracks
        process, abort_clear = store.process, store.abort_clear
        cleared = set()

        def counted(result, desc, job):
            if not store.on_update_path(result, job):
                desc["track_kind"] = "disabled" if result["n_src"] and not job["param"]["enable"] else None
                return process(result, desc, job)
            index = job["index"]
            fresh, _ = store.owned(index, desc, job)
            valid, word = store.valid(index), store.word(index)
            got = process(result, desc, job)
            tag = desc["hdr"]["dev_addr"]
            if got["state"] == track.UPDATED:
                kind = "updated"
            elif got["state"] == track.COASTED:
                kind = "coasted"
            else:
                kind = self.start_cause(tag, segment, index, fresh, valid, word, desc, cleared)
            self.owner[tag] = (segment, index)
            cleared.discard(index)
            desc["track_kind"] = kind
            return got

        def clear(indices):
            cleared.update(indices)
            abort_clear(indices)

        store.process = counted
        store.abort_clear = clear

    def start_cause(self, tag, segment, index, fresh, valid, word, desc, cleared):
        previous = self.owner.get(tag)
        if not fresh:
            return "misses"
        if previous is None:
            return "started"
        if previous[0] != segment:
            return "reset"
        if previous[1] != index or (valid and word["dev_addr"] != tag):
            return "eviction"
        if not valid:
            return "abort" if index in cleared else "epoch wrap"
        if word["epoch"] != desc["epoch"]:
            return "commit"
        return "timeout"

    def count(self, job):
        kind = job["desc"].get("track_kind") if job else None
        if kind is not None:
            self.counts[kind] = self.counts.get(kind, 0) + 1

    def summary(self):
        restarts = [(cause, self.counts.get(cause, 0)) for cause in self.STARTS[1:]]
        return ("%d started, %d updated, %d coasted, %d restarted (%s), %d solve records with tracking disabled"
                % (self.counts.get("started", 0), self.counts.get("updated", 0), self.counts.get("coasted", 0),
                   sum(count for _, count in restarts), ", ".join("%s %d" % item for item in restarts),
                   self.counts.get("disabled", 0)))


SPREAD_GAIN_CLASS = {control.RESET_PARAM["spread_gain"]: "reset", 0: "0", 0xFFFF: "0xFFFF"}


class SpreadCensus:
    """Solve jobs whose source count the spread limit lowered, and those SPREAD_GAIN 0 would count otherwise.

    The order model's count is taken a second time with SPREAD_GAIN 0 for
    every job with a channel spread. A gain of 0 still limits the count, so
    the limit itself is judged by the count before it.
    """

    def __init__(self):
        self.ok = 0
        self.spread = 0
        self.lowered = {}
        self.lowered_at = {"reset": 0, "0": 0, "0xFFFF": 0, "other": 0}
        self.gain_zero = 0
        self.last = None
        source_count = order.source_count

        def counted(*args, **options):
            detail = source_count(*args, **options)
            zero = detail
            if options.get("spread"):
                zero = source_count(*args, **dict(options, spread_gain=0))
            self.last = (detail["d_test"], detail["d"], zero["d"])
            return detail

        order.source_count = counted

    def watch(self, engine):
        finish = engine._finish

        def counted(job, solved):
            self.last = None
            finish(job, solved)
            job["spread_counts"] = self.last

        engine._finish = counted

    def count(self, job):
        if not job or job["stat"]["status"] != ST["ST_OK"] or job.get("spread_counts") is None:
            return
        self.ok += 1
        if not job["spread"]:
            return
        self.spread += 1
        before, after, zero = job["spread_counts"]
        if after < before:
            key = "%d to %d" % (before, after)
            self.lowered[key] = self.lowered.get(key, 0) + 1
            gain = job["desc"]["param"]["spread_gain"]
            self.lowered_at[SPREAD_GAIN_CLASS.get(gain, "other")] += 1
        if zero != after:
            self.gain_zero += 1

    def summary(self):
        return ("%d OK records, %d with a channel spread, %d with the count lowered by the limit (%s; at "
                "SPREAD_GAIN %s), %d with another count at SPREAD_GAIN 0"
                % (self.ok, self.spread, sum(self.lowered.values()),
                   ", ".join("%s %d" % item for item in sorted(self.lowered.items())) or "none",
                   ", ".join("%s %d" % item for item in self.lowered_at.items()), self.gain_zero))


def read_packets(path):
    packets, beats = [], []
    with open(path) as handle:
        for line in handle:
            tdata, tuser, tlast, _ = line.split()
            beats.append((int(tdata, 16), int(tuser, 16), int(tlast)))
            if int(tlast):
                packets.append(beats)
                beats = []
    return packets


def read_memory(path):
    memory = {}
    with open(path) as handle:
        for line in handle:
            address, data = line.split()
            memory[int(address, 16)] = int(data, 16)
    return memory


@functools.lru_cache(maxsize=16)
def cached_image(memory_id, address):
    return image_at(MEMORIES[memory_id], address)


MEMORIES = {}


def image_at(memory, address):
    dual = memory.get(address + P("IMG_CTRL_OFS"), 0) >> P("IMG_DUAL_BIT") & 1
    words = [memory.get(address + 8 * index, 0) for index in range(DUAL_IMAGE_WORDS if dual else IMAGE_WORDS)]
    return b"".join(word.to_bytes(8, "little") for word in words)


def read_records(path):
    with open(path) as handle:
        beats = [int(line, 16) for line in handle if line.strip()]
    if len(beats) % RECORD_BEATS:
        raise Failure("records_out.hex holds %d beats, not a whole number of records" % len(beats))
    return [beats[index:index + RECORD_BEATS] for index in range(0, len(beats), RECORD_BEATS)]


def read_events(path):
    events = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            kind = fields[0]
            if kind in ("grant", "beat2", "cut", "record", "tlast", "irq", "tail", "ctrl", "errcount") \
                    and len(fields) == 3:
                events.append((kind, int(fields[2]), int(fields[1])))
            elif kind in ("flip", "reset", "abort", "werr") and len(fields) == 2:
                events.append((kind, int(fields[1]), None))
            elif kind == "flip_between" and len(fields) == 3:
                events.append((kind, int(fields[2]), int(fields[1])))
            else:
                raise Failure("events.txt line %d not understood: %s" % (number, line.strip()))
    return events


def read_writebacks(path):
    """Context write-backs the monitor logged, one list per reset segment."""
    segments = [[]]
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            items = line.split()
            if not items or items[0] == "cut":
                continue
            if items[0] == "reset":
                segments.append([])
            elif len(items) == 1 + P("CTX_GROUPS"):
                segments[-1].append((int(items[0], 16), [int(word, 16) for word in items[1:]]))
            else:
                raise Failure("ctx_writes_out.hex line %d not understood" % number)
    return segments


def check_writebacks(number, seen, engine, lost, log):
    """The write-backs of a segment equal the model's in order; a reset may leave those of lost jobs after them."""
    want = [(index, matrix_words(*context)) for index, *context in engine.writebacks]
    for position, (index, words) in enumerate(want):
        if position >= len(seen):
            raise Failure("segment %d: %d context write-backs seen, the model makes %d"
                          % (number, len(seen), len(want)))
        got_index, got_words = seen[position]
        if got_index != index or got_words != words:
            for group, (got, model) in enumerate(zip(got_words, words)):
                if got != model:
                    log("MISMATCH segment %d write-back %d group %d: got %064x model %064x"
                        % (number, position, group, got, model))
            raise Failure("segment %d: write-back %d went to context %d, model context %d%s"
                          % (number, position, got_index, index,
                             "" if got_words == words else ", and its words differ from the model's merge"))
    if len(seen) - len(want) > lost:
        raise Failure("segment %d: %d context write-backs seen, the model makes %d and %d jobs were lost to a reset"
                      % (number, len(seen), len(want), lost))
    return len(want)


def fields(words):
    w0 = words[0]
    return {"seq": w0 & 0xFFFF, "status": (w0 >> 16) & 0xFF, "n_src": (w0 >> 24) & 3,
            "restart": (w0 >> 29) & 1, "written": (w0 >> 30) & 1, "bank": (w0 >> 31) & 1,
            "epoch": (w0 >> 32) & 0xFFFF, "lookup": (w0 >> P("REC_CTX_LOOKUP_BIT")) & 1,
            "dev_addr": words[1] & ((1 << 48) - 1)}


def split_segments(events):
    """Cut the event log at each reset; every event keeps its cycle."""
    def fresh():
        return {"grants": [], "flips": [], "records": [], "aborts": [], "cuts": [], "tlasts": {}, "beat2": {},
                "irqs": [], "tails": [], "ctrls": [], "werrs": [], "errcount": None}

    segments = [fresh()]
    reset_cycle = None
    for kind, cycle, value in events:
        if kind == "reset":
            segments.append(fresh())
            reset_cycle = cycle
            continue

        # An event of the edge at which reset is asserted belongs to the part before it,
        # although the testbench may log it after the reset
        segment = segments[-2] if cycle == reset_cycle else segments[-1]
        if kind == "grant":
            segment["grants"].append((value, cycle))
        elif kind == "tlast":
            segment["tlasts"][value] = cycle
        elif kind == "beat2":
            segment["beat2"][value] = cycle
        elif kind == "flip":
            segment["flips"].append((cycle, cycle))
        elif kind == "flip_between":
            segment["flips"].append((value, cycle))
        elif kind == "irq":
            segment["irqs"].append((value, cycle))
        elif kind == "tail":
            segment["tails"].append((value, cycle))
        elif kind == "ctrl":
            segment["ctrls"].append((value, cycle))
        elif kind == "werr":
            segment["werrs"].append(cycle)
        elif kind == "errcount":
            segment["errcount"] = value
        elif kind == "record":
            segment["records"].append((value, cycle))
        elif kind == "abort":
            segment["aborts"].append(cycle)
        else:
            segment["cuts"].append((value, cycle))
    return segments


def smoothing_modelled(packets, image_plain, image_smooth):
    """True when the model's record of some packet changes with the bank's SMOOTH bit."""
    for packet in packets:
        records = []
        for image in (image_plain, image_smooth):
            engine = top.Engine()
            engine.load(0, image)
            engine.commit(0)
            records.append(engine.packet(packet))
        if records[0] != records[1]:
            return True
    return False


def pair_records(number, grants, writes, records, drop_ranges, final):
    """Match records with grants by sequence number; a grant without a record is dropped or lost."""
    by_seq = {}
    last_seq = -1
    for record_number, done in writes:
        seq = fields(records[record_number])["seq"]
        if seq <= last_seq:
            raise Failure("segment %d: record %d carries sequence number %d after %d" % (number, record_number,
                                                                                        seq, last_seq))
        if seq >= len(grants):
            raise Failure("segment %d: record %d carries sequence number %d, but %d packets were granted"
                          % (number, record_number, seq, len(grants)))
        by_seq[seq] = (record_number, done)
        last_seq = seq
    pairs, dropped, lost = [], [], 0
    for position, (packet_index, granted) in enumerate(grants):
        entry = by_seq.get(position)
        if entry is not None:
            pairs.append((entry[0], entry[1], packet_index, granted))
            continue
        if any(first <= packet_index < last for first, last in drop_ranges):
            dropped.append(position)
            pairs.append((None, None, packet_index, granted))
            continue
        if final:
            raise Failure("segment %d: no record for packet %d (sequence number %d), so a job was lost"
                          % (number, packet_index, position))
        if last_seq > position:
            raise Failure("segment %d: no record for packet %d (sequence number %d) outside drop mode, "
                          "before the record of sequence number %d" % (number, packet_index, position, last_seq))
        lost += 1
    return pairs, dropped, lost


def full_ring_intervals(segment, size):
    """Cycles in which HEAD - TAIL may have equalled the ring size, from the record and TAIL logs."""
    timeline = [(cycle, 0, None) for _, cycle in segment["records"]]
    timeline += [(cycle, 1, value) for value, cycle in segment["tails"]]
    head = tail = 0
    start = None
    intervals = []
    for cycle, kind, value in sorted(timeline, key=lambda item: (item[0], item[1])):
        if kind == 0:
            head += 1
        else:
            tail = value
        full = head - tail >= size
        if full and start is None:
            start = cycle
        elif not full and start is not None:
            intervals.append((start - LATENCY_MARGIN, cycle + LATENCY_MARGIN))
            start = None
    if start is not None:
        intervals.append((start - LATENCY_MARGIN, NEVER))
    return intervals


def drop_mode_intervals(segment):
    """Cycles with DROP_MODE set, from the CTRL writes logged."""
    intervals = []
    start = None
    for value, cycle in segment["ctrls"]:
        if value & CTRL_DROP_MODE and start is None:
            start = cycle
        elif not value & CTRL_DROP_MODE and start is not None:
            intervals.append((start, cycle))
            start = None
    if start is not None:
        intervals.append((start, NEVER))
    return intervals


def occupancy_bounds(segment):
    """Largest ring occupancy that surely and that possibly occurred, from the record and TAIL logs."""
    tails = sorted((cycle, value) for value, cycle in segment["tails"])
    sure = possible = 0
    for head, (_, cycle) in enumerate(segment["records"], 1):
        early = [value for tail_cycle, value in tails if tail_cycle <= cycle + LATENCY_MARGIN]
        late = [value for tail_cycle, value in tails if tail_cycle <= cycle - LATENCY_MARGIN]
        sure = max(sure, head - (early[-1] if early else 0))
        possible = max(possible, head - (late[-1] if late else 0))
    return sure, possible


def check_latency(number, pairs, segment, packets, plan, records, log):
    """Latency of every timed record against the interface specification's limit."""
    size = 1 << plan["ring_log2"]
    drops_on = drop_mode_intervals(segment)
    stalls = [(low, high) for low, high in full_ring_intervals(segment, size)
              if not any(on <= low + LATENCY_MARGIN and high - LATENCY_MARGIN <= off for on, off in drops_on)]
    werrs = segment["werrs"]
    timed = exempt_full = exempt_error = short = 0
    worst = (0, None)
    over = []
    for record_number, done, packet_index, _ in pairs:
        if record_number is None:
            continue
        tlast = segment["tlasts"].get(packet_index)
        if tlast is None:
            raise Failure("segment %d: record %d has no TLAST logged for packet %d" % (number, record_number,
                                                                                     packet_index))
        if len(packets[packet_index]) < TIMED_BEATS:
            short += 1
            continue
        if any(low <= done and tlast <= high for low, high in stalls):
            exempt_full += 1
            continue
        if any(tlast - LATENCY_MARGIN <= cycle <= done + LATENCY_MARGIN for cycle in werrs):
            exempt_error += 1
            continue
        latency = done - tlast
        timed += 1
        if latency > worst[0]:
            worst = (latency, packet_index)
        if latency > LATENCY_LIMIT:
            over.append("packet %d (sequence number %d, status 0x%02x) %d cycles"
                        % (packet_index, fields(records[record_number])["seq"],
                           fields(records[record_number])["status"], latency))
    log("segment %d: latency of %d records within %d cycles (at most %d, packet %s); not timed: %d while the "
        "ring was full in stall mode, %d across a write error, %d of packets under %d beats"
        % (number, timed, LATENCY_LIMIT, worst[0], worst[1], exempt_full, exempt_error, short, TIMED_BEATS))
    return over, {"timed": timed, "full": exempt_full, "error": exempt_error, "short": short,
                  "worst": worst[0]}


def check_interrupts(number, segment, plan, final, dropped, lost, log):
    """Interrupt sources the handler saw against the events of the segment."""
    want = plan.get("irq")
    if want is None:
        return {}
    seen = {name: sum(1 for value, _ in segment["irqs"] if value >> bit & 1) for name, bit in IRQ_BITS.items()}
    exact = dict(want)
    exact["commit_done"] = len(plan["commits"])
    problems = []
    for name, count in sorted(exact.items()):
        if (final and seen[name] != count) or seen[name] > count:
            problems.append("%s seen %d times, %s %d" % (name.upper(), seen[name],
                                                          "expected" if final else "at most", count))
    werrs = len(segment["werrs"])
    if (final and werrs != want["write_err"]) or werrs > want["write_err"]:
        problems.append("%d write error responses logged, %d injected" % (werrs, want["write_err"]))

    # DROP can merge several drops, and WATERMARK is set every cycle at the mark
    drops = len(dropped)
    if seen["drop"] > drops + lost or (final and drops and not seen["drop"]):
        problems.append("DROP seen %d times for %d drops" % (seen["drop"], drops))
    mark = plan.get("watermark", 0)
    sure, possible = occupancy_bounds(segment)
    if mark and final and sure >= mark and not seen["watermark"]:
        problems.append("WATERMARK never seen, though the occupancy reached %d with the mark at %d" % (sure, mark))
    if seen["watermark"] and (not mark or possible < mark):
        problems.append("WATERMARK seen %d times, though the occupancy stayed at or below %d with the mark at %d"
                        % (seen["watermark"], possible, mark))
    log("segment %d: interrupts seen %s; occupancy at most %d to %d, mark %d"
        % (number, ", ".join("%s %d" % (name, seen[name]) for name in IRQ_BITS), sure, possible, mark))
    if problems:
        raise Failure("segment %d: %s" % (number, "; ".join(problems)))
    return seen


def check_segment(number, segment, plan, packets, memory, records, final, log, writebacks, census, spread):
    """Replay one reset segment; returns counts of the record kinds seen."""
    grants, flips, writes = segment["grants"], segment["flips"], segment["records"]
    commits = plan["commits"]
    if len(writes) > len(grants):
        raise Failure("segment %d: %d records for %d granted packets" % (number, len(writes), len(grants)))
    pairs, dropped, lost = pair_records(number, grants, writes, records, plan.get("drop_ranges", []), final)
    if len(flips) != len(commits):
        raise Failure("segment %d: %d flips logged for %d commits" % (number, len(flips), len(commits)))
    for index in range(1, len(flips)):
        if flips[index][1] <= flips[index - 1][1] or flips[index][0] < flips[index - 1][0]:
            raise Failure("segment %d: flip log out of order" % number)

    # A flip logged exactly has both bounds equal; one logged by the
    # interrupt handler among other sources lies between its two bounds
    flip_low = [low for low, _ in flips]
    flip_high = [high for _, high in flips]

    # Check that every flip waited for the TLAST of each packet surely granted before it
    for packet_index, _ in grants:
        second = segment["beat2"].get(packet_index)
        if second is None:
            continue
        tlast = segment["tlasts"].get(packet_index)
        for low, high in flips[bisect.bisect_right(flip_low, second + FLIP_SLACK):]:
            if tlast is None or tlast >= high:
                raise Failure("segment %d: flip seen by cycle %d while packet %d, whose beat 2 was taken at "
                              "cycle %d, was open" % (number, high, packet_index, second))
            break

    engine = top.Engine(defer=True)
    census.watch(engine, number)
    spread.watch(engine)
    job_of = {}
    for register, value in plan["param"].items():
        engine.set_param(**{REGISTER_FIELD[register]: value})
    committed = 0
    expected = []
    last_epoch_of_tag = {}
    dropped_errors = 0
    counts = {"ok": 0, "aborted": {}, "restart_after_flip": 0, "lost": lost, "dropped": len(dropped),
              "done_after_abort": 0, "lookup_flags": []}
    written = [pair for pair in pairs if pair[0] is not None]

    # Only the record whose write address was out may finish after an abort.
    # The abort is logged at the first access cycle of its write. A packet
    # whose beat 2 came at most one cycle later was granted by then and is
    # aborted, one whose first beat came in that cycle or later was not, and
    # one in between may go either way.
    for abort in segment["aborts"]:
        normal = aborted = 0
        for record_number, done, packet_index, granted in written:
            second = segment["beat2"].get(packet_index, NEVER)
            if done <= abort or granted >= abort:
                continue
            surely_before = second <= abort + 1
            if fields(records[record_number])["status"] == ST["ST_ABORTED"]:
                # Judge an ABORTED record by the first abort after its first beat, since an
                # abort written while earlier ABORTED records still retire did not take them
                taker = segment["aborts"][bisect.bisect_right(segment["aborts"], granted)]
                if taker != abort:
                    continue
                if done < abort + ABORT_CYCLE + ABORT_RELEASE - 2:
                    raise Failure("segment %d: record %d ABORTED %d cycles after the abort write, before the "
                                  "release" % (number, record_number, done - abort))
                aborted += 1
            elif not surely_before:
                continue
            elif aborted:
                raise Failure("segment %d: record %d retired normally after an ABORTED one of the same "
                              "abort" % (number, record_number))
            else:
                normal += 1
        if normal > 1:
            raise Failure("segment %d: %d records of jobs granted before the abort at cycle %d retired "
                          "normally after it" % (number, normal, abort))
        counts["done_after_abort"] += normal
        log("segment %d: abort at cycle %d, then %d normal and %d ABORTED records of earlier jobs"
            % (number, abort, normal, aborted))

    changes = list(plan.get("changes", []))
    for position, (record_number, _, packet_index, granted) in enumerate(pairs):
        # Apply the parameter writes that the packet sees
        while changes and changes[0]["packet"] <= packet_index:
            engine.set_param(**changes.pop(0)["fields"])
        where = "segment %d record %s (packet %d, granted at cycle %d)" % (number, position, packet_index,
                                                                           granted)

        # Find the flips before the grant from the flip log
        second = segment["beat2"].get(packet_index, NEVER)
        lowest = bisect.bisect_right(flip_high, granted + 1)
        highest = bisect.bisect_left(flip_low, second + FLIP_SLACK - 1)

        # Replay a dropped job as a normal one, at the only epoch its grant
        # allows. Every packet of a drop range has retired before the CTRL
        # write that clears DROP_MODE, which bounds the grant of a packet
        # shorter than three beats whose next beat came much later.
        if record_number is None:
            clears = [cycle for value, cycle in segment["ctrls"] if cycle > granted and not value & CTRL_DROP_MODE]
            if clears and clears[0] < second:
                highest = bisect.bisect_left(flip_low, clears[0] + FLIP_SLACK - 1)
            if max(lowest, committed) != highest:
                raise Failure("%s: dropped, and its grant allows %d to %d flips" % (where, lowest, highest))
            while committed < highest:
                commit = commits[committed]
                committed += 1
                if not (engine.load(commit["bank"], cached_image(id(memory), commit["address"]))
                        and engine.commit(commit["bank"])):
                    raise Failure("%s: the model refuses the image of epoch %d" % (where, commit["epoch"]))
            want = engine.packet(packets[packet_index])
            job = engine.trace[-1]
            if want is not None and fields(want)["status"] >= 0x10:
                dropped_errors += 1
            if job["stat"]["ctx_lookup"]:
                last_epoch_of_tag[job["desc"]["hdr"]["dev_addr"]] = job["desc"]["epoch"]
            expected.append(None)
            continue

        words = records[record_number]
        got = fields(words)
        matching = [count for count in range(max(lowest, committed), highest + 1)
                    if count % EPOCHS == got["epoch"]]
        if not matching:
            raise Failure("%s: epoch %d, but %d to %d flips came before its grant"
                          % (where, got["epoch"], lowest, highest))
        if got["seq"] != position & 0xFFFF:
            raise Failure("%s: sequence number %d, expected %d" % (where, got["seq"], position))

        # Bring the model to the record's epoch
        while committed < matching[0]:
            commit = commits[committed]
            committed += 1
            if not engine.load(commit["bank"], cached_image(id(memory), commit["address"])):
                raise Failure("%s: the model refuses the image of epoch %d" % (where, commit["epoch"]))
            if not engine.commit(commit["bank"]):
                raise Failure("%s: the model refuses the commit of epoch %d" % (where, commit["epoch"]))
            if len(commits) < 1000 or committed > len(commits) - 8:
                log("segment %d: epoch %d on bank %d (%s)" % (number, commit["epoch"], commit["bank"],
                                                              commit["describe"]))
        if got["bank"] != engine.banks.active:
            raise Failure("%s: bank %d, but epoch %d is on bank %d" % (where, got["bank"], got["epoch"],
                                                                     engine.banks.active))

        if got["status"] == ST["ST_ABORTED"]:
            if not any(abort > granted for abort in segment["aborts"]):
                raise Failure("%s: ABORTED, but no abort was written after its first beat was taken" % where)
            if got["written"] and not got["lookup"]:
                raise Failure("%s: CTX_WRITTEN without CTX_LOOKUP" % where)
            want, header = engine.aborted(packets[packet_index], got["lookup"], got["written"])
            if want is None:
                raise Failure("%s: ABORTED record shows a lookup, but the model rejects the packet before "
                              "the context store" % where)
            if words != want:
                for beat in range(RECORD_BEATS):
                    if words[beat] != want[beat]:
                        log("MISMATCH %s beat %d: got %016x, ABORTED record %016x"
                            % (where, beat, words[beat], want[beat]))
                raise Failure("%s: ABORTED record differs from the interface specification's fields" % where)

            # Track the epoch a finished write-back left in the context, and forget an invalidated one
            if got["written"]:
                last_epoch_of_tag[header["dev_addr"]] = got["epoch"]
            elif got["lookup"]:
                last_epoch_of_tag.pop(header["dev_addr"], None)
            counts["lookup_flags"].append(got["lookup"])
            key = "lookup %d written %d" % (got["lookup"], got["written"])
            counts["aborted"][key] = counts["aborted"].get(key, 0) + 1
            expected.append(None)
            continue

        expected.append(engine.packet(packets[packet_index]))
        job_of[position] = engine.trace[-1]
        counts["ok"] += 1

        # Check apart from the model that a tag last seen under another epoch restarts
        if got["lookup"]:
            older = last_epoch_of_tag.get(got["dev_addr"])
            if older is not None and older != got["epoch"]:
                counts["restart_after_flip"] += 1
                if not got["restart"]:
                    raise Failure("%s: tag %012x merged a context of epoch %d into epoch %d"
                                  % (where, got["dev_addr"], older, got["epoch"]))
            last_epoch_of_tag[got["dev_addr"]] = got["epoch"]

    # Solve the deferred jobs and compare every word
    solved = engine.finish()
    mismatches = 0
    for position, ((record_number, _, _, _), want) in enumerate(zip(pairs, expected)):
        if record_number is None:
            continue
        if want is None and fields(records[record_number])["status"] == ST["ST_ABORTED"]:
            continue
        words = records[record_number]
        if want is None:
            want = solved[fields(words)["seq"]]
        if words != want:
            mismatches += 1
            for beat in range(RECORD_BEATS):
                if words[beat] != want[beat]:
                    log("MISMATCH segment %d record %d beat %d: got %016x model %016x"
                        % (number, position, beat, words[beat], want[beat]))
        else:
            census.count(job_of.get(position))
            spread.count(job_of.get(position))
    if mismatches:
        raise Failure("segment %d: %d records differ from the model" % (number, mismatches))
    counts["writebacks"] = check_writebacks(number, writebacks, engine, counts["lost"], log)
    if dropped:
        log("segment %d: %d records dropped (sequence numbers %s), %d of them with an error status"
            % (number, len(dropped), " ".join(str(seq) for seq in dropped), dropped_errors))

    # Check ERR_COUNT, which counts dropped error records too
    if final and segment["errcount"] is not None:
        errors = sum(1 for pair in written if fields(records[pair[0]])["status"] >= 0x10) + dropped_errors
        if segment["errcount"] != errors:
            raise Failure("segment %d: ERR_COUNT %d, but %d error records were written or dropped"
                          % (number, segment["errcount"], errors))

    # Check the interrupt counts and the latency
    counts["irq"] = check_interrupts(number, segment, plan, final, dropped, lost, log)
    if "ring_log2" in plan:
        over, counts["latency"] = check_latency(number, pairs, segment, packets, plan, records, log)
        if over:
            raise Failure("segment %d: latency above %d cycles: %s" % (number, LATENCY_LIMIT, "; ".join(over)))
    return counts


def main():
    parser = argparse.ArgumentParser(description="Check top-level records against the model under their epochs.")
    parser.add_argument("vec_dir")
    args = parser.parse_args()

    def log(text):
        print("replay: " + text, flush=True)

    try:
        # Read the case
        for name in ("iq.hex", "mem.hex", "replay.json", "events.txt", "records_out.hex", "ctx_writes_out.hex"):
            if not os.path.exists(os.path.join(args.vec_dir, name)):
                raise Failure("missing %s" % name)
        packets = read_packets(os.path.join(args.vec_dir, "iq.hex"))
        memory = read_memory(os.path.join(args.vec_dir, "mem.hex"))
        MEMORIES[id(memory)] = memory
        with open(os.path.join(args.vec_dir, "replay.json")) as handle:
            plan = json.load(handle)
        events = read_events(os.path.join(args.vec_dir, "events.txt"))
        records = read_records(os.path.join(args.vec_dir, "records_out.hex"))
        segments = split_segments(events)
        writebacks = read_writebacks(os.path.join(args.vec_dir, "ctx_writes_out.hex"))
        if len(writebacks) != len(segments):
            raise Failure("the write-back log has %d segments, the event log %d" % (len(writebacks), len(segments)))
        log("%d packets, %d records, %d segments, %d flips" % (
            len(packets), len(records), len(segments), sum(len(s["flips"]) for s in segments)))
        if len(segments) != len(plan["segments"]):
            raise Failure("%d resets logged, the case has %d" % (len(segments) - 1, len(plan["segments"]) - 1))

        # Refuse to judge smoothing banks with a model that ignores SMOOTH. Try each smoothing
        # bank, because packets drawn on another bank's map fail its antenna check.
        smooth = [c for s in plan["segments"] for c in s["commits"] if "smooth 1" in c["describe"]]

        # Skip the test when no record that depends on the covariance was made under a smoothing bank
        computed = [ST["ST_OK"], ST["ST_NO_SOURCE"], ST["ST_ACCUMULATED"]]
        smooth_records = 0
        for segment, segment_plan in zip(segments, plan["segments"]):
            epochs = {c["epoch"] % EPOCHS for c in segment_plan["commits"] if "smooth 1" in c["describe"]}
            smooth_records += sum(1 for record_number, _ in segment["records"]
                                  if record_number < len(records)
                                  and fields(records[record_number])["epoch"] in epochs
                                  and fields(records[record_number])["status"] in computed)
        if smooth and not smooth_records:
            log("no solve or accumulate record came from a smoothing bank, so SMOOTH is not tested in the model")
            smooth = []
        modelled = False
        for commit in smooth:
            image = bytearray(image_at(memory, commit["address"]))
            plain = bytearray(image)
            plain[3] &= ~(1 << (P("IMG_SMOOTH_BIT") - 24))
            if smoothing_modelled(packets, bytes(plain), bytes(image)):
                modelled = True
                break
        if smooth and not modelled:
            raise Failure("the model gives the same record with SMOOTH set and clear, so it has no "
                          "smoothing mode to check against")

        # Replay each segment
        totals = {"records": 0, "aborted": {}, "lost": 0, "restart_after_flip": 0, "done_after_abort": 0,
                  "dropped": 0, "timed": 0, "full": 0, "error": 0, "short": 0, "worst": 0}
        all_counts = []
        census = TrackCensus()
        spread = SpreadCensus()
        for number, (segment, segment_plan) in enumerate(zip(segments, plan["segments"])):
            counts = check_segment(number, segment, segment_plan, packets, memory, records,
                                   number == len(segments) - 1, log, writebacks[number], census, spread)
            all_counts.append(counts)
            totals["records"] += counts["ok"] + sum(counts["aborted"].values())
            totals["lost"] += counts["lost"]
            totals["restart_after_flip"] += counts["restart_after_flip"]
            totals["done_after_abort"] += counts["done_after_abort"]
            totals["dropped"] += counts["dropped"]
            for key, value in counts.get("latency", {}).items():
                totals[key] = max(totals[key], value) if key == "worst" else totals[key] + value
            for key, value in counts["aborted"].items():
                totals["aborted"][key] = totals["aborted"].get(key, 0) + value
            log("segment %d: %d records equal the model, %d aborted, %d lost to reset, %d commits, "
                "%d context write-backs equal the model's merge"
                % (number, counts["ok"], sum(counts["aborted"].values()), counts["lost"],
                   len(segment_plan["commits"]), counts["writebacks"]))
        cut = sum(len(segment["cuts"]) for segment in segments)
        names = {code: name for name, code in ST.items()}
        by_status = {}
        for words in records:
            name = names.get(fields(words)["status"], "unknown")
            by_status[name] = by_status.get(name, 0) + 1
        log("records by status: %s" % ", ".join("%s %d" % item for item in sorted(by_status.items())))
        by_track = {}
        for words in records:
            state = ("NONE", "NEW", "UPDATED", "COASTED")[(words[7] >> P("REC7_STATE_LSB")) & 3]
            by_track[state] = by_track.get(state, 0) + 1
        log("records by track state: %s" % ", ".join("%s %d" % item for item in sorted(by_track.items())))
        log("track updates of the records: %s" % census.summary())
        log("spread limit: %s" % spread.summary())
        log("aborted records by context flags: %s" % (totals["aborted"] or "none"))
        log("%d restarts of a tag first seen under an older epoch, %d packets cut by reset, %d records dropped"
            % (totals["restart_after_flip"], cut, totals["dropped"]))
        if totals["timed"] or totals["full"] or totals["error"] or totals["short"]:
            log("latency: %d records timed, at most %d cycles against %d; not timed: %d while the ring was full "
                "in stall mode, %d across a write error, %d of packets under %d beats"
                % (totals["timed"], totals["worst"], LATENCY_LIMIT, totals["full"], totals["error"],
                   totals["short"], TIMED_BEATS))

        # Require the lookup-edge sweep to see the flag change between two aborts a cycle apart
        if "one_cycle_rounds" in plan:
            flags = [flag for segment_counts in all_counts for flag in segment_counts["lookup_flags"]]
            steps = plan["one_cycle_rounds"]
            log("CTX_LOOKUP of the ABORTED records in sweep order: %s" % "".join(str(flag) for flag in flags))
            if not any(flags[index - 1] == 0 and flags[index] == 1 for index in range(1, min(steps, len(flags)))):
                raise Failure("no two aborts a cycle apart fell on either side of the context lookup")

        # Require the placed aborts to take exactly the packets granted by their first access cycle
        if "placed_aborts" in plan:
            status_of = {}
            for segment in segments:
                for (record_number, _), (packet_index, _) in zip(segment["records"], segment["grants"]):
                    status_of[packet_index] = fields(records[record_number])["status"]
            for packet_index, want_aborted in plan["placed_aborts"]:
                aborted = status_of.get(packet_index) == ST["ST_ABORTED"]
                log("placed abort: packet %d %s" % (packet_index, "ABORTED" if aborted else "kept"))
                if aborted != bool(want_aborted):
                    raise Failure("packet %d was %s by an abort placed against its grant, the interface "
                                  "specification says %s" % (packet_index, "aborted" if aborted else "kept",
                                                             "aborted" if want_aborted else "kept"))

        # Require the abort case to reach its two target states
        if plan["case"].startswith("abort_drain") and not totals["aborted"].get("lookup 1 written 0"):
            raise Failure("no abort landed between a lookup and its write-back")
        if plan["case"].startswith("abort_drain") and not totals["done_after_abort"]:
            raise Failure("no record burst was in flight at an abort")
        # Require the tracked aborts to fall both before and after the lookup
        if plan.get("track_abort"):
            aborted = totals["aborted"]
            with_lookup = sum(count for key, count in aborted.items() if key.startswith("lookup 1"))
            if not with_lookup or not aborted.get("lookup 0 written 0"):
                raise Failure("the aborts of the tracked job did not land both before and after its lookup (%s)"
                              % (aborted or "none"))
        if len(records) != totals["records"]:
            raise Failure("%d records written, %d replayed" % (len(records), totals["records"]))
    except Failure as error:
        print("REPLAY FAILED %s" % error, flush=True)
        return 1
    print("REPLAY PASSED %d records" % totals["records"], flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
