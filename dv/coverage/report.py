#!/usr/bin/env python3
# Coverage report: RTL lines and branches by file, and the testbench cover points
import argparse
import glob
import os
import re
import subprocess
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

# Exit codes: 0 target met (or every miss listed as known), 1 target missed, 2 no report
MET, MISSED, BROKEN = 0, 1, 2


def broken(message):
    print(f"coverage: ERROR {message}")
    sys.exit(BROKEN)


def parse_key(key):
    fields = {}
    for part in key.split("\x01"):
        if "\x02" in part:
            name, value = part.split("\x02", 1)
            fields[name] = value
    return fields


# verilator_coverage skips a line it cannot read, so every count file is read here first
def check_counts(path):
    points = 0
    with open(path, errors="replace") as f:
        for number, text in enumerate(f, 1):
            text = text.rstrip("\n")
            if number == 1 and text != "# SystemC::Coverage-3":
                broken(f"{path}: not a Verilator coverage file")
            if not text or text.startswith("#"):
                continue
            if not re.match(r"^C '.*' \d+$", text):
                broken(f"unparsed line {number} in {path}: {text[:80]}")
            points += 1
    if not points:
        broken(f"{path} holds no counts")


def parse_lines(spec):
    lines = set()
    for item in spec.split(","):
        if not item:
            continue
        if "-" in item:
            first, last = item.split("-")
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(item))
    return lines


# A line range leaves out its lines and every branch that starts there; <line>:<branch>
# leaves out that one branch (if, else, cond_then, ...) and keeps the line. Each row
# quotes the text of every line it names, and a line that no longer holds its text
# fails the report, so that an edit cannot leave a row on a reachable line.
def read_exclusions(path):
    excluded = {}
    branches = set()
    with open(path) as f:
        for number, text in enumerate(f, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r'^(rtl/\S+\.sv)\s+(\d+)(?:-(\d+)|:(\w+))?\s+((?:"[^"]+"\s+)+)(\S.*)$', text)
            if not match:
                broken(f"{path}:{number}: not a file, line range, quoted line text and reason: {text}")
            source = match.group(1)
            first = int(match.group(2))
            last = int(match.group(3) or first)
            quoted = re.findall(r'"([^"]+)"', match.group(5))
            if last < first or len(quoted) != last - first + 1:
                broken(f"{path}:{number}: {len(quoted)} quoted texts for lines {first} to {last}")
            if not os.path.isfile(source):
                broken(f"{path}:{number}: no file {source}")
            lines = open(source).read().split("\n")
            for line, wanted in zip(range(first, last + 1), quoted):
                held = " ".join(lines[line - 1].split()) if 1 <= line <= len(lines) else ""
                if " ".join(wanted.split()) not in held:
                    broken(f"{path}:{number}: stale row, {source} line {line} does not hold \"{wanted}\" "
                           f"but \"{held}\"")
            if match.group(4):
                branches.add((source, first, match.group(4)))
                continue
            excluded.setdefault(source, set()).update(range(first, last + 1))
    return excluded, branches


