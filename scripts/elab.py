#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys

RAM_FILE = "dvl_ram_1r1w.v"
SECTIONS = ["DVL-LATCH-BEGIN", "DVL-LATCH-END", "DVL-MEMORY-BEGIN", "DVL-MEMORY-END", "DVL-ELAB-END"]


def cells(lines):
    found = []
    source = "unknown source"
    for line in lines:
        match = re.match(r'\s*attribute \\src "([^"]*)"', line)
        if match:
            source = match.group(1)
        match = re.match(r"\s*cell (\S+) (\S+)", line)
        if match:
            found.append((match.group(1), match.group(2), source))
            source = "unknown source"
    return found


def section(lines, begin, end):
    return lines[lines.index(begin) + 1:lines.index(end)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--yosys", default="yosys")
    parser.add_argument("--config", required=True)
    parser.add_argument("--log", required=True)
    args = parser.parse_args()

    script = os.path.relpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "syn", "elab.ys"))
    command = [args.yosys, "-q", "-l", args.log, "-p",
               f"read_slang -F {args.config} --top dvl_top; script {script}"]
    code = subprocess.run(command, stdin=subprocess.DEVNULL, stdout=subprocess.DEVNULL).returncode

    problems = []
    lines = []
    if os.path.exists(args.log):
        with open(args.log, errors="replace") as log:
            lines = [line.rstrip("\n") for line in log]
    if code != 0:
        problems.append(f"yosys exited {code}")
    missing = [name for name in SECTIONS if name not in lines]
    if missing:
        problems.append("log lacks " + ", ".join(missing))

    # the warning list at the end of the log repeats each warning once more
    warnings = sorted({line for line in lines if line.startswith(("Warning:", "ERROR:", "error:"))
                       or re.search(r": (error|warning): ", line)})
    problems += warnings
    problems += [line for line in lines if "Latch inferred for" in line and "No latch" not in line]

    if "DVL-LATCH-BEGIN" in lines and "DVL-LATCH-END" in lines:
        latches = {}
        for kind, name, source in cells(section(lines, "DVL-LATCH-BEGIN", "DVL-LATCH-END")):
            latches[source] = latches.get(source, 0) + 1
        problems += [f"{count} latch cells from {source}" for source, count in sorted(latches.items())]
    if "DVL-MEMORY-BEGIN" in lines and "DVL-MEMORY-END" in lines:
        memories = cells(section(lines, "DVL-MEMORY-BEGIN", "DVL-MEMORY-END"))
        for kind, name, source in memories:
            inside = os.path.basename(source.split(":")[0]) == RAM_FILE
            print(f"memory {name} from {source}{'' if inside else ' outside ' + RAM_FILE}")
            if not inside:
                problems.append(f"memory {name} inferred outside {RAM_FILE}, from {source}")

    for problem in problems:
        print(f"elab {args.config}: {problem}")
    print(f"elab {args.config}: {'FAIL' if problems else 'clean'} (log {args.log})")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
