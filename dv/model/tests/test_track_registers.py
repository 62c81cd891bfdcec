#!/usr/bin/env python3
"""Tracking and parameter registers and record beat 7 against the specification"""

import os
import re
import shutil
import subprocess
import sys
import tempfile

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from sdw_model import control, pack, track  # noqa: E402

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", ".."))
SPEC_PATH = os.path.join(ROOT, "doc", "interface.rst")
HEADER_PATH = os.path.join(ROOT, "sw", "sdw_regs.h")

TRACK_REGISTERS = ["TRACK_CTRL", "TRACK_GATE", "TRACK_MISSES", "TRACK_TIMEOUT", "TRACK_DT_MIN", "TRACK_HORIZON"]
PARAM_REGISTERS = ["FORGET_SHIFT", "MIN_COUNT", "AGE_LIMIT", "THRESHOLD", "POWER_MIN", "OFFSET_MAX", "COHERENCE_MIN",
                   "SPREAD_GAIN"]
TRACK_CTRL_FIELDS = {"ENABLE": "enable", "ALPHA": "alpha", "BETA": "beta"}
BEAT7_FIELDS = {"TRK_AZ": "az", "TRK_EL": "el", "TRK_STATE": "state", "TRK_PEAK": "peak", "TRK_UPDATES": "updates",
                "TRK_RESIDUAL": "residual"}
STATE_NAMES = {"none": "NONE", "new": "NEW", "updated": "UPDATED", "coasted": "COASTED"}
ACCESS_TYPES = ("RO", "RW", "WO", "W1C")
WORD_MASK = 0xFFFFFFFF


class Unparsed(Exception):
    pass


def bit_mask(high, low):
    return ((1 << (high - low + 1)) - 1) << low


def number(text):
    text = text.replace("_", "")
    return int(text, 16) if text.lower().startswith("0x") else int(text)


# Tables of the specification

def list_tables(text):
    """Every list-table of an RST text as (title, first line number, rows of cells)."""
    lines = text.splitlines()
    tables = []
    index = 0
    while index < len(lines):
        match = re.match(r"^\.\. list-table::\s*(.*)$", lines[index])
        if match is None:
            index += 1
            continue
        start = index + 1
        index += 1
        body = []
        while index < len(lines) and (not lines[index].strip() or lines[index].startswith("   ")):
            body.append((index + 1, lines[index]))
            index += 1
        tables.append((match.group(1).strip(), start, table_rows(body)))
    return tables


def table_rows(body):
    """Rows of one list-table body; a line of any other form raises Unparsed."""
    rows = []
    header_rows = None
    for line_no, line in body:
        if not line.strip():
            continue
        option = re.match(r"^   :([\w-]+):\s*(.*)$", line)
        row = re.match(r"^   \* - (.*)$", line)
        cell = re.match(r"^     - (.*)$", line)
        more = re.match(r"^       (\S.*)$", line)
        if option and not rows:
            if option.group(1) == "header-rows":
                header_rows = int(option.group(2))
            continue
        if row:
            rows.append([row.group(1).strip()])
        elif cell and rows:
            rows[-1].append(cell.group(1).strip())
        elif more and rows:
            rows[-1][-1] = (rows[-1][-1] + " " + more.group(1).strip()).strip()
        else:
            raise Unparsed("table line %d: %r" % (line_no, line))
    if header_rows != 1 or not rows:
        raise Unparsed("table at line %d has no single header row" % body[0][0])
    for row in rows[1:]:
        if len(row) != len(rows[0]):
            raise Unparsed("row %r has %d cells, the header %d" % (row[0], len(row), len(rows[0])))
    return rows


def find_table(tables, header):
    found = [rows for _, _, rows in tables if rows[0] == header]
    if len(found) != 1:
        raise Unparsed("%d tables with the header %s, one expected" % (len(found), header))
    return found[0][1:]


def spec_text():
    with open(SPEC_PATH) as handle:
        return handle.read()


def register_map():
    """{name: (offset, access, reset, contents)} of the register map."""
    registers = {}
    for offset, name, access, reset, contents in find_table(list_tables(spec_text()),
                                                            ["Offset", "Name", "Access", "Reset", "Contents"]):
        name_match = re.fullmatch(r"``(\w+)``", name)
        if not re.fullmatch(r"0x[0-9A-F]{3}", offset) or name_match is None or access not in ACCESS_TYPES \
                or not re.fullmatch(r"0x[0-9A-F_]+|\d+", reset):
            raise Unparsed("register map row %s %s %s %s" % (offset, name, access, reset))
        registers[name_match.group(1)] = (int(offset, 16), access, number(reset), contents)
    return registers


