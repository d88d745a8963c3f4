#!/usr/bin/env python3
import argparse
import gzip
import json
import os
import re
import subprocess
import sys

MODULE_RE = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
CELL_RE = re.compile(r"^  (\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")
PORT_RE = re.compile(r"^  (input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|[A-Za-z_][\w$]*)\s*;")


class StitchError(Exception):
    pass


def bare(name):
    return name[1:] if name.startswith("\\") else name


def escaped(name):
    return "\\" + name + " "


# RUN FOLDERS


class Run:
    def __init__(self, module, top, nick, root):
        self.module = module
        self.top = top
        self.nick = nick
        self.root = root
        base = os.path.join(root, "results", "asap7", nick, "base")
        self.netlist = os.path.join(base, "1_2_yosys.v")
        self.rtlil = os.path.join(base, "1_1_yosys_canonicalize.rtlil")
        self.clock = os.path.join(base, "clock_period.txt")
        self.stat = os.path.join(root, "reports", "asap7", nick, "base", "synth_stat.txt")
        self.snapshot = os.path.join(root, "src", nick)
        self.modules = {}  # module name -> list of (cell type, instance)
        self.ports = {}  # port name -> (direction, width) of the top module
        self.boxes = {}  # black box cell type -> (direction, width) by port
        self.children = {}  # black box cell type -> Run
        self.instances = 0
        self.params = []


class Omitted(Run):
    # A block left out on purpose keeps only its ports, so paths through it
    # are not timed
    def __init__(self, module, ports):
        super().__init__(module, f"{module}_omitted", f"{module}_omitted", "left out")
        self.modules = {self.top: []}
        self.ports = dict(ports)


def find_run(module, top, nick, roots):
    for root in roots:
        run = Run(module, top, nick, root)
        if os.path.isfile(run.netlist):
            for path in (run.rtlil, run.stat):
                if not os.path.isfile(path):
                    raise StitchError(f"{nick}: {path} is missing")
            return run
    raise StitchError(f"{nick}: no 1_2_yosys.v in {' '.join(roots)}")


def library_cells(libs):
    cells = set()
    pattern = re.compile(rb"^\s*cell\s*\(\s*\"?([\w]+)\"?\s*\)")
    for lib in libs:
        opener = gzip.open if lib.endswith(".gz") else open
        with opener(lib, "rb") as handle:
            for line in handle:
                match = pattern.match(line)
                if match:
                    cells.add(match.group(1).decode())
    return cells


# NETLIST PARSING


def read_netlist(run, lib_cells):
    module = None
    with open(run.netlist) as handle:
        for line in handle:
            if line.startswith("module"):
                match = MODULE_RE.match(line)
                module = bare(match.group(1))
                run.modules[module] = []
                continue
            if line.startswith(("  input", "  output", "  inout")):
                match = PORT_RE.match(line)
                if match and module == run.top:
                    width = 1
                    if match.group(2) is not None:
                        width = abs(int(match.group(2)) - int(match.group(3))) + 1
                    run.ports[bare(match.group(4))] = (match.group(1), width)
                continue
            if line.startswith("  ") and line.endswith("(\n") and line[2] not in " .(":
                match = CELL_RE.match(line)
                if match:
                    cell = bare(match.group(1))
                    if cell not in lib_cells:
                        run.modules[module].append((cell, bare(match.group(2))))
    if run.top not in run.modules:
        raise StitchError(f"{run.nick}: top module {run.top} not in {run.netlist}")
    for module, cells in run.modules.items():
        for cell, _ in cells:
            if cell not in run.modules:
                run.boxes.setdefault(cell, None)


