#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict

UNITS = [
    ("sdl_lane", re.compile(r"sdl_(lane|enc8b10b|dec8b10b)")),
    ("sdl_mlane", re.compile(r"sdl_mlane")),
    ("sdl_rtx", re.compile(r"sdl_rtx")),
    ("sdl_rrx", re.compile(r"sdl_rrx")),
    ("sdl_mac", re.compile(r"sdl_mac")),
    ("sdl_vcb", re.compile(r"sdl_vcb")),
    ("sdl_mgmt", re.compile(r"sdl_mgmt")),
    ("common", re.compile(r"sdl_")),
]


def unit_of(path):
    name = os.path.basename(path)
    for unit, pattern in UNITS:
        if pattern.match(name):
            return unit
    return "common"


def rtl_path(path):
    path = os.path.normpath(path)
    index = path.rfind("rtl/")
    if index < 0 or (index > 0 and path[index - 1] != "/"):
        return None
    return path[index:]


def spans(text):
    for part in text.split(","):
        if not part:
            continue
        if "-" in part:
            first, last = part.split("-")
            yield from range(int(first), int(last) + 1)
        else:
            yield int(part)


def read_points(path):
    """Points of rtl/ keyed without the hierarchy, so every instance adds to one count."""
    points = defaultdict(int)
    lines_of = {}
    user = defaultdict(int)
    with open(path, encoding="utf-8", errors="replace") as data:
        for row in data:
            if not row.startswith("C '"):
                continue
            key, count = row[3:].rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            kind = fields.get("t")
            if kind == "covergroup":
                user[fields["h"]] += int(count)
                continue
            if kind not in ("line", "branch"):
                continue
            source = rtl_path(fields.get("f", ""))
            if source is None:
                continue
            point = (source, int(fields["l"]), int(fields["n"]), kind, fields.get("o", ""))
            points[point] += int(count)
            if "S" in fields:
                lines_of[point] = list(spans(fields["S"]))
            else:
                lines_of.setdefault(point, [])
    return points, lines_of, user


def read_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as table:
        for number, row in enumerate(table, 1):
            row = row.rstrip("\n")
            if not row.strip() or row.startswith("#"):
                continue
            cells = row.split("\t")
            if len(cells) != 4 or not cells[3].strip():
                sys.exit(f"{path}:{number}: expected file, lines, kind and reason separated by tabs")
            source, lines, kind, reason = cells
            if kind not in ("line", "branch", "both"):
                sys.exit(f"{path}:{number}: kind must be line, branch or both")
            first, _, last = lines.partition("-")
            exclusions.append((source, int(first), int(last or first), kind, reason, number))
    return exclusions