def map_fields(contents):
    """Fields {name: (high, low)} named in a register map row; an unnamed range goes under None."""
    named = re.findall(r"``(\w+)`` (\d+)(?::(\d+))?", contents)
    if named:
        return {name: (int(high), int(low or high)) for name, high, low in named}
    bare = re.search(r"\bin (\d+):(\d+)$", contents)
    return {None: (int(bare.group(1)), int(bare.group(2)))} if bare else {}


def tracking_table():
    """{register: {field: (high, low)}} of the tracking register table."""
    fields = {}
    for register, field, _ in find_table(list_tables(spec_text()), ["Register", "Field", "Meaning"]):
        name = re.fullmatch(r"``(\w+)``", register)
        if name is None:
            raise Unparsed("tracking table row %r" % register)
        named = re.findall(r"(?:bit )?(\d+)(?::(\d+))? ``(\w+)``", field)
        bare = re.fullmatch(r"(\d+):(\d+)", field)
        if named:
            fields[name.group(1)] = {label: (int(high), int(low or high)) for high, low, label in named}
        elif bare:
            fields[name.group(1)] = {None: (int(bare.group(1)), int(bare.group(2)))}
        else:
            raise Unparsed("tracking table field %r of %s" % (field, register))
    return fields


def record_table():
    """[(beat, high, low, name, text)] of the record table, one entry per beat of a row."""
    entries = []
    for beats, bits, field in find_table(list_tables(spec_text()), ["Beat", "Bits", "Field"]):
        bits_match = re.fullmatch(r"(\d+)(?::(\d+))?", bits)
        name = re.match(r"``(\w+)``", field)
        if not re.fullmatch(r"\d+(, \d+)*", beats) or bits_match is None or name is None:
            raise Unparsed("record table row %s %s %s" % (beats, bits, field))
        high, low = int(bits_match.group(1)), int(bits_match.group(2) or bits_match.group(1))
        for beat in beats.split(", "):
            entries.append((int(beat), high, low, name.group(1), field))
    return entries


def spec_tracking_fields():
    """{register: {field: (high, low)}} from both tables, which must agree where both give a range."""
    registers = register_map()
    table = tracking_table()
    merged = {}
    for name in TRACK_REGISTERS:
        from_map = map_fields(registers[name][3])
        from_table = table[name]
        if from_map and from_map != from_table:
            raise AssertionError("%s: the register map gives %s, the tracking table %s" % (name, from_map, from_table))
        merged[name] = from_table
    return merged


def register_mask(fields):
    mask = 0
    for high, low in fields.values():
        mask |= bit_mask(high, low)
    return mask


# Software header

def c_expression(text):
    """A C integer expression of the header as Python."""
    def cast(match):
        kind = match.group(1)
        width = 32 if kind == "unsigned" else int(re.search(r"\d+", kind).group(0))
        return "_cast(%d, %d, " % (width, kind.startswith("int"))

    text = re.sub(r"\((unsigned|u?int\d+_t)\)\(", cast, text)
    text = re.sub(r"\b(0[xX][0-9A-Fa-f]+|\d+)(?:[uU][lL]{0,2}|[lL]{1,2}[uU]?)\b", r"\1", text)
    return text.replace("/", "//")


def _cast(width, signed, value):
    value &= (1 << width) - 1
    return value - (1 << width) if signed and value >> (width - 1) else value


