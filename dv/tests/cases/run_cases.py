#!/usr/bin/env python3
# Generates the QEMU expectation files in expected/ (make cases). The files are generated: every
# case below is built with gcc-riscv64-unknown-elf from start.S and case.c, run on
# qemu-system-riscv64 (Debian qemu-system-misc) at VLEN 1024 and 256, and its UART dump is kept
# as expected/<case>.vlen<N>.txt. CI reads the committed files and needs neither tool.
import os
import subprocess
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
OUT = os.path.join(HERE, "expected")
VLENS = (1024, 256)

RAM_END = 0x88000000
WINDOW = RAM_END - 2048
DATA_VA = 0x40000000
PAGE_END = DATA_VA + 0x2000

WIDTH = {8: 0, 16: 5, 32: 6, 64: 7}
VLMUL = {"m1": 0, "m2": 1, "m4": 2, "m8": 3, "mf8": 5, "mf4": 6, "mf2": 7}

# name, mnemonic, eew, sew, lmul, vta, vma, mask (0 = unmasked), avl (-1 = vlmax), vstart, base, paged
CASES = [
    # fault-only-first past the end of ram (load access fault)
    ("ff8_trim", "vle8ff.v", 8, 8, "m1", 0, 0, 0, -1, 0, RAM_END - 13, 0),
    ("ff16_trim_masked", "vle16ff.v", 16, 16, "m2", 0, 1, 0x5a5a5a5a5a5a5a5a, -1, 0, RAM_END - 42, 0),
    ("ff32_first_traps", "vle32ff.v", 32, 32, "m1", 0, 0, 0, -1, 0, RAM_END, 0),
    ("ff64_trim_m8_ta", "vle64ff.v", 64, 64, "m8", 1, 0, 0, -1, 0, RAM_END - 40, 0),
    ("ff32_vstart_at_fault", "vle32ff.v", 32, 32, "m2", 0, 0, 0, -1, 6, RAM_END - 24, 0),
    ("ff8_vstart_trim", "vle8ff.v", 8, 8, "m4", 0, 0, 0, -1, 3, RAM_END - 64, 0),
    ("ff16_first_masked_off", "vle16ff.v", 16, 16, "m1", 0, 1, 0xaaaaaaaaaaaaaaaa, -1, 0, RAM_END - 2, 0),
    ("ff32_sew8_last_trims", "vle32ff.v", 32, 8, "mf2", 0, 0, 0, 7, 0, RAM_END - 24, 0),
    ("seg2ff32_trim", "vlseg2e32ff.v", 32, 32, "m1", 0, 0, 0, -1, 0, RAM_END - 56, 0),
    # plain loads and stores past the end of ram, and resumed with vstart > 0
    ("le32_trap_masked", "vle32.v", 32, 32, "m4", 1, 1, 0x0f0f0f0f0f0f0f0f, -1, 0, RAM_END - 36, 0),
    ("le64_vstart_trap", "vle64.v", 64, 64, "m2", 0, 0, 0, -1, 2, RAM_END - 40, 0),
    ("se16_trap", "vse16.v", 16, 16, "m1", 0, 0, 0, -1, 0, RAM_END - 22, 0),
    ("se64_vstart_masked", "vse64.v", 64, 64, "m4", 0, 0, 0x6c6c6c6c6c6c6c6c, 12, 3, WINDOW + 64, 0),
    ("le8_vstart_ta_ma", "vle8.v", 8, 8, "m1", 1, 1, 0x3c3c3c3c3c3c3c3c, 29, 17, WINDOW + 3, 0),
    ("le16_vstart_past_vl", "vle16.v", 16, 16, "m1", 1, 0, 0, 8, 10, WINDOW + 32, 0),
    # sv39 in S mode, the third data page unmapped (load and store page faults)
    ("pf_ff32_trim", "vle32ff.v", 32, 32, "m1", 0, 0, 0, -1, 0, PAGE_END - 28, 1),
    ("pf_ff8_first_traps", "vle8ff.v", 8, 8, "m1", 0, 0, 0, -1, 0, PAGE_END, 1),
    ("pf_se32_trap_masked", "vse32.v", 32, 32, "m2", 1, 1, 0x7777777777777777, -1, 0, PAGE_END - 20, 1),
    ("pf_le64_vstart_trap", "vle64.v", 64, 64, "m1", 0, 0, 0, -1, 1, PAGE_END - 24, 1),
    ("pf_le16_cross_vstart", "vle16.v", 16, 16, "m4", 1, 0, 0, -1, 10, DATA_VA + 0x1000 - 60, 1),
    ("pf_se8_cross_vstart", "vse8.v", 8, 8, "m1", 0, 0, 0, -1, 5, DATA_VA + 0x1000 - 40, 1),
]


