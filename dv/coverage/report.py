#!/usr/bin/env python3
import argparse
import collections
import glob
import os
import re
import subprocess
import sys

POINT = re.compile(r"^C '(.*)' (\d+)$")
COVER_MODULE = re.compile(r"^\s*module\s+pra_cover_(\w+)")
COVER_LABEL = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property\b")


def fail(message):
    print(f"coverage: ERROR: {message}")
    sys.exit(1)


def run(command):
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        fail(f"{' '.join(command)} failed:\n{result.stdout}{result.stderr}")


def read_exclusions(path):
    excluded = {}
    silent_files = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            match = re.match(r"^(rtl/\S+\.sv)(?::(\d+))?\s+(\S.*)$", text)
            if not match:
                fail(f"{path}:{number}: expected 'file:line reason' or 'file reason', found {text!r}")
            source = match.group(1)
            if not os.path.isfile(source):
                fail(f"{path}:{number}: {source} is missing")
            if match.group(2) is None:
                silent_files[source] = match.group(3)
                continue
            line_number = int(match.group(2))
            with open(source) as rtl:
                lines = rtl.read().splitlines()
            if line_number > len(lines):
                fail(f"{path}:{number}: {source} has no line {line_number}")
            excluded[(source, line_number)] = lines[line_number - 1].strip()
    return excluded, silent_files


def read_cover_labels(paths):
    expected = set()
    for path in paths:
        build = None
        with open(path) as handle:
            for line in handle:
                match = COVER_MODULE.match(line)
                if match:
                    build = match.group(1)
                match = COVER_LABEL.match(line)
                if match:
                    if build is None:
                        fail(f"{path}: cover point {match.group(1)} outside a pra_cover_ module")
                    expected.add(f"{build}.{match.group(1)}")
        if build is None:
            fail(f"{path}: no pra_cover_ module")
    if not expected:
        fail("no cover points in " + " ".join(paths))
    return expected


def line_numbers(spec):
    numbers = set()
    for part in spec.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        numbers.update(range(int(low), int(high or low) + 1))
    return numbers


def check_points(path):
    with open(path) as handle:
        header = handle.readline().strip()
        if header != "# SystemC::Coverage-3":
            fail(f"{path}: unknown header {header!r}")
        for number, line in enumerate(handle, 2):
            if not POINT.match(line.rstrip("\n")):
                fail(f"{path}:{number}: cannot parse {line.strip()!r}")


