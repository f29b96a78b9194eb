# Degu-VLSU

Degu-VLSU is the vector load-store unit of an out-of-order RV64 vector unit, written in Verilog-2005. It takes RVV 1.0 memory micro-ops from the issue logic, reads mask and store data from the lane register files, translates Sv39 and Sv48 addresses with its own TLB and a shared page-table walker, and keeps many cache-line reads in flight on one AXI4 master port. Loads run speculatively ahead of older stores they do not overlap, also within a line the store writes (for strided and indexed stores, as far as byte ranges and a hashed set of their lines tell), stores drain in program order after commit, and faults are precise. The server build serves an eight-lane vector unit with a 512-bit port, and the edge build a two-lane unit with a 128-bit port. The interface is specified in `doc/interface.rst`.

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
| dvl_opq | load and store queues in age order, decode, range disambiguation, store pass-1 results, commit, flush, completion |
| dvl_agen | load and store generators, contiguous line walks and strided, indexed and segment element addresses, runs of elements in one line, mask and tail skipping, misalignment check, next-page translation prefetch |
| dvl_tlb | two-port translation, sectored and superpage arrays, walks, park queue, SFENCE.VMA, attribute table |
| dvl_trk | line trackers with replay lists, AXI read IDs, line buffers, non-idempotent element reads, in-order write-back head |
| dvl_ldal | write-back descriptors, rotation, element-map gather, segment deinterleave, carried lane word, mask and tail policy, faults, load completion |
| dvl_stb | contiguous store bursts from one row stream, element stores assembled into two transaction buffers, segment fields by counters, commit gate, one write transaction at a time, store completion |
| dvl_axi | AXI4 master, burst formation, registered channels, error mapping |

`doc/microarchitecture.rst` describes the channels between the units and `doc/protocol_models.rst` the Murphi models of the replay protocol.

## Features

Built and tested (`make test`):

