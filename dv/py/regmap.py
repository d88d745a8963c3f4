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
RTL = os.path.join(REPO, "rtl")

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


# RTL
# Names in the RTL that differ from the notes
RTL_ALIASES = {
    "CNT_RANK_DEFICIENT": "CNT_RANK_DEF",
    "ST_FRAMING": "FRAMING_ERROR",
    "ST_DROPPED": "PATHS_DROPPED",
    "CAUSE_RX": "N_RX",
    "CAUSE_LAYERS": "N_LAYERS",
}

# Sources of the read mux that live outside pra_csr, as module and flop
OUTSIDE_FLOPS = {"next_seq": ("pra_jobq.sv", "next_seq_q"), "queue_level": ("pra_jobq.sv", "level_q")}

# Fields that a write acts on without storing them, so they read as zero
NO_STORAGE_FIELDS = {("RING_CTRL", "RESTART")}

# Registers that show an input whose value from reset the note gives. The
# register tests read that value in simulation.
INPUT_RESETS = {"RING_STATUS"}


def snake(name):
    return re.sub(r"(?<=[a-z0-9])(?=[A-Z])", "_", name).upper()


def rtl_text(name):
    return open(os.path.join(RTL, name)).read()


def clog2(value):
    return max(0, (int(value) - 1).bit_length())


def sv_eval(text, env):
    """Value of a constant SystemVerilog expression of integers and parameters"""
    expr = text.replace("pra_pkg::", "").replace("pra_dma_pkg::", "").replace("$clog2", "clog2")
    expr = re.sub(r"\d*'[hH]([0-9a-fA-F_]+)", lambda m: "0x" + m.group(1).replace("_", ""), expr)
    expr = re.sub(r"\d*'[dD](\d+)", r"\1", expr)
    expr = re.sub(r"\d*'[bB]([01_]+)", lambda m: "0b" + m.group(1).replace("_", ""), expr)
    expr = re.sub(r"'1\b", str((1 << 32) - 1), expr)
    expr = re.sub(r"\b\w+'\(", "(", expr)
    if not re.fullmatch(r"[\w\s()+\-*<>/]*", expr):
        raise ValueError(text)
    return int(eval(expr, {"__builtins__": {}, "clog2": clog2}, env))


def sv_params(text, env):
    for match in re.finditer(r"(?:parameter|localparam)\s+(?:int unsigned|int|bit)\s+(\w+)\s*=\s*([^,;\n]+)", text):
        try:
            env[match.group(1)] = sv_eval(match.group(2), env)
        except (ValueError, NameError, SyntaxError, TypeError, AttributeError):
            pass
    return env


def sv_range(text, env):
    """(lsb, width) of [hi:lo], [bit] or [lo+:width]"""
    match = re.fullmatch(r"(.+)\+:(.+)", text)
    if match:
        return sv_eval(match.group(1), env), sv_eval(match.group(2), env)
    parts = text.split(":")
    hi = sv_eval(parts[0], env)
    lo = sv_eval(parts[1], env) if len(parts) > 1 else hi
    return lo, hi - lo + 1


def sv_block(text, start, end_pattern=r"\bendcase\b"):
    begin = text.index(start)
    return text[begin:begin + re.search(end_pattern, text[begin:]).start()]


def reset_flops(text):
    """Flops cleared to zero in the reset branches of a module"""
    flops = set()
    for block in re.findall(r"if \(!rst_ni\) begin(.*?)end else", text, re.S):
        flops.update(re.findall(r"(\w+) <= '0;", block))
    return flops


def slice_fields(assignments, env, names, problems, where):
    """Fields of the form target.name = [cast'(]source[range][)] as {name: (source, lsb, width)}"""
    fields = {}
    for name, source, bits in assignments:
        try:
            lsb, width = sv_range(bits, env) if bits else (0, env[names[source]])
        except (ValueError, NameError, KeyError, SyntaxError):
            problems.append(f"{where}: unparsed range of {name}")
            continue
        fields[name.upper()] = (source, lsb, width)
    return fields


