#!/usr/bin/env python3
"""Compare sw/btm_regs.h with the register and record tables of doc/interface.rst and doc/test.rst."""

import argparse
import os
import re
import shutil
import subprocess
import sys

DOCS = ["doc/interface.rst", "doc/test.rst"]
HEADER = "sw/btm_regs.h"
CFLAGS = ["-std=c99", "-Wall", "-Wextra", "-pedantic", "-Werror"]
ACCESS = {"RW", "RO", "W1C", "WO", "SH", "RAM"}

# field defines whose prefix is not BTM_<register>_
GAIN = ["BTM_GAIN_"]
LMS_LIMIT = ["BTM_PAIR_LMS_LIMIT_"]
PREFIX = {
    "IRQ_STATUS": ["BTM_IRQ_"], "IRQ_ENABLE": ["BTM_IRQ_"], "ERROR_INFO": ["BTM_ERROR_"],
    "TIME_STATUS": ["BTM_TIME_"],
    "INST_DENSITY_LIMITS": ["BTM_INST_DENSITY_LOW_", "BTM_INST_DENSITY_HIGH_"],
    "PAIR_LMS_STEP": ["BTM_PAIR_LMS_MU_", "BTM_PAIR_LMS_ENERGY_SHIFT_", "BTM_PAIR_LMS_METRIC_SHIFT_"],
    "PAIR_LMS_ENERGY": LMS_LIMIT, "PAIR_LMS_SLOPE": LMS_LIMIT, "PAIR_LMS_UPD_LIMIT": LMS_LIMIT,
    "PAIR_LMS_RES_LIMIT": LMS_LIMIT,
    "BANK0_CFG": ["BTM_BANK_CFG_"], "BANK1_CFG": ["BTM_BANK_CFG_"],
    "BANK0_DELAY": ["BTM_BANK_DELAY_"], "BANK1_DELAY": ["BTM_BANK_DELAY_"],
    "GAIN_TRACK_PHASE": GAIN, "GAIN_TRACK_FREQ": GAIN, "GAIN_TRACK_DRIFT": GAIN,
    "GAIN_ACQ_PHASE": GAIN, "GAIN_ACQ_FREQ": GAIN, "GAIN_ACQ_DRIFT": GAIN,
}

# record header fields, by the start of their content in the beat table
RECORD_FIELDS = {"format": "FORMAT", "channel count": "CHANNELS", "rate code": "RATE",
                 "configuration generation": "GENERATION", "gap count": "GAP_COUNT",
                 "record flags": "FLAGS", "pulse label": "LABEL", "sample index": "INDEX"}
RECORD_CHANNEL_ROWS = {"status of channel c": "STATUS", "sample of channel c": "SAMPLE"}
# channel counts at which the record macros are compared, for every channel c < C
RECORD_SIZES = (1, 2, 7, 8, 9, 127, 128)

errors = []


def run(command, **kwargs):
    result = subprocess.run(command, text=True, **kwargs)
    if result.returncode:
        sys.exit(f"error: {' '.join(command)} failed with status {result.returncode}")
    return result.stdout


def fail(message):
    errors.append(message)


def table_rows(lines, start):
    """Rows of the simple table whose first rule line is at start, as lists of cells."""
    rule = lines[start]
    cols = [m.start() for m in re.finditer(r"=+", rule)]
    rows, rules = [], 0
    for line in lines[start:]:
        if re.fullmatch(r"[= ]+", line):
            rules += 1
            if rules == 3:
                return rows
            continue
        if rules < 2:
            continue
        cells = [line[a:b].strip() for a, b in zip(cols, cols[1:] + [None])]
        if not cells[0] and rows:
            rows[-1][-1] += " " + cells[-1]
        else:
            rows.append(cells)
    sys.exit(f"error: table at line {start + 1} has no closing rule")


def section_table(lines, title, head):
    """First table after the heading title whose header row starts with head."""
    for i, line in enumerate(lines):
        if line == title and re.fullmatch(r"[\^=~-]+", lines[i + 1]):
            for j in range(i, len(lines) - 1):
                if lines[j].startswith("==") and lines[j + 1].split()[:1] == [head]:
                    return table_rows(lines, j)
    sys.exit(f"error: no table {head} under {title}")


