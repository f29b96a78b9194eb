#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import shutil
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run  # noqa: E402


def read_table(path):
    rows = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("#") or not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            if fields[0] == "id":
                continue
            if len(fields) != 6 or not fields[3].isdigit():
                sys.exit(f"{path}:{number}: malformed row")
            rows.append(fields)
    return rows


def apply(row, root, copy):
    fault_id, proof, rel_file, line, old, new = row
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(copy, "rtl"))
    shutil.copytree(os.path.join(root, "dv", "formal"), os.path.join(copy, "dv", "formal"),
                    ignore=shutil.ignore_patterns("__pycache__"))
    target = os.path.join(copy, rel_file)
    with open(target) as handle:
        lines = handle.readlines()
    index = int(line) - 1
    if index >= len(lines) or lines[index].strip() != old.strip():
        return f"line {line} of {rel_file} does not read: {old.strip()}"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new.strip() + "\n"
    with open(target, "w") as handle:
        handle.writelines(lines)
    return None


def failed_properties(log):
    names = []
    with open(log, errors="replace") as handle:
        for text in handle:
            found = re.search(r"failed assertion \S+?\.\\?(\S+) at", text)
            if found and found.group(1) not in names:
                names.append(found.group(1))
    return names


def sby_status(work, proof):
    status_file = os.path.join(work, proof, "status")
    if not os.path.exists(status_file):
        return ""
    with open(status_file) as handle:
        words = handle.read().split()
    return words[0] if words else ""


def bmc_copy(path, depth):
    # the same harness as a bounded check from reset, for a proof whose induction step fails first
    with open(path) as handle:
        text = handle.read()
    text = re.sub(r"(?m)^mode \w+$", "mode bmc", text)
    text = re.sub(r"(?m)^depth \d+$", f"depth {depth}", text)
    text = re.sub(r"(?m)^abc pdr$", "smtbmc bitwuzla", text)
    bmc_path = path[:-len(".sby")] + "_bmc.sby"
    with open(bmc_path, "w") as handle:
        handle.write(text)
    return bmc_path


def check(row, root, build, timeout, depth):
    fault_id, proof = row[0], row[1]
    copy = os.path.join(build, fault_id)
    shutil.rmtree(copy, ignore_errors=True)
    problem = apply(row, root, copy)
    if problem:
        return fault_id, proof, "ERROR", problem
    os.makedirs(os.path.join(copy, "work"))
    name, result, detail = run.run(os.path.join(copy, "dv", "formal", proof + ".sby"), os.path.join(copy, "work"),
                                   timeout)
    work = os.path.join(copy, "work")
    status = sby_status(work, proof)
    if result == "FAIL" and status == "UNKNOWN":
        name, result, detail = run.run(bmc_copy(os.path.join(copy, "dv", "formal", proof + ".sby"), depth), work,
                                       timeout)
        proof = name
        status = sby_status(work, proof)
    # only a counterexample from reset counts, never an induction failure, an elaboration error or a time-out
    if result == "FAIL" and status == "FAIL":
        names = failed_properties(os.path.join(work, proof + ".log"))
        return fault_id, proof, "CAUGHT", ", ".join(names) or "counterexample"
    return fault_id, proof, "MISSED" if result == "PASS" else "ERROR", detail


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/formal/faults.tsv")
    parser.add_argument("--build", default="build/formal-faults")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--depth", type=int, default=16)
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()

    root = os.path.abspath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
    rows = [row for row in read_table(args.table) if not args.ids or row[0] in args.ids]
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    caught = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(check, row, root, build, args.timeout, args.depth) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            fault_id, proof, result, detail = future.result()
            print(f"fault {fault_id} {proof} {result} ({detail})", flush=True)
            caught += result == "CAUGHT"
    print(f"faults: {caught} of {len(rows)} caught")
    return 0 if caught == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
