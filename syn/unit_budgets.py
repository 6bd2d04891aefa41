#!/usr/bin/env python3
import argparse
import re
import sys

UNITS = ("sdl_lane", "sdl_mlane", "sdl_rtx", "sdl_rrx", "sdl_mac", "sdl_vcb", "sdl_mgmt")
TABLE_START = "# UNIT PORT BUDGETS"
TABLE_END = "# END OF UNIT PORT BUDGETS"


def fail(message):
    sys.exit(f"unit_budgets.py: {message}")


def read_reports(paths):
    # Instances of one unit (the four lanes) are merged by taking the worst of each figure.
    ports, reg, path, capture = {}, {}, {}, {}

    def worst(table, key, value):
        table[key] = max(table.get(key, value), value)

    for name in paths:
        with open(name) as handle:
            lines = handle.read().split("\n")
        if not lines[0].startswith("unit ") or "end" not in lines:
            fail(f"{name} is not a finished report")
        unit = lines[0].split()[1].split("$")[0]
        if unit not in UNITS:
            fail(f"{name} reports {unit}, which is not a unit")
        for line in lines[1:lines.index("end")]:
            fields = line.split()
            if fields[0] == "port" and len(fields) == 4:
                ports[(unit, fields[1])] = fields[2]
            elif fields[0] == "reg" and len(fields) == 3:
                worst(reg, (unit, fields[1]), float(fields[2]))
            elif fields[0] == "path" and len(fields) == 4:
                worst(path, (unit, fields[1], fields[2]), float(fields[3]))
            elif fields[0] == "capture" and len(fields) == 3:
                worst(capture, (unit, fields[1]), float(fields[2]))
            else:
                fail(f"{name}: unparsed line '{line}'")
    return ports, reg, path, capture