def split_top(text):
    """Split at ', ' outside parentheses."""
    parts, depth, cur = [], 0, ""
    for i, ch in enumerate(text):
        depth += (ch == "(") - (ch == ")")
        if ch == "," and depth == 0 and text[i + 1:i + 2] == " ":
            parts.append(cur.strip())
            cur = ""
        else:
            cur += ch
    return parts + [cur.strip()]


def doc_fields(text):
    fields = []
    for item in split_top(text):
        # "1 to 1000" and "16 fraction bits" are not fields
        m = re.match(r"(\d+)(?::(\d+))? (?!to |fraction bits)(.*)", item)
        if m:
            hi, lo = int(m[1]), int(m[2] if m[2] else m[1])
            if not 31 >= hi >= lo:
                sys.exit(f"error: bad bit range in '{text}'")
            name = re.match(r"([A-Z][A-Z0-9_]+)\b", m[3])
            fields.append((hi, lo, name[1] if name else None, m[3]))
    return fields


def doc_reset(name, text, fields):
    if re.fullmatch(r"0x[0-9A-Fa-f]+|\d+", text):
        return int(text, 0)
    items = [s.strip() for s in text.split(",")]
    if len(items) == 1:
        return None
    if len(items) != len(fields):
        sys.exit(f"error: {name}: reset '{text}' does not match its {len(fields)} fields")
    value = 0
    for item, (hi, lo, _, desc) in zip(items, fields):
        if not item.isdigit():
            m = re.search(r"\((?:.*, )?(\d+) " + re.escape(item) + r"[,)]", desc)
            if not m:
                sys.exit(f"error: {name}: reset '{item}' is not a value of '{desc}'")
            item = m[1]
        if int(item) >> (hi - lo + 1):
            fail(f"{name}: reset {item} does not fit bits {hi}:{lo}")
        value |= int(item) << lo
    return value


def read_docs():
    regs = {}
    for path in DOCS:
        lines = open(path).read().splitlines()
        for cells in section_table(lines, "Register map", "Offset"):
            m = re.fullmatch(r"0x([0-9A-Fa-f]{3})(?:\+4([a-z]))?", cells[0])
            n = re.fullmatch(r"([A-Z][A-Z0-9_]+)(\[[a-z]\])?", cells[1])
            access = [a.strip() for a in cells[2].split(",")]
            if not m or not n or not set(access) <= ACCESS or len(cells) != 5:
                sys.exit(f"error: {path}: cannot parse register row {cells}")
            if n[1] in regs:
                fail(f"{n[1]}: defined twice in the documents")
            as_other = re.fullmatch(r"as ([A-Z0-9_]+)", cells[4])
            fields = regs[as_other[1]]["fields"] if as_other else doc_fields(cells[4])
            regs[n[1]] = {"offset": int(m[1], 16), "array": bool(m[2]), "access": access,
                          "fields": fields, "reset": doc_reset(n[1], cells[3], fields),
                          "reset_text": cells[3], "doc": path}
        if path.endswith("interface.rst"):
            status = section_table(lines, "Status register", "Bit")
            irq = section_table(lines, "Interrupts", "Bit")
            regs["STATUS"]["fields"] = [(int(b), int(b), s, "") for b, s, _ in status]
            for name in ("IRQ_STATUS", "IRQ_ENABLE"):
                regs[name]["fields"] = regs[name]["fields"] + [(int(b), int(b), s, "") for b, s, _ in irq]
    return regs