def read_boxes(run):
    # The emptied modules keep their ports in the elaborated RTLIL
    wanted = set(run.boxes)
    current = None
    blackbox = False
    with open(run.rtlil) as handle:
        for line in handle:
            if line.startswith("attribute \\blackbox"):
                blackbox = True
            elif line.startswith("module "):
                name = bare(line.split()[1])
                current = name if blackbox and name in wanted else None
                if current:
                    run.boxes[current] = {}
                blackbox = False
            elif line.startswith("attribute"):
                continue
            elif current and line.startswith("  wire "):
                words = line.split()
                width = int(words[words.index("width") + 1]) if "width" in words else 1
                for direction in ("input", "output", "inout"):
                    if direction in words:
                        run.boxes[current][bare(words[-1])] = (direction, width)
            elif line.startswith("end"):
                current = None
    missing = [box for box, ports in run.boxes.items() if ports is None]
    if missing:
        raise StitchError(f"{run.nick}: no black box declaration for {', '.join(missing)}")


def box_module(cell):
    return cell.split("$", 1)[0]


def box_path(cell):
    return cell.split("$", 1)[1] if "$" in cell else None


# HIERARCHY


def build(module, config, roots, lib_cells, runs, omit, parent_snapshot=None):
    reduced = config == "reduced"
    if reduced and parent_snapshot is not None:
        wrapper = os.path.join(parent_snapshot, "syn", "wrappers", f"{module}_reduced.sv")
        reduced = os.path.isfile(wrapper)
    top = f"{module}_reduced" if reduced else module
    nick = f"{module}_{'reduced' if reduced else 'full'}"
    if module in runs:
        if runs[module].nick != nick:
            raise StitchError(f"{module} is needed as {runs[module].nick} and as {nick}")
        return runs[module]
    run = find_run(module, top, nick, roots)
    runs[module] = run
    read_netlist(run, lib_cells)
    read_boxes(run)
    for cell, ports in run.boxes.items():
        module = box_module(cell)
        if module in omit:
            runs.setdefault(module, Omitted(module, ports))
            run.children[cell] = runs[module]
        else:
            run.children[cell] = build(module, config, roots, lib_cells, runs, omit, run.snapshot)
    return run


def count_instances(run, count):
    run.instances += count
    for cells in run.modules.values():
        for cell, _ in cells:
            if cell in run.children:
                count_instances(run.children[cell], count)


def boundaries(run, prefix, module, result):
    for cell, instance in run.modules[module]:
        path = prefix + instance
        if cell in run.children:
            child = run.children[cell]
            result.append((path, child.module, cell))
            boundaries(child, path + "/", child.top, result)
        else:
            boundaries(run, path + "/", cell, result)


# CHECKS


def check_ports(run):
    errors = []
    for cell, ports in run.boxes.items():
        child = run.children[cell]
        for name in sorted(set(ports) | set(child.ports)):
            want = ports.get(name)
            have = child.ports.get(name)
            if want != have:
                errors.append(f"{run.nick}: {cell} port {name} is {want} in the parent and {have} in {child.nick}")
    return errors


def header_params(source, module):
    match = re.search(r"\bmodule\s+" + re.escape(module) + r"\b\s*(?:import[^;]*;\s*)?#\s*\(", source)
    if not match:
        return []
    depth = 1
    position = match.end()
    start = position
    while depth:
        character = source[position]
        depth += {"(": 1, ")": -1}.get(character, 0)
        position += 1
    header = re.sub(r"//[^\n]*|/\*.*?\*/", "", source[start:position - 1], flags=re.S)
    names = []
    depth = 0
    item = ""
    for character in header + ",":
        if character in "([{":
            depth += 1
        elif character in ")]}":
            depth -= 1
        if character == "," and depth == 0:
            left = item.split("=", 1)[0].split()
            if left:
                names.append((left[-1], "type" in left))
            item = ""
        else:
            item += character
    return names


def snapshot_files(run):
    filelist = os.path.join(run.snapshot, "rtl", run.filelist)
    with open(filelist) as handle:
        files = [os.path.join(run.snapshot, line.strip()) for line in handle if line.strip()]
    for folder in ("wrappers", "asap7"):
        path = os.path.join(run.snapshot, "syn", folder)
        if os.path.isdir(path):
            files += sorted(os.path.join(path, name) for name in os.listdir(path) if name.endswith(".sv"))
    return files


