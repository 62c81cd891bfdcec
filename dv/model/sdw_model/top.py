"""Whole-block transaction model

``Engine`` takes the register and bank traffic that software performs and the
packets of the IQ port, in the order the test serializes them, and returns
one record per packet: ingest, drift, cov, rvt and ctx of this package, then
jac, order and search.  A record is eight 64-bit words (beat 0 first) laid
out as the port specification's record table.

The model is sequential.  A test that commits or writes parameters must do so
at a packet boundary that the model can see (for example after the records of
the earlier packets).  Context decisions follow from the order of lookups
alone, so back-to-back packets need no such boundary.  A commit that wraps
the epoch to 0 clears the store at its place in the packet order, after the
lookups of the jobs before it, which is where the port specification places
the invalidation whatever the timing.

Angle tracks are kept per context slot and updated in packet order from the
solve records of jobs granted with ``TRACK_CTRL.ENABLE`` set.  In the deferred
mode the updates, abort clears, epoch wraps and resets wait in one queue until
``finish``, so every record's beat 7 sees the same order as without deferral.
"""

from . import control, cov, ctx, drift, ingest, jac, order, pack, rvt, search, track

ST = pack.STATUS
P = pack.param


def drift_process(samples, desc, cal, dual):
    """Drift of one job in its bank's mode, with the calibration addressed {pol, channel, elem}."""
    return drift.process(samples, desc, lambda address: cal[address], dual=bool(dual["dual"]))