def read_header(build):
    text = open(HEADER).read()
    defines, arrays, raw, access = {}, {}, {}, {}
    for m in re.finditer(r"^#define (BTM_\w+)(\([\w, ]+\))?[ \t]+(.*?)[ \t]*(?:/\*(.*?)\*/)?$",
                         text, re.M):
        name, value, comment = m[1], m[3], (m[4] or "").strip()
        params = re.findall(r"\w+", m[2] or "")
        if name == "BTM_REGS_H" or len(params) > 1 and not name.startswith("BTM_RECORD_"):
            continue
        if not value:
            sys.exit(f"error: {HEADER}: empty define {name}")
        if m[2]:
            arrays[name] = params
        else:
            raw[name] = value
        if name.startswith("BTM_REG_"):
            access[name[8:]] = [a.strip() for a in comment.split(",")] if comment else []

    # the header must compile on its own, and the compiler gives every value
    gcc = shutil.which("gcc")
    if not gcc:
        sys.exit("error: gcc not found")
    os.makedirs(build, exist_ok=True)
    include = f'#include "{os.path.abspath(HEADER)}"\n'
    one_line = os.path.join(build, "btm_regs_check.c")
    open(one_line, "w").write(include)
    run([gcc] + CFLAGS + ["-c", one_line, "-o", one_line[:-2] + ".o"])
    exprs = list(raw) + [f"{n}({i})" for n in arrays if n.startswith("BTM_REG_") for i in (0, 1)]
    for name, params in arrays.items():
        if name.startswith("BTM_RECORD_"):
            if not set(params) <= {"channels", "c"}:
                sys.exit(f"error: {HEADER}: {name} takes other than channels and c")
            exprs += dict.fromkeys(record_call(name, params, C, c) for C, c in record_points())
    body = "".join(f'  printf("%s %llu\\n", "{e}", (unsigned long long)({e}));\n' for e in exprs)
    printer = os.path.join(build, "btm_regs_values.c")
    open(printer, "w").write(include + "#include <stdio.h>\n\nint main(void) {\n" + body
                             + "  return 0;\n}\n")
    binary = printer[:-2]
    run([gcc] + CFLAGS + [printer, "-o", binary])
    out = run([binary], capture_output=True)
    for line in out.splitlines():
        key, value = line.split()
        defines[key] = int(value)
    if len(defines) != len(exprs):
        sys.exit("error: the value program printed too few values")
    return defines, arrays, raw, access


def header_ranges(reg, defines, raw):
    """Bit ranges of the header's field defines of reg, by define name."""
    ranges = {}
    for prefix in PREFIX.get(reg, [f"BTM_{reg}_"]):
        for name in raw:
            if not name.startswith(prefix):
                continue
            value = defines[name]
            if name.endswith(("_MASK", "_ALL")):
                lo = (value & -value).bit_length() - 1
                hi = value.bit_length() - 1
                if value == 0 or value != ((1 << (hi + 1)) - (1 << lo)):
                    fail(f"{name}: mask 0x{value:X} is not one contiguous field")
                    continue
                shift = name.rpartition("_")[0] + "_SHIFT"
                if shift in defines and defines[shift] != lo:
                    fail(f"{shift}: {defines[shift]}, but the mask starts at bit {lo}")
                ranges[name] = (hi, lo)
            elif re.fullmatch(r"\(1u << \d+\)", raw[name]):
                bit = value.bit_length() - 1
                ranges[name] = (bit, bit)
    return ranges


def record_points():
    return [(C, c) for C in RECORD_SIZES for c in range(C)]


def record_call(name, params, C, c):
    return f"{name}({','.join(str({'channels': C, 'c': c}[p]) for p in params)})"


def formula(text):
    """A beat or bit formula of the record section as a function of C and c, or None."""
    expr = re.sub(r"ceil\((\w) ?/ ?(\d+)\)", r"-(-\1 // \2)", text)
    expr = re.sub(r"(\d+) \(", r"\1 * (", expr.replace(" mod ", " % ").replace(" / ", " // "))
    try:
        code = compile(expr, "formula", "eval") if re.fullmatch(r"[\dCc+*%/() -]+", expr) else None
    except SyntaxError:
        code = None
    return code and (lambda C, c=0: eval(code, {}, {"C": C, "c": c}))