def module_source(run, module):
    for path in snapshot_files(run):
        with open(path) as handle:
            text = handle.read()
        if re.search(r"\bmodule\s+" + re.escape(module) + r"\b", text):
            return text
    raise StitchError(f"{run.nick}: module {module} not found in {run.snapshot}")


def slang_values(slang, run, scopes):
    output = os.path.join(run.work, f"{run.nick}.params.json")
    command = [slang, "-q", "--top", run.top, "-D", "PRA_ASAP7_MACROS", "--ignore-unknown-modules",
               "--ast-json", output]
    for scope in scopes:
        command += ["--ast-json-scope", scope]
    command += snapshot_files(run)
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise StitchError(f"{run.nick}: slang failed\n{result.stderr[-2000:]}")
    with open(output) as handle:
        text = handle.read().strip()
    symbols = json.loads("[" + text + "]") if not text.startswith("[") else json.loads(text)
    if len(symbols) != len(scopes):
        raise StitchError(f"{run.nick}: slang returned {len(symbols)} of {len(scopes)} parameters")
    values = {}
    for scope, symbol in zip(scopes, symbols):
        name = symbol.rsplit(".", 1)[-1] if isinstance(symbol, str) else symbol.get("name")
        if name != scope.rsplit(".", 1)[-1]:
            raise StitchError(f"{run.nick}: slang returned {name} for {scope}")
        if isinstance(symbol, str) or symbol.get("kind") == "TypeParameter":
            values[scope] = None
        elif "value" in symbol:
            values[scope] = symbol["value"]
        else:
            raise StitchError(f"{run.nick}: no value for {scope}")
    return values


def wrapper_instance(run):
    source = module_source(run, run.top)
    match = re.search(r"\b" + re.escape(run.module) + r"\b\s*(?:#\s*\((?:[^()]|\([^()]*\))*\))?\s*(\w+)\s*\(", source)
    if not match:
        raise StitchError(f"{run.nick}: no instance of {run.module} in {run.top}")
    return f"{run.top}.{match.group(1)}"


def check_params(run, slang):
    # Values are read from the parent's elaboration and from the child's own
    # run. Type parameters are covered by the port widths only.
    records = []
    if not run.boxes:
        return records
    scopes = []
    plan = []
    for cell in sorted(run.boxes):
        child = run.children[cell]
        if isinstance(child, Omitted):
            records.append((cell, child.nick, [], []))
            continue
        names = header_params(module_source(child, child.module), child.module)
        reference = child.top if child.top == child.module else wrapper_instance(child)
        path = box_path(cell)
        if path is None:
            raise StitchError(f"{run.nick}: black box {cell} has no instance path")
        plan.append((cell, child, names, path, reference))
        scopes += [f"{path}.{name}" for name, _ in names]
    parent_values = slang_values(slang, run, scopes) if scopes else {}
    child_values = {}
    for child in {child.nick: child for _, child, _, _, _ in plan}.values():
        child_scopes = sorted({f"{reference}.{name}" for _, other, names, _, reference in plan
                               if other is child for name, _ in names})
        if child_scopes:
            child_values.update(slang_values(slang, child, child_scopes))
    for cell, child, names, path, reference in plan:
        differ = []
        types = []
        for name, is_type in names:
            if is_type or parent_values[f"{path}.{name}"] is None:
                types.append(name)
            elif parent_values[f"{path}.{name}"] != child_values[f"{reference}.{name}"]:
                differ.append(name)
        records.append((cell, child.nick, differ, types))
    return records


# PROVENANCE


def git(folder, *args):
    result = subprocess.run(["git", "-C", folder] + list(args), capture_output=True, text=True)
    return result.stdout if result.returncode == 0 else None


