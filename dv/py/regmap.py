#!/usr/bin/env python3

import argparse
import os
import re
import sys

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
DOC = os.path.join(REPO, "doc", "registers.rst")
INTERFACE = os.path.join(REPO, "doc", "interface.rst")
HEADER = os.path.join(REPO, "include", "pra_regs.h")
TABLE = os.path.join(REPO, "dv", "tests", "cases", "register_map.tsv")

ACCESS_TYPES = ("RO", "RW", "RC", "W1C", "RO/WC")
FORMAT_NOTES = ("descriptors", "3 bits per layer")

# Header masks that serve more than one register, by register and field
SHARED_MASKS = {
    ("RING_SIZE", "SIZE"): "PRA_RING_PTR_MASK",
    ("RING_TAIL", "TAIL"): "PRA_RING_PTR_MASK",
    ("RING_HEAD", "HEAD"): "PRA_RING_PTR_MASK",
    ("DMA_RD_OUT", "BURSTS"): "PRA_DMA_BURSTS_MASK",
    ("DMA_RD_HWM", "BURSTS"): "PRA_DMA_BURSTS_MASK",
    ("DMA_WR_OUT", "BURSTS"): "PRA_DMA_BURSTS_MASK",
}


class Register:
    def __init__(self, offset, name, access, reset):
        self.offset = offset
        self.name = name
        self.access = access
        self.reset = reset  # int, "input" or "build"
        self.fields = []  # (name, lsb, width)

    def mask(self):
        value = 0
        for _, lsb, width in self.fields:
            value |= ((1 << width) - 1) << lsb
        return value


# RST TABLES
def simple_tables(lines, start, end):
    """Simple tables between two line numbers, as lists of rows of cells.
    A row whose first cell is empty continues the row above it."""
    tables = []
    index = start
    while index < end:
        if not re.fullmatch(r"=+( +=+)+", lines[index].rstrip()):
            index += 1
            continue
        ruler = lines[index].rstrip()
        columns = [(m.start(), m.end()) for m in re.finditer(r"=+", ruler)]
        rows = []
        rulers = 1
        index += 1
        while index < end and rulers < 3:
            line = lines[index].rstrip()
            index += 1
            if line == ruler:
                rulers += 1
                continue
            if not line:
                continue
            cells = []
            for number, (left, right) in enumerate(columns):
                stop = columns[number + 1][0] if number + 1 < len(columns) else len(line)
                cells.append(line[left:stop].strip())
            if rows and rulers == 2 and not cells[0]:
                rows[-1] = [(old + " " + new).strip() for old, new in zip(rows[-1], cells)]
            else:
                rows.append(cells)
        tables.append((rows[0], rows[1:]))
    return tables


def section(lines, title):
    for index in range(len(lines) - 1):
        if lines[index].strip() == title and re.fullmatch(r"-+", lines[index + 1].strip()):
            stop = index + 2
            while stop < len(lines) - 1 and not re.fullmatch(r"-+", lines[stop + 1].strip() or "x"):
                stop += 1
            return index + 2, stop
    raise ValueError(f"no section {title}")


def list_tables(lines, start, end):
    """list-table directives as lists of rows of cells"""
    tables = []
    index = start
    while index < end:
        if not lines[index].startswith(".. list-table::"):
            index += 1
            continue
        rows = []
        index += 1
        while index < end and (not lines[index].strip() or lines[index].startswith("   ")):
            text = lines[index].strip()
            if text.startswith("* - "):
                rows.append([text[4:]])
            elif text.startswith("- "):
                rows[-1].append(text[2:])
            elif text and not text.startswith(":") and rows:
                rows[-1][-1] += " " + text
            index += 1
        tables.append(rows)
    return tables


def strip_literal(text):
    return text.replace("``", "")


# DOC
def parse_number(text):
    return int(text.replace("_", ""), 0)


