"""Packed struct codec

Every payload of sdw_pkg is described here as a list of fields, most significant
first, exactly as the package declares it.  A value is a dict of field name to
value: an int for a scalar, a dict for a nested struct, and a list for a packed
array, where element 0 is the least significant (the ``[N-1:0]`` convention).
Multi-dimensional arrays nest lists outermost dimension first, so
``vec[src][elem]`` for ``[MAX_SRC-1:0][N_ELEM-1:0][SUBVEC_W-1:0] vec``.

At import the package is parsed (localparams, enums and packed structs) and
every description below is checked field by field against it.  A package edit
that changes a width, order or field name raises ``PackageMismatch``.

API (stable):

    width(name) -> int                      $bits of a struct or enum
    pack(name, value) -> int                dict -> integer
    unpack(name, word) -> dict              integer -> dict (signed fields sign-extended)
    zero(name) -> dict                      all-zero value
    to_hex(name, word) -> str               ceil(width/4) hex digits, MSB first
    from_hex(name, text) -> int
    hex_line(name, value) -> str            to_hex(name, pack(name, value))
    write_hex(path, name, values)           one packed value a line
    read_hex(path, name) -> list of dict
    param(name) -> int                      a localparam of the package
    STATUS                                  dict of sdw_status_e names to codes
"""

import math
import os
import re

PKG_PATH = os.path.normpath(
    os.path.join(os.path.dirname(__file__), "..", "..", "..", "rtl", "common", "sdw_pkg.sv"))


class PackageMismatch(Exception):
    pass


# Parse the package

def _clog2(value):
    return 0 if value <= 1 else int(math.ceil(math.log2(value)))


def _sv_expr(text, names):
    expr = text.strip()
    expr = re.sub(r"\d*'[sS]?[hH]([0-9a-fA-F_]+)", lambda m: str(int(m.group(1).replace("_", ""), 16)), expr)
    expr = re.sub(r"\d*'[sS]?[dD]([0-9_]+)", lambda m: str(int(m.group(1).replace("_", ""))), expr)
    expr = re.sub(r"\d*'[sS]?[bB]([01_]+)", lambda m: str(int(m.group(1).replace("_", ""), 2)), expr)
    expr = expr.replace("$clog2", "_clog2").replace("/", "//")
    return int(eval(expr, {"_clog2": _clog2, "__builtins__": {}}, names))


def _parse_dims(text, names):
    dims = []
    for hi, lo in re.findall(r"\[([^:\]]+):([^\]]+)\]", text):
        dims.append(abs(_sv_expr(hi, names) - _sv_expr(lo, names)) + 1)
    return dims


def parse_package(path=PKG_PATH):
    """Return (localparams, enum widths, enum members, structs) of the package."""
    with open(path) as handle:
        source = handle.read()
    source = re.sub(r"//[^\n]*", "", source)
    source = re.sub(r"/\*.*?\*/", "", source, flags=re.S)

    names = {}
    for match in re.finditer(r"localparam\s+(?:int\s+unsigned\s+|int\s+|logic\s*(?:\[[^\]]*\])?\s*)?(\w+)\s*=\s*([^;]+);",
                             source):
        names[match.group(1)] = _sv_expr(match.group(2), names)

    enums = {}
    members = {}
    for match in re.finditer(r"typedef\s+enum\s+logic\s*(\[[^\]]*\])?\s*\{([^}]*)\}\s*(\w+)\s*;", source):
        dims = _parse_dims(match.group(1) or "", names)
        enums[match.group(3)] = dims[0] if dims else 1
        table = {}
        for item in match.group(2).split(","):
            if "=" in item:
                key, value = item.split("=")
                table[key.strip()] = _sv_expr(value, names)
        members[match.group(3)] = table

    structs = {}
    for match in re.finditer(r"typedef\s+struct\s+packed\s*\{(.*?)\}\s*(\w+)\s*;", source, flags=re.S):
        fields = []
        for decl in match.group(1).split(";"):
            decl = decl.strip()
            if not decl:
                continue
            head = re.match(r"(\w+)\s*(signed)?\s*((?:\[[^\]]*\]\s*)*)(\w+)$", decl)
            if head is None:
                raise PackageMismatch("unparsed field in %s: %r" % (match.group(2), decl))
            kind, _, dims_text, field = head.groups()
            dims = _parse_dims(dims_text, names)
            if kind in ("logic", "bit"):
                base = dims.pop() if dims else 1
            elif kind in enums:
                base = enums[kind]
            elif kind in structs:
                base = sum(width for _, width in structs[kind])
            else:
                raise PackageMismatch("unknown type %s in %s" % (kind, match.group(2)))
            fields.append((field, base * math.prod(dims)))
        structs[match.group(2)] = fields
    return names, enums, members, structs