def run_commit(run):
    if isinstance(run, Omitted):
        return "-"
    tree = os.path.dirname(os.path.dirname(os.path.abspath(run.root)))
    if git(tree, "rev-parse", "--git-dir") is None:
        return "unknown (no repository)"
    stamp = run.snapshot + ".stamp"
    started = os.path.getmtime(stamp) if os.path.isfile(stamp) else os.path.getmtime(run.netlist)
    files = []
    for folder in ("rtl", "syn/wrappers", "syn/asap7"):
        base = os.path.join(run.snapshot, folder)
        for name in sorted(os.listdir(base)) if os.path.isdir(base) else []:
            files.append((f"{folder}/{name}", os.path.join(base, name)))
    hashes = subprocess.run(["git", "hash-object", "--stdin-paths"], input="\n".join(p for _, p in files),
                            capture_output=True, text=True, check=True).stdout.split()
    snapshot = dict(zip((name for name, _ in files), hashes))
    log = git(tree, "log", "--format=%H %ct", "-n", "400", "HEAD") or ""
    later = None
    for line in log.split("\n"):
        if not line:
            continue
        commit, stamp_time = line.split()
        listing = git(tree, "ls-tree", "-r", commit, "rtl", "syn/wrappers", "syn/asap7") or ""
        committed = {}
        for entry in listing.split("\n"):
            if entry:
                meta, name = entry.split("\t")
                committed[name] = meta.split()[2]
        if committed == snapshot:
            if int(stamp_time) <= started:
                return commit[:7]
            later = commit[:7]
    return f"{later} (committed after the run started)" if later else "uncommitted RTL"


def abc_period(run):
    if isinstance(run, Omitted):
        return "-"
    with open(run.clock) as handle:
        value = handle.read().strip()
    return value or "none"


def read_stat(run):
    if isinstance(run, Omitted):
        return 0, 0.0
    with open(run.stat) as handle:
        text = handle.read()
    area = re.search(r"Chip area for top module '\\?" + re.escape(run.top) + r"': ([\d.]+)", text) or \
        re.search(r"Chip area for module '\\?" + re.escape(run.top) + r"': ([\d.]+)", text)
    if not area:
        raise StitchError(f"{run.nick}: no chip area in {run.stat}")
    if "=== design hierarchy ===" in text:
        section = text.split("=== design hierarchy ===", 1)[1]
    else:
        section = text.split(f"=== {run.top} ===", 1)[1]
    cells = re.search(r"^\s+(\d+)\s+\S+\s+cells$", section, re.M)
    if not cells:
        raise StitchError(f"{run.nick}: no cell count in {run.stat}")
    boxes = sum(len([c for c, _ in cells_of if c in run.boxes]) for cells_of in run.modules.values())
    return int(cells.group(1)) - boxes, float(area.group(1))


# REWRITE


def write_stub(run, output):
    with open(output, "w") as target:
        target.write(f"module {escaped(run.top)}({', '.join(escaped(name) for name in run.ports)});\n")
        for name, (direction, width) in run.ports.items():
            vector = f"[{width - 1}:0] " if width > 1 else ""
            target.write(f"  {direction} {vector}{escaped(name)};\n")
        target.write("endmodule\n")


def rewrite(run, names, output):
    if isinstance(run, Omitted):
        write_stub(run, output)
        return
    def rename(name):
        return names.get(name, f"{run.nick}.{name}" if name != run.top else name)

    with open(run.netlist) as source, open(output, "w") as target:
        for line in source:
            if line.startswith("module"):
                match = MODULE_RE.match(line)
                line = "module " + escaped(rename(bare(match.group(1)))) + line[match.end() - 1:]
            elif line.startswith("  ") and line.endswith("(\n") and line[2] not in " .(":
                match = CELL_RE.match(line)
                if match and (bare(match.group(1)) in run.modules or bare(match.group(1)) in names):
                    line = "  " + escaped(rename(bare(match.group(1)))) + " " + match.group(2) + " (\n"
            target.write(line)