def parse_fields(register, text, status_fields, problems):
    text = text.strip()
    if text == "one bit per event, see below":
        register.fields = list(status_fields)
        return
    match = re.fullmatch(r"same bit layout as ``(\w+)``", text)
    if match:
        register.fields = ("same", match.group(1))
        return
    match = re.fullmatch(r"``(\w+?)0`` \[(\d+):(\d+)\] to ``\1(\d+)`` \[(\d+):(\d+)\], (.*)", text)
    if match:
        base = match.group(1)
        hi0, lo0, last, hi_last, lo_last = (int(match.group(n)) for n in range(2, 7))
        width = hi0 - lo0 + 1
        for number in range(last + 1):
            register.fields.append((f"{base}{number}", lo0 + width * number, width))
        if register.fields[-1][1] != lo_last or lo_last + width - 1 != hi_last:
            problems.append(f"{register.name}: {base}0 to {base}{last} do not step evenly")
        if match.group(7) not in FORMAT_NOTES:
            problems.append(f"{register.name}: unparsed note '{match.group(7)}'")
        return
    for item in [part.strip() for part in text.split(",")]:
        match = re.fullmatch(r"(?:``(\w+)`` )?\[(\d+)(?::(\d+))?\]", item)
        if match:
            hi = int(match.group(2))
            lo = int(match.group(3)) if match.group(3) else hi
            name = match.group(1) or register.name
            if hi < lo:
                problems.append(f"{register.name}: field {name} [{hi}:{lo}]")
            register.fields.append((name, lo, hi - lo + 1))
        elif re.fullmatch(r"u\d+\.\d+", item) or item in FORMAT_NOTES:
            continue
        else:
            problems.append(f"{register.name}: unparsed field text '{item}'")


