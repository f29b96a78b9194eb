#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import time

# verilator's own runtime notices, printed after the testbench's last line
SIM_NOTICE = re.compile(r"^- (\S+:\d+: Verilog \$finish|S i m u l a t i o n|Verilator: )")


def read_list(path, need_reason=False):
    entries = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            fields = text.split("#", 1)[0].split()
            if not fields:
                continue
            if len(fields) < 3 or not fields[2].isdigit() or (need_reason and len(fields) < 4):
                sys.exit(f"{path}:{number}: malformed line: {text.strip()}")
            entries.append(fields)
    return entries


# unit testbenches: test name, file list and top module
UNITS = {
    "unit_tlb": ("dv/unit/tlb/tb_tlb.f", "tb_tlb"),
    "unit_trk": ("dv/unit/trk/dvl_trk_tb.f", "dvl_trk_tb"),
    "unit_ldal": ("dv/unit/ldal/dvl_ldal_tb.f", "dvl_ldal_tb"),
}


def config_params(rtl, config):
    # the -G lines of a build's parameter file
    with open(os.path.join(rtl, f"dvl_{config}.f")) as handle:
        return [line.strip() for line in handle if line.startswith("-G")]


def binary(tb_dir, unit=None):
    return os.path.join(tb_dir, "V" + (UNITS[unit][1] if unit else "dvl_tb_top"))


def build(config, rtl, tb_dir, log_path, unit=None, tb_flags=""):
    if unit is None:
        command = ["make", "--no-print-directory", "tb", f"CFG={config}", f"RTL={rtl}", f"TB_DIR={tb_dir}",
                   f"TB_FLAGS={tb_flags}"]
    else:
        file_list, top = UNITS[unit]
        # the unit's file list with its rtl entries taken from the rtl folder given, which may be a copy
        base = os.path.dirname(os.path.abspath(file_list))
        home_rtl = os.path.abspath("rtl")
        entries = []
        with open(file_list) as handle:
            for text in handle:
                text = text.strip()
                if not text:
                    continue
                prefix = "+incdir+" if text.startswith("+incdir+") else ""
                path = os.path.normpath(os.path.join(base, text[len(prefix):]))
                if path == home_rtl or path.startswith(home_rtl + os.sep):
                    path = os.path.join(os.path.abspath(rtl), os.path.relpath(path, home_rtl))
                entries.append(prefix + path)
        os.makedirs(tb_dir, exist_ok=True)
        local_list = os.path.join(tb_dir, "files.f")
        with open(local_list, "w") as out:
            out.write("\n".join(entries) + "\n")
        command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                   "-j", os.environ.get("TB_BUILD_JOBS", "2"), "--top-module", top, "-f", local_list, "--Mdir", tb_dir, "-o", "V" + top]
        command += config_params(rtl, config)
    with open(log_path, "w") as log:
        result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL)
    return result.returncode == 0 and os.access(binary(tb_dir, unit), os.X_OK)


def last_line(log_path):
    with open(log_path, errors="replace") as log:
        lines = [line.strip() for line in log if line.strip() and not SIM_NOTICE.match(line)]
    return lines[-1] if lines else ""