def parse_header():
    """(defines, macros, enums) of the header; a line of any other form raises Unparsed."""
    defines = {}
    macros = {}
    enums = {}
    scope = {"_cast": _cast, "__builtins__": {}}
    block = None
    depth = 0
    with open(HEADER_PATH) as handle:
        lines = handle.read().splitlines()
    for line_no, line in enumerate(lines, 1):
        stripped = line.strip()

        # Enum and struct bodies
        if block is not None:
            if block[0] == "enum":
                item = re.fullmatch(r"(\w+) = (0x[0-9A-Fa-f]+|\d+),?", stripped)
                if item:
                    enums[block[1]][item.group(1)] = number(item.group(2))
                    continue
            else:
                if re.fullmatch(r"(?:u?int\d+_t|struct \w+) \w+(?:\[[\w *+]+\])?;", stripped):
                    continue
                if stripped == "struct {":
                    depth += 1
                    continue
                if re.fullmatch(r"\} \w+(?:\[[\w *+]+\])?;", stripped) and depth:
                    depth -= 1
                    continue
            if stripped == "};" and not depth:
                block = None
                continue
            raise Unparsed("header line %d: %r" % (line_no, line))

        # Top-level lines
        if not stripped or re.fullmatch(r"/\*.*\*/", stripped):
            continue
        if stripped in ("#ifndef SDW_REGS_H", "#define SDW_REGS_H", "#endif /* SDW_REGS_H */",
                        "#include <stdint.h>"):
            continue
        opening = re.fullmatch(r"(enum|struct) (\w+) \{", stripped)
        macro = re.fullmatch(r"#define (\w+)\(([\w, ]+)\)\s+(.+)", stripped)
        define = re.fullmatch(r"#define (\w+)\s+(.+)", stripped)
        try:
            if opening:
                block = (opening.group(1), opening.group(2))
                if opening.group(1) == "enum":
                    enums[opening.group(2)] = {}
            elif macro:
                function = eval("lambda %s: %s" % (macro.group(2), c_expression(macro.group(3))), dict(scope))
                macros[macro.group(1)] = function
            elif define:
                defines[define.group(1)] = eval(c_expression(define.group(2)), scope, defines)
            else:
                raise Unparsed("header line %d: %r" % (line_no, line))
        except (SyntaxError, NameError, TypeError) as error:
            raise Unparsed("header line %d: %r (%s)" % (line_no, line, error))
    if block is not None:
        raise Unparsed("header ends inside %s %s" % block)
    return defines, macros, enums


def macro_bits(function, width=64):
    """(high, low) of the contiguous bits that an extraction macro reads from a word."""
    bits = [bit for bit in range(width) if function(1 << bit) != 0]
    if not bits or bits != list(range(bits[0], bits[-1] + 1)):
        raise AssertionError("the macro reads bits %s, not one field" % bits)
    if function(bit_mask(bits[-1], bits[0])) != (1 << len(bits)) - 1:
        raise AssertionError("the macro does not return its field right-aligned")
    return bits[-1], bits[0]


def header_register_fields(defines, name):
    """{field: (high, low)} of a tracking register as the header defines it."""
    suffix = name[len("TRACK_"):]
    if name == "TRACK_CTRL":
        fields = {}
        for field in TRACK_CTRL_FIELDS:
            single = defines.get("SDW_TRACK_CTRL_%s" % field)
            if single is not None:
                if single & (single - 1):
                    raise AssertionError("SDW_TRACK_CTRL_%s is not one bit" % field)
                bit = single.bit_length() - 1
                fields[field] = (bit, bit)
                continue
            shift, mask = defines["SDW_TRACK_CTRL_%s_SHIFT" % field], defines["SDW_TRACK_CTRL_%s_MASK" % field]
            width = (mask >> shift).bit_length()
            if mask != bit_mask(shift + width - 1, shift):
                raise AssertionError("SDW_TRACK_CTRL_%s_MASK is not a field at its shift" % field)
            fields[field] = (shift + width - 1, shift)
        return fields

    # A register without a mask define holds one field of the whole word
    mask = defines.get("SDW_TRACK_%s_MASK" % suffix, WORD_MASK)
    width = mask.bit_length()
    if mask != bit_mask(width - 1, 0):
        raise AssertionError("SDW_TRACK_%s_MASK is not a field from bit 0" % suffix)
    return {None: (width - 1, 0)}


# Tests

def test_spec_tables_parse():
    # Refuse tables of other forms, which the parser would not read
    other = [line for line in spec_text().splitlines()
             if re.match(r"^\.\. (csv-)?table::|^\+[-=+]+\+$|^=+( +=+)+$", line)]
    assert not other, "tables in a form other than list-table: %s" % other
    tables = list_tables(spec_text())
    print("interface specification: %d list tables parsed" % len(tables))
    assert len(tables) >= 10
    registers = register_map()
    print("register map: %d registers" % len(registers))
    assert [name for name in registers if name.startswith("TRACK_")] == TRACK_REGISTERS
    assert sorted(tracking_table()) == sorted(TRACK_REGISTERS)
    assert record_table()


def test_header_parses():
    defines, macros, enums = parse_header()
    print("header: %d defines, %d macros, %d enums" % (len(defines), len(macros), len(enums)))
    assert defines and macros and enums


def test_offsets():
    registers = register_map()
    defines, _, _ = parse_header()
    header = {name[len("SDW_REG_"):]: value for name, value in defines.items() if name.startswith("SDW_REG_")}
    model = {name[len("REG_"):]: value for name, value in pack.PARAMS.items() if name.startswith("REG_")}
    spec = {name: row[0] for name, row in registers.items()}
    for name in TRACK_REGISTERS:
        print("%-14s spec 0x%03x header 0x%03x model 0x%03x" % (name, spec[name], header[name], model[name]))
    assert header == spec, "header and register map differ: %s" % sorted(set(header.items()) ^ set(spec.items()))
    assert model == spec, "model and register map differ: %s" % sorted(set(model.items()) ^ set(spec.items()))


