#!/usr/bin/env python3
"""Setup timing across the unit boundaries of fm_mlse from the port reports of the unit runs."""
import argparse
import json
import re
import sys
from pathlib import Path

WIRE_PS = 100.0

# The block's rst_n only reaches the reset synchronizer, and the SDC sets it false
FALSE_INPUTS = {"rst_n"}


class CheckError(Exception):
    pass


def sdc_figures(path):
    text = path.read_text()
    figures = {}
    for name in ("clk_period", "input_max", "output_max"):
        match = re.search(rf"^set {name} (\d+)", text, re.M)
        if not match:
            raise CheckError(f"{path}: no {name}")
        figures[name] = float(match.group(1))
    return figures


def base_name(name):
    return re.split(r"[\s\[]", name.lstrip("\\"), maxsplit=1)[0]


def read_connections(path, top):
    design = json.loads(path.read_text())
    modules = design["modules"]
    if top not in modules:
        raise CheckError(f"{path}: no module {top}")
    module = modules[top]
    blackboxes = {name for name, body in modules.items() if body.get("attributes", {}).get("blackbox")}

    # Nets joined by the buffers that struct assignments leave
    parent = {}

    def root(bit):
        while parent.get(bit, bit) != bit:
            bit = parent[bit]
        return bit

    units = {}
    for name, cell in module["cells"].items():
        if cell["type"] == "$buf":
            for a, y in zip(cell["connections"]["A"], cell["connections"]["Y"]):
                if isinstance(a, int) and isinstance(y, int):
                    parent[root(y)] = root(a)
        elif cell["type"] in blackboxes:
            units[name.split(".")[-1]] = cell
        else:
            raise CheckError(f"{path}: {top} has logic between its units ({cell['type']} {name})")

    drivers = {}
    sinks = {}

    def add(node, direction, bits):
        for bit in bits:
            if not isinstance(bit, int):
                continue
            if direction == "driver":
                drivers.setdefault(root(bit), set()).add(node)
            else:
                sinks.setdefault(root(bit), set()).add(node)

    for port, body in module["ports"].items():
        if port != "clk":
            add(("block", port), "driver" if body["direction"] == "input" else "sink", body["bits"])
    for instance, cell in units.items():
        for port, bits in cell["connections"].items():
            if port != "clk":
                add((instance, port), "driver" if cell["port_directions"][port] == "output" else "sink", bits)

    connections = set()
    for net, nodes in sinks.items():
        for driver in drivers.get(net, ()):
            for sink in nodes:
                if driver[0] != "block" or sink[0] != "block":
                    connections.add((driver, sink))
    return {instance: cell["type"] for instance, cell in units.items()}, connections