PARAMS, ENUM_WIDTHS, ENUM_MEMBERS, PKG_STRUCTS = parse_package()


def param(name):
    return PARAMS[name]


STATUS = dict(ENUM_MEMBERS["sdw_status_e"])

# Field descriptions, MSB first: (name, base, dims, signed)
# base is a bit width, an enum name or a struct name; dims outermost first.

P = PARAMS


def _f(name, base, dims=(), signed=False):
    return (name, base, tuple(dims), signed)


STRUCTS = {
    "sdw_job_tag_t": [_f("slot", P["JOB_W"]), _f("seq", P["SEQ_TAG_W"])],
    "sdw_hdr_t": [
        _f("dev_addr", P["DEV_ADDR_W"]), _f("channel", P["CHAN_W"]), _f("cte_len", P["CTE_LEN_W"]),
        _f("slot_2us", 1), _f("timestamp", P["TS_W"])],
    "sdw_job_param_t": [
        _f("forget_shift", P["FORGET_W"]), _f("min_count", P["COUNT_W"]), _f("age_limit", P["AGE_W"]),
        _f("force_acc", 1), _f("src_threshold", 1), _f("threshold", P["LOG2_W"]),
        _f("spread_gain", P["LOG2_W"]), _f("power_min", P["POWER_W"]),
        _f("offset_max", P["PHASE_W"]), _f("coherence_min", P["RATIO_W"])],
    "sdw_job_desc_t": [
        _f("seq", P["SEQ_W"]), _f("bank", 1), _f("epoch", P["EPOCH_W"]), _f("param", "sdw_job_param_t"),
        _f("hdr", "sdw_hdr_t")],
    "sdw_job_stat_t": [
        _f("state", "sdw_job_state_e"), _f("status", "sdw_status_e"), _f("ctx_restart", 1), _f("ctx_written", 1),
        _f("ctx_lookup", 1), _f("n_snap", P["SNAP_W"]), _f("count", P["COUNT_W"]), _f("offset_step", P["PHASE_W"], signed=True),
        _f("dual", 1), _f("ref_outside", 1)],
    "sdw_map_entry_t": [_f("valid", 1), _f("elem", P["ELEM_W"])],
    "sdw_bank_tab_t": [
        _f("sweeps", P["SWEEP_W"]), _f("el_steps", P["EL_STEP_W"]), _f("smooth", 1), _f("ref_ant", P["ANT_W"]),
        _f("map", "sdw_map_entry_t", [P["N_ANT"]]), _f("pos_x", P["POS_W"], [P["N_HALF"]], True),
        _f("pos_y", P["POS_W"], [P["N_HALF"]], True), _f("sub_x", P["POS_W"], [P["SUB_HALF"]], True),
        _f("sub_y", P["POS_W"], [P["SUB_HALF"]], True), _f("scale", P["SCALE_W"], [P["N_CHAN"]])],
    "sdw_bank_dual_t": [_f("dual", 1), _f("pol", 1, [P["N_ANT"]])],
    "sdw_ing_smp_t": [
        _f("tag", "sdw_job_tag_t"), _f("eop", 1), _f("err", "sdw_status_e"), _f("n_snap", P["SNAP_W"]),
        _f("ref_smp", 1), _f("index", P["SW_IDX_W"]), _f("pol", 1), _f("elem", P["ELEM_W"]), _f("q", P["IQ_W"], signed=True),
        _f("i", P["IQ_W"], signed=True)],
    "sdw_cal_smp_t": [
        _f("tag", "sdw_job_tag_t"), _f("eop", 1), _f("err", "sdw_status_e"), _f("n_snap", P["SNAP_W"]),
        _f("pol", 1), _f("elem", P["ELEM_W"]), _f("q", P["IQ_W"], signed=True), _f("i", P["IQ_W"], signed=True)],
    "sdw_cov_beat_t": [
        _f("tag", "sdw_job_tag_t"), _f("beat", P["MAT_BEAT_W"]), _f("last", 1),
        _f("exponent", P["EXP_W"], signed=True), _f("n_snap", P["SNAP_W"]),
        _f("im", P["MANT_W"], [P["MAT_LANES"]], True), _f("re", P["MANT_W"], [P["MAT_LANES"]], True)],
    "sdw_mat_beat_t": [
        _f("tag", "sdw_job_tag_t"), _f("beat", P["MAT_BEAT_W"]), _f("last", 1),
        _f("exponent", P["EXP_W"], signed=True), _f("n_snap", P["SNAP_W"]),
        _f("val", P["MANT_W"], [P["MAT_LANES"]], True)],
    "sdw_jac_in_t": [
        _f("tag", "sdw_job_tag_t"), _f("beat", P["MAT_BEAT_W"]), _f("last", 1),
        _f("exponent", P["EXP_W"], signed=True), _f("count", P["COUNT_W"]), _f("scale", P["SCALE_W"]),
        _f("spread", P["SCALE_W"]), _f("val", P["MANT_W"], [P["MAT_LANES"]], True)],
    "sdw_eig_beat_t": [
        _f("tag", "sdw_job_tag_t"), _f("col", P["ELEM_W"]), _f("last", 1), _f("sweeps", P["SWEEP_W"]),
        _f("smooth", 1), _f("count", P["COUNT_W"]), _f("scale", P["SCALE_W"]),
        _f("spread", P["SCALE_W"]), _f("eigval", P["EIGVAL_W"], signed=True),
        _f("vec", P["EIGVEC_W"], [P["N_ELEM"]], True)],
    "sdw_quality_t": [
        _f("log2_lmax", P["LOG2_W"], signed=True), _f("log2_lnext", P["LOG2_W"], signed=True),
        _f("log2_noise", P["LOG2_W"], signed=True), _f("mdl_margin", P["LOG2_W"], signed=True)],
    "sdw_subspace_t": [
        _f("tag", "sdw_job_tag_t"), _f("n_src", P["SRC_W"]), _f("smooth", 1),
        _f("scale", P["SCALE_W"]), _f("quality", "sdw_quality_t"), _f("vec", P["SUBVEC_W"], [P["MAX_SRC"], P["N_ELEM"]], True)],
    "sdw_peak_t": [_f("cost", P["COST_W"]), _f("el", P["EL_W"]), _f("az", P["AZ_W"])],
    "sdw_result_t": [
        _f("tag", "sdw_job_tag_t"), _f("n_src", P["SRC_W"]), _f("quality", "sdw_quality_t"),
        _f("peak", "sdw_peak_t", [P["MAX_SRC"]])],
    "sdw_cal_req_t": [_f("bank", 1), _f("addr", P["CAL_ADDR_W"])],
    "sdw_cal_coef_t": [_f("q", P["CAL_W"], signed=True), _f("i", P["CAL_W"], signed=True)],
    "sdw_hdr_evt_t": [_f("slot", P["JOB_W"]), _f("hdr", "sdw_hdr_t")],
    "sdw_drift_evt_t": [_f("slot", P["JOB_W"]), _f("offset_step", P["PHASE_W"], signed=True), _f("ref_outside", 1)],
    "sdw_end_evt_t": [_f("slot", P["JOB_W"]), _f("status", "sdw_status_e"), _f("n_snap", P["SNAP_W"])],
    "sdw_ctx_evt_t": [
        _f("slot", P["JOB_W"]), _f("kind", "sdw_ctx_evt_kind_e"), _f("restart", 1), _f("solve_job", 1),
        _f("count", P["COUNT_W"]), _f("index", P["CTX_INDEX_W"])],
    "sdw_track_param_t": [
        _f("enable", 1), _f("alpha", P["TRACK_COEF_W"]), _f("beta", P["TRACK_COEF_W"]), _f("gate", P["TRACK_GATE_W"]),
        _f("misses", P["TRACK_MISSES_W"]), _f("timeout", P["TS_W"]), _f("dt_min", P["TRACK_DT_MIN_W"]),
        _f("horizon", P["TRACK_HORIZON_W"])],
    "sdw_track_fields_t": [
        _f("residual", P["TRACK_RESIDUAL_W"]), _f("updates", P["TRACK_UPDATES_W"]), _f("peak", P["SRC_W"]),
        _f("state", "sdw_track_state_e"), _f("el", P["EL_W"]), _f("az", P["AZ_W"])],
    "sdw_track_job_t": [_f("param", "sdw_track_param_t"), _f("index", P["TRACK_INDEX_W"])],
    "sdw_track_clear_t": [
        _f("valid", 1, [P["N_JOBS"]]), _f("index", P["TRACK_INDEX_W"], [P["N_JOBS"]])],
    "sdw_track_result_t": [_f("fields", "sdw_track_fields_t"), _f("result", "sdw_result_t")],
    "sdw_track_word_t": [
        _f("misses", P["TRACK_MISSES_W"]), _f("updates", P["TRACK_UPDATES_W"]),
        _f("rate", P["TRACK_RATE_W"], [P["TRACK_AXES"]], True), _f("dir", P["TRACK_VEC_W"], [P["TRACK_AXES"]], True),
        _f("stamp", P["TS_W"]), _f("epoch", P["EPOCH_W"]), _f("dev_addr", P["DEV_ADDR_W"])],
    "sdw_ring_cfg_t": [
        _f("base", P["AXI_ADDR_W"]), _f("size_log2", 5), _f("tail", P["RING_W"]), _f("watermark", P["RING_W"]),
        _f("drop_mode", 1)],
    "sdw_ring_stat_t": [
        _f("head", P["RING_W"]), _f("full_events", P["RING_W"]), _f("stall_cycles", P["RING_W"]),
        _f("drops", P["RING_W"]), _f("write_err", 1)],
    "sdw_ctrl_t": [
        _f("enable", 1), _f("drain", 1), _f("abort_pulse", 1), _f("hold", 1), _f("bank_valid", 1), _f("bank", 1),
        _f("dual", 1), _f("epoch", P["EPOCH_W"]), _f("param", "sdw_job_param_t"),
        _f("track", "sdw_track_param_t")],
    "sdw_sched_stat_t": [
        _f("accepting", 1), _f("drained", 1), _f("stopped", 1), _f("pkt_open", 1), _f("jobs", P["JOB_W"] + 1),
        _f("bank_busy", P["N_BANKS"]), _f("granted", 1), _f("retired", 1), _f("retired_err", 1)],
    "sdw_steer_job_t": [_f("slot", P["JOB_W"]), _f("scale", P["SCALE_W"])],
    "sdw_steer_req_t": [_f("info", P["STEER_INFO_W"]), _f("el", P["EL_W"]), _f("az", P["AZ_W"])],
    "sdw_steer_vec_t": [
        _f("point", "sdw_steer_req_t"), _f("sin_psi", P["STEER_W"], [P["N_HALF"]], True),
        _f("cos_psi", P["STEER_W"], [P["N_HALF"]], True)],
}


