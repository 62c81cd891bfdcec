"""Context store of sdw_ctx"""

from . import cov, pack

P = pack.param
SETS = P("CTX_SETS")
WAYS = P("CTX_WAYS")
MANT_W = P("MANT_W")
EXP_W = P("EXP_W")
LEAD = P("MANT_LEAD_BIT")
GUARD = 4
ZSUM_W = 44
COUNT_MAX = (1 << P("COUNT_W")) - 1
DIAG = [cov.UPPER.index((i, i)) for i in range(P("N_ELEM"))]


def set_index(address):
    value = 0
    for shift in range(0, 48, 6):
        value ^= (address >> shift) & 0x3F
    return value


def saturate(value, bits):
    return max(-(1 << (bits - 1)), min((1 << (bits - 1)) - 1, value))


def merge(p_entries, e_p, c_entries, e_c, zsum_c, scale, h, k):
    """Merge arithmetic: returns (entries, exponent, zsum, scale sent with the job)."""
    trace_p = sum(p_entries[d] for d in DIAG)
    z_p = max(trace_p, 0) * scale
    big_e = max(e_c, e_p) if h else e_p
    d_c = min(big_e - e_c, 31) if h else 0
    d_p = min(big_e - e_p, 31)

    def combine(x, y):
        x_g = x << GUARD
        a = x_g - (x_g >> k) if h else 0
        return (a >> d_c) + ((y << GUARD) >> d_p)

    sums = [combine(c_entries[n] if h else 0, p_entries[n]) for n in range(len(p_entries))]
    zsum_sum = combine(zsum_c if h else 0, z_p)
    peak = max(sums[d] for d in DIAG)
    t = (peak.bit_length() - 1 - LEAD) if peak > 0 else GUARD

    def norm(v):
        return (v + (1 << (t - 1))) >> t if t > 0 else v << -t

    entries = [saturate(norm(v), MANT_W) for v in sums]
    zsum = max(0, min((1 << ZSUM_W) - 1, norm(zsum_sum)))
    exponent = saturate(big_e - GUARD + t, EXP_W)
    trace_m = sum(entries[d] for d in DIAG)
    if trace_m > 0:
        quotient = min((2 * zsum) // trace_m, (1 << 17) - 1)
        sent = min((quotient + 1) >> 1, 0xFFFF)
    else:
        sent = scale
    return entries, exponent, zsum, sent


class Store:
    def __init__(self):
        self.tag = [[None] * WAYS for _ in range(SETS)]
        self.valid = [False] * (SETS * WAYS)
        self.used = [False] * (SETS * WAYS)
        self.rank = [list(range(WAYS)) for _ in range(SETS)]
        self.matrix = {}
        self.wraps = 0
        self.wraps_cleared = 0

    @property
    def wrap_pending(self):
        return self.wraps > self.wraps_cleared

    def _clear_due(self, wraps_before_grant):
        """True when a wrap's invalidation comes before this lookup."""
        before = self.wraps if wraps_before_grant is None else wraps_before_grant
        if before > self.wraps:
            raise ValueError("job granted after a wrap the store has not seen")
        return before > self.wraps_cleared

    # Lookup

    def _stale(self, index, way, job):
        word = self.tag[index][way]
        age = (job["timestamp"] - word["timestamp"]) % (1 << 32)
        return word["epoch"] != job["epoch"] or age > job["age_limit"]

    def choose(self, job, wraps_before_grant=None):
        """Return (way, matched). Pinning plays no part, so the order of lookups decides.

        ``wraps_before_grant`` counts the wraps whose flip came before the
        job's grant, by default every wrap seen so far.  With a clear due,
        every way counts as invalid.
        """
        index = set_index(job["dev_addr"])
        if self._clear_due(wraps_before_grant):
            return 0, False
        for way in range(WAYS):
            ctx = 4 * index + way
            if self.valid[ctx] and self.tag[index][way]["dev_addr"] == job["dev_addr"]:
                return way, True
        for way in range(WAYS):
            if not self.valid[4 * index + way]:
                return way, False
        for way in range(WAYS):
            if self._stale(index, way, job):
                return way, False
        return max(range(WAYS), key=lambda w: self.rank[index][w]), False

    def lookup(self, job, wraps_before_grant=None):
        """Commit a lookup. ``job`` holds dev_addr, timestamp, epoch, n_snap and the param fields.

        ``wraps_before_grant`` is as for ``choose``.  A job granted before a
        flip whose clear an earlier lookup has already made sees the store as
        it is.
        """
        index = set_index(job["dev_addr"])

        # Invalidate every context for the first job granted after a flip to epoch 0
        if self._clear_due(wraps_before_grant):
            self.valid = [False] * (SETS * WAYS)
            self.wraps_cleared = self.wraps if wraps_before_grant is None else wraps_before_grant
        way, matched = self.choose(job, wraps_before_grant)
        ctx = 4 * index + way
        word = self.tag[index][way]
        age = (job["timestamp"] - word["timestamp"]) % (1 << 32) if matched else 0
        h = matched and word["epoch"] == job["epoch"] and age <= job["age_limit"]
        k = job["forget_shift"]
        if h:
            count = min(word["count"] - (word["count"] >> k) + 256 * job["n_snap"], COUNT_MAX)
        else:
            count = 256 * job["n_snap"]
        solve = count >= job["min_count"] and not job["force_acc"]

        self.tag[index][way] = {"dev_addr": job["dev_addr"], "epoch": job["epoch"], "count": count,
                                "timestamp": job["timestamp"]}
        self.valid[ctx] = True
        self.used[ctx] = True
        old_rank = self.rank[index][way]
        for other in range(WAYS):
            if self.rank[index][other] < old_rank:
                self.rank[index][other] += 1
        self.rank[index][way] = 0
        return {"ctx": ctx, "h": h, "count": count, "solve": solve}

    # Merge and write-back

    def merge_job(self, decision, p_entries, e_p, scale, k):
        """Merge into the context and write it back; returns (entries, exponent, scale sent, spread)."""
        old = self.matrix.get(decision["ctx"])
        if decision["h"] and old is None:
            raise RuntimeError("merge with a context never written")
        c_entries, e_c, zsum_c, smin_c, smax_c = old if decision["h"] else ([0] * len(p_entries), 0, 0, scale, scale)
        entries, exponent, zsum, sent = merge(p_entries, e_p, c_entries, e_c, zsum_c, scale, decision["h"], k)
        smin, smax = min(smin_c, scale), max(smax_c, scale)
        self.matrix[decision["ctx"]] = (entries, exponent, zsum, smin, smax)
        return entries, exponent, sent, smax - smin

    # Store-wide events

    def abort_pinned(self, contexts):
        for ctx in contexts:
            self.valid[ctx] = False

    def reset(self):
        """rst_n: valid, used, LRU and wrap_pending clear; the RAM contents stay."""
        self.valid = [False] * (SETS * WAYS)
        self.used = [False] * (SETS * WAYS)
        self.rank = [list(range(WAYS)) for _ in range(SETS)]
        self.wraps = 0
        self.wraps_cleared = 0

    def epoch_wrap(self):
        """A flip to epoch 0. The invalidation waits for the first lookup of a job granted after it."""
        self.wraps += 1

    def sweep(self, pinned=()):
        for ctx in range(SETS * WAYS):
            if self.valid[ctx] and ctx not in pinned and not self.used[ctx]:
                self.valid[ctx] = False
        self.used = [False] * (SETS * WAYS)


def lookup_event(slot, decision, kind):
    """Event to the job table; a lookup event carries the context slot, a written event 0."""
    index = decision["ctx"] if kind == pack.ENUM_MEMBERS["sdw_ctx_evt_kind_e"]["CTX_EVT_LOOKUP"] else 0
    return {"slot": slot, "kind": kind, "restart": int(not decision["h"]), "solve_job": int(decision["solve"]),
            "count": decision["count"], "index": index}


def jac_beats(tag, entries, exponent, count, scale, spread=0):
    out = []
    for beat in range(cov.BEATS):
        out.append({"tag": dict(tag), "beat": beat, "last": int(beat == cov.BEATS - 1), "exponent": exponent,
                    "count": count, "scale": scale, "spread": spread,
                    "val": entries[beat * cov.LANES:(beat + 1) * cov.LANES]})
    return out
