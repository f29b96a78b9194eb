#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import threading

import regress

# the requirements' figure for lines and for branches over rtl/, in percent
THRESHOLD = 90.0

# units in report order by file name prefix, with every other file shared
UNIT_PREFIXES = [
    ("dvl_opq", "dvl_opq"),
    ("dvl_agen", "dvl_agen*"),
    ("dvl_tlb", "dvl_tlb*"),
    ("dvl_trk", "dvl_trk*"),
    ("dvl_ldal", "dvl_ldal*"),
    ("dvl_stb", "dvl_stb*"),
    ("dvl_axi", "dvl_axi"),
    ("dvl_top", "dvl_top"),
]
SHARED = "shared"

COVER_LINE = re.compile(r"^COVER (\w+): (.*)$")
RANGE = re.compile(r"^(\d+)(?:-(\d+))?$")
DATA_LINE = re.compile(r"^C '(.*)' (\d+)$")
ARMS = ("if", "elsif", "else", "case")


def unit_of(file_name):
    for prefix, unit in UNIT_PREFIXES:
        if file_name.startswith(prefix):
            return unit
    return SHARED


def read_exclusions(path, rtl):
    # file, then a line, a line range or a /pattern/ on the source text, then the reason
    exclusions = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            fields = text.split("#", 1)[0].split(None, 2)
            if not fields:
                continue
            where = f"{path}:{number}"
            if len(fields) < 3:
                sys.exit(f"{where}: an exclusion needs a file, a line range or pattern, and a reason")
            file_name, selector, reason = fields
            source = os.path.join(rtl, file_name)
            if not os.path.isfile(source):
                sys.exit(f"{where}: no file {source}")
            with open(source, errors="replace") as rtl_file:
                source_lines = rtl_file.read().split("\n")
            match = RANGE.match(selector)
            if match:
                first = int(match.group(1))
                last = int(match.group(2) or first)
                if first > last or last > len(source_lines):
                    sys.exit(f"{where}: line range {selector} outside {file_name}")
                lines = set(range(first, last + 1))
            elif len(selector) > 2 and selector.startswith("/") and selector.endswith("/"):
                pattern = re.compile(selector[1:-1])
                lines = {index + 1 for index, line in enumerate(source_lines) if pattern.search(line)}
                if not lines:
                    sys.exit(f"{where}: pattern {selector} matches no line of {file_name}")
            else:
                sys.exit(f"{where}: '{selector}' is neither a line range nor a /pattern/")
            exclusions.append({"file": file_name, "lines": lines, "reason": reason.strip(), "where": where,
                               "points": 0})
    return exclusions


def read_cover_points(path):
    points = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            fields = text.split("#", 1)[0].split()
            if not fields:
                continue
            if len(fields) != 2:
                sys.exit(f"{path}:{number}: a cover point is a group and a kind: {text.strip()}")
            points.append(tuple(fields))
    return points


def read_cover_counts(log_path, counts):
    # the COVER counts of one run added to counts, or the first line that does not parse
    seen = 0
    with open(log_path, errors="replace") as log:
        for text in log:
            text = text.strip()
            if not text.startswith("COVER "):
                continue
            if text.startswith("COVER SUMMARY ") or text.startswith("COVER MISSING "):
                continue
            match = COVER_LINE.match(text)
            if not match:
                return f"unparsed cover line '{text}'"
            group = match.group(1)
            for item in match.group(2).split():
                kind, _, value = item.rpartition("=")
                if not kind or not value.isdigit():
                    return f"unparsed cover count '{item}' in group {group}"
                counts[(group, kind)] = counts.get((group, kind), 0) + int(value)
            seen += 1
    return seen