def run(binary, test, seed, plusargs, log_path, timeout):
    command = [binary, f"+TEST={test}", f"+SEED={seed}", f"+seed={seed}", f"+verilator+seed+{seed}",
               "+verilator+rand+reset+2", "+verilator+quiet"] + plusargs
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout", f"wall-clock limit of {timeout} s", time.monotonic() - start
    seconds = time.monotonic() - start
    final = last_line(log_path)
    if code < 0:
        return "crash", f"killed by signal {-code}", seconds
    if code != 0:
        return "fail", f"exit {code}, last line '{final}'", seconds
    if final != "TEST PASSED":
        return "fail", f"last line '{final}'", seconds
    return "pass", "", seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True, nargs="+")
    parser.add_argument("--known", required=True)
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--tally")
    parser.add_argument("--perf")
    args = parser.parse_args()

    entries = [fields for path in args.list for fields in read_list(path)]
    known = {tuple(fields[:3]): " ".join(fields[3:]) for fields in read_list(args.known, need_reason=True)}
    logs = os.path.join(args.build, "logs")
    os.makedirs(logs, exist_ok=True)

    # builds, one per configuration and testbench in the list, several at a time
    def target(fields):
        return (fields[0], fields[1] if fields[1] in UNITS else None)

    def tb_dir(key):
        config, unit = key
        return os.path.join(args.build, f"tb_{config}" if unit is None else f"{unit}_{config}")

    def make_build(key):
        config, unit = key
        if not os.path.exists(os.path.join(args.rtl, f"dvl_{config}.f")):
            return key, False, f"no {args.rtl}/dvl_{config}.f"
        name = config if unit is None else f"{unit}_{config}"
        log_path = os.path.join(logs, f"build_{name}.log")
        return key, build(config, args.rtl, tb_dir(key), log_path, unit), f"log {log_path}"

    built = {}
    keys = sorted({target(fields) for fields in entries}, key=lambda key: (key[0], key[1] or ""))
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, min(3, args.jobs))) as pool:
        for key, ok, detail in pool.map(make_build, keys):
            built[key] = ok
            name = key[0] if key[1] is None else f"{key[1]} {key[0]}"
            print(f"BUILD {'ok  ' if ok else 'FAIL'} {name} ({detail})", flush=True)

    # runs
    jobs = []
    names = set()
    for fields in entries:
        config, test, seed = fields[:3]
        name = f"{config}.{test}.{seed}"
        suffix = 1
        while name in names:
            suffix += 1
            name = f"{config}.{test}.{seed}.{suffix}"
        names.add(name)
        jobs.append((fields, os.path.join(logs, name + ".log")))

    def work(job):
        fields, log_path = job
        key = target(fields)
        if not built[key]:
            return "fail", "build failed", 0.0
        return run(binary(tb_dir(key), key[1]), fields[1], fields[2], fields[3:], log_path, args.timeout)

    passed = failed = known_count = 0
    outcome = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(work, job): job for job in jobs}
        for future in concurrent.futures.as_completed(futures):
            fields, log_path = futures[future]
            status, detail, seconds = future.result()
            outcome[log_path] = status
            line = " ".join(fields)
            reason = known.get(tuple(fields[:3]))
            if reason is not None:
                known_count += 1
                if status == "pass":
                    print(f"KNOWN ISSUE NOW PASSES {line} ({seconds:.1f} s), listed as: {reason}")
                else:
                    print(f"KNOWN ISSUE {line}: {status}, {detail} (log {log_path}), listed as: {reason}")
            elif status == "pass":
                passed += 1
                print(f"PASS {line} ({seconds:.1f} s)")
            else:
                failed += 1
                print(f"FAIL {line}: {status}, {detail} (log {log_path})")
            sys.stdout.flush()

    if args.perf:
        os.makedirs(os.path.dirname(args.perf) or ".", exist_ok=True)
        with open(args.perf, "w") as out:
            for fields, log_path in jobs:
                if not os.path.exists(log_path):
                    continue
                out.write(f"# {' '.join(fields)}: {outcome.get(log_path, 'not run')}\n")
                with open(log_path, errors="replace") as log:
                    out.writelines(text for text in log if text.startswith("PERF "))
        print(f"perf lines collected in {args.perf}")

    if not jobs:
        print(f"no test listed in {' '.join(args.list)}")
    print(f"known issues: {known_count} (listed in {args.known})")
    print(f"{passed} passed, {failed} failed")
    if args.tally:
        with open(args.tally, "w") as out:
            out.write(f"{passed} {failed} {known_count}\n")
    return 0 if jobs and failed == 0 and passed + known_count > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