def read_report(path, module, period):
    if not path.exists():
        raise CheckError(f"{path}: no port report for {module}")
    report = {"input": set(), "output": set(), "launch": {}, "capture": {}, "through": {}}
    fields = [line.split("\t") for line in path.read_text().splitlines()]
    if not fields or fields[-1] != ["end"] or not {"design", "period"} <= {field[0] for field in fields}:
        raise CheckError(f"{path}: incomplete")
    for field in fields[:-1]:
        kind = field[0]
        if kind == "design" and field[1] != module:
            raise CheckError(f"{path}: report of {field[1]}, not {module}")
        elif kind == "period" and float(field[1]) != period:
            raise CheckError(f"{path}: period {field[1]} ps, not {period:.0f} ps")
        elif kind in ("input", "output"):
            report[kind].add(base_name(field[1]))
        elif kind in ("launch", "capture"):
            report[kind][base_name(field[1])] = float(field[2])
        elif kind == "through":
            report[kind][(base_name(field[1]), base_name(field[2]))] = float(field[3])
    ports = [(port, "output") for port in report["launch"]] + [(port, "input") for port in report["capture"]]
    for start, end in report["through"]:
        ports += [(start, "input"), (end, "output")]
    for port, kind in ports:
        if port not in report[kind]:
            raise CheckError(f"{path}: {port} is timed but not listed as an {kind}")
    return report


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True)
    parser.add_argument("--connections", type=Path, required=True, help="Yosys JSON of unit_connections.tcl")
    parser.add_argument("--runs", type=Path, default=Path("build/orfs"))
    parser.add_argument("--sdc", type=Path, default=Path("syn/constraint.sdc"))
    parser.add_argument("--units", help="check only the connections among these units (always fails)")
    args = parser.parse_args()

    try:
        sdc = sdc_figures(args.sdc)
        period = sdc["clk_period"]
        modules, connections = read_connections(args.connections, f"fm_mlse_{args.build}")
    except CheckError as error:
        print(f"FAIL  {error}")
        return 1

    # Scope
    scope = set(modules)
    if args.units:
        scope = {instance for instance, module in modules.items() if module in args.units.split(",")}
        kept = {(driver, sink) for driver, sink in connections if {driver[0], sink[0]} <= scope | {"block"}}
        left_out = len(connections) - len(kept)
        connections = kept

    # Reports
    errors = []
    reports = {}
    for instance in sorted(scope):
        path = args.runs / f"{args.build}_{modules[instance]}" / "port_timing.tsv"
        try:
            reports[instance] = read_report(path, modules[instance], period)
        except CheckError as error:
            errors.append(str(error))
    for driver, sink in sorted(connections):
        for (instance, port), kind in ((driver, "output"), (sink, "input")):
            if instance in reports and port not in reports[instance][kind]:
                errors.append(f"{modules[instance]}: no {kind} {port} in its port report")
    if errors:
        for error in sorted(set(errors)):
            print(f"FAIL  {error}")
        return 1

    drivers_of = {}
    sinks_of = {}
    for driver, sink in connections:
        drivers_of.setdefault(sink, set()).add(driver)
        sinks_of.setdefault(driver, set()).add(sink)

    # Latest arrival at each port, and the longest path after it, with the step that gives it
    arrival = {}
    remaining = {}
    active = set()

    def longest(node, table, forward):
        if node in table:
            return table[node][0]
        if node in active:
            raise CheckError(f"combinational loop through {node[0]}.{node[1]}")
        active.add(node)
        instance, port = node
        choices = []
        if instance == "block":
            if forward and port not in FALSE_INPUTS:
                choices.append((sdc["input_max"], "block"))
            elif not forward:
                choices.append((sdc["output_max"], "block"))
        elif port in reports[instance]["output" if forward else "input"]:
            report = reports[instance]
            choices.append((report["launch" if forward else "capture"].get(port), "unit"))
            for (start, end), delay in report["through"].items():
                near, far = (end, start) if forward else (start, end)
                if near == port and longest((instance, far), table, forward) is not None:
                    choices.append((longest((instance, far), table, forward) + delay, (instance, far)))
        else:
            for other in (drivers_of if forward else sinks_of).get(node, ()):
                if longest(other, table, forward) is not None:
                    wire = 0 if other[0] == "block" else WIRE_PS
                    choices.append((longest(other, table, forward) + wire, other))
        timed = [choice for choice in choices if choice[0] is not None]
        table[node] = max(timed, key=lambda choice: choice[0]) if timed else (None, None)
        active.discard(node)
        return table[node][0]

    rows = []
    untimed = []
    try:
        for driver, sink in connections:
            start, end = longest(driver, arrival, True), longest(sink, remaining, False)
            if start is None or end is None:
                untimed.append((driver, sink))
                continue
            wire = 0 if "block" in (driver[0], sink[0]) else WIRE_PS
            rows.append((start + wire + end, start, wire, end, driver, sink))
    except CheckError as error:
        print(f"FAIL  {error}")
        return 1

    def name(node):
        return node[1] if node[0] == "block" else f"{node[0]}.{node[1]}"

    # Through paths that a connection uses
    def chain(node, table, reverse):
        steps = []
        while node[0] != "block" and isinstance(table[node][1], tuple):
            step = table[node][1]
            if step[0] == node[0]:
                steps.append(f"{name(step)} to {node[1]}" if reverse else f"{name(node)} to {step[1]}")
            node = step
        return steps

    rows.sort(key=lambda row: row[0], reverse=True)
    print(f"{'driver':42} {'receiver':42} {'out':>7} {'wire':>5} {'in':>7} {'sum':>7} {'slack':>7}")
    for total, start, wire, end, driver, sink in rows[:10]:
        print(f"{name(driver):42} {name(sink):42} {start:7.1f} {wire:5.0f} {end:7.1f} {total:7.1f} "
              f"{period - total:7.1f}")
        for step in chain(driver, arrival, True)[::-1] + chain(sink, remaining, False):
            print(f"{'':4}through {step}")

    through = sorted({(name((instance, start)), end, delay) for instance, report in reports.items()
                      for (start, end), delay in report["through"].items()})
    print(f"{len(rows)} timed connections, {len(untimed)} without a timed path, "
          f"{len(through)} paths through a unit from input to output")
    for start, end, delay in through:
        print(f"    through {start} to {end}: {delay:.1f} ps")
    for driver, sink in sorted(untimed):
        print(f"    no timed path from {name(driver)} to {name(sink)}")

    failing = [row for row in rows if row[0] > period]
    for total, start, wire, end, driver, sink in failing:
        print(f"FAIL  {name(driver)} to {name(sink)}: {total:.1f} ps > {period:.0f} ps")
    if args.units:
        print(f"FAIL  partial check of {', '.join(sorted(set(modules[i] for i in scope)))}: "
              f"{left_out} connections left out")
        return 1
    if failing:
        return 1
    print(f"PASS  every connection fits {period:.0f} ps")
    return 0


if __name__ == "__main__":
    sys.exit(main())