def tcl_list(items):
    return " ".join("{" + item + "}" for item in items)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--config", default="full")
    parser.add_argument("--from", dest="roots", nargs="+", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--libs", nargs="+", required=True)
    parser.add_argument("--filelists", nargs="*", default=[])
    parser.add_argument("--slang", default="slang")
    parser.add_argument("--omit", nargs="*", default=[])
    args = parser.parse_args()

    filelists = dict(item.split("=", 1) for item in args.filelists)
    os.makedirs(os.path.join(args.work, "netlists"), exist_ok=True)
    lib_cells = library_cells(args.libs)
    runs = {}
    root = build(args.unit, args.config, [os.path.abspath(r) for r in args.roots], lib_cells, runs, set(args.omit))
    count_instances(root, 1)
    for run in runs.values():
        run.filelist = filelists.get(run.module, "pra_inline.f")
        run.work = args.work

    errors = []
    for run in runs.values():
        errors += check_ports(run)
    if errors:
        raise StitchError("port mismatch\n" + "\n".join(errors))

    report = [f"STITCH {root.top} ({args.config})", "", "RUNS",
              f"{'module':<24} {'run':<28} {'inst':>5} {'cells':>10} {'area':>11} {'abc':>5}  commit  folder"]
    total_cells = 0
    total_area = 0.0
    for run in sorted(runs.values(), key=lambda r: (r is not root, r.module)):
        cells, area = read_stat(run)
        total_cells += cells * run.instances
        total_area += area * run.instances
        report.append(f"{run.module:<24} {run.nick:<28} {run.instances:>5} {cells:>10} {area:>11.1f} "
                      f"{abc_period(run):>5}  {run_commit(run)}  {run.root}")
    report.append(f"TOTAL cells {total_cells} area {total_area:.1f}")
    report += ["", "PARAMETERS"]
    approximate = False
    for run in runs.values():
        groups = {}
        for cell, nick, differ, types in check_params(run, args.slang):
            state = "same" if not differ else "DIFFERENT " + " ".join(differ)
            if isinstance(run.children[cell], Omitted):
                state = "LEFT OUT, paths through it are not timed and its cells are not counted"
            approximate = approximate or bool(differ)
            groups.setdefault((box_module(cell), nick, state, " ".join(types)), []).append(cell)
        for (module, nick, state, types), cells in sorted(groups.items()):
            report.append(f"{run.nick}: {len(cells)} x {module} against {nick}: {state}"
                          + (f" (type parameters by port width: {types})" if types else ""))
            if state != "same":
                report += [f"    {cell}" for cell in cells]
    report.append("STITCH approximate" if approximate else "STITCH exact parameters")
    left_out = sorted(run.module for run in runs.values() if isinstance(run, Omitted))
    if left_out:
        report.append(f"STITCH partial, left out: {' '.join(left_out)}")

    names = {}
    for run in runs.values():
        for cell, child in run.children.items():
            names[cell] = child.top
    files = []
    for run in runs.values():
        output = os.path.join(args.work, "netlists", f"{run.nick}.v")
        rewrite(run, names, output)
        files.append(output)

    bounds = []
    boundaries(root, "", root.top, bounds)
    with open(os.path.join(args.work, "hierarchy.tcl"), "w") as handle:
        handle.write(f"set stitch_top {root.top}\n")
        handle.write(f"set stitch_cells {total_cells}\n")
        handle.write(f"set stitch_netlists [list {tcl_list(files)}]\n")
        handle.write("set stitch_blocks [list \\\n")
        for path, module, _ in bounds:
            handle.write(f"  [list {{{path}}} {module}] \\\n")
        handle.write("]\n")
    with open(os.path.join(args.work, "hierarchy.rpt"), "w") as handle:
        handle.write("\n".join(report) + "\n")
    print("\n".join(report))


if __name__ == "__main__":
    try:
        main()
    except StitchError as error:
        print(f"stitch: {error}", file=sys.stderr)
        sys.exit(1)
