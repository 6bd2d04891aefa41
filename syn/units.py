#!/usr/bin/env python3
import argparse
import gzip
import json
import re
import sys


def read_liberty(paths):
    area = {}
    flops = set()
    cell = None
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        with opener(path, "rt") as handle:
            for line in handle:
                match = re.match(r"\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)", line)
                if match:
                    cell = match.group(1)
                    continue
                if cell is None:
                    continue
                match = re.match(r"\s*area\s*:\s*([0-9.eE+-]+)", line)
                if match and cell not in area:
                    area[cell] = float(match.group(1))
                elif re.match(r"\s*ff\s*\(", line):
                    flops.add(cell)
    return area, flops


def instance_path(module):
    # Modules are named type$top.path by the slang front end.
    if "$" not in module:
        return None
    return module.split("$", 1)[1].split(".")


def level(path):
    return sum(1 for name in path if name.startswith("u_"))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("stat_json")
    parser.add_argument("output")
    parser.add_argument("liberty", nargs="+")
    args = parser.parse_args()

    area, flops = read_liberty(args.liberty)
    # Yosys writes its Liberty messages ahead of the JSON.
    with open(args.stat_json) as handle:
        text = handle.read()
    start = text.find("\n{\n")
    if start < 0:
        sys.exit("units.py: no statistics in " + args.stat_json)
    modules = json.loads(text[start:])["modules"]

    # OWN CELLS PER MODULE
    own = {}
    unknown = set()
    for name, stat in modules.items():
        name = name.lstrip("\\")
        row = {"cells": 0, "flops": 0, "area": 0.0, "macros": 0, "macro_area": 0.0}
        for cell_type, count in stat["num_cells_by_type"].items():
            cell_type = cell_type.lstrip("\\")
            if "\\" + cell_type in modules:
                continue
            if cell_type not in area:
                unknown.add(cell_type)
                continue
            if cell_type.startswith("fake"):
                row["macros"] += count
                row["macro_area"] += count * area[cell_type]
            else:
                row["cells"] += count
                row["area"] += count * area[cell_type]
                if cell_type in flops:
                    row["flops"] += count
        own[name] = row
    if unknown:
        sys.exit("units.py: cells without a liberty area: " + " ".join(sorted(unknown)))

    # ROLL UP TO UNITS AND THEIR CHILDREN
    # Everything below level 3 was flattened into its level-3 parent, and the codec itself and
    # the build top hold only glue, which is reported as one row.
    rows = {}
    order = []
    for name, row in own.items():
        path = instance_path(name)
        if path is None or level(path) < 2:
            key = ("(top level)",)
        else:
            key = tuple(path[2:])
        if key not in rows:
            rows[key] = {k: 0 for k in row}
            order.append(key)
        for k in row:
            rows[key][k] += row[k]

    def unit_of(key):
        for i, name in enumerate(key):
            if name.startswith("u_"):
                return key[: i + 1]
        return key

    units = {}
    for key, row in rows.items():
        unit = unit_of(key)
        units.setdefault(unit, {k: 0 for k in row})
        for k in row:
            units[unit][k] += row[k]

    total = {k: sum(row[k] for row in own.values()) for k in next(iter(own.values()))}

    # TABLE
    def line(name, row, out):
        out.write("%-44s %9d %9d %11.1f %6d %10.1f\n" % (
            name, row["cells"], row["flops"], row["area"], row["macros"], row["macro_area"]))

    with open(args.output, "w") as out:
        out.write("%-44s %9s %9s %11s %6s %10s\n" % (
            "instance", "cells", "flops", "area_um2", "macros", "macro_um2"))
        for unit in sorted(units, key=lambda u: -units[u]["area"]):
            line(".".join(unit), units[unit], out)
            children = [key for key in rows if unit_of(key) == unit and key != unit]
            if key_own := rows.get(unit):
                if children:
                    line("  (own logic)", key_own, out)
            for key in sorted(children, key=lambda k: -rows[k]["area"]):
                line("  " + ".".join(key[len(unit):]), rows[key], out)
        line("total", total, out)
    with open(args.output) as handle:
        sys.stdout.write(handle.read())


if __name__ == "__main__":
    main()