def tool(name):
    for directory in os.environ.get("PATH", "").split(os.pathsep):
        if os.access(os.path.join(directory, name), os.X_OK):
            return name
    sys.exit(f"run_cases.py: {name} is not on PATH")


def build(case, gcc, work):
    name, insn, eew, sew, lmul, vta, vma, mask, avl, vstart, base, paged = case
    fields = int(insn[5]) if insn.startswith(("vlseg", "vsseg")) else 1
    defines = {
        "CASE_NAME": f'"{name}"',
        "INSN": insn,
        "VTYPE": f"e{sew},{lmul},{'ta' if vta else 'tu'},{'ma' if vma else 'mu'}",
        "AVL": avl,
        "VSTART": vstart,
        "MASKED": int(mask != 0),
        "MASK": f"{mask:#x}ull",
        "BASE": f"{base:#x}ull",
        "PAGED": paged,
        "STORE": int(insn.startswith("vs")),
        "UMOP": 16 if insn.endswith("ff.v") else 0,
        "NF": fields - 1,
        "WIDTH": WIDTH[eew],
        "VSEW": {8: 0, 16: 1, 32: 2, 64: 3}[sew],
        "VLMUL": VLMUL[lmul],
        "VTA": vta,
        "VMA": vma,
    }
    elf = os.path.join(work, name + ".elf")
    command = [gcc, "-march=rv64gcv", "-mabi=lp64d", "-mcmodel=medany", "-O1", "-fno-tree-vectorize",
               "-ffreestanding", "-nostdlib", "-nostartfiles", "-Wl,--no-warn-rwx-segments", "-T", os.path.join(HERE, "link.ld"),
               "-o", elf, os.path.join(HERE, "start.S"), os.path.join(HERE, "case.c")]
    command[1:1] = [f"-D{key}={value}" for key, value in defines.items()]
    subprocess.run(command, check=True)
    return elf


def run(elf, vlen, qemu):
    cpu = f"rv64,v=true,vlen={vlen},elen=64,rvv_ta_all_1s=true,rvv_ma_all_1s=true"
    command = [qemu, "-M", "virt", "-m", "128M", "-cpu", cpu, "-bios", "none", "-display", "none",
               "-serial", "stdio", "-monitor", "none", "-kernel", elf]
    result = subprocess.run(command, capture_output=True, text=True, timeout=60)
    lines = [line.rstrip("\r") for line in result.stdout.splitlines()]
    if result.returncode != 0 or not lines or lines[-1] != "end":
        sys.exit(f"run_cases.py: {os.path.basename(elf)} at vlen {vlen} did not finish:\n{result.stdout}{result.stderr}")
    return lines


def main():
    gcc = tool("riscv64-unknown-elf-gcc")
    qemu = tool("qemu-system-riscv64")
    version = subprocess.run([qemu, "--version"], capture_output=True, text=True).stdout.splitlines()[0]
    os.makedirs(OUT, exist_ok=True)
    with tempfile.TemporaryDirectory() as work:
        for case in CASES:
            elf = build(case, gcc, work)
            for vlen in VLENS:
                lines = run(elf, vlen, qemu)
                causes = [line for line in lines if line.startswith("mcause ")]
                if causes and causes[0] not in ("mcause 0", "mcause 5", "mcause 7", "mcause 13", "mcause 15"):
                    sys.exit(f"run_cases.py: {case[0]} at vlen {vlen} took an unexpected trap: {causes[0]}")
                path = os.path.join(OUT, f"{case[0]}.vlen{vlen}.txt")
                with open(path, "w") as out:
                    out.write(f"# generated by dv/tests/cases/run_cases.py with {version}, do not edit\n")
                    out.write("\n".join(lines) + "\n")
    # segment programs are listed apart, so the others run whether or not segment access works
    for list_name, segment in (("cases.txt", False), ("segment_cases.txt", True)):
        with open(os.path.join(OUT, list_name), "w") as out:
            out.write("# generated by dv/tests/cases/run_cases.py, one case a line\n")
            for case in CASES:
                if case[1].startswith(("vlseg", "vsseg")) == segment:
                    out.write(case[0] + "\n")


if __name__ == "__main__":
    main()
