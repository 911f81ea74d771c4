#!/usr/bin/env python3

import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.environ.get("LMK_BUILD") or os.path.join(ROOT, "build", "test")
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
RTL_TESTS = ("unit_", "sys_", "track_", "loop_", "acq_", "target_", "aid_")
# Package functions get no coverage points from Verilator, so only files holding a module must show up
MODULE = re.compile(r"^\s*module\b", re.MULTILINE)


def fail(message):
    sys.exit(f"coverage: {message}")


def read_list(path):
    entries = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split("#", 1)[0].split()
            if len(fields) == 1:
                fail(f"{path}:{number}: expected '<name> <seed>'")
            if fields:
                entries.append((fields[0], fields[1]))
    return entries


def read_design(path):
    files = []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line.endswith(".sv"):
                files.append(line)
    return [name for name in files if MODULE.search(open(os.path.join(ROOT, name)).read())]


def read_exclusions(path):
    exclusions = defaultdict(list)
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split(None, 2)
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", fields[1]) if len(fields) > 1 else None
            if len(fields) < 3 or not match:
                fail(f"{path}:{number}: expected '<file> <line>[-<line>] <reason>'")
            if not os.path.isfile(os.path.join(ROOT, fields[0])):
                fail(f"{path}:{number}: no file {fields[0]}")
            first = int(match.group(1))
            last = int(match.group(2) or first)
            exclusions[fields[0]].append((first, last, number))
    return exclusions


def read_cover_waivers(path):
    waivers = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split(None, 2)
            if len(fields) < 3 or not fields[2].strip():
                fail(f"{path}:{number}: expected '<file> <cover point> <reason>'")
            if not os.path.isfile(os.path.join(ROOT, fields[0])):
                fail(f"{path}:{number}: no file {fields[0]}")
            if not re.search(rf"LMK_COVER\(\s*{re.escape(fields[1])}\b", open(os.path.join(ROOT, fields[0])).read()):
                fail(f"{path}:{number}: no cover point {fields[1]} in {fields[0]}")
            waivers[(fields[0], fields[1])] = fields[2].strip()
    return waivers


def unit_of(name):
    parts = name.split("/")
    return parts[1] if len(parts) > 2 else name


def read_points(path):
    points = []
    with open(path) as handle:
        header = handle.readline()
        if not header.startswith("# SystemC::Coverage"):
            fail(f"{path}: not a coverage file")
        for number, line in enumerate(handle, 2):
            match = re.fullmatch(r"C '(.*)' (\d+)\n?", line)
            if not match:
                fail(f"{path}:{number}: unparsed line")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            if not {"f", "l", "t"} <= fields.keys():
                fail(f"{path}:{number}: point without file, line or type")
            points.append((fields, int(match.group(2))))
    if not points:
        fail(f"{path}: no coverage points")
    return points


def line_set(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def excluded(ranges, line):
    return any(first <= line <= last for first, last, _ in ranges)


def collect(points):
    files = defaultdict(lambda: {"lines": defaultdict(int), "branches": defaultdict(int)})
    covers = defaultdict(int)
    for fields, count in points:
        name = fields["f"]
        if fields["t"] == "user":
            covers[(name, fields.get("o", ""))] += count
        if not name.startswith("rtl/") or fields["t"] not in ("line", "branch"):
            continue
        entry = files[name]
        for line in line_set(fields.get("S", "")) | {int(fields["l"])}:
            entry["lines"][line] += count
        if fields["t"] == "branch":
            entry["branches"][(int(fields["l"]), fields.get("n", ""), fields.get("o", ""))] += count
    return files, covers


def ranges_of(lines):
    spans = []
    for line in sorted(lines):
        if spans and line == spans[-1][1] + 1:
            spans[-1][1] = line
        else:
            spans.append([line, line])
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in spans)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def finish(checks):
    for label, ok, detail in checks:
        print(f"{'PASS' if ok else 'FAIL':5} {label}  ({detail})")
    passed = sum(1 for _, ok, _ in checks if ok)
    print(f"{passed} passed, {len(checks) - passed} failed")
    return 0 if passed == len(checks) else 1


def hit_points(path):
    """RTL lines, branches and cover points that a coverage file reaches, as the checks count them."""
    files, covers = collect(read_points(path))
    hit = set()
    for name, entry in files.items():
        hit.update(("line", name, line) for line, count in entry["lines"].items() if count)
        hit.update(("branch", name) + key for key, count in entry["branches"].items() if count)
    hit.update(("cover",) + key for key, count in covers.items() if count and key[0].startswith("rtl/"))
    return hit