def read_points(path, root):
    points = []
    with open(path) as handle:
        header = handle.readline().strip()
        if header != "# SystemC::Coverage-3":
            fail(f"{path}: unknown header {header!r}")
        for number, line in enumerate(handle, 2):
            match = POINT.match(line.rstrip("\n"))
            if not match:
                fail(f"{path}:{number}: cannot parse {line.strip()!r}")
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            for key in ("f", "l", "t"):
                if key not in fields:
                    fail(f"{path}:{number}: point without {key}")
            fields["f"] = os.path.relpath(os.path.abspath(fields["f"]), root)
            points.append((fields, int(match.group(2))))
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--expect", nargs="+", required=True)
    parser.add_argument("--covers", nargs="+", default=sorted(glob.glob("dv/coverage/pra_cover_*.sv")))
    args = parser.parse_args()
    root = os.getcwd()

    # INPUTS
    excluded, silent_files = read_exclusions(args.exclusions)
    expected_covers = read_cover_labels(args.covers)
    known = set()
    if os.path.isfile("dv/known_failures.txt"):
        with open("dv/known_failures.txt") as handle:
            known = {line.split("#", 1)[0].strip() for line in handle} - {""}
    files = []
    for name in args.expect:
        path = os.path.join(args.data, name + ".dat")
        if os.path.isfile(path) and os.path.getsize(path) > 0:
            files.append(path)
        elif name in known:
            print(f"coverage: no data from {name}, listed in dv/known_failures.txt")
        else:
            fail(f"no coverage data from {name} ({path})")

    # MERGE
    # verilator_coverage skips a line that it cannot parse, so every input is
    # checked here first.
    for path in files:
        check_points(path)
    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "merged.dat")
    run(["verilator_coverage", "--write", merged] + files)
    run(["verilator_coverage", "--write-info", os.path.join(args.out, "merged.info"), merged])
    run(["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"), "--annotate-min", "1", merged])
    points = read_points(merged, root)

    # LINES AND BRANCHES PER RTL FILE
    # Instances of one module are merged, so a line counts once per file.
    lines = collections.defaultdict(lambda: collections.defaultdict(int))
    branches = collections.defaultdict(lambda: collections.defaultdict(int))
    covers = collections.defaultdict(int)
    instrumented = set()
    for fields, count in points:
        source = fields["f"]
        if fields["t"] == "user":
            if os.path.dirname(source) == "dv/coverage":
                hier = fields.get("h", "")
                name = hier[hier.find("u_pra_cover_") + len("u_pra_cover_"):] if "u_pra_cover_" in hier else hier
                if "*" in name:
                    fail(f"cover point {name} merges the instances of a generate loop")
                covers[name] += count
            continue
        if fields["t"] not in ("line", "branch") or not source.startswith("rtl/"):
            continue
        if fields["t"] == "line":
            instrumented.add(source)
        if (source, int(fields["l"])) in excluded:
            continue
        kind = fields.get("o", "")
        if fields["t"] == "line":
            for number in line_numbers(fields.get("S", fields["l"])):
                lines[source][number] += count
        if fields["t"] == "branch" or kind == "case":
            branches[source][(fields["l"], fields.get("n", ""), kind)] += count

    if not lines:
        fail("no RTL line points in the merged data")

    print(f"{'file':36s} {'lines':>15s} {'branches':>15s}")
    totals = [0, 0, 0, 0]
    for source in sorted(lines):
        line_hit = sum(1 for count in lines[source].values() if count)
        line_all = len(lines[source])
        branch_hit = sum(1 for count in branches[source].values() if count)
        branch_all = len(branches[source])
        totals = [a + b for a, b in zip(totals, (line_hit, line_all, branch_hit, branch_all))]
        print(f"{source:36s} {line_hit:5d}/{line_all:5d} {percent(line_hit, line_all):5.1f}% "
              f"{branch_hit:5d}/{branch_all:5d} {percent(branch_hit, branch_all):5.1f}%")
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    print(f"{'total':36s} {totals[0]:5d}/{totals[1]:5d} {line_total:5.1f}% "
          f"{totals[2]:5d}/{totals[3]:5d} {branch_total:5.1f}%")
    print(f"exclusions: {len(excluded)} lines, {len(silent_files)} files")
    for (source, number), text in sorted(excluded.items()):
        print(f"  {source}:{number}: {text}")
    for source, reason in sorted(silent_files.items()):
        print(f"  {source}: {reason}")

    # RTL FILES WITHOUT LINE POINTS
    # A file that no coverage build compiles has no points at all, so it is
    # found by name here rather than by the totals.
    stale = sorted(set(silent_files) & instrumented)
    if stale:
        fail(f"{args.exclusions} lists {' '.join(stale)} as without line points, but the data has some")
    unlisted = sorted(set(glob.glob("rtl/*.sv")) - instrumented - set(silent_files))

    # COVER POINTS
    if not covers:
        fail("no cover points in the merged data")
    unknown = sorted(set(covers) - expected_covers)
    if unknown:
        fail(f"cover points in the data but not in {' '.join(args.covers)}: {' '.join(unknown)}")
    absent = sorted(expected_covers - set(covers))
    print()
    print(f"{'cover point':48s} {'hits':>10s}")
    for name in sorted(expected_covers):
        print(f"{name:48s} {covers[name] if name in covers else 'no data':>10}")
    missed = sorted(name for name in expected_covers if covers.get(name, 0) == 0)

    # VERDICT
    print()
    checks = [
        (f"line coverage {line_total:.1f}% against {args.target:g}%", line_total >= args.target),
        (f"branch coverage {branch_total:.1f}% against {args.target:g}%", branch_total >= args.target),
        (f"cover points {len(expected_covers) - len(missed)} of {len(expected_covers)} hit", not missed),
        (f"{len(unlisted)} RTL files without line points or a listed reason", not unlisted),
    ]
    for text, ok in checks:
        print(f"{text}: {'PASS' if ok else 'MISS'}")
    for name in missed:
        print(f"  not hit: {name}{' (no data)' if name in absent else ''}")
    for source in unlisted:
        print(f"  no line points: {source}")
    misses = sum(1 for _, ok in checks if not ok)
    if misses:
        print(f"coverage: FAIL, {misses} of {len(checks)} targets missed")
        return 1
    print("coverage: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
