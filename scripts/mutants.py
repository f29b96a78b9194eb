#!/usr/bin/env python3
import argparse
import concurrent.futures
import glob
import os
import random
import re
import shutil
import signal
import subprocess
import sys
import time

import regress

UNITS = ["opq", "agen", "tlb", "trk", "ldal", "stb", "axi"]
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "waiver"]
NOTICE = ("# deliberate test bugs: scripts/mutants.py run applies each row to a copy of rtl/ in the build folder, "
          "never to the design itself\n")
MAX_WAIVED = 2

# a row whose waiver column starts with this is an equivalent mutant, proved by the prove command
EQUIVALENT = "equivalent"

SKIP = re.compile(r"^\s*(//|`|\.|\)|input\b|output\b|inout\b|wire\b|reg\b|integer\b|genvar\b|localparam\b|"
                  r"parameter\b|module\b|endmodule\b|function\b|endfunction\b|task\b|endtask\b|for\b|\$)")
CONTROL_NAME = re.compile(r"(valid|ready|state)", re.IGNORECASE)

# fixed operator list: name, pattern, replacement
OPERATORS = [
    ("eq-to-ne", re.compile(r"=="), "!="),
    ("ne-to-eq", re.compile(r"!="), "=="),
    ("and-to-or", re.compile(r"&&"), "||"),
    ("or-to-and", re.compile(r"\|\|"), "&&"),
    ("lt-to-le", re.compile(r"(?<![<\-])<(?![<=])"), "<="),
    ("le-to-lt", re.compile(r"(?<!<)<="), "<"),
    ("gt-to-ge", re.compile(r"(?<![>\-=])>(?![>=])"), ">="),
    ("ge-to-gt", re.compile(r"(?<![>=])>="), ">"),
    ("add-to-sub", re.compile(r" \+ "), " - "),
    ("sub-to-add", re.compile(r" - "), " + "),
    ("flip-bit", re.compile(r"\b\d+'(b[01_]+|d[0-9_]+|h[0-9a-fA-F_]+)\b"), None),
    ("negate-if", re.compile(r"\bif \("), None),
    ("drop-not", re.compile(r"!(?!=)"), ""),
]


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def assignment(text):
    # first assignment operator outside brackets, as (start, end), or None
    depth = 0
    for index, char in enumerate(text):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and text.startswith("<=", index) and text[index - 1:index] != "<":
            return index, index + 2
        elif depth == 0 and char == "=" and text[index - 1:index] not in "=!<>" and text[index + 1:index + 2] != "=":
            return index, index + 1
    return None


def lhs_name(text):
    span = assignment(text)
    if not span:
        return ""
    before = text[:span[0]].rstrip()
    match = re.search(r"([A-Za-z_]\w*)\s*(\[[^\]]*\])*$", before)
    return match.group(1) if match else ""


def flip(constant):
    width, rest = constant.split("'")
    base, digits = rest[0], rest[1:].replace("_", "")
    if base == "b":
        return f"{width}'b{digits[:-1]}{'1' if digits[-1] == '0' else '0'}"
    if base == "d":
        return f"{width}'d{int(digits) ^ 1}"
    return f"{width}'h{digits[:-1]}{int(digits[-1], 16) ^ 1:x}"


