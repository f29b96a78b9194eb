#!/usr/bin/env python3
"""Port budgets of the unit layouts (syn/pnr/budgets.tcl) from the delays of the synthesized units.

Each net between units gets one arrival time: the receiver's input delay, and the cycle less it
is the driver's output delay. E is the worst delay from a register to the net, through other
units' combinational paths, and L the worst from the net to a register; the time left over is
shared between the two sides.
"""

import argparse
import re
import sys
from pathlib import Path

UNITS = ["opq", "agen", "tlb", "trk", "ldal", "stb", "axi"]
PORT_DECL = re.compile(r"^\s*(input|output)\b[^;]*?(\w+)\s*[;,]?\s*(//.*)?$")
INSTANCE = re.compile(r"^\s*\)\s*u_(\w+)\s*\(")
CONNECT = re.compile(r"^\s*\.(\w+)\((\w*)\)")
ASSIGN = re.compile(r"^\s*assign\s+(\w+)\s*=\s*(.*);")
# the spreading of time along paths through units stops once every path is short by at most this
SETTLE_PS = 0.5


def module_ports(path, module):
    """Directions of a module's ports, from its non-ANSI or ANSI declarations."""
    ports = {}
    inside = False
    for line in Path(path).read_text().splitlines():
        if re.match(rf"^\s*module\s+{module}\b", line):
            inside = True
        if not inside:
            continue
        if re.match(r"^\s*endmodule", line):
            break
        match = PORT_DECL.match(line)
        if match and "function" not in line:
            ports[match.group(2)] = match.group(1)
    return ports


def read_measure(path):
    """Per-unit delays: OUT port r, IN port c, FT in out d (picoseconds, slow corner)."""
    outs, ins, through = {}, {}, {}
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "OUT":
            outs[fields[1]] = max(outs.get(fields[1], 0.0), float(fields[2]))
        elif fields[0] == "IN":
            ins[fields[1]] = max(ins.get(fields[1], 0.0), float(fields[2]))
        elif fields[0] == "FT":
            key = (fields[1], fields[2])
            through[key] = max(through.get(key, 0.0), float(fields[3]))
        else:
            sys.exit(f"budgets: unparsed line in {path}: {line}")
    return outs, ins, through