def parse_doc(doc_path, problems):
    lines = open(doc_path).read().splitlines()

    # Status bits first, because STATUS refers to them
    start, end = section(lines, "Status and interrupt")
    tables = simple_tables(lines, start, end)
    status_fields = []
    if not tables or tables[0][0] != ["bit", "name", "set by"]:
        problems.append("registers note: no status bit table")
    else:
        for row in tables[0][1]:
            if not re.fullmatch(r"\d+", row[0]) or not re.fullmatch(r"``\w+``", row[1]):
                problems.append(f"status table: unparsed row {row}")
                continue
            status_fields.append((strip_literal(row[1]), int(row[0]), 1))

    start, end = section(lines, "Register map")
    tables = simple_tables(lines, start, end)
    if not tables or tables[0][0] != ["offset", "name", "access", "reset", "fields"]:
        problems.append("registers note: no register map table")
        return [], {}
    registers = []
    for row in tables[0][1]:
        offset, name, access, reset, fields = row
        if not re.fullmatch(r"0x[0-9A-F]{3}", offset) or not re.fullmatch(r"``\w+``", name):
            problems.append(f"register map: unparsed row {row}")
            continue
        if access not in ACCESS_TYPES:
            problems.append(f"register map: unknown access '{access}' of {name}")
        if re.fullmatch(r"0x[0-9A-Fa-f_]+|\d+", reset):
            reset_value = parse_number(reset)
        elif reset == "input":
            reset_value = "input"
        elif reset == "see below":
            reset_value = "build"
        else:
            problems.append(f"register map: unparsed reset '{reset}' of {name}")
            reset_value = 0
        register = Register(int(offset, 16), strip_literal(name), access, reset_value)
        parse_fields(register, fields, status_fields, problems)
        registers.append(register)

    by_name = {register.name: register for register in registers}
    for register in registers:
        if isinstance(register.fields, tuple):
            other = by_name.get(register.fields[1])
            register.fields = list(other.fields) if other else []
            if not other:
                problems.append(f"{register.name}: layout of an unknown register")

    # BUILD values of the shipped builds, from the sentence below the map
    text = " ".join(lines[start:end])
    match = re.search(r"full inline build reads (0x[0-9A-F_]+) and the full lookaside build (0x[0-9A-F_]+)", text)
    build_values = {}
    if match:
        build_values = {"inline": parse_number(match.group(1)), "lookaside": parse_number(match.group(2))}
    else:
        problems.append("registers note: no BUILD values of the full builds")

    # Cause codes
    start, end = section(lines, "Jobs")
    causes = {}
    for header, rows in simple_tables(lines, start, end):
        if header != ["code", "name", "refused when"]:
            continue
        for row in rows:
            if not re.fullmatch(r"\d+", row[0]) or not re.fullmatch(r"``\w+``", row[1]):
                problems.append(f"cause table: unparsed row {row}")
                continue
            causes[strip_literal(row[1])] = int(row[0])
    if not causes:
        problems.append("registers note: no cause table")

    # Field codes and the queue depth, from the text of the jobs section
    codes = {}
    text = " ".join(lines[start:end])
    patterns = {
        ("PRA_QAM_QPSK", "PRA_QAM_16", "PRA_QAM_64", "PRA_QAM_256"):
            r"``QAMj`` +(\d) QPSK, (\d) 16-QAM, (\d) 64-QAM, (\d) 256-QAM",
        ("PRA_FILL_CLAMPED", "PRA_FILL_WORST"): r"``FILL`` +(\d) clamped counter-hypothesis, (\d) worst metric",
        ("PRA_QUEUE_DEPTH",): r"The queue holds (\d+) jobs",
    }
    for names, pattern in patterns.items():
        match = re.search(pattern, text)
        if not match:
            problems.append(f"registers note: no codes for {', '.join(names)}")
            continue
        codes.update({name: int(value) for name, value in zip(names, match.groups())})

    for register in registers:
        seen = 0
        for name, lsb, width in register.fields:
            bits = ((1 << width) - 1) << lsb
            if lsb + width > 32 or seen & bits:
                problems.append(f"{register.name}: field {name} overlaps or passes bit 31")
            seen |= bits
    offsets = [register.offset for register in registers]
    if len(set(offsets)) != len(offsets) or any(offset % 4 for offset in offsets):
        problems.append("register map: repeated or unaligned offsets")
    return registers, {"build": build_values, "causes": causes, "codes": codes}


def parse_descriptor_doc(path, problems):
    """Descriptor byte offsets and status word fields from the interface note"""
    lines = open(path).read().splitlines()
    start, end = section(lines, "Lookaside descriptors")
    offsets = {}
    status = {}
    for rows in list_tables(lines, start, end):
        if rows[0] == ["Bytes", "Field", "Encoding"]:
            for row in rows[1:]:
                match = re.fullmatch(r"(\d+) to (\d+)", row[0])
                if not match:
                    problems.append(f"descriptor table: unparsed row {row}")
                    continue
                if row[1] == "reserved":
                    continue
                register = re.match(r"as ``(\w+)``", row[2])
                field = register.group(1) if register else strip_literal(row[1])
                offsets[field] = int(match.group(1))
        elif rows[0] == ["Bits", "Field", "Meaning"]:
            for row in rows[1:]:
                match = re.fullmatch(r"(\d+)(?::(\d+))?", row[0])
                if not match or not re.fullmatch(r"``\w+``", row[1]):
                    problems.append(f"status word table: unparsed row {row}")
                    continue
                hi = int(match.group(1))
                lo = int(match.group(2)) if match.group(2) else hi
                status[strip_literal(row[1])] = (lo, hi - lo + 1)
    if not offsets or not status:
        problems.append("interface note: no descriptor or status word table")
    return offsets, status