def read_data(path, rtl):
    # points of the files in rtl/ summed over instances and builds, as line counts and branch counts per file
    rtl_root = os.path.realpath(rtl)
    points = {}
    with open(path, errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = DATA_LINE.match(text)
            if not match:
                sys.exit(f"{path}:{number}: unparsed coverage record")
            keys = {}
            for field in match.group(1).split("\x01")[1:]:
                key, _, value = field.partition("\x02")
                keys[key] = value
            if not all(key in keys for key in ("f", "l", "n", "t", "o")) or not keys["l"].isdigit():
                sys.exit(f"{path}:{number}: coverage record without file, line, column, type or comment")
            source = os.path.realpath(keys["f"])
            if os.path.dirname(source) != rtl_root:
                continue
            key = (os.path.basename(source), int(keys["l"]), keys["n"], keys["t"], keys["o"])
            point = points.setdefault(key, {"count": 0, "span": keys.get("S", keys["l"])})
            point["count"] += int(match.group(2))

    files = {}
    for (name, line, column, kind, comment), point in points.items():
        record = files.setdefault(name, {"lines": {}, "branches": {}})
        for part in point["span"].split(","):
            span = RANGE.match(part)
            if not span:
                sys.exit(f"{path}: unparsed line span '{point['span']}' in {name}")
            first = int(span.group(1))
            for number in range(first, int(span.group(2) or first) + 1):
                record["lines"][number] = max(record["lines"].get(number, 0), point["count"])
        # if, else and case arms, some of them filed as line points, and conditional operator arms
        if kind == "branch" or comment in ARMS:
            record["branches"][(line, column, comment)] = point["count"]
    return files


def apply_exclusions(files, exclusions):
    for exclusion in exclusions:
        record = files.get(exclusion["file"])
        if record is None:
            continue
        for line in exclusion["lines"]:
            if line in record["lines"]:
                del record["lines"][line]
                exclusion["points"] += 1
        for key in [key for key in record["branches"] if key[0] in exclusion["lines"]]:
            del record["branches"][key]
            exclusion["points"] += 1


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def figures(records):
    lines = sum(len(record["lines"]) for record in records)
    lines_hit = sum(1 for record in records for count in record["lines"].values() if count > 0)
    branches = sum(len(record["branches"]) for record in records)
    branches_hit = sum(1 for record in records for count in record["branches"].values() if count > 0)
    return lines_hit, lines, branches_hit, branches


def table_row(name, values):
    lines_hit, lines, branches_hit, branches = values
    return (f"{name:<12} {lines_hit:>6} / {lines:<6} {percent(lines_hit, lines):6.1f}%   "
            f"{branches_hit:>6} / {branches:<6} {percent(branches_hit, branches):6.1f}%")


def report(files, exclusions, runs_text, points_text, path):
    units = [unit for _, unit in UNIT_PREFIXES] + [SHARED]
    out = []
    out.append(f"{'unit':<12} {'lines hit / total':>24}   {'branches hit / total':>24}")
    for unit in units:
        records = [files[name] for name in sorted(files) if unit_of(name) == unit]
        if records:
            out.append(table_row(unit, figures(records)))
        else:
            out.append(f"{unit:<12} no line or branch point")
    total = figures(list(files.values()))
    out.append(table_row("total", total))
    out.append("")

    out.append("files by uncovered lines")
    ranked = sorted(files, key=lambda name: -sum(1 for count in files[name]["lines"].values() if count == 0))
    for name in ranked[:10]:
        record = files[name]
        missed_lines = sorted(line for line, count in record["lines"].items() if count == 0)
        missed_branches = sum(1 for count in record["branches"].values() if count == 0)
        if not missed_lines and not missed_branches:
            continue
        shown = ", ".join(str(line) for line in missed_lines[:12])
        more = f", and {len(missed_lines) - 12} more" if len(missed_lines) > 12 else ""
        out.append(f"  {name}: {len(missed_lines)} lines, {missed_branches} branches ({shown}{more})")
    out.append("")

    out.append("exclusions")
    for exclusion in exclusions:
        out.append(f"  {exclusion['where']} {exclusion['file']}: {exclusion['points']} points, {exclusion['reason']}")
    if not exclusions:
        out.append("  none")
    out.append("")
    out.extend(runs_text)
    out.append("")
    out.extend(points_text)
    text = "\n".join(out) + "\n"
    with open(path, "w") as handle:
        handle.write(text)
    print(text, end="")
    return total


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--runs", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--tb-flags", default="--coverage-line")
    parser.add_argument("--coverage-tool", default="verilator_coverage")
    args = parser.parse_args()

    tally_path = os.path.join(args.build, "tally.txt")
    os.makedirs(args.build, exist_ok=True)
    if os.path.exists(tally_path):
        os.remove(tally_path)

    entries = regress.read_list(args.runs)
    exclusions = read_exclusions(args.exclusions, args.rtl)
    points = read_cover_points(args.cover_points)
    if not entries:
        sys.exit(f"no run listed in {args.runs}")
    if not points:
        sys.exit(f"no cover point listed in {args.cover_points}")

    # instrumented builds, each of which queues its own runs when it ends
    def target(fields):
        return (fields[0], fields[1] if fields[1] in regress.UNITS else None)

    def tb_dir(key):
        config, unit = key
        return os.path.join(args.build, f"tb_{config}" if unit is None else f"{unit}_{config}")

    runs = []
    names = set()
    for fields in entries:
        name = f"{fields[0]}.{fields[1]}.{fields[2]}"
        suffix = 1
        while name in names:
            suffix += 1
            name = f"{fields[0]}.{fields[1]}.{fields[2]}.{suffix}"
        names.add(name)
        folder = os.path.join(args.build, "runs", name)
        runs.append({"fields": fields, "name": name, "folder": folder,
                     "data": os.path.join(folder, "coverage.dat"), "log": os.path.join(folder, "run.log")})

    keys = sorted({target(run["fields"]) for run in runs}, key=lambda key: (key[0], key[1] or ""))
    for key in keys:
        if key[1] is not None:
            sys.exit(f"{key[1]}: unit testbenches are not instrumented by this script")

    lock = threading.Lock()
    results = {}
    pool = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs))
    futures = []

    def run_one(run, path):
        os.makedirs(run["folder"], exist_ok=True)
        if os.path.exists(run["data"]):
            os.remove(run["data"])
        fields = run["fields"]
        plusargs = fields[3:] + [f"+verilator+coverage+file+{os.path.abspath(run['data'])}"]
        status, detail, seconds = regress.run(path, fields[1], fields[2], plusargs, run["log"], args.timeout)
        if status == "pass" and not os.path.isfile(run["data"]):
            status, detail = "fail", "no coverage data written"
        return status, detail, seconds

    def build_one(key):
        config, _ = key
        log_path = os.path.join(args.build, f"build_{config}.log")
        os.makedirs(args.build, exist_ok=True)
        ok = os.path.exists(os.path.join(args.rtl, f"dvl_{config}.f")) and \
            regress.build(config, args.rtl, tb_dir(key), log_path, None, args.tb_flags)
        print(f"BUILD {'ok  ' if ok else 'FAIL'} {config} (log {log_path})", flush=True)
        for run in runs:
            if target(run["fields"]) != key:
                continue
            if not ok:
                with lock:
                    results[run["name"]] = ("fail", "build failed", 0.0)
                print(f"FAIL {' '.join(run['fields'])}: build failed", flush=True)
                continue
            with lock:
                futures.append(pool.submit(finish_run, run, regress.binary(tb_dir(key))))

    def finish_run(run, path):
        status, detail, seconds = run_one(run, path)
        with lock:
            results[run["name"]] = (status, detail, seconds)
        line = " ".join(run["fields"])
        if status == "pass":
            print(f"PASS {line} ({seconds:.1f} s)", flush=True)
        else:
            print(f"FAIL {line}: {status}, {detail} (log {run['log']})", flush=True)

    build_futures = [pool.submit(build_one, key) for key in keys]
    for future in build_futures:
        future.result()
    while True:
        with lock:
            pending = [future for future in futures if not future.done()]
        if not pending:
            break
        concurrent.futures.wait(pending)
    for future in futures:
        future.result()
    pool.shutdown()

    passed_runs = [run for run in runs if results.get(run["name"], ("fail",))[0] == "pass"]
    failed_runs = [run for run in runs if results.get(run["name"], ("fail",))[0] != "pass"]

    # merge the data of the runs that passed, then lcov records
    merged = os.path.join(args.build, "merged.dat")
    info = os.path.join(args.build, "merged.info")
    annotated = os.path.join(args.build, "annotated")
    for path in (merged, info):
        if os.path.exists(path):
            os.remove(path)
    shutil.rmtree(annotated, ignore_errors=True)
    failures = len(failed_runs)
    if not passed_runs:
        print("coverage: no run passed, nothing to merge")
        with open(tally_path, "w") as out:
            out.write(f"0 {failures + 3}\n")
        return 1
    merge_log = os.path.join(args.build, "merge.log")
    with open(merge_log, "w") as log:
        merge = subprocess.run([args.coverage_tool, "--write", merged] + [run["data"] for run in passed_runs],
                               stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL)
        lcov = subprocess.run([args.coverage_tool, "--write-info", info, merged],
                              stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL) \
            if merge.returncode == 0 else merge
        annotate = subprocess.run([args.coverage_tool, "--annotate", annotated, merged],
                                  stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL) \
            if lcov.returncode == 0 else lcov
    if annotate.returncode != 0 or not os.path.isfile(info):
        print(f"coverage: verilator_coverage failed (log {merge_log})")
        with open(tally_path, "w") as out:
            out.write(f"0 {failures + 3}\n")
        return 1

    files = read_data(merged, args.rtl)
    if not files:
        print(f"coverage: no point of {args.rtl} in {merged}")
        with open(tally_path, "w") as out:
            out.write(f"0 {failures + 3}\n")
        return 1
    apply_exclusions(files, exclusions)
    unused = [exclusion for exclusion in exclusions if exclusion["points"] == 0]

    # cover points over every passing run
    counts = {}
    cover_errors = []
    for run in passed_runs:
        seen = read_cover_counts(run["log"], counts)
        if isinstance(seen, str):
            cover_errors.append(f"{run['name']}: {seen}")
    points_text = ["cover points"]
    missed_points = [point for point in points if counts.get(point, 0) == 0]
    for group, kind in points:
        points_text.append(f"  {group} {kind}: {counts.get((group, kind), 0)}")

    runs_text = [f"runs: {len(passed_runs)} passed, {len(failed_runs)} failed"]
    for run in failed_runs:
        status, detail, _ = results.get(run["name"], ("fail", "not run", 0.0))
        runs_text.append(f"  FAIL {' '.join(run['fields'])}: {status}, {detail}")

    lines_hit, lines, branches_hit, branches = report(files, exclusions, runs_text, points_text,
                                                      os.path.join(args.build, "report.txt"))

    # checks
    verdicts = []
    line_ok = lines > 0 and percent(lines_hit, lines) >= THRESHOLD and not unused
    branch_ok = branches > 0 and percent(branches_hit, branches) >= THRESHOLD and not unused
    points_ok = not missed_points and not cover_errors
    verdicts.append(f"lines {percent(lines_hit, lines):.1f}% against {THRESHOLD:.0f}%: {'pass' if line_ok else 'FAIL'}")
    verdicts.append(f"branches {percent(branches_hit, branches):.1f}% against {THRESHOLD:.0f}%: "
                    f"{'pass' if branch_ok else 'FAIL'}")
    verdicts.append(f"cover points {len(points) - len(missed_points)} of {len(points)} reached: "
                    f"{'pass' if points_ok else 'FAIL'}")
    for exclusion in unused:
        verdicts.append(f"exclusion {exclusion['where']} removes no point")
    for group, kind in missed_points:
        verdicts.append(f"cover point never reached: {group} {kind}")
    verdicts.extend(cover_errors)
    with open(os.path.join(args.build, "report.txt"), "a") as out:
        out.write("\n" + "\n".join(verdicts) + "\n")
    print("\n".join(verdicts))

    checks_passed = sum((line_ok, branch_ok, points_ok))
    failures += 3 - checks_passed
    with open(tally_path, "w") as out:
        out.write(f"{checks_passed} {failures}\n")
    print(f"{checks_passed} passed, {failures} failed")
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
