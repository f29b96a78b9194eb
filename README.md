# Degu-VLSU

Degu-VLSU is the vector load-store unit of an out-of-order RV64 vector unit, written in Verilog-2005. It takes RVV 1.0 memory micro-ops from the issue logic, reads index, mask and store data from the lane register files, translates Sv39 and Sv48 addresses with its own TLB and a shared page-table walker, and keeps many cache-line reads in flight on one AXI4 master port. Loads run speculatively ahead of older stores they do not overlap, stores drain in program order after commit, and faults are precise. The server build serves an eight-lane vector unit with a 512-bit port, and the edge build a two-lane unit with a 128-bit port. The interface is specified in `doc/interface.rst`.

## Block diagram

```
 issue logic --uop, commit, flush--> dvl_opq --completion--> issue logic
                                       |  ^ pass-1 results, store signatures
                   load op, store op   v  |
 lanes <--port A (index, mask)----- dvl_agen
                                       |  line requests (VA, op, replay slot)
 walker <--walks-->                 dvl_tlb  (load port, store port, park queue) <-- APB
                       load lines      |               | store lines
                                       v               v
                                    dvl_trk         dvl_stb ----port D----> lanes
                          replay slot, |  data         |
                                       v               |
 lanes <--lane writes-------------- dvl_ldal           |
                                    dvl_axi <--AR/R--trk, AW/W/B--stb--> AXI4 memory
```

| unit | job |
|---|---|
| dvl_opq | load and store queues in age order, decode, range disambiguation, commit, flush, completion |
| dvl_agen | element addresses for every mode, line coalescing, mask and tail skipping |
| dvl_tlb | two-port translation, sectored and superpage arrays, walks, SFENCE.VMA, attribute table |
| dvl_trk | line trackers with replay lists, AXI read IDs, response matching |
| dvl_ldal | element extraction, rotation, segment deinterleave, lane writes, load completion |
| dvl_stb | store data gathering, commit-gated write combining, ordered drain |
| dvl_axi | AXI4 master, burst formation, error mapping |

## Features

This is the target feature set. Each entry shows its current status.

- Every RVV 1.0 memory instruction: unit-stride, strided, indexed ordered and unordered, segment, whole-register, mask and fault-only-first (status: in development)
- Line trackers with replay lists, so a request to a line already in flight joins its read (status: in development)
- Up to four element addresses per cycle with line coalescing (status: in development)
- Speculative loads ahead of older non-overlapping stores, flush by age (status: in development)
- Stores held until commit and drained in program order as byte-enabled lines (status: in development)
- Sv39 and Sv48 translation with a sectored 4 KB TLB, a superpage array, concurrent walks and next-page prefetch (status: in development)
- SFENCE.VMA by address, ASID and global, with invalidate-during-refill and multiple-hit flush (status: in development)
- Precise page, access and misaligned faults with vstart and tval, and fault-only-first trimming (status: in development)
- Eight-region attribute table on APB for non-idempotent, no-load and no-store memory (status: in development)
- AXI4 master from 64 to 512 data bits (status: in development)

## Builds

Every size is a parameter of `dvl_top`. Each build is a parameter file in `rtl/` that includes `rtl/dvl_files.f`.

| build | VLEN | lanes | AXI data bits | trackers | load/store queue | TLB | walks | addresses per cycle |
|---|---|---|---|---|---|---|---|---|
| server (`dvl_server.f`) | 1024 | 8 | 512 | 64 | 8 / 8 | 16 x 4 sectored, 8 superpage | 2 | 4 |
| edge (`dvl_edge.f`) | 256 | 2 | 128 | 16 | 4 / 4 | 4 x 4 sectored, 4 superpage | 1 | 1 |
| x_small (`dvl_x_small.f`, CI only) | 128 | 1 | 64 | 4 | 2 / 2 | 2 x 2 sectored, 2 superpage | 1 | 1 |
| x_large (`dvl_x_large.f`, CI only) | 2048 | 8 | 512 | 64 | 8 / 8 | 16 x 4 sectored, 8 superpage | 2 | 4 |
| x_wide (`dvl_x_wide.f`, CI only) | 2048 | 1 | 512 | 4 | 4 / 4 | 4 x 2 sectored, 2 superpage | 1 | 2 |
| x_narrow (`dvl_x_narrow.f`, CI only) | 128 | 2 | 64 | 64 | 8 / 8 | 16 x 4 sectored, 8 superpage | 2 | 4 |

The full parameter sets and the legality rules are in `doc/interface.rst`.

## Running

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make test` | self-checking unit and top-level tests under Verilator 5.052, directed and random on fixed seeds |
| `make elab` | Yosys reads the whole design and checks for latches, combinational loops, undriven and multiply driven nets |
| `make perf` | the performance tests at a fixed 60-cycle memory latency |
| `make model` | the Murphi protocol models under rumur (outside CI) |
| `make synth` | synthesis and timing of the full-size design in ASAP7 at 400 MHz |

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| unit-stride load, LMUL=8, server | at least 90% of port bandwidth | not yet measured | `make perf` |
| unit-stride load, LMUL=8, edge | at least 90% of port bandwidth | not yet measured | `make perf` |
| 32-bit gather over 1 MiB, all TLB hits, server | 0.8 elements per cycle | not yet measured | `make perf` |
| 32-bit gather over 1 MiB, all TLB hits, edge | 0.2 elements per cycle | not yet measured | `make perf` |
| the same gathers with 1 in 16 TLB misses behind a 40-cycle walk | at least 75% of the all-hit rate | not yet measured | `make perf` |
| random mixed ops per seed with a clean scoreboard | 2,000 | not yet measured | `make test` |
| clock, ASAP7 slow corner | 400 MHz | not yet measured | `make synth` |

## Known issues

The list is maintained with each landing.

- Strided, indexed, segment and non-idempotent access are not built yet.

## Reference programs

The directed set of bare-metal vector-memory programs is built with `gcc-riscv64-unknown-elf`. Spike is not served as a package here, so QEMU's riscv64 system emulator (`qemu-system-riscv64` from the Debian package `qemu-system-misc`, run with `-cpu rv64,v=true,vlen=N,elen=64`) is the nearest package and gives the expected registers for that set.

## Repository

| folder | contents |
|---|---|
| `rtl/` | the design and its `.f` file lists |
| `dv/` | testbench, checkers, tests (`dv/tests/cases/`, `dv/tests/fixtures/`), Murphi models |
| `doc/` | specification, microarchitecture, protocol models, design review, verification |
| `syn/` | synthesis and layout setup |
| `sw/` | `dvl_regs.h`, the C register header of the attribute table |