def excluded(exclusions, source, line, kind, used):
    for item in exclusions:
        if item[0] == source and item[1] <= line <= item[2] and item[3] in (kind, "both"):
            used.add(item[5])
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--threshold", type=float, required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--known-unhit", required=True)
    parser.add_argument("--suites", nargs="+", required=True)
    parser.add_argument("--lane-data", nargs="+", required=True)
    args = parser.parse_args()

    problems = []
    report = []
    data_root = os.path.join(args.build, "data")

    # DATA FILES
    # Every list entry must have left its data file, or the figures would be silently low.
    suite_files = {"lane": []}
    for name in args.lane_data:
        path = os.path.join(data_root, "lane", name + ".dat")
        if os.path.getsize(path) if os.path.exists(path) else 0:
            suite_files["lane"].append(path)
        else:
            problems.append(f"no coverage data from {name}")
    for suite in args.suites:
        name, test_list, known_list = suite.split(":")
        known = set()
        if os.path.exists(known_list):
            with open(known_list, encoding="utf-8") as table:
                for row in table:
                    cells = row.split()
                    if cells and not cells[0].startswith("#"):
                        known.add(cells[0])
        suite_files[name] = []
        with open(test_list, encoding="utf-8") as table:
            for row in table:
                cells = row.split()
                if not cells or cells[0].startswith("#"):
                    continue
                path = os.path.join(data_root, name, f"{cells[0]}_{cells[1]}.dat")
                if os.path.exists(path) and os.path.getsize(path) > 0:
                    suite_files[name].append(path)
                elif cells[0] in known:
                    report.append(f"note: no coverage data from known failure {name} {cells[0]} {cells[1]}")
                else:
                    problems.append(f"no coverage data from {name} {cells[0]} {cells[1]}")

    # MERGE
    merged = {}
    for name, files in suite_files.items():
        if not files:
            problems.append(f"no coverage data for {name}")
            continue
        target = os.path.join(args.build, f"{name}.dat")
        subprocess.run(["verilator_coverage", "--write", target] + files, check=True,
                       stdout=subprocess.DEVNULL)
        merged[name] = target
    total = os.path.join(args.build, "coverage.dat")
    subprocess.run(["verilator_coverage", "--write", total] + list(merged.values()), check=True,
                   stdout=subprocess.DEVNULL)

    points, lines_of, _ = read_points(total)
    exclusions = read_exclusions(args.exclusions)
    used = set()

    # LINES AND BRANCHES
    # A source line counts as covered when any line or branch point spanning it was reached.
    line_state = {}
    branch_state = {}
    for point, count in points.items():
        source, line, _, kind, _ = point
        if kind == "branch":
            if not excluded(exclusions, source, line, "branch", used):
                branch_state[point] = count > 0
        for spanned in lines_of[point] or [line]:
            if excluded(exclusions, source, spanned, "line", used):
                continue
            line_state[(source, spanned)] = line_state.get((source, spanned), False) or count > 0

    per_file = defaultdict(lambda: [0, 0, 0, 0])
    for (source, _), covered in line_state.items():
        per_file[source][0] += covered
        per_file[source][1] += 1
    for point, covered in branch_state.items():
        per_file[point[0]][2] += covered
        per_file[point[0]][3] += 1
    per_unit = defaultdict(lambda: [0, 0, 0, 0])
    for source, counts in per_file.items():
        for i in range(4):
            per_unit[unit_of(source)][i] += counts[i]
    overall = [sum(c[i] for c in per_unit.values()) for i in range(4)]

    def row(label, c):
        return (f"{label:<28} {c[0]:>7} {c[1]:>7} {percent(c[0], c[1]):7.1f} "
                f"{c[2]:>7} {c[3]:>7} {percent(c[2], c[3]):7.1f}")

    heading = f"{'':<28} {'lines':>7} {'of':>7} {'%':>7} {'branch':>7} {'of':>7} {'%':>7}"
    out = [f"Code coverage of rtl/ ({', '.join(merged)} merged), threshold {args.threshold:.0f} %"]
    out += ["", heading.replace(" " * 4, "unit", 1)]
    for unit, _ in UNITS:
        if unit in per_unit:
            out.append(row(unit, per_unit[unit]))
    out.append(row("total", overall))
    out += ["", heading.replace(" " * 4, "file", 1)]
    for source in sorted(per_file):
        out.append(row(os.path.basename(source), per_file[source]))

    # COVER POINTS
    out.append("")
    out.append("cover points (hits per suite)")
    suites = [name for name in merged if name.startswith("top_")]
    user_hits = {name: read_points(merged[name])[2] for name in suites}
    bins = sorted({key for hits in user_hits.values() for key in hits})
    if not bins:
        problems.append("no cover point data in the top-level suites")
    out.append(f"{'bin':<44}" + "".join(f"{name:>12}" for name in suites))
    for key in bins:
        label = key.split(".")[-1]
        out.append(f"{label:<44}" + "".join(f"{user_hits[n].get(key, 0):>12}" for n in suites))
    missed = [key.split(".")[-1] for key in bins if all(user_hits[n].get(key, 0) == 0 for n in suites)]

    # A cover point that no test reaches yet is listed with its reason, like a known test
    # failure. It is reported on every run but does not fail the target.
    with open(args.known_unhit, encoding="utf-8") as table:
        known = {row.split()[0] for row in table if row.split() and not row.startswith("#")}
    known_missed = [label for label in missed if label in known]
    missed = [label for label in missed if label not in known]
    for label in sorted(known - set(known_missed)):
        report.append(f"note: cover point {label} is listed as not hit but was hit")

    # Every bin of the test plan must be in the data, so a renamed or removed bin fails too.
    with open(args.plan, encoding="utf-8") as table:
        plan = [row.split()[0] for row in table if row.split() and not row.startswith("#")]
    labels = {key.split(".")[-1] for key in bins}
    for label in plan:
        if label not in labels:
            problems.append(f"cover point {label} of the test plan is not in the data")
    for label in sorted(labels - set(plan)):
        report.append(f"note: cover point {label} is not in {args.plan}")

    # EXCLUSIONS
    unused = [item for item in exclusions if item[5] not in used]
    out.append("")
    out.append(f"exclusions: {len(exclusions)} rows, {len(exclusions) - len(unused)} matched a point")
    for item in unused:
        problems.append(f"exclusion row {item[5]} ({item[0]} {item[1]}-{item[2]}) matches no point")

    met = all(percent(overall[i], overall[i + 1]) >= args.threshold for i in (0, 2))
    out.append("")
    out.extend(report)
    out.append(f"line {percent(overall[0], overall[1]):.1f} %, branch {percent(overall[2], overall[3]):.1f} %, "
               f"threshold {args.threshold:.0f} %: {'met' if met else 'NOT MET'}")
    out.append(f"cover points not hit: {', '.join(missed) if missed else 'none'}")
    out.append(f"cover points not hit, listed as known: {', '.join(known_missed) if known_missed else 'none'}")
    for problem in problems:
        out.append(f"ERROR: {problem}")

    # UNCOVERED POINTS
    missing = sorted({(s, l, "line") for (s, l), c in line_state.items() if not c} |
                     {(p[0], p[1], f"branch {p[4]}") for p, c in branch_state.items() if not c})
    with open(os.path.join(args.build, "uncovered.txt"), "w", encoding="utf-8") as handle:
        for source, line, kind in missing:
            handle.write(f"{source}:{line} {kind}\n")

    text = "\n".join(out) + "\n"
    with open(os.path.join(args.build, "coverage.txt"), "w", encoding="utf-8") as handle:
        handle.write(text)
    print(text, end="")
    print(f"report: {os.path.join(args.build, 'coverage.txt')}, uncovered lines and branches: "
          f"{os.path.join(args.build, 'uncovered.txt')}")
    return 0 if met and not missed and not problems else 1


if __name__ == "__main__":
    sys.exit(main())