def read_table(path):
    """Arrivals of a committed table, by unit and port."""
    table = {}
    unit = None
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if not fields or fields[0].startswith("#") or fields[0] == "set" or fields[0] == "}":
            unit = None if fields[:1] == ["}"] else unit
            continue
        if len(fields) == 2 and fields[1] == "{":
            unit = fields[0]
            table[unit] = {}
        elif len(fields) == 2 and unit is not None:
            table[unit][fields[0]] = float(fields[1])
        else:
            sys.exit(f"budgets: unparsed line in {path}: {line}")
    return table


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", required=True)
    parser.add_argument("--measure", required=True, help="folder of m_<unit>.txt")
    parser.add_argument("--config", required=True, help="build name, for the file's first line")
    parser.add_argument("--period", type=float, default=2500.0)
    parser.add_argument("--top-share", type=float, default=0.2)
    parser.add_argument("--floor", type=float, default=250.0)
    parser.add_argument("--margin", type=float, default=300.0)
    parser.add_argument("--through", type=float, default=150.0)
    parser.add_argument("--out", required=True)
    parser.add_argument("--keep", help="table whose arrivals stay on every net of the --keep-units")
    parser.add_argument("--keep-units", nargs="*", default=[], help="units laid out with the --keep table")
    args = parser.parse_args()

    period = args.period
    top_outside = args.top_share * period
    rtl = Path(args.rtl)
    top_ports = module_ports(rtl / "dvl_top.v", "dvl_top")
    if not top_ports:
        sys.exit("budgets: no ports found in dvl_top")

    # unit port to net, from the named connections of dvl_top
    connect = {unit: {} for unit in UNITS}
    current = None
    assigns = {}
    for line in (rtl / "dvl_top.v").read_text().splitlines():
        match = INSTANCE.match(line)
        if match:
            current = match.group(1) if match.group(1) in connect else None
            continue
        match = CONNECT.match(line)
        if match and current:
            connect[current][match.group(1)] = match.group(2)
            continue
        if re.match(r"^\s*\);", line):
            current = None
        match = ASSIGN.match(line)
        if match:
            assigns[match.group(1)] = re.findall(r"\b([a-z]\w*)\b", match.group(2))

    directions = {unit: module_ports(rtl / f"dvl_{unit}.v", f"dvl_{unit}") for unit in UNITS}
    for unit in UNITS:
        if not connect[unit]:
            sys.exit(f"budgets: no connections of u_{unit} in dvl_top")
        missing = set(connect[unit]) - set(directions[unit])
        if missing:
            sys.exit(f"budgets: ports of u_{unit} without a direction: {sorted(missing)}")

    measures = {}
    for unit in UNITS:
        path = Path(args.measure) / f"m_{unit}.txt"
        if not path.is_file():
            sys.exit(f"budgets: no measurement {path}")
        measures[unit] = read_measure(path)

    # nets that reach a top output through the top's own glue count as top outputs
    top_out_nets = {name for name, direction in top_ports.items() if direction == "output"}
    for target, sources in assigns.items():
        if target in top_out_nets:
            top_out_nets.update(sources)
    top_in_nets = {name for name, direction in top_ports.items() if direction == "input"}

    early = {}
    late = {}
    for net in top_in_nets:
        early[net] = top_outside
    for net in top_out_nets:
        late[net] = top_outside
    edges = []
    for unit in UNITS:
        outs, ins, through = measures[unit]
        for port, delay in outs.items():
            net = connect[unit].get(port)
            if net:
                early[net] = max(early.get(net, 0.0), delay)
        for port, delay in ins.items():
            net = connect[unit].get(port)
            if net:
                late[net] = max(late.get(net, 0.0), delay)
        for (source, target), delay in through.items():
            source_net = connect[unit].get(source)
            target_net = connect[unit].get(target)
            if source_net and target_net:
                edges.append((source_net, target_net, delay, unit))

    # longest paths through the combinational paths of the units
    for _ in range(len(edges) + 1):
        changed = False
        for source, target, delay, _unit in edges:
            if source in early and early[source] + delay > early.get(target, 0.0):
                early[target] = early[source] + delay
                changed = True
            if target in late and late[target] + delay > late.get(source, 0.0):
                late[source] = late[target] + delay
                changed = True
        if not changed:
            break
    else:
        sys.exit("budgets: a combinational loop runs through the units")

    # nets of units already laid out keep the arrivals those layouts were timed with
    kept = {}
    if args.keep_units:
        if not args.keep:
            sys.exit("budgets: --keep-units needs --keep")
        previous = read_table(args.keep)
        for unit in args.keep_units:
            if unit not in previous:
                sys.exit(f"budgets: {args.keep} has no unit {unit}")
            for port, net in connect[unit].items():
                if port == "clk" or not net:
                    continue
                if port not in previous[unit]:
                    sys.exit(f"budgets: {args.keep} has no arrival for {unit} port {port}")
                if net in kept and kept[net] != previous[unit][port]:
                    sys.exit(f"budgets: {args.keep} gives net {net} two arrivals")
                kept[net] = previous[unit][port]

    arrival = {}
    for net in set(early) | set(late):
        if net in kept:
            arrival[net] = kept[net]
            continue
        if net in top_in_nets:
            arrival[net] = top_outside
            continue
        head = early.get(net, 0.0)
        tail = late.get(net, 0.0)
        spare = period - head - tail
        # the spare time goes to both sides in proportion to their delays plus a fixed part, so
        # a registered output keeps room for the wire and buffers that placement adds
        share = head + spare * (head + args.floor) / (head + tail + 2 * args.floor)
        # and each side keeps at least the margin where the spare time allows it
        if spare >= 2 * args.margin:
            share = min(max(share, head + args.margin), period - tail - args.margin)
        if net in top_out_nets:
            share = min(share, period - top_outside)
        arrival[net] = share

    # A combinational path through a unit also passes an input and an output buffer after
    # placement, so it gets its delay plus the margin of a feedthrough, taken from both of its
    # nets where they have time to spare.
    for _ in range(len(edges) + 1):
        changed = False
        for source, target, delay, _unit in edges:
            if source not in arrival or target not in arrival:
                continue
            short = delay + args.through - (arrival[target] - arrival[source])
            if short <= SETTLE_PS:
                continue
            if source not in top_in_nets and source not in kept:
                room = arrival[source] - (early.get(source, 0.0) + args.through)
                move = min(short / 2 if target not in top_out_nets and target not in kept else short, max(room, 0.0))
                arrival[source] -= move
                short -= move
            if target not in top_out_nets and target not in kept and short > 0:
                room = period - late.get(target, 0.0) - args.through - arrival[target]
                arrival[target] += min(short, max(room, 0.0))
            changed = True
        if not changed:
            break

    # a combinational path through a unit is given what lies between its two arrivals, to within
    # the settling step of the loop above
    tight = []
    for source, target, delay, unit in edges:
        if source in arrival and target in arrival and arrival[target] - arrival[source] < delay + args.through - SETTLE_PS:
            tight.append((unit, source, target, delay, arrival[target] - arrival[source]))

    lines = [
        f"# generated by syn/pnr/budgets.py for the {args.config} build from the port delays of the",
        "# synthesized units (make pnr-budgets); arrival time of each port's net in ps, input delay",
        "# for an input and the cycle less it for an output",
    ]
    if args.keep_units:
        lines.append(f"# nets of {', '.join(args.keep_units)} keep the arrivals of the table they were laid out with")
    lines.append("set budget_arrival {")
    for unit in UNITS:
        lines.append(f"  {unit} {{")
        for port in sorted(connect[unit]):
            if port == "clk":
                continue
            net = connect[unit][port]
            lines.append(f"    {port} {arrival.get(net, period / 2):.0f}")
        lines.append("  }")
    # the whole top, for its synthesis in the same flow
    lines.append("  top {")
    for port in sorted(top_ports):
        if port == "clk":
            continue
        share = top_outside if top_ports[port] == "input" else period - top_outside
        lines.append(f"    {port} {share:.0f}")
    lines.append("  }")
    lines.append("}")
    Path(args.out).write_text("\n".join(lines) + "\n")

    for unit, source, target, delay, given in sorted(tight):
        print(f"budgets: {unit} {source} -> {target} needs {delay:.0f} ps and {args.through:.0f} ps for its "
              f"buffers, given {given:.0f} ps")
    print(f"budgets: {sum(len(connect[u]) for u in UNITS)} unit ports, {len(edges)} paths through units, "
          f"{len(tight)} given less than their synthesized delay and buffers, {len(kept)} nets kept")


if __name__ == "__main__":
    main()
