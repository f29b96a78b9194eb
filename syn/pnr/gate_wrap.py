#!/usr/bin/env python3
"""Put a dvl_top with the RTL's parameters and ports around a synthesized dvl_top.

The netlist's own module is renamed dvl_top_gate. The wrapper's parameters do
not reach the netlist, which keeps the sizes it was synthesized with, so a
testbench that asks for other sizes sees port widths that differ.
"""
import argparse
import re
import sys
from pathlib import Path

parser = argparse.ArgumentParser()
parser.add_argument("--rtl-top", required=True, help="rtl/dvl_top.v")
parser.add_argument("--netlist", required=True)
parser.add_argument("--out", required=True, help="the renamed netlist and its wrapper")
args = parser.parse_args()

rtl = Path(args.rtl_top).read_text()
match = re.search(r"^module dvl_top\b.*?^\);", rtl, re.S | re.M)
if not match:
    sys.exit("gate_wrap: no dvl_top header in " + args.rtl_top)
header = match.group(0)
ports = re.findall(r"^\s*(?:input|output)\b[^,\n]*?(\w+)\s*,?\s*$", header, re.M)
if not ports:
    sys.exit("gate_wrap: no ports in the dvl_top header")

netlist = Path(args.netlist).read_text()
netlist, count = re.subn(r"^module dvl_top\s*\(", "module dvl_top_gate(", netlist, flags=re.M)
if count != 1:
    sys.exit(f"gate_wrap: expected one module dvl_top in {args.netlist}, found {count}")
gate_header = re.search(r"^module dvl_top_gate\(.*?\);", netlist, re.S | re.M).group(0)
gate_ports = {name.strip() for name in gate_header.split("(", 1)[1].rsplit(")", 1)[0].split(",")}
missing = [port for port in ports if port not in gate_ports]
if missing:
    sys.exit("gate_wrap: netlist lacks ports " + " ".join(missing))

connections = ",\n".join(f"      .{port}({port})" for port in ports)
wrapper = f"""`include "dvl_defs.vh"

{header}

  dvl_top_gate u_gate (
{connections}
  );

endmodule
"""
Path(args.out).write_text("// written by gate_wrap.py from a synthesized netlist\n" + netlist + "\n" + wrapper)
print(f"gate_wrap: {len(ports)} ports")