# Width arithmetic

def width(name):
    if name in ENUM_WIDTHS:
        return ENUM_WIDTHS[name]
    return sum(_field_width(field) for field in STRUCTS[name])


def _base_width(base):
    return base if isinstance(base, int) else width(base)


def _field_width(field):
    _, base, dims, _ = field
    return _base_width(base) * math.prod(dims)


# Check the descriptions against the package

def check_package():
    problems = []
    for name, fields in STRUCTS.items():
        if name not in PKG_STRUCTS:
            problems.append("%s missing from the package" % name)
            continue
        mine = [(field[0], _field_width(field)) for field in fields]
        if mine != PKG_STRUCTS[name]:
            problems.append("%s: model %s, package %s" % (name, mine, PKG_STRUCTS[name]))
    for name in PKG_STRUCTS:
        if name not in STRUCTS:
            problems.append("%s in the package has no model description" % name)
    if problems:
        raise PackageMismatch("sdw_pkg.sv and pack.py disagree:\n  " + "\n  ".join(problems))


check_package()


# Pack and unpack

def _pack_value(base, dims, signed, value):
    if dims:
        element_width = _base_width(base) * math.prod(dims[1:])
        if len(value) != dims[0]:
            raise ValueError("array of %d expected, got %d" % (dims[0], len(value)))
        word = 0
        for index in reversed(range(dims[0])):
            word = (word << element_width) | _pack_value(base, dims[1:], signed, value[index])
        return word
    if isinstance(base, str) and base in STRUCTS:
        return pack(base, value)
    bits = _base_width(base)
    value = int(value)
    lowest = -(1 << (bits - 1)) if signed else 0
    if value >= (1 << bits) or value < lowest:
        raise ValueError("value %d does not fit %d bits" % (value, bits))
    return value & ((1 << bits) - 1)


