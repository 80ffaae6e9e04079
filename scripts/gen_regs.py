#!/usr/bin/env python3
"""Generate include/csl_regs.h from the list-tables of doc/interface.rst."""

import argparse
import difflib
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
SPEC = os.path.join(ROOT, "doc", "interface.rst")
HEADER = os.path.join(ROOT, "include", "csl_regs.h")

REGISTER_COLUMNS = ["Offset", "Name", "Access", "Reset", "Fields"]
RECORD_COLUMNS = ["Bytes", "Field", "Meaning"]
STATE_COLUMNS = ["State", "Code", "Meaning"]

# Tables with other contents, named by their header
OTHER_TABLES = [
    ["Port", "Dir", "Width", "Meaning"],
    ["Operation", "Accepted when", "Refusal (result code)"],
    ["Requests", "Outcome"],
    ["Field", "Value"],
    ["Range", "Unit"],
]

RECORD_PREFIXES = {"Dump record": "CSL_DUMP", "Shape record": "CSL_SHAPE", "Measurement record": "CSL_MEAS"}

# Words that end a field description, and words left out of a field name
ENDING_WORDS = {"of", "to", "as", "in", "at", "per", "bits", "over", "when", "below", "for"}
SKIPPED_WORDS = {"the", "a", "an", "its"}
NAME_WORDS = 3


class SpecError(Exception):
    pass


def read_tables(lines):
    """Yield (section, line number, rows) for every list-table, rows as lists of cells."""
    section = ""
    index = 0
    while index < len(lines):
        line = lines[index]
        following = lines[index + 1] if index + 1 < len(lines) else ""
        if line.strip() and re.fullmatch(r"[-~=^]{3,}", following.strip() or "x"):
            section = line.strip()
        if line.strip().startswith(".. list-table::"):
            start = index + 1
            index += 1
            while index < len(lines) and (lines[index].strip().startswith(":") or not lines[index].strip()):
                index += 1
            rows = []
            while index < len(lines) and (lines[index].startswith(" ") or not lines[index].strip()):
                text = lines[index]
                row = re.match(r"^\s*\* - ?(.*)$", text)
                cell = re.match(r"^\s*- ?(.*)$", text)
                if row:
                    rows.append([row.group(1).strip()])
                elif cell and rows:
                    rows[-1].append(cell.group(1).strip())
                elif text.strip() and rows:
                    rows[-1][-1] = (rows[-1][-1] + " " + text.strip()).strip()
                elif text.strip():
                    raise SpecError("line %d: text before the first row" % (index + 1))
                index += 1
            yield section, start, rows
            continue
        index += 1


def plain(text):
    return text.replace("``", "")


def identifier(text):
    return re.sub(r"[^A-Z0-9]+", "_", text.upper()).strip("_")


def parse_number(text, where):
    text = text.strip().replace(",", "")
    if re.fullmatch(r"0x[0-9A-Fa-f]+", text):
        return int(text, 16)
    if re.fullmatch(r"\d+", text):
        return int(text)
    raise SpecError("%s: cannot read the number '%s'" % (where, text))


def field_name(description):
    """Name a field from the words after its bit range."""
    words = []
    for word in re.split(r"\s+", description.strip()):
        if not word:
            continue
        stop = re.search(r"[,;(.]", word)
        core = plain(word[: stop.start()] if stop else word)
        core = re.sub(r"\[\w+\]", "", core)
        if core.lower() in ENDING_WORDS:
            break
        if core and core.lower() not in SKIPPED_WORDS and re.fullmatch(r"[A-Za-z_][\w]*", core):
            words.append(core)
        if stop or len(words) == NAME_WORDS:
            break
    return identifier("_".join(words))