def parse_rtl(problems):
    pkg = rtl_text("pra_pkg.sv")
    csr = rtl_text("pra_csr.sv")
    env = sv_params(pkg, {})
    env = sv_params(rtl_text("pra_dma_pkg.sv"), env)
    env = sv_params(csr, dict(env))
    env["DataW"] = env["ApbDataW"]
    rtl = {"registers": {}, "status": {}, "causes": {}, "staged": {}, "build": {}, "data_width": env["DataW"]}

    # Offsets, counters and status bits
    for name, offset in re.findall(r"localparam logic \[WordW-1:0\] Reg(\w+) = WordW'\('h([0-9A-Fa-f]+) >> 2\);", csr):
        rtl["registers"][snake(name)] = {"offset": int(offset, 16), "access": "RO"}
    base = rtl["registers"].pop("CNT_BASE", None)
    counters = re.findall(r"localparam int unsigned Cnt(\w+) = (\d+);", csr)
    if base is None or len(counters) != env.get("NumCounters"):
        problems.append("pra_csr: counter base or counter indices not found")
    else:
        for name, index in counters:
            full = "CNT_" + snake(name)
            rtl["registers"][RTL_ALIASES.get(full, full)] = {"offset": base["offset"] + 4 * int(index),
                                                             "access": "RO/WC", "sources": ["count_q"]}
    for name, bit in re.findall(r"localparam int unsigned St(\w+) = (\d+);", csr):
        full = "ST_" + snake(name)
        rtl["status"][RTL_ALIASES.get(full, snake(name))] = int(bit)
    if len(rtl["status"]) != env.get("NumStatus"):
        problems.append("pra_csr: status bit indices do not match NumStatus")

    # Write masks and access
    masks = {}
    for name, value in re.findall(r"localparam logic \[DataW-1:0\] (\w+Mask) = ([^;]+);", csr):
        masks[name] = sv_eval(value, env)
    block = sv_block(csr, "end else if (write_stored) begin")
    written = {}
    for name, flop, mask in re.findall(r"Reg(\w+):\s*(\w+) <= strobed\(\w+, apb_req_i\.pwdata, apb_req_i\.pstrb,"
                                        r"\s*([^;]+)\);", block):
        value = masks[mask] if mask in masks else sv_eval(mask, env)
        written[flop] = snake(name)
        rtl["registers"][snake(name)].update(access="RW", mask=value, flop=flop)
    for name in re.findall(r"write_access && \(word == Reg(\w+)\)", csr):
        rtl["registers"][snake(name)]["access"] = "W1C" if name == "Status" else "RO/WC"
    for name in re.findall(r"read_access && \(word == Reg(\w+)\)", csr):
        rtl["registers"][snake(name)]["access"] = "RC"

    # Read mux
    block = sv_block(csr, "// READ MUX", r"\bdefault:")
    items = re.split(r"\n\s*Reg(\w+):", block)
    for name, body in zip(items[1::2], items[2::2]):
        register = rtl["registers"][snake(name)]
        register["slices"] = []
        register.setdefault("sources", [])
        for bits, source in re.findall(r"read_data(?:\[([^\]]+)\])?\s*=\s*([^;]+);", body):
            register["sources"] += re.findall(r"\b(\w+_[qi]|IdValue|BuildValue|next_seq|queue_level|push_cause)\b",
                                              source)
            if bits:
                register["slices"].append(sv_range(bits, env))
            elif source.strip() in written:
                register["read_flop"] = source.strip()
            elif source.strip() not in ("IdValue", "BuildValue"):
                problems.append(f"pra_csr: read of {name} from '{source.strip()}' not understood")

    # Reset values
    flops = reset_flops(csr)
    for name, register in rtl["registers"].items():
        sources = register.get("sources", [])
        if "IdValue" in sources:
            register["reset"] = sv_eval(re.search(r"IdValue = ([^;]+);", csr).group(1), env)
        elif "BuildValue" in sources:
            register["reset"] = "build"
        elif sources and all(source.endswith("_i") for source in sources):
            register["reset"] = "input"
        elif register["access"] == "RC":
            register["reset"] = None  # no storage, a read makes a push
        else:
            cleared = []
            for source in sources:
                module, flop = OUTSIDE_FLOPS.get(source, (None, source))
                cleared.append(flop in (reset_flops(rtl_text(module)) if module else flops))
            register["reset"] = 0 if sources and all(cleared) else "unknown"

    # BUILD layout from its concatenation, MSB first
    concat = re.search(r"BuildValue = \{(.*?)\};", csr, re.S).group(1)
    lsb = 32
    for part in [item.strip() for item in concat.split(",")]:
        match = re.fullmatch(r"(\d+)'(?:d0|\((?:Cfg\.(\w+))\))|Cfg\.(variant)", part)
        if not match:
            problems.append(f"pra_csr: BUILD part '{part}' not understood")
            continue
        width = int(match.group(1)) if match.group(1) else 1
        lsb -= width
        field = match.group(2) or match.group(3)
        if field:
            rtl["build"][field] = (lsb, width)

    # Cause codes
    for path in ("pra_job_check.sv", "pra_csr.sv", "pra_dma_pkg.sv"):
        for name, code in re.findall(r"localparam logic \[CauseW-1:0\] Cause(\w+) = 4'd(\d+);", rtl_text(path)):
            full = "CAUSE_" + snake(name)
            rtl["causes"][RTL_ALIASES.get(full, snake(name))] = int(code)

    # Job fields of the staging registers and of the descriptor words
    staged = re.findall(r"staged_job\.(\w+) = (?:\w+'\()?(\w+_q)(?:\[([^\]]+)\])?\)?;", csr)
    rtl["staged"] = slice_fields(staged, env, {"alpha_q": "AlphaW", "n0_q": "N0W", "gain_q": "GainW"}, problems,
                                 "pra_csr")
    qam = re.search(r"qam_code\[j\] = qam_q\[(\w+)\*j\+:(\w+)\];", csr)
    rtl["qam"] = (sv_eval(qam.group(1), env), sv_eval(qam.group(2), env)) if qam else None
    fetch = rtl_text("pra_dma_fetch.sv")
    words = re.findall(r"assign (\w+) = word32\(desc_beat_i, (\d+)\);", fetch)
    rtl["desc_fields"] = slice_fields(re.findall(r"desc\.job\.(\w+) = (?:\w+'\()?(dim|search)\[([^\]]+)\]\)?;",
                                                 fetch), env, {}, problems, "pra_dma_fetch")
    rtl["desc_words"] = {name: int(offset) for name, offset in words}
    for name, offset in re.findall(r"desc\.(?:job\.)?(\w+) = (?:\w+'\()?word(?:32|64)\(desc_beat_i, (\d+)\)", fetch):
        rtl["desc_words"][name] = int(offset)

    # Descriptor status word
    write = rtl_text("pra_dma_write.sv")
    env = sv_params(write, dict(env))
    word_fields = {"cause": "CAUSE", "status_bus_error": "BUS_ERROR", "ok_count_q": "RECORDS", "seq": "SEQ",
                   "1'b1": "DONE"}
    rtl["status_word"] = {}
    for bits, source in re.findall(r"status_word\[([^\]]+)\] = ([^;]+);", write):
        key = next((name for name in word_fields if re.search(r"(^|\.)" + re.escape(name) + r"(\[|$)", source)), None)
        if key is None:
            problems.append(f"pra_dma_write: status word source '{source}' not understood")
            continue
        rtl["status_word"][word_fields[key]] = sv_range(bits, env)

    # Configurations behind the BUILD values
    full = dict(re.findall(r"(\w+): (\w+)", re.search(r"FullCfg = '\{(.*?)\};", pkg, re.S).group(1)))
    variants = {"VariantInline": 0, "VariantLookaside": 1}
    rtl["configs"] = {}
    for name, variant, max_rx, engines in (("inline", "VariantInline", None, None),) + tuple(
            re.findall(r"(\w+)Cfg = derive_cfg\(FullCfg, (\w+), (\d+), (\d+)\);", pkg)):
        config = {key: variants.get(value, value) for key, value in full.items()}
        config.update(variant=variants[variant])
        if max_rx:
            config.update(max_rx=max_rx, num_engines=engines)
        rtl["configs"][{"FullLookaside": "lookaside"}.get(name, name)] = {key: int(value) for key, value in
                                                                        config.items()}
    return rtl