def check_records(defines, arrays, raw):
    lines = open(DOCS[0]).read().splitlines()
    checked = set()

    def expect(name, value, where):
        checked.add(name)
        if name not in defines:
            fail(f"{where}: no {name} in the header")
        elif defines[name] != value:
            fail(f"{where}: {name} is 0x{defines[name]:X}, document 0x{value:X}")
        return defines.get(name) == value

    # beat table
    header_beats = 0
    for cells in section_table(lines, "Output records", "Beat"):
        beat, bits, content = cells
        where = f"record beat {beat} bits {bits}"
        m = re.fullmatch(r"(\d+)(?::(\d+))?", bits)
        if beat.isdigit() and m:
            header_beats = max(header_beats, int(beat) + 1)
            hi, lo = int(m[1]), int(m[2] or m[1])
            if content == "zero":
                continue
            name = next((n for k, n in RECORD_FIELDS.items() if content.startswith(k)), None)
            if not name:
                fail(f"cannot parse record row {cells}")
                continue
            expect(f"BTM_RECORD_{name}_BEAT", int(beat), where)
            if hi == lo:
                expect(f"BTM_RECORD_{name}", 1 << lo, where)
                continue
            expect(f"BTM_RECORD_{name}_SHIFT", lo, where)
            expect(f"BTM_RECORD_{name}_MASK", (1 << hi + 1) - (1 << lo), where)
            value = re.search(r", (0x[0-9A-Fa-f]+)$", content)
            if value:
                expect(f"BTM_RECORD_{name}_VALUE", int(value[1], 16), where)
            continue

        # per-channel rows, compared at every channel of the sizes above
        m = re.fullmatch(r"(.+) \+ (\d+):(\d+)", bits)
        name = next((n for k, n in RECORD_CHANNEL_ROWS.items() if content.startswith(k)), None)
        beat_of, offset_of = formula(beat), m and formula(m[1])
        if not name or not beat_of or not offset_of:
            fail(f"cannot parse record row {cells}")
            continue
        hi, lo = int(m[2]), int(m[3])
        for part, value_of in (("BEAT", beat_of), ("SHIFT", lambda C, c: offset_of(C, c) + lo),
                               ("MASK", lambda C, c: ((1 << hi - lo + 1) - 1) << offset_of(C, c) + lo)):
            macro = f"BTM_RECORD_{name}_{part}"
            checked.add(macro)
            if macro not in arrays:
                fail(f"{where}: no {macro}() in the header")
                continue
            for C, c in record_points():
                if not expect(record_call(macro, arrays[macro], C, c), value_of(C, c),
                              f"{where} at C = {C}, c = {c}"):
                    break
        width = re.search(r"(\d+) bits", content)
        if width:
            expect(f"BTM_RECORD_{name}_BITS", int(width[1]), where)

    # record length
    expect("BTM_RECORD_HEADER_BEATS", header_beats, "record beat table")
    text = " ".join(lines)
    length = re.search(r"one record of ``HeaderBeats( [^`]*)`` beats", text)
    length_of = length and formula("0" + length[1])
    if not length_of:
        fail("cannot parse the record length in the Output records section")
    checked.add("BTM_RECORD_BEATS")
    for C in RECORD_SIZES if length_of else ():
        if not expect(f"BTM_RECORD_BEATS({C})", header_beats + length_of(C), f"record length at C = {C}"):
            break

    # record flags and channel status
    for title, prefix in (("Record flags", "BTM_RECORD_FLAG_"), ("Channel status", "BTM_CHANNEL_")):
        for cells in section_table(lines, title, "Bit"):
            bit, name, content = cells
            m = re.fullmatch(r"(\d+)(?::(\d+))?", bit)
            if not m or not (re.fullmatch(r"[A-Z][A-Z0-9_]+", name) or name == "zero"):
                fail(f"cannot parse {title.lower()} row {cells}")
                continue
            hi, lo = int(m[1]), int(m[2] or m[1])
            where = f"{title.lower()} bit {bit}"
            if name == "zero":
                continue
            if hi == lo:
                expect(prefix + name, 1 << lo, where)
                continue
            expect(f"{prefix}{name}_SHIFT", lo, where)
            expect(f"{prefix}{name}_MASK", (1 << hi + 1) - (1 << lo), where)
            for value, label in re.findall(r"(\d+) (\w+)", content.partition(": ")[2]):
                expect(f"{prefix}{name}_{label.upper()}", int(value), where)

    for name in list(raw) + list(arrays):
        if name.startswith(("BTM_RECORD_", "BTM_CHANNEL_")) and name not in checked:
            fail(f"{name}: not in the record format of {DOCS[0]}")