def negate_if(text, start):
    open_at = text.index("(", start)
    depth = 0
    for index in range(open_at, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            return text[:open_at + 1] + "!(" + text[open_at + 1:index] + "))" + text[index + 1:]
    return None


def mutations(text):
    code = strip_comment(text)
    span = assignment(code)
    protected = range(span[0], span[1]) if span else range(0)
    found = []
    for name, pattern, replacement in OPERATORS:
        for match in pattern.finditer(code):
            if match.start() in protected or (span and match.start() < span[0] and name != "negate-if"
                                              and not code.lstrip().startswith(("if", "else if", "case"))):
                continue
            if name == "flip-bit":
                new = code[:match.start()] + flip(match.group(0)) + code[match.end():]
            elif name == "negate-if":
                new = negate_if(code, match.start())
            else:
                new = code[:match.start()] + replacement + code[match.end():]
            if new and new != code:
                found.append((name, new))
    return found


def classify(path):
    control, data = [], []
    in_always = opened = False
    depth = 0
    with open(path) as handle:
        lines = handle.read().split("\n")
    for number, text in enumerate(lines, 1):
        code = strip_comment(text)
        if re.match(r"\s*always\b", code):
            in_always, opened, depth = True, False, 0
        inside = in_always

        # an always block ends where its begin-end or case nesting closes, or at its single statement
        opens = len(re.findall(r"\b(begin|case[xz]?)\b", code))
        depth += opens - len(re.findall(r"\b(end|endcase)\b", code))
        opened = opened or opens > 0
        if in_always and depth <= 0 and (opened or ";" in code):
            in_always = False
        if not code.strip() or SKIP.match(code) or not mutations(text):
            continue
        branch = inside and re.search(r"\b(if|case[xz]?)\b|\?", code)
        if branch or CONTROL_NAME.search(lhs_name(code)):
            control.append(number)
        else:
            data.append(number)
    return lines, control, data


def shuf(items, count):
    result = subprocess.run(["shuf", "-n", str(count)], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.split("\n") if line]


def read_table(path):
    rows = []
    with open(path) as handle:
        for text in handle:
            if text.startswith("#") or not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            if fields[0] == "id":
                continue
            fields += [""] * (len(COLUMNS) - len(fields))
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def draw(args):
    rows = read_table(args.table) if os.path.exists(args.table) else []
    taken = {(row["file"], row["old"]) for row in rows}
    pools = {"control": [], "data": []}
    sources = {}
    for unit in UNITS:
        top = os.path.join(args.rtl, f"dvl_{unit}.v")
        if not os.path.exists(top):
            sys.exit(f"draw: {top} is missing, every unit must exist before the draw")

        # a unit owns its own file and its submodules, named dvl_UNIT_*.v
        for path in [top] + sorted(glob.glob(os.path.join(args.rtl, f"dvl_{unit}_*.v"))):
            lines, control, data = classify(path)
            sources[path] = lines
            pools["control"] += [f"{unit}:{path}:{number}" for number in control
                                 if (path, lines[number - 1].strip()) not in taken]
            pools["data"] += [f"{unit}:{path}:{number}" for number in data
                              if (path, lines[number - 1].strip()) not in taken]

    picked = shuf(pools["control"], args.count // 2) + shuf(pools["data"], args.count - args.count // 2)
    next_id = max([int(row["id"]) for row in rows], default=0) + 1
    new_rows = []
    for entry in picked:
        unit, path, number = entry.split(":")
        text = sources[path][int(number) - 1]
        name, new = random.Random(entry).choice(mutations(text))
        new_rows.append([str(next_id), unit, path, number, text.strip(), new.strip(), args.test, ""])
        next_id += 1

    exists = os.path.exists(args.table)
    os.makedirs(os.path.dirname(args.table) or ".", exist_ok=True)
    with open(args.table, "a") as out:
        if not exists:
            out.write(NOTICE)
            out.write("\t".join(COLUMNS) + "\n")
        for row in new_rows:
            out.write("\t".join(row) + "\n")
    print(f"draw: {len(new_rows)} rows added to {args.table}")
    return 0


def apply(row, rtl_copy):
    path = os.path.join(rtl_copy, os.path.basename(row["file"]))
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    # white space inside a line is not compared, so reformatting never loses a row
    old = " ".join(row["old"].split())
    if not (0 <= index < len(lines) and " ".join(lines[index].split()) == old):
        # the line moved since the draw: take the copy of its text nearest to where it was
        matches = sorted((abs(number - index), number) for number, text in enumerate(lines)
                         if " ".join(text.split()) == old)
        if not matches or (len(matches) > 1 and matches[0][0] == matches[1][0]):
            return None
        index = matches[0][1]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return index + 1


def run(args):
    if not os.path.exists(args.table):
        print(f"mutants: {args.table} is missing")
        print("0 passed, 1 failed")
        return 1
    rows = [row for row in read_table(args.table) if (not args.units or row["unit"] in args.units)
            and (not args.ids or row["id"] in args.ids)]
    waived = [row for row in read_table(args.table)
              if row["waiver"].strip() and not row["waiver"].startswith(EQUIVALENT)]
    killed = failed = excused = 0
    if len(waived) > MAX_WAIVED:
        print(f"mutants: {len(waived)} waived rows, at most {MAX_WAIVED} are allowed")
        failed += 1
    if not rows:
        print(f"mutants: no rows for units {' '.join(args.units or UNITS)}")
        failed += 1

    def mutate_and_run(row, work):
        rtl_copy = os.path.join(work, "rtl")
        shutil.rmtree(work, ignore_errors=True)
        shutil.copytree(args.rtl, rtl_copy)
        fields = row["test"].split()
        where = apply(row, rtl_copy)
        if len(fields) < 3:
            return "error", f"no test named ({row['test']!r})"
        if where is None:
            return "error", "line gone, the row leaves the table"
        unit = fields[1] if fields[1] in regress.UNITS else None
        if not regress.build(fields[0], rtl_copy, os.path.join(work, "tb"), os.path.join(work, "build.log"),
                             unit=unit, tb_flags=args.tb_flags):
            return "error", f"does not build (log {work}/build.log), the row leaves the table"
        status, detail, _ = regress.run(regress.binary(os.path.join(work, "tb"), unit), fields[1], fields[2],
                                        fields[3:], os.path.join(work, "test.log"), args.timeout)
        outcome = {"pass": "survived", "fail": "killed", "crash": "killed", "timeout": "error"}[status]
        detail = detail or "test passed"
        if status == "timeout":
            detail += ", not a kill"
        return outcome, detail

    def attempt(row):
        # the model of each row is removed after its run, the logs and the mutated copy stay
        work = os.path.join(args.build, row["id"])
        try:
            outcome, detail = mutate_and_run(row, work)
        except OSError as error:
            outcome, detail = "error", f"{type(error).__name__}: {error}"
        shutil.rmtree(os.path.join(work, "tb"), ignore_errors=True)
        return outcome, detail

    proved = [row for row in rows if row["waiver"].startswith(EQUIVALENT)]
    rows = [row for row in rows if not row["waiver"].startswith(EQUIVALENT)]
    for row in proved:
        print(f"EQUIVALENT {row['id']} {row['unit']} {row['file']}:{row['line']}: {row['waiver']} "
              f"(proof not rerun here: make mutant-proofs)", flush=True)

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // 2)) as pool:
        for row, (outcome, detail) in zip(rows, pool.map(attempt, rows)):
            label = f"{row['id']} {row['unit']} {row['file']}:{row['line']}"
            if outcome == "survived" and row["waiver"].strip():
                outcome, detail = "waived", row["waiver"].strip()
            if outcome == "killed":
                killed += 1
            elif outcome == "waived":
                excused += 1
            else:
                failed += 1
            print(f"{outcome.upper()} {label} [{row['test']}]: {detail}", flush=True)
            results.append([row["id"], outcome, detail])

    os.makedirs(args.build, exist_ok=True)
    with open(os.path.join(args.build, "results.tsv"), "w") as out:
        out.writelines("\t".join(result) + "\n" for result in results)
    with open(os.path.join(args.build, "tally.txt"), "w") as out:
        out.write(f"{killed + excused} {failed}\n")
    print(f"mutants: {killed} killed, {excused} waived")
    print(f"{killed + excused} passed, {failed} failed")
    return 0 if failed == 0 else 1


def prove(args):
    # equivalence of each row's mutant with the design, by eqy on the row's module alone
    params = regress.config_params(args.rtl, args.config)
    rows = [row for row in read_table(args.table)
            if (row["id"] in args.ids if args.ids else row["waiver"].startswith(EQUIVALENT))]
    failed = 0
    for row in rows:
        work = os.path.abspath(os.path.join(args.build, row["id"]))
        rtl_copy = os.path.join(work, "rtl")
        shutil.rmtree(work, ignore_errors=True)
        shutil.copytree(args.rtl, rtl_copy)
        if apply(row, rtl_copy) is None:
            print(f"NOT PROVED {row['id']}: line gone")
            failed += 1
            continue
        name = os.path.basename(row["file"])
        top = os.path.splitext(name)[0]
        with open(os.path.join(rtl_copy, "dvl_files.f")) as handle:
            files = [line.strip() for line in handle if line.strip().endswith(".v")]
        def design(folder):
            sources = " ".join(os.path.join(folder, item) for item in files if item != "dvl_top.v")
            return (f"read_slang -I{folder} {' '.join(params)} {sources} --top {top}\n"
                    f"prep -top {top}\nmemory_map\n")
        # a unit splits into thousands of partitions, and sat proves each inside one yosys process where sby
        # would start a solver per partition; sby takes any partition that sat leaves undecided
        with open(os.path.join(work, "mutant.eqy"), "w") as out:
            out.write("[gold]\n" + design(os.path.abspath(args.rtl)) + "\n[gate]\n" + design(rtl_copy)
                      + "\n[strategy sat]\nuse sat\ndepth 4\n"
                      + "\n[strategy sby]\nuse sby\ndepth 4\nengine smtbmc bitwuzla\n")
        start = time.monotonic()
        with open(os.path.join(work, "eqy.log"), "w") as log:
            process = subprocess.Popen(["eqy", "-f", "mutant.eqy", "-j", str(args.jobs)], cwd=work, stdout=log,
                                       stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL, start_new_session=True)
            try:
                code = process.wait(timeout=args.timeout)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                code = None
        seconds = time.monotonic() - start
        with open(os.path.join(work, "eqy.log"), errors="replace") as log:
            good = code == 0 and "DONE (PASS" in log.read()
        detail = f"time-out after {args.timeout} s" if code is None else f"{seconds:.0f} s"
        print(f"{'PROVED' if good else 'NOT PROVED'} {row['id']} {row['unit']} {row['file']}:{row['line']} "
              f"at {args.config} sizes, {detail} (log {work}/eqy.log)", flush=True)
        failed += 0 if good else 1
    print(f"{len(rows) - failed} passed, {failed} failed")
    return 0 if rows and failed == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    draw_parser.add_argument("--rtl", default="rtl")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--test", required=True, help="run line for every new row, as in regress.txt")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    run_parser.add_argument("--rtl", default="rtl")
    run_parser.add_argument("--build", default="build/mutants")
    run_parser.add_argument("--timeout", type=int, default=300)
    run_parser.add_argument("--units", nargs="*")
    run_parser.add_argument("--ids", nargs="*")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count())
    run_parser.add_argument("--tb-flags", default="")
    prove_parser = commands.add_parser("prove")
    prove_parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    prove_parser.add_argument("--rtl", default="rtl")
    prove_parser.add_argument("--build", default="build/mutant-proofs")
    prove_parser.add_argument("--config", default="x_small")
    prove_parser.add_argument("--jobs", type=int, default=os.cpu_count())
    prove_parser.add_argument("--timeout", type=int, default=2400)
    prove_parser.add_argument("--ids", nargs="*", help="rows to prove; default: the rows marked equivalent")
    args = parser.parse_args()
    return {"draw": draw, "run": run, "prove": prove}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
