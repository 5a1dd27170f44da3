#!/usr/bin/env python3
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
errors = []


def error(text):
    errors.append(text)
    print("ERROR: " + text)


def read_waivers():
    code, bins, no_points = [], [], {}
    for number, line in enumerate(open(WAIVERS), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        match = re.match(r"(rtl/[^:\s]+):/(.+?)/\s+(\S.*)$", text)
        units = re.match(r"((?:rtl/\S+\.sv\s+)+)(\S.*)$", text)
        if match:
            code.append({"file": match[1], "pattern": re.compile(match[2]), "reason": match[3], "used": 0})
        elif units:
            no_points.update((unit, number) for unit in units[1].split())
        elif re.match(r"cg_\S+\s+\S", text):
            bins.append(text.split(None, 1))
        else:
            error(f"{WAIVERS}:{number}: not a waiver with its reason")
    return code, bins, no_points


def parse(path):
    points = []
    for number, line in enumerate(open(path, encoding="utf-8", errors="replace"), 1):
        match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
        if not match:
            if number > 1 or not line.startswith("# SystemC::Coverage"):
                error(f"{path}:{number}: unparsed line")
            continue
        fields = dict(field.partition("\x02")[::2] for field in match[1].split("\x01")[1:])
        fields["count"] = int(match[2])
        if "t" not in fields:
            error(f"{path}:{number}: point without a type")
            continue
        points.append(fields)
    return points


def source_lines(spec):
    lines = set()
    for part in spec.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def code_coverage(points, waivers):
    # Instances of one module are folded, so a point is covered when any instance hit it
    code, spans = defaultdict(int), {}
    for point in points:
        if point["t"] in ("line", "branch") and point.get("f", "").startswith("rtl/"):
            key = (point["f"], int(point["l"]), point.get("n", ""), point["t"], point.get("o", ""))
            code[key] += point["count"]
            spans[key] = point.get("S")
    units = defaultdict(lambda: {"lines": defaultdict(int), "hit": 0, "total": 0, "waived": 0})
    missed = []
    for (unit, line, name, kind, what), count in sorted(code.items()):
        spec = spans[(unit, line, name, kind, what)]
        source = open(unit).read().split("\n")[line - 1] if count == 0 else ""
        waiver = next((entry for entry in waivers if count == 0 and entry["file"] == unit
                       and entry["pattern"].search(source)), None)
        stats = units[unit]
        if waiver:
            waiver["used"] += 1
            stats["waived"] += 1
            continue
        for number in source_lines(spec or str(line)) if spec or kind == "line" else ():
            stats["lines"][number] = max(stats["lines"][number], count)
        if kind == "branch" or what in BRANCH_KINDS:
            stats["total"] += 1
            stats["hit"] += count > 0
        if count == 0:
            missed.append(f"{unit}:{line} {what or kind}")
    return units, missed


def covergroups(points, bin_reasons):
    groups = defaultdict(lambda: defaultdict(int))
    crosses = set()
    for point in points:
        if point["t"] == "covergroup":
            group, item, bin_name = point.get("h", "").split(".", 2)
            group = group.replace("__vlAnonCG_", "")
            groups[group][(item, bin_name)] += point["count"]
            if point.get("cross") == "1":
                crosses.add((group, item))
    gaps = 0
    print("\nFUNCTIONAL COVERAGE (top bench covergroups, crosses where the group has one)")
    for group in sorted(groups):
        items = {item for item, _ in groups[group]}
        counted = {item for item in items if (group, item) in crosses} or items
        bins = {key: count for key, count in groups[group].items() if key[0] in counted}
        missing, unreachable = [], defaultdict(list)
        for (item, bin_name), count in sorted(bins.items()):
            name = f"{group}.{item}.{bin_name}"
            reason = next((entry for entry in bin_reasons if fnmatch.fnmatchcase(name, entry[0])), None)
            if count == 0 and reason:
                unreachable[tuple(reason)].append(name)
            elif count == 0:
                missing.append(f"{item}.{bin_name}")
        hit = sum(1 for count in bins.values() if count)
        print(f"{group}: {hit}/{len(bins)} bins hit, {sum(map(len, unreachable.values()))} unreachable by design, "
              f"{len(missing)} gaps")
        for name in missing:
            print(f"  gap {name}")
        for (pattern, reason), names in unreachable.items():
            print(f"  unreachable {len(names)} x {pattern}: {reason}")
        gaps += len(missing)
    return len(groups), gaps


def main():
    build, want_test, want_seed = (sys.argv[1:] + ["", ""])[:3]
    os.chdir(os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
    known = {line.split()[0] for line in open("dv/tests/known_failures.txt") if line.strip()}

    # RUN FILES
    files, top_runs = [], 0
    for path in sorted(glob.glob("dv/tests/*.list")):
        for fields in (line.split() for line in open(path)):
            if not fields or fields[0].startswith("#") or fields[1] == "cmodel":
                continue
            if want_test and fields[0] != want_test:
                continue
            for seed in (want_seed or fields[2]).split(","):
                name = f"{fields[0]}_{seed}"
                top_runs += fields[1] == "top"
                result = f"{build}/logs/{name}.log.result"
                outcome = open(result).read().strip() if os.path.exists(result) else "not run"
                if os.path.exists(f"{build}/coverage/{name}.dat"):
                    files.append(f"{build}/coverage/{name}.dat")
                elif outcome == "FAILED" and fields[0] in known:
                    print(f"no coverage from {name} (known failure, stopped at its first error)")
                else:
                    error(f"no coverage file from {name} ({outcome})")
    merged = f"{build}/merged.dat"
    status = subprocess.run(["verilator_coverage", "--write", merged] + files, capture_output=True, text=True)
    if not files or status.returncode != 0:
        error("no coverage files merged: " + status.stderr.strip()[-500:])
        print(f"coverage: 0 passed, {len(errors)} failed")
        return 1
    points = parse(merged)
    waivers, bin_reasons, no_points = read_waivers()

    # CODE BY UNIT
    units, missed = code_coverage(points, waivers)
    print(f"\nCODE COVERAGE ({len(files)} runs, rtl/ only, target {TARGET:.0f}% lines and branches per unit)")
    print(f"{'unit':<28} {'lines':<18} {'branches':<18} {'waived':>6}")
    passed = failed = 0
    for unit, stats in sorted(units.items()):
        lines_hit, lines_total = sum(1 for count in stats["lines"].values() if count), len(stats["lines"])
        line_pct = 100.0 * lines_hit / lines_total if lines_total else 100.0
        branch_pct = 100.0 * stats["hit"] / stats["total"] if stats["total"] else 100.0
        below = line_pct < TARGET or branch_pct < TARGET
        passed, failed = passed + (not below), failed + below
        print(f"{os.path.basename(unit):<28} {lines_hit:>5}/{lines_total:<5} {line_pct:5.1f}% {stats['hit']:>5}/"
              f"{stats['total']:<5} {branch_pct:5.1f}% {stats['waived']:>6}{'  BELOW TARGET' if below else ''}")

    # UNITS WITHOUT POINTS
    # A run of one test also gives no point for the units that its bench does not build
    file_list = [line.strip() for line in open("rtl/ime.f") if line.strip().endswith(".sv")]
    for unit in file_list:
        if unit not in units and unit not in no_points:
            error(f"{unit}: no line or branch point in these runs, and {WAIVERS} does not name it")
    for unit, number in sorted(no_points.items(), key=lambda item: item[1]):
        if unit not in file_list:
            error(f"{WAIVERS}:{number}: {unit} is not a unit of rtl/ime.f")
        elif unit in units:
            error(f"{WAIVERS}:{number}: {unit} is named as a unit without points but has line or branch points")
    waived = [os.path.basename(unit) for unit in file_list if unit in no_points and unit not in units]
    if waived:
        print("no line or branch point, waived: " + ", ".join(waived))
    with open(f"{build}/uncovered.txt", "w") as out:
        out.writelines(point + "\n" for point in missed)
    print(f"uncovered points, one a line: {build}/uncovered.txt")
    for entry in waivers:
        if not entry["used"]:
            print(f"waiver {entry['file']}:/{entry['pattern'].pattern}/ matches no uncovered point")

    group_count, gaps = covergroups(points, bin_reasons)
    if top_runs and not group_count:
        error("no covergroup data")
    print(f"coverage: {passed} passed, {failed + len(errors)} failed")
    return 1 if failed or errors else 0


if __name__ == "__main__":
    sys.exit(main())