# HEADER
def parse_header(path, problems):
    macros = {}
    for number, line in enumerate(open(path).read().splitlines(), 1):
        text = line.strip()
        if not text or re.fullmatch(r"/\*.*\*/", text) or text in ("#ifndef PRA_REGS_H", "#define PRA_REGS_H",
                                                                      "#endif"):
            continue
        match = re.fullmatch(r"#define (PRA_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?", text)
        if match:
            macros[match.group(1)] = int(match.group(2), 0)
            continue
        match = re.fullmatch(r"#define (PRA_\w+)\s+\(1u << (\d+)\)", text)
        if match:
            macros[match.group(1)] = 1 << int(match.group(2))
            continue
        match = re.fullmatch(r"#define (PRA_\w+)\(j\)\s+\((\d+) \* \(j\)\)", text)
        if match:
            macros[match.group(1) + "(j)"] = int(match.group(2))
            continue
        problems.append(f"pra_regs.h line {number}: unparsed '{text}'")
    return macros


# COMPARISON
def compare(registers, extra, macros, descriptor, problems):
    used = set()

    def take(name):
        used.add(name)
        return macros.get(name)

    for register in registers:
        offset = take(f"PRA_REG_{register.name}")
        if offset != register.offset:
            seen = "none" if offset is None else f"{offset:#05x}"
            problems.append(f"{register.name}: offset {register.offset:#05x} in the note, {seen} in the header")

    for register in registers:
        single = len(register.fields) == 1
        for name, lsb, width in register.fields:
            mask = (1 << width) - 1
            if register.name == "STATUS":
                value = take(f"PRA_ST_{name}")
                if value != 1 << lsb:
                    problems.append(f"STATUS.{name}: bit {lsb} in the note, {value} in the header")
                continue
            if register.name == "IRQ_ENABLE":
                continue
            if register.name == "JOB_QAM":
                step = take("PRA_JOB_QAM_SHIFT(j)")
                field_mask = take("PRA_JOB_QAM_MASK")
                number = int(name[3:])
                if step is None or step * number != lsb or field_mask != mask:
                    problems.append(f"JOB_QAM.{name}: [{lsb + width - 1}:{lsb}] does not match the header")
                continue
            # A plain 32-bit register needs no field macros
            if name == register.name and (lsb, width) == (0, 32) and f"PRA_{register.name}_MASK" not in macros:
                continue
            if width == 1 and f"PRA_{register.name}_{name}" in macros:
                value = take(f"PRA_{register.name}_{name}")
                if value != 1 << lsb:
                    problems.append(f"{register.name}.{name}: bit {lsb} in the note, {value} in the header")
                continue
            shift_name = f"PRA_{register.name}_{name}_SHIFT"
            mask_name = f"PRA_{register.name}_{name}_MASK"
            if mask_name not in macros and single:
                shift_name = f"PRA_{register.name}_SHIFT"
                mask_name = SHARED_MASKS.get((register.name, name), f"PRA_{register.name}_MASK")
            if mask_name not in macros:
                problems.append(f"{register.name}.{name}: no mask in the header")
                continue
            shift = take(shift_name) if shift_name in macros else 0
            header_mask = take(mask_name)
            if shift_name not in macros and lsb != 0:
                problems.append(f"{register.name}.{name}: no shift in the header")
            elif shift != lsb or header_mask != mask:
                problems.append(f"{register.name}.{name}: [{lsb + width - 1}:{lsb}] in the note, shift {shift} "
                                f"and mask {header_mask:#x} in the header")

    by_name = {register.name: register for register in registers}
    if "ID" in by_name and take("PRA_ID_VALUE") != by_name["ID"].reset:
        problems.append("ID: reset value differs from PRA_ID_VALUE")
    if "STATUS" in by_name and take("PRA_ST_ALL") != by_name["STATUS"].mask():
        problems.append("PRA_ST_ALL is not the union of the status bits")

    for name, code in extra["causes"].items():
        if take(f"PRA_CAUSE_{name}") != code:
            problems.append(f"cause {name}: code {code} in the note, {macros.get('PRA_CAUSE_' + name)} in the header")

    for name, value in extra["codes"].items():
        if take(name) != value:
            problems.append(f"{name}: {macros.get(name)} in the header, {value} in the note")

    offsets, status = descriptor
    names = {"JOB_DIM": "PRA_DESC_JOB_DIM", "JOB_SEARCH": "PRA_DESC_JOB_SEARCH", "JOB_QAM": "PRA_DESC_JOB_QAM",
             "JOB_ALPHA": "PRA_DESC_JOB_ALPHA", "JOB_N0": "PRA_DESC_JOB_N0", "JOB_GAIN": "PRA_DESC_JOB_GAIN",
             "H_ADDR": "PRA_DESC_H_ADDR", "Y_ADDR": "PRA_DESC_Y_ADDR", "LLR_ADDR": "PRA_DESC_LLR_ADDR",
             "STATUS_ADDR": "PRA_DESC_STATUS_ADDR"}
    for field, offset in offsets.items():
        if field not in names or take(names[field]) != offset:
            problems.append(f"descriptor {field}: byte {offset} in the interface note does not match the header")
    for field, (lsb, width) in status.items():
        if width == 1:
            value = take(f"PRA_DSTAT_{field}")
            if value != 1 << lsb:
                problems.append(f"status word {field}: bit {lsb} in the interface note, {value} in the header")
            continue
        shift = take(f"PRA_DSTAT_{field}_SHIFT")
        mask = take(f"PRA_DSTAT_{field}_MASK")
        if shift != lsb or mask != (1 << width) - 1:
            problems.append(f"status word {field}: [{lsb + width - 1}:{lsb}] in the interface note does not match "
                            "the header")

    # Sizes stated in the interface note
    for name, value in (("PRA_DESC_BYTES", 64), ("PRA_DESC_ALIGN", 64), ("PRA_LLR_RECORD_STRIDE", 64)):
        if take(name) != value:
            problems.append(f"{name}: {macros.get(name)} in the header, {value} in the interface note")

    for name in sorted(set(macros) - used):
        problems.append(f"pra_regs.h: {name} matches nothing in the notes")


