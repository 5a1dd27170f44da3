#!/usr/bin/env python3
"""Merge the coverage files of dv/run_tests.sh (COVERAGE=1) and report rtl/ units and covergroups.

Usage: dv/coverage.py BUILD [TEST [SEED]]

A line is a source line that a Verilator line or branch point lists, covered when one of its points
was hit in any instance. A branch is one arm of an if, else, case item or ?: operator.
"""
import fnmatch
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

TARGET = 90.0
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
WAIVERS = "dv/coverage_waivers.txt"


def fail(errors, text):
    errors.append(text)
    print("ERROR: " + text)


def expected_runs(want_test, want_seed):
    runs = []
    for path in sorted(glob.glob("dv/tests/*.list")):
        for line in open(path):
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            name, bench, seeds = fields[0], fields[1], fields[2]
            if want_test and name != want_test:
                continue
            if want_seed:
                seeds = want_seed
            if bench == "cmodel":
                continue
            runs += [(name, bench, seed) for seed in seeds.split(",")]
    return runs


def read_waivers(errors):
    code, bins = [], []
    for number, line in enumerate(open(WAIVERS), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        match = re.match(r"(rtl/[^:\s]+:/.+?/)\s+(\S.*)$", text) or re.match(r"(\S+)\s+(\S.*)$", text)
        if not match:
            fail(errors, f"{WAIVERS}:{number}: no reason given")
            continue
        where, reason = match.groups()
        spot = re.match(r"(rtl/[^:]+):(?:(\d+)(?:-(\d+))?|/(.+)/)$", where)
        if spot:
            first = int(spot.group(2)) if spot.group(2) else None
            last = int(spot.group(3) or spot.group(2)) if spot.group(2) else None
            pattern = re.compile(spot.group(4)) if spot.group(4) else None
            code.append({"file": spot.group(1), "first": first, "last": last, "pattern": pattern,
                         "reason": reason, "used": 0, "where": where})
        elif where.startswith("cg_"):
            bins.append({"glob": where, "reason": reason})
        else:
            fail(errors, f"{WAIVERS}:{number}: cannot read '{where}'")
    return code, bins


def parse(path, errors):
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, line in enumerate(data, 1):
            line = line.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = re.match(r"C '(.*)' (\d+)$", line)
            if not match:
                fail(errors, f"{path}:{number}: unparsed line")
                continue
            fields = {}
            for field in match.group(1).split("\x01")[1:]:
                key, _, value = field.partition("\x02")
                fields[key] = value
            fields["count"] = int(match.group(2))
            if "t" not in fields:
                fail(errors, f"{path}:{number}: point without a type")
                continue
            points.append(fields)
    return points


def source_lines(spec, default):
    lines = set()
    for part in (spec or str(default)).split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def main():
    build = sys.argv[1]
    want_test = sys.argv[2] if len(sys.argv) > 2 else ""
    want_seed = sys.argv[3] if len(sys.argv) > 3 else ""
    os.chdir(os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
    errors = []
    known = {line.split()[0] for line in open("dv/tests/known_failures.txt") if line.strip()}

    # RUN FILES
    files = []
    runs = expected_runs(want_test, want_seed)
    for name, _, seed in runs:
        path = f"{build}/coverage/{name}_{seed}.dat"
        result = f"{build}/logs/{name}_{seed}.log.result"
        outcome = open(result).read().strip() if os.path.exists(result) else "not run"
        if os.path.exists(path):
            files.append(path)
        elif outcome == "FAILED" and name in known:
            print(f"no coverage from {name} seed {seed} (known failure, stopped at its first error)")
        else:
            fail(errors, f"no coverage file from {name} seed {seed} ({outcome})")
    if not files:
        fail(errors, "no coverage files")
        return 1

    # MERGE
    merged = f"{build}/merged.dat"
    status = subprocess.run(["verilator_coverage", "--write", merged] + files, capture_output=True, text=True)
    if status.returncode != 0 or not os.path.exists(merged):
        fail(errors, "verilator_coverage --write failed: " + status.stderr.strip()[-500:])
        return 1
    points = parse(merged, errors)
    waivers, bin_reasons = read_waivers(errors)

    # CODE POINTS BY UNIT
    # Instances of one module are folded, so a point is covered when any instance hit it.
    code = defaultdict(int)
    spans = {}
    for point in points:
        if point["t"] not in ("line", "branch") or not point.get("f", "").startswith("rtl/"):
            continue
        key = (point["f"], int(point["l"]), point.get("n", ""), point["t"], point.get("o", ""))
        code[key] += point["count"]
        spans[key] = source_lines(point.get("S"), point["l"]) if point.get("S") or point["t"] == "line" else set()

    text = {}
    units = defaultdict(lambda: {"lines": defaultdict(list), "branches": [0, 0], "waived": 0, "missed": []})
    for key, count in sorted(code.items()):
        unit, line, _, kind, what = key
        if unit not in text:
            text[unit] = open(unit).read().split("\n") if os.path.exists(unit) else []
        waiver = None
        if count == 0:
            for entry in waivers:
                if entry["file"] != unit:
                    continue
                if entry["first"] is not None and entry["first"] <= line <= entry["last"]:
                    waiver = entry
                elif entry["pattern"] and line <= len(text[unit]) and entry["pattern"].search(text[unit][line - 1]):
                    waiver = entry
                if waiver:
                    break
        stats = units[unit]
        if waiver:
            waiver["used"] += 1
            stats["waived"] += 1
            continue
        for number in spans[key]:
            stats["lines"][number].append(count)
        if kind == "branch" or what in BRANCH_KINDS:
            stats["branches"][1] += 1
            stats["branches"][0] += int(count > 0)
        if count == 0:
            stats["missed"].append(f"{unit}:{line} {what or kind}")

    print(f"\nCODE COVERAGE ({len(files)} runs, rtl/ only, target {TARGET:.0f}% lines and branches per unit)")
    print(f"{'unit':<28} {'lines':<18} {'branches':<18} {'waived':>6}")
    below = []
    for unit in sorted(units):
        stats = units[unit]
        lines_total = len(stats["lines"])
        lines_hit = sum(1 for counts in stats["lines"].values() if max(counts) > 0)
        branches_hit, branches_total = stats["branches"]
        line_pct = 100.0 * lines_hit / lines_total if lines_total else 100.0
        branch_pct = 100.0 * branches_hit / branches_total if branches_total else 100.0
        name = os.path.basename(unit)
        flag = "" if line_pct >= TARGET and branch_pct >= TARGET else "  BELOW TARGET"
        if flag:
            below.append(name)
        print(f"{name:<28} {lines_hit:>5}/{lines_total:<5} {line_pct:5.1f}% {branches_hit:>5}/{branches_total:<5} "
              f"{branch_pct:5.1f}% {stats['waived']:>6}{flag}")
    with open(f"{build}/uncovered.txt", "w") as out:
        for unit in sorted(units):
            for missed in units[unit]["missed"]:
                out.write(missed + "\n")
    print(f"uncovered points, one a line: {build}/uncovered.txt")
    for entry in waivers:
        if entry["used"] == 0:
            print(f"waiver {entry['where']} matches no uncovered point")

    # COVERGROUPS
    groups = defaultdict(lambda: defaultdict(int))
    crosses = set()
    for point in points:
        if point["t"] != "covergroup":
            continue
        path = point.get("h", "")
        group, item, bin_name = path.split(".", 2)
        group = group.replace("__vlAnonCG_", "")
        groups[group][(item, bin_name)] += point["count"]
        if point.get("cross") == "1":
            crosses.add((group, item))
    print("\nFUNCTIONAL COVERAGE (top bench covergroups, crosses where the group has one)")
    for group in sorted(groups):
        items = {item for item, _ in groups[group]}
        counted = {item for item in items if (group, item) in crosses} or items
        bins = {key: count for key, count in groups[group].items() if key[0] in counted}
        hit = sum(1 for count in bins.values() if count > 0)
        gaps, unreachable = [], defaultdict(list)
        for (item, bin_name), count in sorted(bins.items()):
            if count:
                continue
            name = f"{group}.{item}.{bin_name}"
            entry = next((entry for entry in bin_reasons if fnmatch.fnmatchcase(name, entry["glob"])), None)
            if entry:
                unreachable[(entry["glob"], entry["reason"])].append(name)
            else:
                gaps.append(f"{item}.{bin_name}")
        count_unreachable = sum(len(names) for names in unreachable.values())
        print(f"{group}: {hit}/{len(bins)} bins hit, {count_unreachable} unreachable by design, {len(gaps)} gaps")
        for name in gaps:
            print(f"  gap {name}")
        for (pattern, reason), names in unreachable.items():
            print(f"  unreachable {len(names)} x {pattern}: {reason}")
    if not groups and any(bench == "top" for _, bench, _ in runs):
        fail(errors, "no covergroup data")

    if below:
        print(f"\nbelow {TARGET:.0f}%: {', '.join(below)}")
    if errors:
        print(f"\n{len(errors)} error(s)")
    return 1 if errors or below else 0


if __name__ == "__main__":
    sys.exit(main())
