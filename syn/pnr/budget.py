#!/usr/bin/env python3
"""Split points of the nets between units"""

import argparse
import re
import sys
from pathlib import Path

PERIOD = 2500.0
BLOCK_INPUT_ARRIVAL = 0.30 * PERIOD
BLOCK_OUTPUT_REQUIRED = 0.60 * PERIOD
GLUE_DELAY = 60.0
# Layout adds port buffers and the wire across the unit to every path that
# ends or starts at a port, about 70 ps on the first layouts of a path from
# an input to an output, which a netlist timed without wires does not show.
LAYOUT_ALLOWANCE = 75.0
# Port paths also carry the reference register's early-to-late clock spread.
REFERENCE_SPREAD = 16.5
PORT_ALLOWANCE = LAYOUT_ALLOWANCE + REFERENCE_SPREAD
SHARE_STEP = 0.002
TABLE_START = "# Split points, written by syn/pnr/budget.py"
TABLE_END = "# End of split points"


class BudgetError(Exception):
    pass


def bus_of(name):
    return re.sub(r"\[.*$", "", name)


def read_top(top_file):
    text = top_file.read_text()
    header = text[: text.index(");")]
    block_ports = set(re.findall(r"\b(?:input|output)\s+(?:wire\s+)?(?:\[[^\]]+\]\s+)?(\w+)", text))
    block_ports |= set(re.findall(r"\b(\w+_[io])\b", header))
    connections = []
    for match in re.finditer(r"\n  (kdy_\w+) u_\w+ \((.*?)\n  \);", text, re.S):
        unit, body = match.groups()
        for port, expression in re.findall(r"\.(\w+)\s*\(([^)]*)\)", body):
            names = re.findall(r"(?<!')\b([a-z]\w*)\b", re.sub(r"\[[^\]]*\]", "", expression))
            connections.append((unit, port, names))
    assigns = re.findall(r"assign\s+(\w+)\s*=\s*([^;]*);", text)
    return block_ports, connections, assigns


def net_groups(block_ports, connections, assigns):
    parent = {}

    def find(name):
        parent.setdefault(name, name)
        while parent[name] != name:
            parent[name] = parent[parent[name]]
            name = parent[name]
        return name

    def join(first, second):
        parent[find(first)] = find(second)

    for target, expression in assigns:
        for name in re.findall(r"(?<!')\b([a-z]\w*)\b", re.sub(r"\[[^\]]*\]", "", expression)):
            join(name, target)
    groups = {}
    for unit, port, names in connections:
        if port in ("clk_i", "rst_ni") or port in block_ports:
            continue
        if not names:
            raise BudgetError(f"{unit}.{port} has no net")
        group = find(names[0])
        groups.setdefault(group, {"senders": set(), "receivers": set(), "block_output": False})
        side = "senders" if port.endswith("_o") else "receivers"
        groups[group][side].add((unit, port))
    for group in groups:
        members = [name for name in parent if find(name) == group]
        groups[group]["block_output"] = any(name in block_ports for name in members)
    return groups