def _unpack_value(base, dims, signed, word):
    if dims:
        element_width = _base_width(base) * math.prod(dims[1:])
        mask = (1 << element_width) - 1
        return [_unpack_value(base, dims[1:], signed, (word >> (index * element_width)) & mask)
                for index in range(dims[0])]
    if isinstance(base, str) and base in STRUCTS:
        return unpack(base, word)
    bits = _base_width(base)
    if signed and word >> (bits - 1):
        return word - (1 << bits)
    return word


def pack(name, value):
    word = 0
    for field in STRUCTS[name]:
        field_name, base, dims, signed = field
        if field_name not in value:
            raise KeyError("%s.%s missing" % (name, field_name))
        word = (word << _field_width(field)) | _pack_value(base, dims, signed, value[field_name])
    return word


def unpack(name, word):
    value = {}
    shift = width(name)
    for field in STRUCTS[name]:
        field_name, base, dims, signed = field
        bits = _field_width(field)
        shift -= bits
        value[field_name] = _unpack_value(base, dims, signed, (word >> shift) & ((1 << bits) - 1))
    return value


def zero(name):
    return unpack(name, 0)


# Hex lines

def to_hex(name, word):
    digits = (width(name) + 3) // 4
    if word < 0 or word >> width(name):
        raise ValueError("%s word wider than %d bits" % (name, width(name)))
    return "%0*x" % (digits, word)


def from_hex(name, text):
    word = int(text.strip(), 16)
    if word >> width(name):
        raise ValueError("%s line wider than %d bits: %s" % (name, width(name), text.strip()))
    return word


def hex_line(name, value):
    return to_hex(name, pack(name, value))


def write_hex(path, name, values):
    with open(path, "w") as handle:
        for value in values:
            handle.write(hex_line(name, value) + "\n")


def read_hex(path, name):
    with open(path) as handle:
        return [unpack(name, from_hex(name, line)) for line in handle
                if line.strip() and not line.lstrip().startswith("//")]