def compare_rtl(registers, extra, descriptor, rtl, problems):
    by_name = {register.name: register for register in registers}
    status = {name: lsb for name, lsb, _ in by_name["STATUS"].fields} if "STATUS" in by_name else {}
    for name in sorted(set(by_name) ^ set(rtl["registers"])):
        problems.append(f"{name}: in the {'note' if name in by_name else 'RTL'} only")
    for name, register in by_name.items():
        hardware = rtl["registers"].get(name)
        if not hardware:
            continue
        if hardware["offset"] != register.offset:
            problems.append(f"{name}: offset {register.offset:#05x} in the note, {hardware['offset']:#05x} in pra_csr")
        if hardware["access"] != register.access:
            problems.append(f"{name}: access {register.access} in the note, {hardware['access']} in pra_csr")
        input_reset = name in INPUT_RESETS and hardware["reset"] == "input"
        if hardware["reset"] is not None and hardware["reset"] != register.reset and not input_reset:
            problems.append(f"{name}: reset {register.reset} in the note, {hardware['reset']} in pra_csr")
        if "mask" in hardware:
            stored = register.mask()
            for field_name, lsb, width in register.fields:
                if (name, field_name) in NO_STORAGE_FIELDS:
                    stored &= ~(((1 << width) - 1) << lsb)
            if hardware["mask"] != stored:
                problems.append(f"{name}: stored fields {stored:#010x} in the note, writable bits "
                                f"{hardware['mask']:#010x} in pra_csr")
            if hardware.get("read_flop") != hardware["flop"]:
                problems.append(f"{name}: pra_csr reads {hardware.get('read_flop')} and writes {hardware['flop']}")
        elif hardware.get("slices"):
            # One slice can carry several fields of the note (the status bits)
            rtl_bits = sorted(hardware["slices"])
            note_bits = sorted((lsb, width) for _, lsb, width in register.fields)
            rtl_mask = sum(((1 << width) - 1) << lsb for lsb, width in rtl_bits)
            if rtl_mask != register.mask() or (len(rtl_bits) > 1 and rtl_bits != note_bits):
                problems.append(f"{name}: fields at {note_bits} in the note, read at {rtl_bits} in pra_csr")
        elif name == "BUILD":
            fields = {field_name.lower(): (lsb, width) for field_name, lsb, width in register.fields}
            hardware_fields = {{"num_engines": "engines"}.get(key, key): value for key, value in rtl["build"].items()}
            if fields != hardware_fields:
                problems.append(f"BUILD: fields {fields} in the note, {hardware_fields} in pra_csr")
            for variant, value in extra["build"].items():
                config = rtl["configs"].get(variant)
                if config is None:
                    problems.append(f"BUILD: no {variant} configuration in pra_pkg")
                    continue
                built = sum(config[key] << lsb for key, (lsb, _) in rtl["build"].items())
                if built != value:
                    problems.append(f"BUILD: {value:#010x} in the note for the {variant} build, {built:#010x} from "
                                    "pra_pkg")
        elif not hardware.get("sources"):
            problems.append(f"{name}: no read of it found in pra_csr")
        elif hardware["sources"] == ["count_q"]:
            if [(lsb, width) for _, lsb, width in register.fields] != [(0, rtl["data_width"])]:
                problems.append(f"{name}: counter fields {register.fields} in the note, a full word in pra_csr")
        elif name != "ID":
            problems.append(f"{name}: read of {hardware['sources']} in pra_csr not compared")
    if status != rtl["status"]:
        problems.append(f"STATUS: bits {status} in the note, {rtl['status']} in pra_csr")
    if extra["causes"] != rtl["causes"]:
        problems.append(f"cause codes {extra['causes']} in the note, {rtl['causes']} in the RTL")

    # Job fields as the staging registers and the descriptor words place them
    job_fields = {}
    for register_name, flop in (("JOB_DIM", "dim_q"), ("JOB_SEARCH", "search_q"), ("JOB_ALPHA", "alpha_q"),
                                ("JOB_N0", "n0_q"), ("JOB_GAIN", "gain_q")):
        for field_name, lsb, width in by_name.get(register_name, Register(0, "", "", 0)).fields:
            job_fields[field_name] = (flop, lsb, width)
    if rtl["staged"] != job_fields:
        problems.append(f"job fields {job_fields} in the note, {rtl['staged']} in pra_csr")
    qam = by_name["JOB_QAM"].fields if "JOB_QAM" in by_name else []
    if len(qam) < 2 or rtl["qam"] != (qam[1][1] - qam[0][1], qam[0][2]):
        problems.append(f"JOB_QAM: step and width {rtl['qam']} in pra_csr differ from the note")
    flops = {"dim": "dim_q", "search": "search_q"}
    desc_fields = {name: (flops[source], lsb, width) for name, (source, lsb, width) in rtl["desc_fields"].items()}
    expected = {name: value for name, value in job_fields.items() if value[0] in flops.values()}
    if desc_fields != expected:
        problems.append(f"descriptor job words {desc_fields} in pra_dma_fetch, {expected} in the note")
    offsets, status_word = descriptor
    words = {"JOB_DIM": "dim", "JOB_SEARCH": "search", "JOB_QAM": "qam", "JOB_ALPHA": "alpha", "JOB_N0": "n0",
             "JOB_GAIN": "gain", "H_ADDR": "h_addr", "Y_ADDR": "y_addr", "LLR_ADDR": "llr_addr",
             "STATUS_ADDR": "status_addr"}
    for field, offset in offsets.items():
        if rtl["desc_words"].get(words.get(field)) != offset:
            problems.append(f"descriptor {field}: byte {offset} in the interface note, "
                            f"{rtl['desc_words'].get(words.get(field))} in pra_dma_fetch")
    if status_word != rtl["status_word"]:
        problems.append(f"status word {status_word} in the interface note, {rtl['status_word']} in pra_dma_write")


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
    try:
        rtl = parse_rtl(problems)
    except (AttributeError, KeyError, ValueError, IndexError) as error:
        problems.append(f"RTL not understood: {error!r}")
        rtl = None
    if rtl and registers:
        compare_rtl(registers, extra, descriptor, rtl, problems)
    return registers, extra, macros, rtl


def main():
    parser = argparse.ArgumentParser(description="Register map of the registers note against pra_regs.h.")
    parser.add_argument("--write", action="store_true", help=f"write {os.path.relpath(TABLE, REPO)}")
    args = parser.parse_args()
    problems = []
    registers, extra, _, _ = load(problems)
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