def read_port_timing(path):
    if not path.is_file():
        raise BudgetError(f"missing {path}")
    reg_out, in_reg, in_out = {}, {}, {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        try:
            if fields[0] == "reg_out" and len(fields) == 3:
                bus = bus_of(fields[1])
                reg_out[bus] = max(reg_out.get(bus, 0.0), float(fields[2]) + PORT_ALLOWANCE)
            elif fields[0] == "in_reg" and len(fields) == 3:
                in_reg[fields[1]] = float(fields[2]) + PORT_ALLOWANCE
            elif fields[0] == "in_out" and len(fields) == 4:
                key = (fields[1], bus_of(fields[2]))
                in_out[key] = max(in_out.get(key, 0.0), float(fields[3]) + PORT_ALLOWANCE)
            else:
                raise ValueError
        except (IndexError, ValueError) as error:
            raise BudgetError(f"{path}:{number}: cannot parse '{line}'") from error
    return reg_out, in_reg, in_out


def solve(groups, timing, block_ports):
    group_of = {}
    for name, group in groups.items():
        for unit, port in group["senders"] | group["receivers"]:
            group_of[(unit, port)] = name

    def window(name, arrival_of, required_of, earliest, latest):
        group = groups[name]
        arrival = earliest
        for unit, port in group["senders"]:
            reg_out, _, in_out = timing[unit]
            arrival = max(arrival, reg_out.get(port, 0.0))
            for (in_bus, out_bus), delay in in_out.items():
                if out_bus == port and in_bus not in ("clk_i", "rst_ni"):
                    source = BLOCK_INPUT_ARRIVAL if in_bus in block_ports else arrival_of[group_of[(unit, in_bus)]]
                    arrival = max(arrival, source + delay)
        required = latest
        for unit, port in group["receivers"]:
            _, in_reg, in_out = timing[unit]
            if port in in_reg:
                required = min(required, PERIOD - in_reg[port])
            for (in_bus, out_bus), delay in in_out.items():
                if in_bus == port:
                    sink = BLOCK_OUTPUT_REQUIRED if out_bus in block_ports else required_of[group_of[(unit, out_bus)]]
                    required = min(required, sink - delay)
        return arrival, required

    # Propagate the earliest and latest times along paths through units
    earliest = {name: 0.0 for name in groups}
    latest = {
        name: BLOCK_OUTPUT_REQUIRED - GLUE_DELAY if group["block_output"] else PERIOD
        for name, group in groups.items()
    }
    for _ in range(len(groups) + 1):
        changed = False
        for name in groups:
            arrival, required = window(name, earliest, latest, earliest[name], latest[name])
            if arrival > earliest[name] + 0.5 or required < latest[name] - 0.5:
                earliest[name], latest[name] = arrival, required
                changed = True
        if not changed:
            break
    else:
        raise BudgetError("path times did not settle")

    # Split every net in the middle of its slack or of its overrun
    split = {
        name: min(max((earliest[name] + latest[name]) / 2.0, 0.05 * PERIOD), 0.95 * PERIOD)
        for name in groups
    }

    # Recentre each net that has slack between the splits of its neighbours.
    # A net at the end of a chain of units that overruns the period is
    # otherwise held to the far end's required time, although the unit next
    # to it has slack. A net without slack keeps its split, so the overrun
    # stays at the ends of the chain.
    for _ in range(100):
        moved = 0.0
        for name in sorted(groups):
            base_latest = BLOCK_OUTPUT_REQUIRED - GLUE_DELAY if groups[name]["block_output"] else PERIOD
            arrival, required = window(name, split, split, 0.0, base_latest)
            if arrival <= required:
                centre = min(max((arrival + required) / 2.0, 0.05 * PERIOD), 0.95 * PERIOD)
                moved = max(moved, abs(centre - split[name]))
                split[name] = centre
        if moved < 0.5:
            break
    return earliest, latest, split


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", type=Path, default=Path("rtl/top/kdy_vpu.v"))
    parser.add_argument("--sdc", type=Path, default=Path("syn/pnr/kdy_unit.sdc"))
    parser.add_argument("timing", type=Path, help="folder of the units' port timing files")
    args = parser.parse_args()

    try:
        block_ports, connections, assigns = read_top(args.top)
        groups = net_groups(block_ports, connections, assigns)
        units = sorted({unit for unit, _, _ in connections})
        timing = {}
        for unit in units:
            print(f"budget: reading {unit}", file=sys.stderr)
            timing[unit] = read_port_timing(args.timing / f"{unit}.txt")
        earliest, latest, split_time = solve(groups, timing, block_ports)
    except BudgetError as error:
        print(f"budget: FAIL: {error}", file=sys.stderr)
        return 1

    lines = [TABLE_START, "# Unit, port and sender's share", "set crossing_split {"]
    for name in sorted(groups):
        share = round(split_time[name] / PERIOD / SHARE_STEP) * SHARE_STEP
        note = f"{earliest[name]:.0f} {PERIOD - latest[name]:.0f}"
        for unit, port in sorted(groups[name]["senders"] | groups[name]["receivers"]):
            lines.append(f"  {unit:<8} {port:<24} {share:.3f}")
        print(f"budget: {name:<24} sender {earliest[name]:6.0f} ps, receiver {PERIOD - latest[name]:6.0f} ps,"
              f" split at {share:.3f} ({note})", file=sys.stderr)
    lines += ["}", TABLE_END]

    text = args.sdc.read_text()
    start, end = text.find(TABLE_START), text.find(TABLE_END)
    if start < 0 or end < 0:
        print(f"budget: FAIL: {args.sdc} has no split point table", file=sys.stderr)
        return 1
    args.sdc.write_text(text[:start] + "\n".join(lines) + text[end + len(TABLE_END):])
    print(f"budget: {len(groups)} nets written to {args.sdc}", file=sys.stderr)
    return 0


if __name__ == "__main__":
    sys.exit(main())