def check(regs, defines, arrays, raw, access):
    offsets = {n[8:]: v for n, v in defines.items() if n.startswith("BTM_REG_") and "(" not in n}
    array_names = {n[8:] for n in arrays if n.startswith("BTM_REG_")}
    for reg, doc in regs.items():
        where = f"{reg} ({doc['doc']})"
        if doc["array"]:
            if reg not in array_names:
                fail(f"{where}: no BTM_REG_{reg}(n) in the header")
                continue
            base, next_ = defines[f"BTM_REG_{reg}(0)"], defines[f"BTM_REG_{reg}(1)"]
            if (base, next_ - base) != (doc["offset"], 4):
                fail(f"{where}: header 0x{base:03X} + {next_ - base} n, document 0x{doc['offset']:03X} + 4 n")
        elif reg not in offsets:
            fail(f"{where}: no BTM_REG_{reg} in the header")
            continue
        elif offsets[reg] != doc["offset"]:
            fail(f"{where}: header 0x{offsets[reg]:03X}, document 0x{doc['offset']:03X}")
        if access.get(reg) != doc["access"]:
            fail(f"{where}: access {access.get(reg)} in the header, {doc['access']} in the document")

        # fields
        ranges = header_ranges(reg, defines, raw)
        fields = doc["fields"] or [(31, 0, None, "")]
        covered = set()
        for hi, lo, name, _ in fields:
            covered |= set(range(lo, hi + 1))
            if (hi, lo) == (31, 0) and not ranges:
                continue
            if (hi, lo) not in ranges.values():
                fail(f"{where}: field {hi}:{lo} has no define in the header")
            elif name and len(name) > 1:
                prefixes = PREFIX.get(reg, [f"BTM_{reg}_"])
                named = [p + name + s for p in prefixes for s in ("", "_MASK")]
                if reg.endswith("_" + name):
                    named.append(f"BTM_{reg}_MASK")
                if not any(ranges.get(n) == (hi, lo) for n in named):
                    fail(f"{where}: field {name} ({hi}:{lo}) is not {' or '.join(named)}")
        for name, (hi, lo) in ranges.items():
            if not set(range(lo, hi + 1)) <= covered:
                fail(f"{name}: bits {hi}:{lo} lie outside the fields of {reg} in {doc['doc']}")

        # reset value
        outside = (doc["reset"] or 0) & ~sum(1 << b for b in covered)
        if outside:
            fail(f"{where}: reset {doc['reset_text']} sets bits 0x{outside:X} outside its fields")
        default = f"BTM_DEFAULT_{reg}"
        if doc["reset"] is None:
            if default in defines:
                fail(f"{where}: reset is '{doc['reset_text']}', but the header defines {default}")
        elif default not in defines:
            fail(f"{where}: no {default} (reset {doc['reset_text']})")
        elif defines[default] != doc["reset"]:
            fail(f"{where}: {default} is 0x{defines[default]:X}, document 0x{doc['reset']:X}")

    for reg in set(offsets) - set(regs):
        fail(f"BTM_REG_{reg}: not in the documents")
    for reg in array_names - {r for r in regs if regs[r]["array"]}:
        # an indexed form of numbered registers, BANK_CFG(n) for BANK0_CFG and BANK1_CFG
        head, _, tail = reg.partition("_")
        for n in (0, 1):
            plain = f"{head}{n}_{tail}"
            if plain not in offsets or defines[f"BTM_REG_{reg}({n})"] != offsets[plain]:
                fail(f"BTM_REG_{reg}({n}): does not match BTM_REG_{plain}")
    for name in defines:
        if name.startswith("BTM_DEFAULT_") and name[12:] not in regs:
            fail(f"{name}: no such register in the documents")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build", help="folder for the compiled checks")
    args = parser.parse_args()
    for path in DOCS + [HEADER]:
        if not os.path.isfile(path):
            sys.exit(f"error: {path} not found")
    regs = read_docs()
    defines, arrays, raw, access = read_header(args.build)
    check(regs, defines, arrays, raw, access)
    check_records(defines, arrays, raw)
    for message in errors:
        print("error:", message)
    if errors:
        sys.exit(f"{len(errors)} differences between {HEADER} and the documents")
    print(f"{HEADER} matches the {len(regs)} registers of {' and '.join(DOCS)} and the record format")


if __name__ == "__main__":
    main()