def parse_fields(text, where):
    """Return [(name, msb, lsb)] for every [m:l] or [b] in a Fields or Meaning cell."""
    fields = []
    # An index inside a literal, as in ``ST_LOOP[0]``, is no bit range
    literals = [span.span() for span in re.finditer(r"``.*?``", text)]
    marks = [mark for mark in re.finditer(r"\[(\d+)(?::(\d+))?\]", text)
             if not any(start <= mark.start() < end for start, end in literals)]
    for number, mark in enumerate(marks):
        before = text[marks[number - 1].end() if number else 0 : mark.start()]
        after_end = marks[number + 1].start() if number + 1 < len(marks) else len(text)
        msb = int(mark.group(1))
        lsb = int(mark.group(2)) if mark.group(2) else msb
        if msb < lsb or msb > 31:
            raise SpecError("%s: bad bit range %s" % (where, mark.group(0)))
        name = field_name(text[mark.end() : after_end])
        if not name:
            name = "VALUE"
        prefix = re.search(r"\b(Write|Read):\s*$", before)
        if prefix:
            fields.append((identifier(prefix.group(1)) + "_" + name, msb, lsb, True))
        else:
            fields.append((name, msb, lsb, False))
    # Fields after a Read: or Write: label keep its prefix
    result = []
    label = ""
    for name, msb, lsb, labelled in fields:
        if labelled:
            label = name.split("_", 1)[0] + "_"
            result.append((name, msb, lsb))
        else:
            result.append((label + name, msb, lsb))
    names = [name for name, _, _ in result]
    for name in names:
        if names.count(name) > 1:
            raise SpecError("%s: field name %s twice" % (where, name))
    return result


def parse_offset(text, where):
    """Return (base, stride, index letter) for 0x0140 + 4b, 0x0230 + 0x20g, +0x0C or 0x0000."""
    text = text.strip()
    match = re.fullmatch(r"(\+?)(0x[0-9A-Fa-f]+)(?:\s*\+\s*(0x[0-9A-Fa-f]+|\d+)([a-z]))?", text)
    if not match:
        raise SpecError("%s: cannot read the offset '%s'" % (where, text))
    base = int(match.group(2), 16)
    stride = parse_number(match.group(3), where) if match.group(3) else 0
    return match.group(1) == "+", base, stride, match.group(4)


def ring_bases(text):
    match = re.search(r"dump ring has its registers at (0x[0-9A-Fa-f]+) and the measurement "
                      r"ring at (0x[0-9A-Fa-f]+)", text)
    if not match:
        raise SpecError("the ring base offsets are not found in the Rings section")
    return int(match.group(1), 16), int(match.group(2), 16)


def mask(msb, lsb):
    return ((1 << (msb - lsb + 1)) - 1) << lsb


