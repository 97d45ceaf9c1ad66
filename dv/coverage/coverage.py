#!/usr/bin/env python3
"""usage: coverage.py TEST_DIR OUT_DIR EXCLUSIONS KNOWN_ISSUES LIMIT COVER_SOURCE..."""

import collections
import os
import re
import subprocess
import sys

# arms of if, else if, case and ?:, in the names that Verilator gives them
BRANCH_KINDS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}
CODE_TYPES = {"line", "branch"}


def fail(message):
    print(f"coverage: {message}", file=sys.stderr)
    sys.exit(1)


def read_known(path):
    known = {}
    if os.path.exists(path):
        with open(path) as file:
            for line in file:
                if line.strip() and not line.lstrip().startswith("#"):
                    key, _, reason = line.strip().partition(" ")
                    known[key] = reason.strip()
    return known


def read_exclusions(path):
    exclusions = []
    with open(path) as file:
        for number, line in enumerate(file, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split(None, 2)
            if len(fields) < 3:
                fail(f"{path}:{number}: expected: file lines reason")
            name, lines, reason = fields
            match = re.fullmatch(r"(\d+)(?:-(\d+))?|\*", lines)
            if not match:
                fail(f"{path}:{number}: lines {lines} is not N, N-M or *")
            if lines == "*":
                first, last = 1, sys.maxsize
            else:
                first = int(match.group(1))
                last = int(match.group(2) or first)
            exclusions.append([f"{path}:{number}", name, first, last, reason, 0])
    return exclusions


def excluded(exclusions, name, line):
    for exclusion in exclusions:
        if exclusion[1] == name and exclusion[2] <= line <= exclusion[3]:
            exclusion[5] += 1
            return True
    return False


def span(text, line):
    """Source lines of a point, from its S field such as 12-13 or 3,5-6."""
    if not text:
        return [line]
    lines = []
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def read_points(path):
    points = []
    with open(path, encoding="latin-1") as file:
        for line in file:
            if not line.startswith("C '"):
                continue
            body, _, count = line.rstrip("\n").rpartition("' ")
            fields = {}
            for item in body[3:].split("\001"):
                if "\002" in item:
                    key, value = item.split("\002", 1)
                    fields[key] = value
            if "f" not in fields or "l" not in fields or not count.isdigit():
                fail(f"{path}: unreadable point: {line.strip()}")
            fields["count"] = int(count)
            points.append(fields)
    return points


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


def main():
    if len(sys.argv) < 6:
        fail(__doc__)
    test_dir, out_dir, exclusion_path, known_path, limit = sys.argv[1:6]
    cover_sources = sys.argv[6:]
    limit = float(limit)
    known = read_known(known_path)
    exclusions = read_exclusions(exclusion_path)

    # data of every Verilator run of the last make test
    listing = os.path.join(test_dir, "verilator.tests")
    if not os.path.exists(listing):
        fail(f"{listing} not found: run make test in Verilator first")
    with open(listing) as file:
        tests = file.read().split()
    if not tests:
        fail("the last make test ran no test in Verilator")
    data = []
    missing = 0
    for test in tests:
        path = os.path.join(test_dir, test, "coverage.dat")
        if os.path.exists(path):
            data.append(path)
        elif test in known:
            print(f"no coverage data of {test} (known issue: {known[test]})")
        else:
            print(f"no coverage data of {test}")
            missing += 1
    if missing:
        fail(f"{missing} of {len(tests)} Verilator runs left no coverage data")
    if not data:
        fail("no Verilator run left coverage data")

    os.makedirs(out_dir, exist_ok=True)
    merged = os.path.join(out_dir, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + data, check=True)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(out_dir, "annotated"),
                    "--annotate-min", "1", merged], check=True, stdout=subprocess.DEVNULL)
    points = read_points(merged)
    if not points:
        fail(f"{merged} holds no coverage point")

    # lines and branch points of rtl/, summed over instances and tests
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    covers = collections.defaultdict(int)
    cover_files = {}
    for point in points:
        name = point["f"]
        kind = point.get("t", "")
        line = int(point["l"])
        if kind == "user":
            label = point.get("o", "")
            if label.startswith("cp_"):
                covers[label] += point["count"]
                cover_files[label] = name
            continue
        if kind not in CODE_TYPES or not name.startswith("rtl/"):
            continue
        for number in span(point.get("S"), line):
            if not excluded(exclusions, name, number):
                key = (name, number)
                lines[key] = max(lines[key], point["count"])
        if (kind == "branch" or point.get("o") in BRANCH_KINDS) and not excluded(exclusions, name, line):
            key = (name, line, point.get("S", ""), point.get("o", ""))
            branches[key] += point["count"]

    # cover points declared in the bind files but run in no Verilator build
    for source in cover_sources:
        with open(source) as file:
            for match in re.finditer(r"\b(cp_\w+)\s*:\s*cover\s+property\b", file.read()):
                if match.group(1) not in covers:
                    covers[match.group(1)] = 0
                    cover_files[match.group(1)] = source

    status = 0
    for exclusion in exclusions:
        if exclusion[5] == 0:
            print(f"{exclusion[0]}: exclusion of {exclusion[1]} {exclusion[2]} matches no point")
            status = 1

    files = sorted({key[0] for key in lines} | {key[0] for key in branches})
    print(f"{'file':<32} {'lines':<22} branch points")
    totals = [0, 0, 0, 0]
    for name in files:
        line_hit = sum(1 for key, count in lines.items() if key[0] == name and count)
        line_total = sum(1 for key in lines if key[0] == name)
        branch_hit = sum(1 for key, count in branches.items() if key[0] == name and count)
        branch_total = sum(1 for key in branches if key[0] == name)
        for index, value in enumerate((line_hit, line_total, branch_hit, branch_total)):
            totals[index] += value
        print(f"{name:<32} {line_hit:>7}/{line_total:<7} {percent(line_hit, line_total)}  "
              f"{branch_hit:>7}/{branch_total:<7} {percent(branch_hit, branch_total)}")
    print(f"{'total':<32} {totals[0]:>7}/{totals[1]:<7} {percent(totals[0], totals[1])}  "
          f"{totals[2]:>7}/{totals[3]:<7} {percent(totals[2], totals[3])}")
    print(f"data of {len(data)} runs, {len(exclusions)} exclusions, "
          f"annotated sources in {os.path.join(out_dir, 'annotated')}")

    def judge(key, what):
        nonlocal status
        if key in known:
            print(f"{what} (known issue {key})")
        else:
            print(what)
            status = 1

    for key, hit, total in (("lines", totals[0], totals[1]), ("branches", totals[2], totals[3])):
        if total == 0 or 100.0 * hit < limit * total:
            judge(f"coverage:{key}", f"{key}: {percent(hit, total).strip()} is below {limit:g}%")

    print()
    print(f"{'cover point':<40} {'hits':>10}  file")
    for label in sorted(covers):
        print(f"{label:<40} {covers[label]:>10}  {cover_files[label]}")
    if not covers:
        judge("coverage:cover-points", "no cp_* cover point was found")
    for label in sorted(covers):
        if covers[label] == 0:
            judge(f"coverage:{label}", f"{label}: no hit")
    sys.exit(status)


if __name__ == "__main__":
    main()