def compare(paths):
    """Points that the first coverage file reaches and none of the others does."""
    for path in paths:
        if not os.path.isfile(path):
            fail(f"no coverage file {path}")
    base = hit_points(paths[0])
    others = set()
    for path in paths[1:]:
        others |= hit_points(path)
    lost = sorted(base - others)
    for point in lost:
        kind, name, line = point[:3]
        extra = f" {point[3]} {point[4]}" if kind == "branch" else ""
        print(f"only in {os.path.basename(paths[0])}: {kind} {name}:{line}{extra}")
    kinds = {kind: sum(1 for point in base if point[0] == kind) for kind in ("line", "branch", "cover")}
    print(f"{os.path.basename(paths[0])} reaches {kinds['line']} lines, {kinds['branch']} branches and "
          f"{kinds['cover']} cover points, {len(lost)} of them reached by none of the other {len(paths) - 1} files")
    return 1 if lost else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests", "tests.txt"))
    parser.add_argument("--design", default=os.path.join(ROOT, "rtl", "lmk_top.f"))
    parser.add_argument("--exclusions", default=os.path.join(ROOT, "dv", "coverage", "exclusions.txt"))
    parser.add_argument("--cover-waivers", default=os.path.join(ROOT, "dv", "coverage", "cover_points.txt"),
                        help="cover points that no test reaches, each with its reason")
    parser.add_argument("--data", default=os.path.join(BUILD, "coverage"),
                        help="folder of <test>_<seed>.dat files")
    parser.add_argument("--out", default=os.path.join(BUILD, "cov"))
    parser.add_argument("--no-run", action="store_true", help="use the coverage files already in --data")
    parser.add_argument("--sim-run", default="", help="simulator command for the tests that run there")
    parser.add_argument("--sim-random-start", default="", help="simulator options for a random start state")
    parser.add_argument("--compare", nargs="+", metavar="DAT",
                        help="list the points that the first coverage file reaches and none of the others, "
                             "and run nothing else")
    args = parser.parse_args()
    if args.compare:
        if len(args.compare) < 2:
            fail("--compare needs a coverage file and at least one to compare it with")
        return compare(args.compare)

    entries = [entry for entry in read_list(args.list) if entry[0].startswith(RTL_TESTS)]
    skipped = sorted({name for name, _ in read_list(args.list) if not name.startswith(RTL_TESTS)})
    expected = [os.path.join(args.data, f"{name}_{seed}.dat") for name, seed in entries]
    exclusions = read_exclusions(args.exclusions)
    cover_waivers = read_cover_waivers(args.cover_waivers)
    design = read_design(args.design)
    os.makedirs(args.out, exist_ok=True)
    checks = []

    # TEST RUN
    if not args.no_run:
        for path in expected:
            if os.path.exists(path):
                os.remove(path)
        code = subprocess.call([sys.executable, os.path.join(ROOT, "scripts", "run_tests.py"), "--coverage",
                                "--list", args.list, "--sim-run", args.sim_run,
                                "--sim-random-start", args.sim_random_start],
                               cwd=ROOT)
        checks.append(("test list passed", code == 0, f"runner exit {code}"))

    missing = [path for path in expected if not os.path.isfile(path)]
    if missing:
        for path in missing:
            print(f"missing coverage file {os.path.relpath(path, ROOT)}")
        for label in ("exclusions valid", f"line coverage >= {LINE_TARGET:.0f}% in every unit",
                      f"branch coverage >= {BRANCH_TARGET:.0f}% in every unit",
                      "every cover point hit or listed"):
            checks.append((label, False, f"{len(missing)} coverage files missing"))
        return finish(checks)
    for path in expected:
        read_points(path)

    # MERGE AND ANNOTATE
    merged = os.path.join(args.out, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged, *expected], check=True)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"),
                    "--annotate-min", "1", merged], check=True, stdout=subprocess.DEVNULL)
    files, covers = collect(read_points(merged))

    # PER-FILE FIGURES
    totals = [0, 0, 0, 0]
    units = defaultdict(lambda: [0, 0, 0, 0])
    wrong = []
    stale = []
    report = []
    print(f"{'file':44} {'lines':>13} {'branches':>13} {'excluded':>8}")
    for name in sorted(set(files) | set(design)):
        if name not in files:
            print(f"{name:44} {'not measured':>13}")
            continue
        ranges = exclusions.get(name, [])
        points = set(files[name]["lines"]) | {key[0] for key in files[name]["branches"]}
        stale += [(name, number) for first, last, number in ranges
                  if not any(first <= line <= last for line in points)]
        lines = {line: count for line, count in files[name]["lines"].items() if not excluded(ranges, line)}
        branches = {key: count for key, count in files[name]["branches"].items() if not excluded(ranges, key[0])}
        skipped_points = len(files[name]["lines"]) - len(lines) + len(files[name]["branches"]) - len(branches)
        wrong += [(name, line) for line, count in files[name]["lines"].items() if count and line not in lines]
        wrong += [(name, key[0]) for key, count in files[name]["branches"].items()
                  if count and key not in branches]
        counts = [sum(1 for c in lines.values() if c), len(lines),
                  sum(1 for c in branches.values() if c), len(branches)]
        totals = [a + b for a, b in zip(totals, counts)]
        units[unit_of(name)] = [a + b for a, b in zip(units[unit_of(name)], counts)]
        print(f"{name:44} {counts[0]:5}/{counts[1]:<5}{percent(*counts[:2]):3.0f}% "
              f"{counts[2]:5}/{counts[3]:<5}{percent(*counts[2:]):3.0f}% {skipped_points:8}")
        report.append(f"{name} lines {ranges_of(line for line, c in lines.items() if not c)}")
        report.append(f"{name} branches {ranges_of(key[0] for key, c in branches.items() if not c)}")
    line_total = percent(*totals[:2])
    branch_total = percent(*totals[2:])
    print(f"{'total':44} {totals[0]:5}/{totals[1]:<5}{line_total:3.0f}% "
          f"{totals[2]:5}/{totals[3]:<5}{branch_total:3.0f}%")
    with open(os.path.join(args.out, "uncovered.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")

    # PER-UNIT FIGURES
    print()
    print(f"{'unit':44} {'lines':>13} {'branches':>13}")
    low_lines = []
    low_branches = []
    for unit in sorted(units):
        counts = units[unit]
        print(f"{unit:44} {counts[0]:5}/{counts[1]:<5}{percent(*counts[:2]):5.1f}% "
              f"{counts[2]:5}/{counts[3]:<5}{percent(*counts[2:]):5.1f}%")
        if percent(*counts[:2]) < LINE_TARGET:
            low_lines.append(f"{unit} {percent(*counts[:2]):.1f}%")
        if percent(*counts[2:]) < BRANCH_TARGET:
            low_branches.append(f"{unit} {percent(*counts[2:]):.1f}%")

    # COVER POINTS
    for name in design:
        for label in re.findall(r"LMK_COVER\(\s*(\w+)", open(os.path.join(ROOT, name)).read()):
            covers.setdefault((name, label), 0)
    missed = sorted(key for key, count in covers.items() if not count)
    for name, label in missed:
        listed = cover_waivers.get((name, label))
        print(f"cover point not hit: {name} {label}" + (f" (listed: {listed})" if listed else " (not listed)"))
    unlisted = [key for key in missed if key not in cover_waivers]
    hit_listed = sorted(key for key in cover_waivers if covers.get(key, 0))
    for name, label in hit_listed:
        print(f"cover point listed as not reached but hit: {name} {label}")
    print(f"cover points hit: {len(covers) - len(missed)} of {len(covers)}, "
          f"{len(missed) - len(unlisted)} not hit and listed with a reason")
    if skipped:
        print(f"not RTL tests, no coverage: {' '.join(skipped)}")

    # CHECKS
    unmeasured = [name for name in design if name not in files]
    note = f", {len(unmeasured)} RTL files not measured" if unmeasured else ""
    for name, line in sorted(set(wrong)):
        print(f"excluded line was reached: {name}:{line}")
    for name, number in stale:
        print(f"exclusion on line {number} covers no point of {name}")
    checks.append(("exclusions valid", not wrong and not stale,
                   f"{len(set(wrong))} excluded lines reached, {len(stale)} exclusions cover nothing"))
    checks.append((f"line coverage >= {LINE_TARGET:.0f}% in every unit", not low_lines and not unmeasured,
                   f"total {line_total:.1f}%{note}" + (", under: " + ", ".join(low_lines) if low_lines else "")))
    checks.append((f"branch coverage >= {BRANCH_TARGET:.0f}% in every unit", not low_branches and not unmeasured,
                   f"total {branch_total:.1f}%{note}" + (", under: " + ", ".join(low_branches) if low_branches else "")))
    checks.append(("every cover point hit or listed", bool(covers) and not unlisted and not hit_listed,
                   f"{len(missed)} of {len(covers)} not hit, {len(unlisted)} of them not listed, "
                   f"{len(hit_listed)} listed points hit"))
    return finish(checks)


if __name__ == "__main__":
    sys.exit(main())