class Engine:
    """With ``defer`` set, ``packet`` returns None for a solve job and ``finish`` solves them in batches."""

    def __init__(self, defer=False):
        self.defer = defer
        self.pending = []
        self.banks = control.Banks()
        self.seq = 0
        self.param = dict(control.RESET_PARAM)
        self.track_param = dict(control.RESET_TRACK)
        self.store = ctx.Store()
        self.tracks = track.TrackStore()
        self.track_events = []
        self.trace = []
        self.writebacks = []

    # Register and bank traffic

    def load(self, bank, image):
        return self.banks.load(bank, image)

    def commit(self, bank):
        done = self.banks.commit(bank)
        if done and self.banks.epoch == 0:
            self.store.epoch_wrap()
            self._track_event("wrap")
        return done

    def set_param(self, **values):
        """Job parameters by field name; tracking registers go by their ``control.TRACK_FIELD`` names."""
        registers = {name: values.pop(name) for name in list(values) if name in control.TRACK_FIELD.values()}
        if registers:
            current = control.track_registers(self.track_param)
            current = {control.TRACK_FIELD[name]: value for name, value in current.items()}
            current.update(registers)
            self.track_param = control.track_param(**current)
        self.param.update(values)

    def set_track(self, **fields):
        """Tracking parameters by sdw_track_param_t field name."""
        unknown = set(fields) - set(self.track_param)
        if unknown:
            raise KeyError("not a tracking parameter: %s" % ", ".join(sorted(unknown)))
        self.track_param.update(fields)

    def reset(self):
        """rst_n between packets: registers, banks, sequence number and the flops of both stores."""
        if self.pending:
            raise RuntimeError("reset with deferred jobs; call finish first")
        self.banks = control.Banks()
        self.seq = 0
        self.param = dict(control.RESET_PARAM)
        self.track_param = dict(control.RESET_TRACK)
        self.store.reset()
        self._track_event("reset")

    # One packet

    def packet(self, beats):
        if self.banks.active is None:
            raise RuntimeError("no bank is active")
        bank = self.banks.active
        tab, cal, dual = self.banks.tabs[bank], self.banks.cals[bank], self.banks.duals[bank]
        slot = self.seq % P("N_JOBS")
        desc = {"seq": self.seq, "bank": bank, "epoch": self.banks.epoch, "param": dict(self.param),
                "hdr": control.make_hdr()}
        track_param = dict(self.track_param)
        self.seq = (self.seq + 1) & 0xFFFF
        stat = {"status": ST["ST_OK"], "n_snap": 0, "ctx_restart": 0, "ctx_written": 0, "ctx_lookup": 0,
                "count": 0, "offset_step": 0, "dual": dual["dual"], "ref_outside": 0}

        # Ingest and drift
        samples, hdr_event, _ = ingest.parse(beats, tab, slot, desc["seq"], dual)
        desc["hdr"] = hdr_event["hdr"]
        cal_samples, drift_event, status, _ = drift_process(samples, desc, cal, dual)
        stat["offset_step"] = drift_event["offset_step"]
        stat["ref_outside"] = drift_event.get("ref_outside", 0)

        # Covariance and real transform
        unit = cov.Cov()
        cov_beats = []
        for smp in cal_samples:
            out, end = unit.push(smp)
            cov_beats.extend(out)
        stat["n_snap"] = end["n_snap"]
        if end["status"] != ST["ST_OK"]:
            stat["status"] = end["status"]
            self.trace.append({"desc": desc, "stat": stat})
            return control.record_words(desc, stat)
        mat_beats = rvt.run(cov_beats, tab["smooth"])
        values, exponent = rvt.from_beats(mat_beats)
        entries = [values[key] for key in cov.UPPER]

        # Context store
        request = {"dev_addr": desc["hdr"]["dev_addr"], "timestamp": desc["hdr"]["timestamp"],
                   "epoch": desc["epoch"], "n_snap": end["n_snap"], **desc["param"]}
        decision = self.store.lookup(request)
        scale = tab["scale"][desc["hdr"]["channel"]]
        merged, merged_exponent, sent, spread = self.store.merge_job(decision, entries, exponent, scale,
                                                                     desc["param"]["forget_shift"])
        self.writebacks.append((decision["ctx"],) + self.store.matrix[decision["ctx"]])
        stat.update(ctx_restart=int(not decision["h"]), ctx_written=1, ctx_lookup=1,
                    count=decision["count"])
        if not decision["solve"]:
            stat["status"] = ST["ST_ACCUMULATED"]
            self.trace.append({"desc": desc, "stat": stat})
            return control.record_words(desc, stat)

        # Eigen solve, source count and search
        job = {"desc": desc, "stat": stat, "merged": merged, "exponent": merged_exponent, "tab": tab,
               "count": decision["count"], "scale": sent, "spread": spread,
               "track_job": {"param": track_param, "index": decision["ctx"]}}
        self.trace.append(job)
        if self.defer:
            self.pending.append(job)
            self.track_events.append(("job", job))
            return None
        self._finish(job, jac.solve(merged, tab["sweeps"]))
        self._track_event("job", job)
        return self._record(job)

    def aborted(self, beats, lookup, written):
        """The ABORTED record of the next packet, with its effect on the store.

        The record carries the sequence number, bank, epoch, the context flags
        and the header fields as received, and every computed field is zero.
        With ``lookup`` set the lookup is made. With ``written`` also set the
        merge is kept, and otherwise the abort invalidates the context.
        Returns (record, header fields), or None for the record when the
        packet could not have reached the context store.
        """
        bank = self.banks.active
        tab, cal, dual = self.banks.tabs[bank], self.banks.cals[bank], self.banks.duals[bank]
        slot = self.seq % P("N_JOBS")
        desc = {"seq": self.seq, "bank": bank, "epoch": self.banks.epoch, "param": dict(self.param)}
        self.seq = (self.seq + 1) & 0xFFFF
        samples, hdr_event, _ = ingest.parse(beats, tab, slot, desc["seq"], dual)
        desc["hdr"] = hdr_event["hdr"]
        stat = {"status": ST["ST_ABORTED"], "n_snap": 0, "ctx_restart": 0, "ctx_written": int(written),
                "ctx_lookup": int(lookup), "count": 0, "offset_step": 0, "dual": dual["dual"], "ref_outside": 0}
        record = control.record_words(desc, stat)
        if not lookup:
            return record, desc["hdr"]

        # Make the lookup the record reports
        cal_samples, _, _, _ = drift_process(samples, desc, cal, dual)
        unit = cov.Cov()
        cov_beats = []
        end = None
        for smp in cal_samples:
            out, end = unit.push(smp)
            cov_beats.extend(out)
        if end is None or end["status"] != ST["ST_OK"]:
            return None, desc["hdr"]
        values, exponent = rvt.from_beats(rvt.run(cov_beats, tab["smooth"]))
        entries = [values[key] for key in cov.UPPER]
        request = {"dev_addr": desc["hdr"]["dev_addr"], "timestamp": desc["hdr"]["timestamp"],
                   "epoch": desc["epoch"], "n_snap": end["n_snap"], **desc["param"]}
        decision = self.store.lookup(request)
        if written:
            scale = tab["scale"][desc["hdr"]["channel"]]
            self.store.merge_job(decision, entries, exponent, scale, desc["param"]["forget_shift"])
            self.writebacks.append((decision["ctx"],) + self.store.matrix[decision["ctx"]])
        else:
            self.store.abort_pinned([decision["ctx"]])

        # Clear the slot's track, whether or not the job's update was made
        self._track_event("clear", [decision["ctx"]])
        return record, desc["hdr"]

    def _finish(self, job, solved):
        desc, stat, tab = job["desc"], job["stat"], job["tab"]
        tag = control.job_tag(desc["seq"])
        eig_beats = jac.output_payloads(solved, P("N_ELEM"), tag, job["count"], job["scale"], tab["smooth"],
                                        job["spread"])
        subspace, detail = order.run(eig_beats, desc["param"]["src_threshold"], desc["param"]["threshold"],
                                     spread_gain=desc["param"]["spread_gain"])
        job["spread_limited"] = detail["d"] != detail["d_test"]
        result, _ = search.run(subspace, tab["el_steps"], tab["pos_x"], tab["pos_y"], sub_x=tab["sub_x"],
                               sub_y=tab["sub_y"])
        stat["status"] = ST["ST_OK"] if result["n_src"] else ST["ST_NO_SOURCE"]
        job["result"] = result

    def _record(self, job):
        return control.record_words(job["desc"], job["stat"], job["result"], job.get("track"))

    # Tracks in packet order

    def _track_event(self, kind, value=None):
        self.track_events.append((kind, value))
        if not self.defer:
            self._run_tracks()

    def _run_tracks(self):
        for kind, value in self.track_events:
            if kind == "job":
                value["track"] = self.tracks.process(value["result"], value["desc"], value["track_job"])
            elif kind == "clear":
                self.tracks.abort_clear(value)
            elif kind == "wrap":
                self.tracks.epoch_wrap()
            elif kind == "reset":
                self.tracks.reset()
            else:
                raise ValueError(kind)
        self.track_events = []

    def finish(self):
        """Solve the deferred jobs, batched by sweep count; returns {sequence number: record}."""
        by_sweeps = {}
        for job in self.pending:
            by_sweeps.setdefault(job["tab"]["sweeps"], []).append(job)
        for sweeps, jobs in by_sweeps.items():
            for job, solved in zip(jobs, jac.solve_batch([job["merged"] for job in jobs], sweeps)):
                self._finish(job, solved)
        self._run_tracks()
        records = {job["desc"]["seq"]: self._record(job) for job in self.pending}
        self.pending = []
        return records