def generate(spec_text):
    lines = spec_text.splitlines()
    out = []
    skipped = []
    emit = out.append
    emit("/* Register map of csl_baseband.")
    emit(" * Generated by scripts/gen_regs.py from the tables of doc/interface.rst;")
    emit(" * run it again after a change of the tables rather than editing this file. */")
    emit("#ifndef CSL_REGS_H")
    emit("#define CSL_REGS_H")
    dump_ring, meas_ring = ring_bases(spec_text)
    for section, line_number, rows in read_tables(lines):
        where = "line %d (%s)" % (line_number, section)
        if not rows:
            raise SpecError("%s: empty table" % where)
        header = rows[0]
        body = rows[1:]
        if header == REGISTER_COLUMNS:
            emit("")
            emit("/* %s */" % section)
            for row in body:
                if len(row) != 5:
                    raise SpecError("%s: register row with %d cells" % (where, len(row)))
                offset, name, access, reset, fields = row
                relative, base, stride, letter = parse_offset(offset, where)
                name_match = re.fullmatch(r"``(\w+)(?:\[(\w)\])?``", name)
                if not name_match:
                    raise SpecError("%s: cannot read the register name '%s'" % (where, name))
                reg = name_match.group(1)
                if (name_match.group(2) or None) != (letter or None):
                    raise SpecError("%s: index of %s does not match its offset" % (where, reg))
                if access not in ("RW", "RO", "W1C", "WO"):
                    raise SpecError("%s: unknown access '%s' of %s" % (where, access, reg))
                symbol = ("CSL_RING_" if relative else "CSL_REG_") + reg
                if letter:
                    emit("#define %s(%s) (0x%04Xu + 0x%Xu * (%s))" % (symbol, letter, base, stride, letter))
                else:
                    emit("#define %s 0x%04Xu" % (symbol, base))
                if reset.strip():
                    emit("#define %s_RESET 0x%08Xu" % (symbol, parse_number(reset, where)))
                for field, msb, lsb in parse_fields(fields, "%s %s" % (where, reg)):
                    emit("#define %s_%s_SHIFT %d" % (symbol, field, lsb))
                    emit("#define %s_%s_MASK 0x%08Xu" % (symbol, field, mask(msb, lsb)))
            if section == "Rings":
                emit("#define CSL_RING_DUMP 0x%04Xu" % dump_ring)
                emit("#define CSL_RING_MEAS 0x%04Xu" % meas_ring)
        elif header == RECORD_COLUMNS:
            prefix = RECORD_PREFIXES.get(section)
            if not prefix:
                raise SpecError("%s: record table in an unknown section" % where)
            emit("")
            emit("/* %s, byte offsets */" % section)
            for row in body:
                if len(row) != 3:
                    raise SpecError("%s: record row with %d cells" % (where, len(row)))
                span, field, meaning = row
                match = re.fullmatch(r"(\d+)(?: to (\d+))?", span.strip())
                if not match:
                    raise SpecError("%s: cannot read the bytes '%s'" % (where, span))
                first = int(match.group(1))
                last = int(match.group(2)) if match.group(2) else first
                if not field.strip():
                    continue
                field_match = re.fullmatch(r"``(\w+)``", field.strip())
                if not field_match:
                    raise SpecError("%s: cannot read the field '%s'" % (where, field))
                symbol = "%s_%s" % (prefix, field_match.group(1))
                emit("#define %s_OFFSET %d" % (symbol, first))
                emit("#define %s_SIZE %d" % (symbol, last - first + 1))
                value = re.fullmatch(r"(0x[0-9A-Fa-f]+)", meaning.strip())
                if value:
                    emit("#define %s_VALUE 0x%02Xu" % (symbol, int(value.group(1), 16)))
                for sub, msb, lsb in parse_fields(meaning, "%s %s" % (where, symbol)):
                    emit("#define %s_%s_SHIFT %d" % (symbol, sub, lsb))
                    emit("#define %s_%s_MASK 0x%02Xu" % (symbol, sub, mask(msb, lsb)))
        elif header == STATE_COLUMNS:
            emit("")
            emit("/* %s, channel states */" % section)
            for row in body:
                emit("#define CSL_STATE_%s %d" % (identifier(row[0]), parse_number(row[1], where)))
        elif header in OTHER_TABLES:
            skipped.append("%s: %s table" % (where, header[0]))
        else:
            raise SpecError("%s: unknown table with header %s" % (where, header))
    emit("")
    emit("#endif")
    return "\n".join(out) + "\n", skipped


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true",
                        help="fail if the committed header differs from a fresh one")
    parser.add_argument("--spec", default=SPEC)
    parser.add_argument("--output", default=HEADER)
    args = parser.parse_args()
    try:
        text, skipped = generate(open(args.spec).read())
    except (SpecError, OSError) as error:
        sys.exit("gen_regs: %s" % error)
    for item in skipped:
        print("gen_regs: not a register table, left out: %s" % item, file=sys.stderr)
    if args.check:
        if not os.path.isfile(args.output):
            sys.exit("gen_regs: %s is missing" % args.output)
        current = open(args.output).read()
        if current != text:
            sys.stdout.writelines(difflib.unified_diff(current.splitlines(True), text.splitlines(True),
                                                       args.output, "fresh"))
            sys.exit("gen_regs: %s differs from a fresh generation" % args.output)
        print("gen_regs: %s is up to date" % args.output)
        return
    with open(args.output, "w") as handle:
        handle.write(text)
    print("gen_regs: wrote %s" % args.output)


if __name__ == "__main__":
    main()