def read_known(path):
    known = {}
    with open(path) as f:
        for number, text in enumerate(f, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            if len(parts) < 3 or parts[0] not in ("point", "target"):
                broken(f"{path}:{number}: expected 'point <name> <reason>' or 'target <lines|branches> <reason>'")
            known[(parts[0], parts[1])] = parts[2]
    return known


def shipped_files():
    files = set()
    pending = ["rtl/ahn.f"]
    while pending:
        listing = pending.pop()
        for text in open(listing):
            text = text.split("//")[0].strip()
            if text.startswith("-F") or text.startswith("-f"):
                pending.append(os.path.join(os.path.dirname(listing), text[2:].strip()))
            elif text.endswith(".sv"):
                files.add(os.path.normpath(os.path.join(os.path.dirname(listing), text)))
    return sorted(files)


def ranges(lines):
    out = []
    for line in sorted(lines):
        if out and out[-1][1] == line - 1:
            out[-1][1] = line
        else:
            out.append([line, line])
    return ", ".join(str(a) if a == b else f"{a}-{b}" for a, b in out)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--known", help="misses listed with a reason, which then do not fail")
    args = parser.parse_args()

    excluded, excluded_branches = read_exclusions(args.exclusions)

    folder = os.path.join(args.build, "coverage")
    run_list = os.path.join(args.build, "runs.list")
    if not os.path.isfile(run_list):
        broken(f"no run list {run_list}; run make test COVERAGE=1 first")

    # Counts of every run; a run that passed must have left them
    data = []
    without = []
    for run in open(run_list).read().split():
        dat = os.path.join(folder, run + ".dat")
        result = os.path.join(args.build, "runs", run)
        if os.path.isfile(dat):
            check_counts(dat)
            data.append(dat)
            continue
        status = open(result).read().split()[0] if os.path.isfile(result) else "NOTRUN"
        if status == "PASS":
            broken(f"run {run} passed but left no coverage counts (was it built with COVERAGE=1?)")
        without.append(run)
    if not data:
        broken("no coverage counts at all")

    merged = os.path.join(folder, "merged.dat")
    for command in (["verilator_coverage", "--write", merged] + data,
                    ["verilator_coverage", "--write-info", os.path.join(folder, "merged.info"), merged],
                    ["verilator_coverage", "--annotate", os.path.join(folder, "annotated"), merged]):
        status = subprocess.run(command, stdout=subprocess.DEVNULL, stderr=subprocess.PIPE, text=True)
        if status.returncode != 0:
            broken(f"{command[0]} {command[1]} failed: {status.stderr.strip()}")

    known = read_known(args.known) if args.known else {}

    # Points summed over instances and builds
    branch = {}
    line_count = {}
    points = {}
    for text in open(merged):
        if text.startswith("#") or not text.strip():
            continue
        match = re.match(r"^C '(.*)' (\d+)$", text.rstrip("\n"))
        if not match:
            broken(f"unparsed line in {merged}: {text.strip()[:80]}")
        fields = parse_key(match.group(1))
        count = int(match.group(2))
        kind = fields.get("t", "")
        source = fields.get("f", "")
        page = fields.get("page", "")
        if kind == "user" or page.startswith("v_covergroup"):
            name = fields.get("h", "")
            points[name] = points.get(name, 0) + count
            continue
        if kind not in ("line", "branch") or not source.startswith("rtl/"):
            continue
        skip = excluded.get(source, set())
        start = int(fields["l"])
        covered = parse_lines(fields.get("S", "")) - skip
        for line in covered:
            key = (source, line)
            line_count[key] = max(line_count.get(key, 0), count)
        if kind == "branch" and start not in skip and (source, start, fields.get("o", "")) not in excluded_branches:
            key = (source, start, fields.get("n", ""), fields.get("o", ""))
            branch[key] = branch.get(key, 0) + count

    # Sources that the builds read; a file read with no points holds only packages or checks
    compiled = set()
    for listing in glob.glob(os.path.join(args.build, "*", "V*__verFiles.dat")):
        compiled.update(re.findall(r'"(rtl/[^"]+\.sv)"', open(listing).read()))

    # Lines and branches by file
    print(f"coverage: {len(data)} runs with counts" +
          (f", {len(without)} without (failed or not run): {' '.join(without)}" if without else ""))
    print(f"{'file':<28} {'lines':>16} {'branches':>16}")
    totals = [0, 0, 0, 0]
    missed_report = []
    uncompiled = []
    for source in shipped_files():
        lines = [k for k in line_count if k[0] == source]
        lines_hit = [k for k in lines if line_count[k] > 0]
        branches = [k for k in branch if k[0] == source]
        branches_hit = [k for k in branches if branch[k] > 0]
        if not lines and not branches:
            if source in compiled and not re.search(r"\balways", open(source).read()):
                print(f"{source[4:]:<28} {'no points':>16}")
            elif source in compiled:
                print(f"{source[4:]:<28} {'no counts':>16}")
                uncompiled.append(source)
            else:
                print(f"{source[4:]:<28} {'never compiled':>16}")
                uncompiled.append(source)
            continue
        figures = (len(lines_hit), len(lines), len(branches_hit), len(branches))
        totals = [a + b for a, b in zip(totals, figures)]

        def cell(hit, total):
            return f"{hit}/{total} {100.0 * hit / total:5.1f}%" if total else "0/0"

        print(f"{source[4:]:<28} {cell(figures[0], figures[1]):>16} {cell(figures[2], figures[3]):>16}")
        missed_lines = {k[1] for k in lines if line_count[k] == 0}
        missed_branches = sorted({(k[1], k[3]) for k in branches if branch[k] == 0})
        if missed_lines or missed_branches:
            missed_report.append(f"{source}: lines {ranges(missed_lines) or 'none'}; branches " +
                                 (", ".join(f"{l} {o}" for l, o in missed_branches) or "none"))
    line_percent = 100.0 * totals[0] / totals[1] if totals[1] else 0.0
    branch_percent = 100.0 * totals[2] / totals[3] if totals[3] else 0.0
    print(f"{'total':<28} {totals[0]}/{totals[1]} {line_percent:5.1f}%  {totals[2]}/{totals[3]} {branch_percent:5.1f}%")
    with open(os.path.join(folder, "missed.txt"), "w") as f:
        f.write("\n".join(missed_report) + "\n")
    print(f"coverage: missed lines and branches by file in {os.path.join(folder, 'missed.txt')}, "
          f"annotated sources in {os.path.join(folder, 'annotated')}")

    # Cover points
    print(f"cover points: {len(points)}")
    for name in sorted(points):
        print(f"  {points[name]:>9} {name}")

    misses = []
    if totals[1] == 0 or line_percent < LINE_TARGET:
        misses.append(("target", "lines", f"line coverage {line_percent:.1f}% is below {LINE_TARGET:.0f}%"))
    if totals[3] == 0 or branch_percent < BRANCH_TARGET:
        misses.append(("target", "branches", f"branch coverage {branch_percent:.1f}% is below {BRANCH_TARGET:.0f}%"))
    if uncompiled:
        misses.append(("target", "files", f"files with logic and no counts: {' '.join(uncompiled)}"))
    if not points:
        if any(not run.startswith("unit.") for run in open(run_list).read().split()):
            broken("top-level runs left no cover point counts")
        misses.append(("target", "points", "no cover points in the counts, which come from unit runs only"))
    for name in sorted(points):
        if points[name] == 0:
            misses.append(("point", name, f"cover point {name} missed"))

    # A missed point is known when it is listed itself or when the points target is
    unknown = 0
    for kind, name, text in misses:
        listed = (kind, name) if (kind, name) in known else ("target", "points") if kind == "point" else None
        if listed in known:
            print(f"KNOWN {text}: {known[listed]}")
        else:
            print(f"MISS {text}")
            unknown += 1
    missed_names = {(kind, name) for kind, name, _ in misses}
    if any(kind == "point" for kind, _, _ in misses):
        missed_names.add(("target", "points"))
    for kind, name in sorted(set(known) - missed_names):
        if kind == "point" and name not in points:
            print(f"coverage: listed as known but not in the counts: {kind} {name}")
        else:
            print(f"coverage: listed as known but met now: {kind} {name}")
    print(f"coverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}% (target {LINE_TARGET:.0f}% each), "
          f"{sum(1 for n in points if points[n])} of {len(points)} cover points hit, "
          f"{len(misses)} misses, {len(misses) - unknown} of them listed as known")
    sys.exit(MISSED if unknown else MET)


if __name__ == "__main__":
    main()