# TABLE FOR THE HARNESS
def table_text(registers, extra):
    lines = ["# Written by dv/py/regmap.py --write from doc/registers.rst, do not edit"]
    for register in registers:
        reset = register.reset if isinstance(register.reset, str) else f"{register.reset:#010x}"
        lines.append(f"register\t{register.offset:#05x}\t{register.name}\t{register.access}\t{reset}")
        for name, lsb, width in register.fields:
            lines.append(f"field\t{register.name}\t{name}\t{lsb}\t{width}")
    for variant, value in sorted(extra["build"].items()):
        lines.append(f"build\t{variant}\t{value:#010x}")
    for name, code in sorted(extra["causes"].items(), key=lambda item: item[1]):
        lines.append(f"cause\t{name}\t{code}")
    return "\n".join(lines) + "\n"


def load(problems, doc=DOC, header=HEADER, interface=INTERFACE):
    registers, extra = parse_doc(doc, problems)
    macros = parse_header(header, problems)
    descriptor = parse_descriptor_doc(interface, problems)
    compare(registers, extra, macros, descriptor, problems)
    return registers, extra, macros


def main():
    parser = argparse.ArgumentParser(description="Register map of the registers note against pra_regs.h.")
    parser.add_argument("--write", action="store_true", help=f"write {os.path.relpath(TABLE, REPO)}")
    args = parser.parse_args()
    problems = []
    registers, extra, _ = load(problems)
    for problem in problems:
        print(f"FAIL: {problem}")
    if problems:
        return 1
    if args.write:
        os.makedirs(os.path.dirname(TABLE), exist_ok=True)
        with open(TABLE, "w") as out:
            out.write(table_text(registers, extra))
        print(f"written {os.path.relpath(TABLE, REPO)}: {len(registers)} registers")
    return 0


if __name__ == "__main__":
    sys.exit(main())
