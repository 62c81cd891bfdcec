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
"""

from . import control, cov, ctx, drift, ingest, jac, order, pack, rvt, search

ST = pack.STATUS
P = pack.param


def drift_process(samples, desc, cal, dual):
    """Drift of one job with the calibration table of its bank, addressed {pol, channel, elem}."""
    if dual["dual"]:
        return drift.process(samples, desc, lambda address: cal[address], dual=True)
    return drift.process(samples, desc, lambda address: cal[address])


class Engine:
    """With ``defer`` set, ``packet`` returns None for a solve job and ``finish`` solves them in batches."""

    def __init__(self, defer=False):
        self.defer = defer
        self.pending = []
        self.banks = control.Banks()
        self.seq = 0
        self.param = dict(control.RESET_PARAM)
        self.store = ctx.Store()
        self.trace = []
        self.writebacks = []

    # Register and bank traffic

    def load(self, bank, image):
        return self.banks.load(bank, image)

    def commit(self, bank):
        done = self.banks.commit(bank)
        if done and self.banks.epoch == 0:
            self.store.epoch_wrap()
        return done

    def set_param(self, **values):
        self.param.update(values)

    # One packet

    def packet(self, beats):
        if self.banks.active is None:
            raise RuntimeError("no bank is active")
        bank = self.banks.active
        tab, cal, dual = self.banks.tabs[bank], self.banks.cals[bank], self.banks.duals[bank]
        slot = self.seq % P("N_JOBS")
        desc = {"seq": self.seq, "bank": bank, "epoch": self.banks.epoch, "param": dict(self.param),
                "hdr": control.make_hdr()}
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
        merged, merged_exponent, sent = self.store.merge_job(decision, entries, exponent, scale,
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
               "count": decision["count"], "scale": sent}
        self.trace.append(job)
        if self.defer:
            self.pending.append(job)
            return None
        return self._finish(job, jac.solve(merged, tab["sweeps"]))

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
        return record, desc["hdr"]

    def _finish(self, job, solved):
        desc, stat, tab = job["desc"], job["stat"], job["tab"]
        tag = control.job_tag(desc["seq"])
        eig_beats = jac.output_payloads(solved, P("N_ELEM"), tag, job["count"], job["scale"], tab["smooth"])
        subspace, _ = order.run(eig_beats, desc["param"]["src_threshold"], desc["param"]["threshold"])
        result, _ = search.run(subspace, tab["el_steps"], tab["pos_x"], tab["pos_y"], sub_x=tab["sub_x"],
                               sub_y=tab["sub_y"])
        stat["status"] = ST["ST_OK"] if result["n_src"] else ST["ST_NO_SOURCE"]
        job["result"] = result
        return control.record_words(desc, stat, result)

    def finish(self):
        """Solve the deferred jobs, batched by sweep count; returns {sequence number: record}."""
        records = {}
        by_sweeps = {}
        for job in self.pending:
            by_sweeps.setdefault(job["tab"]["sweeps"], []).append(job)
        for sweeps, jobs in by_sweeps.items():
            for job, solved in zip(jobs, jac.solve_batch([job["merged"] for job in jobs], sweeps)):
                records[job["desc"]["seq"]] = self._finish(job, solved)
        self.pending = []
        return records