- Unit-stride, fault-only-first, whole-register and mask loads and stores, masked and unmasked, every EEW and LMUL, both mask and tail policies, any vstart, aligned and misaligned bases
- Strided loads and stores with any signed stride, including zero and negative, and indexed loads and stores, ordered and unordered, with index EEW 8 to 64. NADDR element addresses a cycle from adders, index rows read on lane port A, and consecutive elements in one line coalesced into one line request of up to eight elements
- Segment loads and stores, unit-stride, strided and indexed, with two to eight fields, masked per segment, with vstart and trimmed vl counted in segments. A load segment writes nothing until all its lines have arrived, and a store segment that straddles a line inside its page is written as one two-line transaction
- Line trackers with replay lists: a request to a line already in flight joins its read. Reads in flight become no-merge at a flush or a fault cancellation, and a store write response makes no-merge only the trackers of the lines it wrote
- Speculative loads, held only by older stores whose virtual range they overlap or whose recorded physical bytes they meet (a byte range on each of the store's first two pages, narrowed by a hashed set of its lines), so a load of bytes that a store's line holds but the store does not write runs ahead of it; stores held until commit and drained in program order, contiguous stores as bursts of up to a page and other stores as byte-enabled lines, with repeated and overlapping addresses of an indexed store written in element order
- Flush by age at every stage, with squashed requests drained as dead fills
- Sv39 and Sv48 translation with a sectored 4 KB array, a superpage array, concurrent walks joined by page, walk responses in any order, next-page prefetch, one translation per 4 KB page for the pass-2 lines of a contiguous store, permission, canonical and PA_W checks, Bare and M mode
- SFENCE.VMA by address, ASID, both and global, with invalidate-during-refill, and a whole-TLB flush on a multiple hit
- Precise page, access (walker and attribute) and misaligned faults and load AXI errors with vstart and tval, and fault-only-first trimming, for every class including segments, whole-register and mask ops. A store AXI error is precise to the transaction only (known issues)
- Eight-region attribute table on APB with the C header `sw/dvl_regs.h`, with no-load and no-store access faults and non-idempotent stores written one element per transaction after commit
- Non-idempotent loads, which wait until their slot is the write-back head and their op is committed, then read one element at a time in element order, never merge, and stop at the first error response
- AXI4 master from 64 to 512 data bits, every channel registered and tolerant of stalls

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
| `make lint` | Verilator `-Wall` and slang on every build, and the bound checkers with the server build |
| `make test` | the unit testbenches, the top-level tests of `dv/tests/regress.txt` and the performance tests of `dv/tests/perf.txt` under Verilator 5.052, on fixed seeds |
| `make elab` | Yosys reads the whole design and checks for latches, combinational loops, undriven and multiply driven nets, and memories outside the RAM wrapper |
| `make test`, `make perf` | the performance tests of `dv/tests/perf.txt` alone, at a fixed 60-cycle memory latency, with their figures in `build/perf/results.txt` |
| `make mutants` | the deliberate one-line bugs of `dv/mutants/mutants.tsv`, each applied to a copy of `rtl/` and run against its test (`MUTANT_UNITS` selects units) |
| `make formal` | the SymbiYosys proofs of `dv/formal` (ordering, tracker ownership, nothing lost and progress in `dvl_skid`, `dvl_axi`, `dvl_trk_match`, `dvl_trk_ni`, `dvl_trk_head` and `dvl_opq`, TLB invalidation by fences, walk discard and multiple hits in `dvl_tlb_array` and `dvl_tlb`, store order by byte spans at the TLB load port in `dvl_tlb`, and the store buffer's write order, beat count and bytes of contiguous stores in `dvl_stb`, bounded) at small sizes, one PASS or FAIL line per proof with its mode and depth, about six minutes on two jobs on a busy machine (needs `sby`, `yosys`, `yosys-abc` and `bitwuzla`) |
| `make formal-deep` | the store buffer proofs of `dv/formal/deep.txt`, too long for CI: `dvl_stb_wide`, `dvl_stb_live` and `dvl_stb_elem` bounded at depths 22, 18 and 22 at a size with one beat a line, the byte proofs `dvl_stb_wide_bytes` (12) and `dvl_stb_elem_bytes` (14), and the cover proofs `dvl_stb_reach`, `dvl_stb_elem_reach` and `dvl_stb_chunk`, one PASS or FAIL line per proof (outside CI) |
| `make formal-faults` | the one-line faults of `dv/formal/faults.tsv`, each applied to a copy of `rtl/`, whose proofs must fail with a counterexample from reset (outside CI) |
| `make coverage` | line and branch coverage of `rtl/` over the runs of `dv/coverage/runs.txt` in instrumented server, edge, `x_small` and `x_wide` builds, and the test plan's cover points of `dv/coverage/cover_points.txt`, failing below 90% of lines or of branches (report in `build/coverage/report.txt`) |
| `make model` | the Murphi protocol models under rumur (outside CI; needs the Debian package `rumur`) |
| `make synth` | synthesis of the server build for ASAP7 and timing at 400 MHz at the slow corner, 20 to 60 minutes (outside CI) |
| `make pnr` | layout of the x_small build unit by unit with the OpenROAD flow for ASAP7 at 400 MHz, routed timing at the slow and fast corners, and gate-level runs of the synthesized top (outside CI; needs `FLOW_HOME`, Icarus Verilog and several hours) |
| `make pnr-budgets`, `make pnr-recheck` | the port budgets of the unit layouts from the flow's synthesized units, written to `syn/pnr/budgets.tcl`, where every net of the units in `PNR_BUDGET_KEEP` keeps its committed arrival, and a routed unit timed again with the committed constraints and budgets (outside CI; needs `FLOW_HOME`) |
| `make cases` | rebuilds the bare-metal reference programs and reruns them on QEMU to rewrite their expectation files (outside CI; needs `gcc-riscv64-unknown-elf` and `qemu-system-misc`) |

`.ci/run` runs `make lint`, `make elab`, `make test`, the mutant rows of the units named in the Makefile's `MUTANT_UNITS`, `make formal` and `make coverage`.

## Measured results

The performance rows are measured by `make test`, which fails on a missed target, and by `make perf`, which runs the same tests alone. The memory answers 60 cycles after each AR handshake and 60 cycles after each last W beat, walks take 40 cycles, and nothing stalls.

| figure | target | measured | make target |
|---|---|---|---|
| unit-stride load, LMUL=8, server, line-aligned base | at least 90% of port bandwidth | 95.8% (98.0% before the park queue released its oldest entry first) | `make test`, `make perf` |
| the same, server, base off a line boundary | at least 90% | 92.8% | `make test`, `make perf` |
| the same, server, 4 KB pages past the TLB reach, 40-cycle walks | at least 90% | 98.3% | `make test`, `make perf` |
| unit-stride load, LMUL=8, edge, line-aligned base | at least 90% of port bandwidth | 95.8% | `make test`, `make perf` |
| the same, edge, base off a line boundary | at least 90% | 95.5% | `make test`, `make perf` |
| the same, edge, 4 KB pages past the TLB reach, 40-cycle walks | at least 90% | 95.5% | `make test`, `make perf` |
| 32-bit gather over 1 MiB, all TLB hits, server | 0.8 elements per cycle | 1.000 | `make test`, `make perf` |
| the same, edge | 0.2 elements per cycle | 0.239 | `make test`, `make perf` |
| the same with one element in 16 behind a 40-cycle walk, server | 0.6 elements per cycle | 0.726 on seeds 1 and 2 | `make test`, `make perf` |
| the same, edge | 0.15 elements per cycle | 0.234 | `make test`, `make perf` |
| the all-hit gathers with an LMUL=1 unit-stride store after every eighth, server | none | 1.000 elements per cycle | `make test`, `make perf` |
| the same, edge | none | 0.239 elements per cycle | `make test`, `make perf` |
| unit-stride store drain, LMUL=8, server | none | 12.65 bytes per cycle, 19.8% of the port | `make test`, `make perf` |
| the same, edge | none | 3.16 bytes per cycle, 19.8% of the port | `make test`, `make perf` |
| triad, two LMUL=8 unit-stride loads and one LMUL=8 unit-stride store an iteration, server | none | 37.6 bytes per cycle, 81.6 cycles an iteration, at the fixed placement; 37.2 to 37.6 at six random 64 KB-aligned placements in a 1 GB page | `make test`, `make perf` |
| the same, edge | none | 9.41 bytes per cycle, 81.6 cycles an iteration, at the fixed placement; 9.38 to 9.41 at six random placements | `make test`, `make perf` |
| 2,000 random contiguous ops per seed with flushes, fences and backpressure, both builds | clean scoreboard | clean | `make test` |
| 2,000 random ops of every class per seed with faults, AXI errors, flushes, fences and attribute table writes (`random_mix`, `random_faults`, `random_dense`), both builds | clean scoreboard and address checks | clean on every seed in `make test` (server 21 and 53, edge 22, 54 and 1000), and outside CI on server seeds 1000 and 1001 of `random_faults` and `random_mix`; 300-op runs clean in the four CI extremes | `make test` |
| random ops over Sv39 and Sv48 tables with superpages, walker access faults, ASID and mode switches and pages moved with ops in flight (`random_xlate`) | clean scoreboard and address checks | clean on server 311 (1,000 ops), edge 312 and 313 (2,000 ops) and x_small 314 (300 ops) | `make test` |
| line and branch coverage of `rtl/`, one exclusion | at least 90% of lines and of branches, every cover point of the test plan | 99.9% of lines (3,282 of 3,285), 99.9% of branches (1,663 of 1,665), 147 of 147 cover points, over 105 runs | `make coverage` |
| formal proofs at small sizes (`dvl_skid`, `dvl_axi`, `dvl_trk_match`, `dvl_trk_ni`, `dvl_trk_head`, `dvl_opq`, `dvl_tlb_array`, `dvl_tlb_fill`, `dvl_tlb_multi`, `dvl_tlb_flush`, `dvl_tlb_order`, `dvl_stb`, `dvl_stb_bytes`) | every proof passes | 13 of 13: 9 proved by k-induction, 2 by abc pdr, and the two store buffer proofs bounded at depths 14 and 10 | `make formal` |
| store buffer proofs outside CI (two full multi-line transactions with their responses, a burst cut at its page and at 256 beats, the W beat count and a progress bound, and strided, indexed and segment stores) | every proof passes | 7 of 8 before the next store's pass 2 was overlapped with the last response (29 minutes on one job); `dvl_stb_wide_bytes` found no result at depth 13 in 1,800 s and was cut to 12, which has not run to its end, and `dvl_stb_bytes_deep` (depth 12) was added afterwards and has not run | `make formal-deep` |
| layout of `dvl_trk`, x_small build, ASAP7, with the port budgets of `syn/pnr/budgets.tcl` | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC, 400 MHz | routed, 0 violations, setup +108.1 ps (WC) and +324.2 ps (BC), hold +88.4 ps (WC) and +16.5 ps (BC); 36,003 cells after synthesis, 76 minutes and 11.6 GB on four threads | `make pnr-unit PNR_UNIT=trk`, timed with the committed budgets by `make pnr-recheck PNR_UNIT=trk` |
| layout of `dvl_ldal`, the same | the same | routed, 0 violations, setup +235.2 ps and +327.8 ps, hold +85.4 ps and +15.8 ps; 28,865 cells, 45 minutes, 8.9 GB on five threads | `make pnr-unit PNR_UNIT=ldal`, `make pnr-recheck PNR_UNIT=ldal` |
| layout of `dvl_axi`, the same | the same | routed, 0 violations, setup +249.0 ps and +325.6 ps, hold +87.0 ps and +16.6 ps; 2,417 cells, 6 minutes, 2.4 GB | `make pnr-unit PNR_UNIT=axi`, `make pnr-recheck PNR_UNIT=axi` |
| layout of `dvl_opq`, the same | the same | routed, 0 violations, setup +38.2 ps and +201.7 ps, hold +39.9 ps and +19.3 ps; 13,732 cells, 31 minutes, 5.1 GB on four threads | `make pnr-unit PNR_UNIT=opq` |
| layout of `dvl_tlb`, the same | the same | routed, 0 violations, setup +195.7 ps and +314.2 ps, hold +48.0 ps and +21.6 ps; 23,858 cells, 43 minutes, 8.4 GB on four threads | `make pnr-unit PNR_UNIT=tlb` |
| layout of `dvl_agen`, the same | the same | routed, 0 violations, setup +73.5 ps and +158.0 ps, hold +60.6 ps and +20.5 ps; 40,263 cells, 57 minutes, 12.2 GB on four threads | `make pnr-unit PNR_UNIT=agen` |
| layout of `dvl_stb`, the same | the same | routed, 0 violations, setup +58.8 ps and +292.4 ps, hold +88.1 ps and +23.2 ps; 34,261 cells, 50 minutes, 10.6 GB on four threads | `make pnr-unit PNR_UNIT=stb` |
| synthesized x_small top from unknown flop states, Icarus | every control output known after reset | known from the end of reset on (175,317 cells) | `make pnr-gate-reset` |
| one top-level test (`us_store`) on the synthesized x_small top, Verilator | passes | passes on seed 32 with `+OPS=40` (992 cycles), on the same netlist flattened into its Liberty gate functions (the whole target in about 4 minutes) | `make pnr-gate-test` |
| clock, full server build, ASAP7 slow corner, before placement | 400 MHz (2,500 ps) | worst setup slack +190.4 ps (446,065 cells, 60,955 um2 without the two RAMs); paths from `rst` +835.3 ps setup and +126.8 ps hold | `make synth` |

Rates are counted between the first and the last R beat of a stream of at least 64 ops, both included (for stores, between the first and the last W beat). Load bandwidth is R beats per cycle, and a gather rate is the active elements of the stream per cycle.

`make synth` of the server build has its worst setup path inside the store buffer's element path, from the count of elements left in a line (`u_stb.u_elem.dr_left_reg`) to the assembler's field queue (`u_stb.u_elem.u_asm.q_field_reg`, +190.4 ps). Every input, `rst` included, has 500 ps of maximum and 50 ps of minimum input delay and is driven by `BUFx2_ASAP7_75t_R`, every output has 500 ps of output delay and a 3.898 fF load, the values abc is given, and the constraints carry no timing exception. The fanout of `rst` is timed through the buffer tree that abc builds (two loads at the port), without wire capacitance like every other net before placement. Its worst setup path ends at the load line walker's address register (`u_agen.u_ld.s1_addr_reg`, +835.3 ps), its worst hold path at the tracker payload RAM (+126.8 ps), and its paths to `s_apb_pready`, `s_uop_ready` and `s_sfence_ready` have +1,164.4, +1,390.8 and +1,399.9 ps. `make elab` finds no memory outside `dvl_ram_1r1w`.

The whole x_small build synthesizes to 175,317 cells in the OpenROAD flow (`make pnr-netlist`), beyond what routes on the build machine, so `make pnr` lays it out unit by unit at the x_small sizes (`rtl/dvl_x_small.f`), all units from `syn/pnr/config.mk` and `syn/pnr/constraints.sdc`. Every net between two units has one arrival time (`syn/pnr/budgets.tcl`), which is the receiving unit's input delay, while the driving unit gets the rest of the cycle as its output delay, so the two budgets of a path between units add up to 2,500 ps. A receiver assumes that its inputs hold for 50 ps after the clock, and a minimum output delay of -50 ps holds every driver to that. Port delays are taken from the clock arrival at one register of the unit, which the timer propagates at each corner, and the constraints carry no timing exception. `make pnr-budgets` writes the table from the units as the flow synthesizes them: the worst delay from a register to each net, through the combinational paths of other units, and from each net to a register, with the time left shared between the two sides. Hold is repaired with a 20 ps margin in every unit. `doc/verification.rst` gives the settings, the checks and the sizes of the units.

Generic gates of each unit with its submodules (`make pnr-sizes`, Yosys generic gates with the hierarchy kept). The area budget is 30,000 for every unit of the x_small build and 60,000 for the server build's store buffer. Both RAMs of `dvl_trk` are counted as flops.

| unit | x_small | edge | server |
|---|---|---|---|
| dvl_opq | 12,210 | 26,293 | 53,961 |
| dvl_agen | 28,521 | 35,120 | 99,071 |
| dvl_tlb | 22,794 | 50,580 | 135,946 |
| dvl_trk | 21,027 | 83,795 | 327,955 |
| dvl_ldal | 19,717 | 25,079 | 33,362 |
| dvl_stb | 27,369 | 28,454 | 47,314 |
| dvl_axi | 1,045 | 1,520 | 3,988 |
| whole top | 132,689 | 250,847 | 701,603 |

A gather reads a whole line for each element that finds no read of its line in flight, so the port bounds the all-hit rate at one element per cycle in the server build and one per four cycles in the edge build. Stores are written one transaction at a time. A contiguous store goes out as one burst per page (per 2 KB with a 64-bit port), so an LMUL=8 unit-stride store of the server build is one 16-beat burst and one write round trip, while element stores still take a round trip per line. Pass 2 of the next store runs while the oldest store waits for its last response, once the oldest is committed, so the next AW follows the response by seven cycles.

## Known issues

No run of `dv/tests/regress.txt` or `dv/tests/perf.txt` is listed in `dv/tests/known_issues.txt` at present.

- Layout with the port budgets of `syn/pnr/budgets.tcl`: every unit of the x_small build is routed and meets setup and hold at both corners. `dvl_opq`, `dvl_tlb` and `dvl_agen` were laid out again after the byte-level store records and the load request's byte span, with a table from `make pnr-budgets` in which every net of `dvl_trk`, `dvl_ldal`, `dvl_stb` and `dvl_axi` keeps the arrival of the table those four were signed off with (`PNR_BUDGET_KEEP`). Their constraints are therefore unchanged, and so are their layouts and figures. In the new table one path through a unit gets less than its synthesized delay and 150 ps for its buffers: `agen_ld_ready` to `ld_start` through `dvl_opq` needs 218 ps and is given 339 ps, because `ld_start` also reaches `dvl_ldal` and keeps its arrival. The routed `dvl_opq` meets it. The budgets fit only after three RTL changes: the TLB store port keeps two pass-2 lines in front of the store buffer, so the store buffer's intake ready (`sp_ready`) no longer reaches the store port's ready (`streq_ready`) and the store generator; the generators take an op only while their first stage is free or surely moves on, so `agen_ld_ready` no longer depends on the TLB's load ready; and the store element path registers the store's field count and EMUL with each line, off the op queue's head select. Before them, `dvl_opq` missed by 31.3 ps on `agen_ld_ready` to `ld_start`, `dvl_tlb` by 10.4 ps at `sp_age` and `dvl_stb` by 127.7 ps on `s_flush_age` to `sp_ready`. `dvl_trk`, `dvl_ldal` and `dvl_axi` were routed with still earlier tables, and `make pnr-recheck` timed each routed design with the table whose arrivals on their nets the committed one keeps (the figures above). The layouts run one at a time and took 6 to 76 minutes each. The fast corner's hold slack is below the 20 ps repair margin in four units (+15.8 to +19.3 ps), because the flow repairs hold at the slow corner.
- A store AXI error is precise to the transaction, not to the element, which falls short of requirement 3 (elements above the failing one are not written). One BRESP answers a whole burst, so the reported vstart is the first active element of the failing transaction, that transaction may have changed memory, and no later one is issued. The largest transaction is the op's bytes in one 4 KB page and 256 beats for unit-stride, whole-register and mask stores (1 KB in the server build, 256 bytes in the edge build), one line (two for a segment that straddles a line) for strided, indexed and segment stores, and one element for non-idempotent stores, which alone meet the requirement. Transactions one element long would cost every store a write round trip per element.
- A strided or indexed store can hold a younger load line request that meets its byte range on one of its first two pages between the bytes it writes and hits its hashed line set, and a store over three or more pages can hold any line that hits the hashed set. No top-level run has a Bare-mode load held by an older store, so the three lines of that branch in `dvl_tlb_ld.v` are the only ones `make coverage` misses in the unit, and the unit TLB testbench alone checks that branch.
- A store's write response makes no-merge every tracker in flight on the lines it wrote, at line granularity, so a younger load of other bytes of such a line, which could take its bytes from that read, waits for the read to end and reads the line again. This costs time after the store's commit and does not hold any load before it.
- The server clock figure is before placement, with ideal clocks, RAM timing taken from the platform's register-file macros and 500 ps of each cycle given to the ports. The figure moves between runs of nearly the same logic, because abc maps each synthesis afresh: the same flow gave +17.7 ps on the design before the byte-level store records, with its worst path from `s_flush_age` into the load line walker's address register through a 58-bit increment built as a ripple of AND gates, and +116.5 ps one change before that. The line increment is still a ripple. The field and segment step of eight elements (`step_fields`) is still a serial chain. The top-level test on the synthesized netlist runs with a stimulus of its own, because the testbench's models share one random generator and Verilator orders their clocked blocks differently for the RTL and the netlist, so it is not compared with the RTL run cycle by cycle.
- Stores are drained one write transaction at a time (the specification's Ordering section), so a large scatter or a segment store of many lines takes one write round trip per transaction. The 2,000-op server runs `random_mix` 21 and `random_faults` 53 take 331,997 and 414,481 cycles.
- Back-to-back LMUL=8 unit-stride stores of the server build take 82 cycles a store, 12.65 bytes a cycle. Seven cycles remain from a store's last B to the next store's first W beat: the AXI block's B and W registers, the op queue's completion register, the store buffer's line register, its row request register, the lanes and the row buffer slot (verification document, Performance). The store buffer holds one store, so it cannot take the next store's lines before that store is the oldest. Such lines wait in the two entries of the TLB store port's output and then hold the store port and the store generator for up to a write round trip, so pass 1 of a store dispatched in that window, and loads younger than it, start later.
- Small remainders of NF arithmetic stay: the generators and the op queue scale vstart and evl by NF with a shift-and-add once per op, and the line walker and the segment deinterleave split a step count below 128 by NF with a compare-and-subtract chain (`split_fields`). No unit divides or multiplies by NF per element or per byte.
- `store_repage` reaches a pass-2 fault where pass 1 found none only behind an older non-idempotent store, because pass 2 of a store otherwise runs as soon as pass 1 ends, before commit. It needs three store queue entries, so it does not run in the x_small build. No op is long enough for a 256-beat burst, so the 256-beat limit is exercised only at 2 KB boundaries of the 64-bit-port builds.
- The park queue releases its oldest ready entry from an order table written at allocation. If the ages in use ever spanned more than half the age range, which the interface's Ages rules forbid, the table could hold a cycle and the release would fall back to entry 0. The park checker asserts that the entry released is the oldest ready one. Releasing the oldest entry first raised the server gather with walks from 0.644 to 0.726 elements per cycle and moved the server line-aligned stream from 98.0% to 95.8% of the port through the testbench's random register placement, not a TLB stall (verification document, Performance). Every walk-slot waiter still wakes on each walk response, and the store port still replays a hit during a TLB fill, except on the pass-2 lines of a contiguous store that take the held page of their op.
- `dvl_agen.v` holds about 170 lines of logic in its 812 lines of ports and generator connections.
- The formal proofs cover the skid buffer, the AXI master, the tracker match stage, the non-idempotent sequencer, the write-back head, the op queue's order and store page records, the TLB's fences, walk discard and multiple hits, store order at the TLB load port, and the store buffer. No proof covers agen or ldal, or the TLB's translations, permission checks, signature fold and attribute table, and the park queue is proved only to carry each request's bytes and to park on stores that hold them. `dvl_tlb_order` takes the signature index that the load port reads, so only simulation checks the fold of the line. The store buffer proofs are bounded. In CI the contiguous byte proof runs to depth 10 only, because depth 12 took over ten minutes after the next store's pass 2 was overlapped with the last response. `make formal-deep` ran on the design before that change and was not rerun after it. The element proofs leave out strided segment stores, masked unit-stride segment stores and repeated indexed addresses, and do not check an element store's completion for the watched byte. Formal fault row 20 (the outstanding-transaction term of `st_aw_valid` removed) is not caught, because both paths already hold the next AW until the previous response. A change of `csr_priv`, `csr_sum` or `csr_mxr` does not discard a walk outstanding at the change, which is safe because permissions are checked at every lookup and the interface allows those changes only while `idle` is high. `dvl_tlb_flush` reads T2 registers inside `dvl_tlb_ld` and `dvl_tlb_st`, and `dvl_tlb_order` the T1, T2 and park queue registers of the load port, so a change to those stages must update their harness. The op queue proof leaves out the completion port and the range and signature checks, and two of its assumptions (a store completes only after its pass 2 has started, and ages stay within half the age space) have no simulation twin.
- `.ci/run` took about 28 minutes with eight jobs on an otherwise idle eight-core machine, against the aim of about half an hour. It has not been timed on a two-core machine.
- The issue logic presents SFENCE.VMA only after every older op has completed and every younger op has been flushed (interface, SFENCE.VMA), so the random fences meet only squashed ops, prefetch walks and draining reads, and no test moves a writable page while ops that use it can still complete. In `random_xlate` a read-only page copied without its fence was caught by one of two seeds only.
- Left from a reading of the store buffer: the end beat of a burst is formed by a subtract and an add that cancel, `sth_sq`, `sth_mode` and `sth_eew` reach the store buffer unused, the AW shape of single-element transactions is formed in three places, and `dvl_stb_rows.v` shares its loop variables between combinational and clocked blocks.

## Reference programs

The requirements ask for fault-only-first trimming and vstart resume to match Spike on bare-metal RV64GCV programs. Spike is not served as a package here, so QEMU's riscv64 system emulator, the nearest package, is used instead (`qemu-system-riscv64` 10.0 from the Debian package `qemu-system-misc`, run as `-M virt -cpu rv64,v=true,vlen=N,elen=64 -bios none`). Twenty-one programs built with `gcc-riscv64-unknown-elf` each run one vector load or store at VLEN 1024 and 256 and dump what QEMU did. `make cases` rebuilds and reruns them outside CI and rewrites the expectation files in `dv/tests/cases/expected`. `make test` reads the committed files through the test `cases`, so CI needs neither tool. All 21 programs, the segment one included, match the unit in both shipped builds. The cases, their fault conditions and the choices of QEMU that are not compared are listed in `doc/verification.rst`.

## Repository

| folder | contents |
|---|---|
| `rtl/` | the design and its `.f` file lists |
| `dv/` | testbench, reference model, checkers, unit testbenches, test lists (`dv/tests/`), mutant table, Murphi models, formal harnesses (`dv/formal/`), coverage runs and exclusions (`dv/coverage/`), gate-level reset testbench (`dv/gate/`) |
| `doc/` | specification, microarchitecture, protocol models, design review, verification |
| `syn/` | synthesis and timing scripts, and the OpenROAD flow configuration and constraints of `make pnr` (`syn/pnr/`) |
| `sw/` | `dvl_regs.h`, the C register header of the attribute table |