def read_codec(name):
    # Unit ports joined to a signal of sdl_codec, and the signals that reach a codec port.
    with open(name) as handle:
        text = re.sub(r"//[^\n]*", "", handle.read())
    header = re.search(r"module\s+sdl_codec\b.*?\)\s*\((.*?)\);", text, re.S)
    if header is None:
        fail(f"no sdl_codec port list in {name}")
    codec_ports = set(re.findall(r"(\w+)\s*(?:,|$)", header.group(1), re.M))
    codec_signals = set(codec_ports)
    for statement in re.findall(r"\bassign\s+([^;]*);", text):
        names = set(re.findall(r"\b([A-Za-z_]\w*)", statement))
        if names & codec_ports:
            codec_signals |= names

    joins = []
    instance = re.compile(r"\b(sdl_\w+)\s+(?:#\s*\((?:[^()]|\([^()]*\))*\)\s*)?(u_\w+)\s*\(")
    for match in instance.finditer(text):
        unit = match.group(1)
        end = text.index(");", match.end())
        for port, signal in re.findall(r"\.(\w+)\s*\(\s*([A-Za-z_]\w*)[^)]*\)",
                                       text[match.end():end]):
            if unit in UNITS:
                joins.append((unit, port, signal))
    return joins, codec_signals


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--codec", required=True, help="sdl_codec.sv")
    parser.add_argument("--sdc", required=True, help="constraint file whose table is rewritten")
    parser.add_argument("--summary", required=True, help="table of every connection")
    parser.add_argument("--period", type=float, default=3200.0)
    parser.add_argument("--external", type=float, default=640.0)
    parser.add_argument("--wire", type=float, default=0.0)
    parser.add_argument("--floor", type=float, default=100.0)
    parser.add_argument("reports", nargs="+")
    args = parser.parse_args()
    period, external, wire, floor = args.period, args.external, args.wire, args.floor

    ports, reg, path, capture = read_reports(args.reports)
    joins, codec_signals = read_codec(args.codec)
    for unit in UNITS:
        if not any(key[0] == unit for key in ports):
            fail(f"no report of {unit}")

    # CONNECTIONS
    # A signal driven by one unit output and read by unit inputs only is a connection. Every
    # other unit port (codec ports, resets, glue) keeps the external budget.
    signals = {}
    for unit, port, signal in joins:
        if (unit, port) not in ports:
            fail(f"{unit}.{port} of sdl_codec is not in the reports")
        signals.setdefault(signal, set()).add((unit, port))
    driver_of, receivers_of = {}, {}
    for signal, ends in sorted(signals.items()):
        drivers = sorted(end for end in ends if ports[end] == "output")
        receivers = sorted(end for end in ends if ports[end] == "input")
        if signal in codec_signals or not receivers or not drivers:
            continue
        if len(drivers) != 1:
            fail(f"signal {signal} has drivers {drivers}")
        driver_of.update({end: drivers[0] for end in receivers})
        receivers_of[drivers[0]] = (signal, receivers)

    # ARRIVAL AND REQUIRED TIMES
    # Longest paths over the port buses, from registers and codec inputs to registers and
    # codec outputs. Each segment inside a unit (from a register or an input to an output or
    # a register) is stretched to its delay times 1 + margin plus the floor. A bus that
    # nothing reaches starts at 0, and one that reaches nothing ends at the period. A settled
    # connection keeps its arrival time whatever the segments around it need.
    inputs = [end for end in ports if ports[end] == "input"]
    outputs = [end for end in ports if ports[end] == "output"]
    into = {end: [] for end in outputs}
    out_of = {end: [] for end in inputs}
    for (unit, source, target), delay in path.items():
        into[(unit, target)].append(((unit, source), delay))
        out_of[(unit, source)].append(((unit, target), delay))

    def times(margin, settled, pad=floor):
        def stretch(delay):
            return delay * (1.0 + margin) + pad

        arrival = {end: external for end in inputs if end not in driver_of}
        required = {end: period - external for end in outputs if end not in receivers_of}
        own_arrival, own_required = {}, {}
        for _ in range(len(ports) + 2):
            changed = False
            for end in outputs:
                value = stretch(reg[end]) if end in reg else 0.0
                for source, delay in into[end]:
                    if source in arrival:
                        value = max(value, arrival[source] + stretch(delay))
                own_arrival[end] = value
                value = settled.get(end, value)
                if arrival.get(end) != value:
                    arrival[end], changed = value, True
            for end, driver in driver_of.items():
                if driver in arrival and arrival.get(end) != arrival[driver] + wire:
                    arrival[end], changed = arrival[driver] + wire, True
            for end in inputs:
                value = period - stretch(capture[end]) if end in capture else period
                for target, delay in out_of[end]:
                    if target in required:
                        value = min(value, required[target] - stretch(delay))
                own_required[end] = value
                if driver_of.get(end) in settled:
                    value = settled[driver_of[end]] + wire
                if required.get(end) != value:
                    required[end], changed = value, True
            for driver, (signal, receivers) in receivers_of.items():
                if driver in settled:
                    value = settled[driver]
                elif all(end in required for end in receivers):
                    value = min(required[end] for end in receivers) - wire
                else:
                    continue
                if required.get(driver) != value:
                    required[driver], changed = value, True
            if not changed:
                break
        else:
            fail("the port buses form a loop")

        slack = {}
        for driver, (signal, receivers) in receivers_of.items():
            late = min(own_required[end] for end in receivers) - wire
            if driver in settled:
                slack[driver] = min(settled[driver] - own_arrival[driver], late - settled[driver])
            else:
                slack[driver] = late - own_arrival[driver]
        return arrival, required, slack

    # A segment between two settled ends keeps what it was given, so only open connections
    # are checked.
    def closes(margin, settled):
        slack = times(margin, settled)[2]
        return all(slack[driver] >= 0.0 for driver in receivers_of if driver not in settled)

    # BUDGETS
    # The budgets are settled in rounds. Each round raises the margin until the worst open
    # connection has no slack left and settles it there, so every segment on a critical path
    # keeps the floor and the same fraction of its own delay. Connections that still have
    # slack at the largest margin are settled halfway between arrival and required time.
    largest = 4.0
    settled, margins = {}, {}
    margin = 0.0
    if not closes(margin, settled):
        fail(f"a connection has negative slack with a floor of {floor:.0f} ps")
    while len(settled) < len(receivers_of):
        if closes(largest, settled):
            arrival, required, slack = times(largest, settled)
            for driver in receivers_of:
                if driver not in settled:
                    settled[driver] = (arrival[driver] + required[driver]) / 2
                    margins[driver] = largest
            break
        low, high = margin, largest
        while high - low > 1e-4:
            middle = (low + high) / 2
            low, high = (middle, high) if closes(middle, settled) else (low, middle)
        margin = low
        arrival, required, slack = times(margin, settled)
        open_slack = {driver: slack[driver] for driver in receivers_of if driver not in settled}
        worst = min(open_slack.values())
        for driver, value in open_slack.items():
            if value <= worst + 1.0:
                settled[driver] = (arrival[driver] + required[driver]) / 2
                margins[driver] = margin
    measured, needed, unused = times(0.0, {}, 0.0)

    # The driver must deliver by its settled arrival time, and every receiver sees that
    # arrival plus the wire allowance as its input delay.
    budgets = {}
    rows = []
    for driver, (signal, receivers) in sorted(receivers_of.items()):
        due = round(settled[driver])
        budgets[driver] = ("output", period - due)
        for end in receivers:
            budgets[end] = ("input", due + wire)
        rows.append((signal, driver, receivers, measured[driver], needed[driver], due,
                     margins[driver]))
    for end, (kind, delay) in budgets.items():
        if delay < 0 or delay > period:
            fail(f"{end[0]}.{end[1]} has a budget of {delay} ps")

    with open(args.summary, "w") as handle:
        handle.write(f"period {period:.0f} external {external:.0f} wire {wire:.0f} "
                     f"floor {floor:.0f}\n")
        handle.write("signal driver receivers arrival required slack due margin\n")
        for signal, driver, receivers, early, late, due, share in rows:
            names = ",".join(f"{unit}.{port}" for unit, port in receivers)
            handle.write(f"{signal} {driver[0]}.{driver[1]} {names} {early:.1f} {late:.1f} "
                         f"{late - early:.1f} {due} {share:.3f}\n")

    # TABLE
    lines = [TABLE_START,
             "# Generated by syn/unit_budgets.py (make synth-unit-budgets) from the netlist of make",
             "# synth-units-large and the connections of sdl_codec. Each entry is the maximum input",
             f"# or output delay of a unit port to clk, in ps, with {wire:.0f} ps of wire between units.",
             "set unit_budgets {"]
    for unit in UNITS:
        lines.append(f"  {unit} {{")
        for (owner, port), (kind, delay) in sorted(budgets.items()):
            if owner == unit:
                lines.append(f"    {port} {{{kind} {delay:.0f}}}")
        lines.append("  }")
    lines += ["}", TABLE_END]
    with open(args.sdc) as handle:
        text = handle.read().split("\n")
    if text.count(TABLE_START) != 1 or text.count(TABLE_END) != 1:
        fail(f"{args.sdc} has no single table between '{TABLE_START}' and '{TABLE_END}'")
    start, end = text.index(TABLE_START), text.index(TABLE_END)
    with open(args.sdc, "w") as handle:
        handle.write("\n".join(text[:start] + lines + text[end + 1:]))


if __name__ == "__main__":
    main()