def test_identification():
    registers = register_map()
    defines, _, _ = parse_header()
    for name, header_name, model_value in (("ID", "SDW_ID_VALUE", control.ID_VALUE),
                                           ("VERSION", "SDW_VERSION_VALUE", control.VERSION_VALUE)):
        spec = registers[name][2]
        print("%-8s spec 0x%08x header 0x%08x model 0x%08x" % (name, spec, defines[header_name], model_value))
        assert registers[name][1] == "RO"
        assert defines[header_name] == spec == model_value
    assert registers["VERSION"][2] == 0x00010002


def test_access():
    registers = register_map()
    for name in TRACK_REGISTERS:
        print("%-14s %s" % (name, registers[name][1]))
        assert registers[name][1] == "RW"
        assert name in control.TRACK_FIELD, "the model holds no writable field for %s" % name


def test_reset_values():
    registers = register_map()
    defines, _, _ = parse_header()
    model_read = control.track_registers(control.track_param())
    for name in TRACK_REGISTERS:
        spec = registers[name][2]
        header = defines["SDW_%s_RESET" % name]
        print("%-14s reset spec 0x%08x header 0x%08x model 0x%08x read back 0x%08x"
              % (name, spec, header, control.TRACK_RESET[name], model_read[name]))
        assert header == spec, name
        assert control.TRACK_RESET[name] == spec, name
        assert model_read[name] == spec, name


def test_parameter_registers():
    """Offsets, access, reset values and widths of the job parameter registers."""
    registers = register_map()
    defines, _, _ = parse_header()
    in_map = [name for name in registers if registers[name][0] >= registers["FORGET_SHIFT"][0]
              and registers[name][0] <= registers["SPREAD_GAIN"][0]]
    assert in_map == PARAM_REGISTERS, "parameter registers in the map: %s" % in_map
    widths = {field[0]: field[1] for field in pack.STRUCTS["sdw_job_param_t"]}
    for name in PARAM_REGISTERS:
        offset, access, reset, contents = registers[name]
        field = name.lower()
        fields = map_fields(contents) or {None: (31, 0)}
        assert list(fields) == [None], "%s names fields %s" % (name, fields)
        high, low = fields[None]
        print("%-14s 0x%03x %s reset spec 0x%08x header 0x%08x model 0x%08x, bits %d:%d, package %d bits"
              % (name, offset, access, reset, defines["SDW_%s_RESET" % name], control.RESET_PARAM[field], high, low,
                 widths[field]))
        assert access == "RW", name
        assert defines["SDW_REG_%s" % name] == offset, name
        assert defines["SDW_%s_RESET" % name] == reset, name
        assert control.RESET_PARAM[field] == reset, name
        assert low == 0 and high + 1 == widths[field], name
        assert reset >> widths[field] == 0, "%s reset sets reserved bits" % name


def test_field_layout():
    spec = spec_tracking_fields()
    defines, _, _ = parse_header()
    for name in TRACK_REGISTERS:
        fields = spec[name]
        header = header_register_fields(defines, name)
        print("%-14s spec %s header %s" % (name, fields, header))
        assert header == fields, name
        if name == "TRACK_CTRL":
            assert sorted(fields) == sorted(TRACK_CTRL_FIELDS)

        # Write each field alone as ones and check the model takes exactly that field
        base = control.track_param(**{control.TRACK_FIELD[name]: 0})
        for field, (high, low) in fields.items():
            value = control.track_param(**{control.TRACK_FIELD[name]: bit_mask(high, low)})
            key = TRACK_CTRL_FIELDS[field] if name == "TRACK_CTRL" else control.TRACK_FIELD[name][len("track_"):]
            assert value == dict(base, **{key: (1 << (high - low + 1)) - 1}), "%s %s" % (name, field)


def test_reserved_bits():
    spec = spec_tracking_fields()
    ones = control.track_registers(control.track_param(**{field: WORD_MASK for field in control.TRACK_FIELD.values()}))
    for name in TRACK_REGISTERS:
        mask = register_mask(spec[name])
        print("%-14s writable 0x%08x, model reads all ones back as 0x%08x" % (name, mask, ones[name]))
        assert ones[name] == mask, name
        assert control.TRACK_RESET[name] & ~mask == 0, "%s reset sets reserved bits" % name


def test_beat7():
    entries = [entry for entry in record_table() if entry[0] == 7]
    _, macros, _ = parse_header()
    widths = dict(pack.PKG_STRUCTS["sdw_track_fields_t"])
    assert sorted(name for _, _, _, name, _ in entries) == sorted(BEAT7_FIELDS)
    used = 0
    for _, high, low, name, _ in entries:
        header = macro_bits(macros["SDW_REC_%s" % name])
        field = BEAT7_FIELDS[name]
        model_word = control.track_word(dict(pack.zero("sdw_track_fields_t"), **{field: (1 << widths[field]) - 1}))
        print("%-13s spec %d:%d header %d:%d model 0x%016x" % (name, high, low, header[0], header[1], model_word))
        assert header == (high, low), name
        assert model_word == bit_mask(high, low), name
        assert used & bit_mask(high, low) == 0, "%s overlaps another field" % name
        used |= bit_mask(high, low)

    # Reserved bits of beat 7 stay zero in the model with every field at its largest value
    full = control.track_word({field: (1 << widths[field]) - 1 for field in BEAT7_FIELDS.values()})
    print("beat 7 fields 0x%016x, reserved 0x%016x" % (used, ~used & (1 << 64) - 1))
    assert full == used


def test_track_state_codes():
    entries = [entry for entry in record_table() if entry[0] == 7 and entry[3] == "TRK_STATE"]
    assert len(entries) == 1
    codes = re.findall(r"(\d+) (none|new|updated|coasted)", entries[0][4])
    assert len(codes) == 4, "TRK_STATE codes not parsed from %r" % entries[0][4]
    _, _, enums = parse_header()
    header = enums["sdw_track_state"]
    model = pack.ENUM_MEMBERS["sdw_track_state_e"]
    for code, word in codes:
        label = STATE_NAMES[word]
        print("TRK_STATE %s %s: header %d package %d model %d" % (code, label, header["SDW_TRK_" + label],
                                                                  model["TRACK_" + label], getattr(track, label)))
        assert header["SDW_TRK_" + label] == int(code)
        assert model["TRACK_" + label] == int(code)
        assert getattr(track, label) == int(code)


def test_header_compiles():
    """Compile the header and compare what C computes with the values the parser found."""
    compiler = shutil.which("cc") or shutil.which("gcc")
    assert compiler, "no C compiler to build the header check"
    defines, macros, _ = parse_header()
    names = ["SDW_REG_%s" % name for name in TRACK_REGISTERS] + ["SDW_%s_RESET" % name for name in TRACK_REGISTERS]
    names += ["SDW_REG_%s" % name for name in PARAM_REGISTERS] + ["SDW_%s_RESET" % name for name in PARAM_REGISTERS]
    names += ["SDW_VERSION_VALUE", "SDW_TRACK_CTRL_ENABLE", "SDW_TRACK_CTRL_ALPHA_MASK", "SDW_TRACK_CTRL_BETA_MASK",
              "SDW_TRACK_GATE_MASK", "SDW_TRACK_MISSES_MASK", "SDW_TRACK_DT_MIN_MASK", "SDW_TRACK_HORIZON_MASK"]
    word = 0x0123456789ABCDEF
    lines = ["#include <stdio.h>", "#include \"%s\"" % HEADER_PATH, "int main(void) {",
             "  unsigned long long word = 0x%016xull;" % word]
    lines += ["  printf(\"%s %%llu\\n\", (unsigned long long)(%s));" % (name, name) for name in names]
    lines += ["  printf(\"SDW_REC_%s %%llu\\n\", (unsigned long long)SDW_REC_%s(word));" % (name, name)
              for name in BEAT7_FIELDS]
    lines += ["  return 0;", "}"]
    with tempfile.TemporaryDirectory() as folder:
        source = os.path.join(folder, "check.c")
        binary = os.path.join(folder, "check")
        with open(source, "w") as handle:
            handle.write("\n".join(lines) + "\n")
        subprocess.run([compiler, "-std=c99", "-Wall", "-Werror", "-o", binary, source], check=True)
        output = subprocess.run([binary], check=True, capture_output=True, text=True).stdout
    values = dict(line.split() for line in output.splitlines())
    assert len(values) == len(names) + len(BEAT7_FIELDS)
    for name in names:
        assert int(values[name]) == defines[name], name
    for name in BEAT7_FIELDS:
        assert int(values["SDW_REC_" + name]) == macros["SDW_REC_" + name](word), name
    print("header compiled with %s: %d values equal the parsed ones" % (compiler, len(values)))


if __name__ == "__main__":
    for test in [value for key, value in sorted(globals().items()) if key.startswith("test_")]:
        test()
    print("all tracking register checks passed")
