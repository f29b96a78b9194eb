Verification
============

The unit is verified at the top level by a class-based SystemVerilog
testbench under Verilator 5.052, by unit testbenches for ``dvl_tlb``, ``dvl_trk``
and ``dvl_ldal``, by bound assertion
checkers in every unit, by two Murphi models of the replay protocol, and by
mutation runs. The testbench and its reference model were written from
:doc:`interface` without reading the RTL.

Testbench
---------

``dv/tb/dvl_tb_top.sv`` instantiates ``dvl_top`` with the build's parameters
and the models of its neighbours, all written as classes in ``dv/tb/env``:

.. list-table::
   :header-rows: 1

   * - model
     - behaviour
   * - issue logic
     - sends micro-ops in program order with increasing ages, holds a
       destination group until its op retires, commits an op once every
       older op has completed, flushes at random ages (never past a
       committed op) and sends SFENCE.VMA after some flushes, flushes every
       younger op after a trap, and changes the translation CSRs only while
       ``idle`` is high. It also writes the attribute table over APB while
       the unit is idle and reads each register back
   * - lane register files
     - row reads on ports A and D with random ready and response latency,
       lane writes with random ready
   * - page-table walker
     - real Sv39 and Sv48 walks over the memory image, configurable
       latency, responses out of order across walk slots, an access fault
       when a PTE read meets SLVERR or DECERR in the error map, and on
       command a fixed latency per page or a stale leaf (the answer of a
       walk that read the table before software changed it)
   * - AXI4 memory
     - reorders read responses across IDs, stalls every channel, returns
       SLVERR or DECERR by beat address, and has a fixed-latency mode for
       the performance tests (see `Performance`_)

Every model starts from random contents, and the RTL starts from random
flop values (``+verilator+rand+reset+2``) before its reset.

The reference model (``dv/tb/ref/dvl_ref_model.sv``) executes each op in
program order on its own copy of memory and of the register file, element by
element, with Sv39 and Sv48 translation, permission, attribute and AXI-error
rules. Its walk gives an access fault where the walker's PTE read fails and
where the leaf PPN lies beyond PA_W. The scoreboard (``dv/tb/ref/dvl_scoreboard.sv``) checks:

* every completion against the model (status, cause, vstart, tval, vl), in
  program order per class, and that no squashed op completes;
* after every load, the whole destination group against the model;
* that every active element of a committed load is written once, from its
  own address, and that no byte outside the destination group is written;
* that every committed store byte reaches the write channel exactly once,
  after commit, in program order per address, and that a squashed store
  writes nothing;
* that no two outstanding reads hold the same line;
* that every access to a region the attribute table marks non-idempotent
  is the model's next one in program order, is a single element with
  ``ARCACHE`` or ``AWCACHE`` 0000, comes after the op's commit, and that no
  two such reads are outstanding together (reads are checked at the AR
  handshake);
* at the end of the test, the whole memory image and register file.

The address monitor (``dv/tb/ref/dvl_addr_monitor.sv``) checks every AR and
AW handshake against the reference model, so a wrong address or a stale
translation is caught even where the two pages hold the same bytes.

* For each load, the model lists at dispatch the physical line of every byte
  of every active element whose page translates without a fault and lies in
  neither a no-load nor a non-idempotent region. Elements above a fault or a
  trim point are listed as well, because such reads may be speculative. A
  line read (``ARCACHE`` 0011) must be one whole-line burst at a line address,
  and its line must be listed by a load in flight. A load that completes OK
  leaves the set at its completion. A load that traps or is trimmed, and a
  squashed load, leave it at the next cycle in which ``idle`` is high,
  because their requests may still drain until then. Element reads
  (``ARCACHE`` 0000) are matched to their op by the non-idempotent check.
* A line that no listed translation reaches is still accepted when a
  translation the TLB may hold maps a listed virtual line of a load in flight
  to it. These translations are taken from the walker port. A response is
  kept when its walk was requested after the last accepted fence, tagged
  with the ASID at the request, and removed by every later fence that matches
  it under the rules of the fence table. A removed translation stays usable
  for the loads accepted before that fence. The leaf must pass the load
  permission checks, and the line must lie in neither a no-load nor a
  non-idempotent region. The monitor counts these reads as ``stale_reads``.
* For each store, the model lists its write transactions in order (AWADDR,
  AWLEN, AWSIZE and whether it is a non-idempotent element), up to and
  including the one that fails. Each AW must be the next transaction of the
  oldest store that has transactions left, after that store's commit, with
  ``AWCACHE`` 0011 for lines and 0000 for elements. A store must issue all
  of its transactions before it completes, and a squashed store none.

The check was shown to fail on planted faults in a copy of the testbench whose
memory model reported a wrong address to the monitor while serving the right
data. With every 40th read address moved to the neighbouring page, the edge
build's ``us_load`` (seed 2) and ``tlb_pages`` (seed 10) reported exactly the
6 and 4 planted reads, and with every fifth write address moved up a line,
``us_store`` (seed 4) reported all 26, each with a clean scoreboard.

A walk requested in the cycle a fence is accepted counts as outstanding at the
fence. Attribute table writes are not tracked as TLB flushes, because the
attributes of a line are checked against the table as it stands. The monitor
takes the walker model's answers as correct.

``dv/checkers/dvl_port_checker.sv`` checks the top-level ports: handshake
stability on every channel, quiet ports during reset, one write transaction
outstanding, no read of a line already outstanding, and CSR changes only
while idle. Each unit has its own bound checker in ``dv/checkers`` for its
internal channels and invariants.

Tests
-----

``make test`` runs every line of ``dv/tests/regress.txt`` (build, test, seed
and plusargs). A run passes when it exits cleanly and its last line is
``TEST PASSED``. Runs listed in ``dv/tests/known_issues.txt`` are run and
reported but do not fail the target.

.. list-table::
   :header-rows: 1

   * - test
     - what it drives
   * - ``us_load``
     - unit-stride loads of every EEW and LMUL, masked and unmasked, both
       policies, aligned and misaligned bases
   * - ``us_store``
     - unit-stride stores mixed with loads over one window, so loads meet
       older stores
   * - ``no_access``
     - vstart > 0, vl = 0, vstart >= vl and all-masked ops of every class
   * - ``line_fault``
     - a misaligned op that runs into a line whose first element page
       faults, or whose beat returns DECERR or SLVERR, every EEW, plain and
       fault-only-first
   * - ``tlb_pages``
     - misses on 4 KB, 2 MB and 1 GB pages in Sv39, then Sv48 after an idle
       CSR change
   * - ``backpressure``
     - every AXI channel, lane port and the walker stall often and answer
       late
   * - ``whole_mask``
     - whole-register ops with their own effective length, mask loads and
       stores
   * - ``store_nomerge``
     - a read stalled in memory while a store to its line completes, and a
       flushed read of a line that a store then writes; the younger load
       must see the store
   * - ``reset_mid``
     - reset with walks outstanding, then an op offered in the first cycle
       after reset
   * - ``us_flush``
     - random flushes, some followed by SFENCE.VMA, over unit-stride traffic
   * - ``walk_access``
     - walker access faults (a failed PTE read or a leaf PPN beyond PA_W)
       on the first, a middle and the last element of unit-stride loads and
       stores
   * - ``fault_unit``, ``fault_stride``, ``fault_index``
     - a page fault, walker access fault, SLVERR, DECERR and misaligned
       address on the first, the last and each lane-boundary element (and
       the first element of the second row and of the second register) of
       unit-stride loads (plain and fault-only-first) and stores, strided
       ones with positive, negative and zero stride, and ordered and
       unordered indexed ones with index EEW 8 to 64. Each op gets fresh
       pages, and the test checks that the model expects exactly the
       planned faults.
       ``fault_unit`` also runs misaligned bases into a line whose first
       beat returns DECERR
   * - ``sfence_walk``
     - SFENCE.VMA by address, by ASID, by both and global, offered while
       a walk with a stale leaf is in flight, either for a flushed load or
       for the next page of a load that completed. The load is flushed as
       soon as the walker takes its stale walk, and the fence is held back
       until the walker holds a stale walk (at most 400 cycles). The next
       loads and a store to the page must use the new page, which holds
       different data, and the page must be walked again. Where the unit
       holds the fence until the walk ends, the stale leaf is installed first
       and the fence must drop it. In each of the eight rounds with a
       flushed load the fence must be offered between the request and the
       response of the stale walk, and the test prints how many fences were
       also accepted inside it
   * - ``asid_switch``
     - a load flushed with its walk outstanding, then an ASID switch and a
       Sv39 to Sv48 switch while ``idle`` is high, each followed by loads of
       the same virtual pages, which map to different data in each address
       space
   * - ``flush_decerr``
     - a load flushed while its line read, the oldest, is stalled and will
       return DECERR. The error is then cleared, and a younger load of the
       line must read good data without a fault
   * - ``walk_order``
     - unit-stride loads (plain and fault-only-first) and stores across two
       missing pages, the second of which faults and whose walk answers
       first. Each of the 16 ops must retire exactly once with the model
       expecting its trap or trim at the first element of the faulting page,
       and no other retired op may fault. Squashed copies that were
       dispatched again are not counted
   * - ``alias``
     - stores and younger loads that meet through two virtual pages mapped
       to one physical page, with slow commit and write responses
   * - ``superpage``
     - 4 KB translations made resident, then a 2 MB superpage mapped over
       them with different data, fenced by the address of one page, a load
       of a page that still has both translations (whose old and new data
       are equal until the next fence), a global fence, and loads and
       stores of every page
   * - ``prefetch_fault``
     - a contiguous load whose next-page walk meets a failed PTE read, which
       is then cleared, so a later load and store of that page must walk
       again and complete without a fault
   * - ``gather_line``
     - indexed loads whose every element lies in one line
   * - ``index_repeat``
     - ordered and unordered indexed stores with repeated addresses, each
       followed by a load of its line
   * - ``falling_beat``
     - strided loads and stores whose elements fall through one line
       (strides of one or two elements, one beat, and a beat and an
       element), in ordinary and non-idempotent memory, with SLVERR or
       DECERR on one beat below the first element's
   * - ``seg_overlap``
     - segment stores whose segments overlap (strides of zero, one
       element, a segment less an element, and negative ones, and indexed
       offsets drawn from a few values), with an AXI error on the beat of a
       segment's first field in one op of four, so the address monitor
       checks the joining rule at each overlap
   * - ``flush_contiguous``, ``flush_mix``, ``flush_unsegmented``
     - generated ops (the contiguous classes, every class, and every class
       but segments) under a flush every 70 cycles on average, no
       backpressure and slow memory
   * - ``random_contiguous``
     - 2,000 generated unit-stride, whole-register, mask and
       fault-only-first loads and stores with flushes, fences and
       backpressure
   * - ``random_mix``
     - 2,000 generated ops of every class
   * - ``us_fault``, ``elem_fault``
     - unit-stride (with fault-only-first), strided and indexed loads and
       stores, masked and unmasked, with a page fault (no mapping or a
       clear A bit), an access fault (a physical page beyond PA_W or a
       no-load or no-store region) or an AXI error placed on the first
       active, the last or a lane-word, row or register boundary element
   * - ``seg_fault``
     - the same faults for unit-stride, strided and indexed segment ops with
       2 to 8 fields, on any field of the chosen segment
   * - ``seg_straddle``
     - segments whose faulting field is the first on a new page, so the
       segment straddles the faulting page, loads and stores; an AXI error
       there checks that a store writes the first part and then traps
   * - ``whole_mask_fault``
     - whole-register and mask loads and stores with the same faults
   * - ``seg_boundary``
     - a page fault, walker access fault, SLVERR or DECERR, in turn, on
       segment k of unit-stride, strided and indexed (ordered and unordered)
       segment loads and stores with 2 to 8 fields, for every k among the
       first, the last and each lane-word, row and register boundary
       element. The lower segments are active, cut off by vstart or masked
       at random. A store's AXI error hits a line that segment k starts, so
       its failing transaction starts at k. Every op must retire exactly
       once with the model expecting its trap at k, and no other op may
       fault
   * - ``whole_mask_boundary``
     - the same for whole-register loads and stores of 1, 2, 4 and 8
       registers and for mask loads and stores
   * - ``seg_straddle_second``
     - segments of every form and field count whose field f > 0 is the first
       on the next page, which page faults, has a walker access fault, or
       returns SLVERR or DECERR on its first beat, loads and stores. A store
       with the AXI error writes the part on the first page and traps at the
       segment. Each op must retire with its trap at that segment
   * - ``ff_resume``, ``ff_resume_seg``
     - fault-only-first loads trimmed at k > 0 and trapping at k = 0, also
       from vstart = k, and ops of every class that trap at k and then run
       again from vstart = k once the page is mapped or the error removed
       (``ff_resume_seg`` for segment, strided and indexed ops)
   * - ``ni_order``, ``ni_store``
     - non-idempotent regions: a strided load whose element 0 misses the
       TLB (or has no mapping) while the later ones hit, indexed loads and
       stores with repeated indices, an SLVERR or DECERR on a middle element,
       unit-stride and segment loads and stores, all with commits held back.
       ``ni_store`` writes device memory with unit-stride, whole-register
       and mask stores alone, some with an SLVERR or DECERR
   * - ``ni_first_miss``
     - non-idempotent strided loads over 2 to 6 device pages (stride 4096,
       or a little more), whose pages above the first are made resident by
       one-element loads just before. The walker port must show that element
       0 missed the TLB in every round, and that element 1 stayed resident
       (no new walk of its page) in at least one
   * - ``attr_table``
     - attribute table writes between unit-stride loads and stores:
       no-load and no-store regions of sizes below 12, 12 to 30 and above
       47 bits, bases off the region boundary, disabled regions, and Bare
       mode now and then. Each write must flush the TLB, so the next op
       sees the new bits
   * - ``decerr_reload``
     - a load whose read returns DECERR is held in memory and flushed, and
       younger loads of the same line, whose own reads return OKAY, must
       not take that read's error
   * - ``random_faults``
     - 2,000 generated ops of every class over pages that page fault, lack
       the A bit, lie in no-load and no-store or non-idempotent regions or
       return AXI errors, with flushes, fences and an attribute table write
       every 200 ops. ``random_faults_contiguous`` keeps to unit-stride,
       whole-register, mask and fault-only-first ops and leaves device
       memory out
   * - ``random_dense``
     - ``random_faults`` with half of the ops masked, each mask drawn with
       no, 5%, half, 95% or every element active, and SLVERR or DECERR on
       32 lines instead of 8, so that stores meet error responses as often
       as loads do. It runs in the edge build only, because 2,000 server
       ops take several minutes
   * - ``unit_tlb``
     - the TLB alone against an independent Sv39/Sv48 translation model:
       both ports, out-of-order walks, SFENCE.VMA of every form during walks,
       a superpage over resident 4 KB entries, permissions, Bare mode,
       attribute regions and split superpages, flush and cancel of parked
       requests, signature parking
   * - ``unit_trk``
     - the trackers alone against an independent model: merging, no-merge
       after a store completion, a flush and a cancellation, every buffer
       busy while a tracker is free, reordered and interleaved reads with
       error beats, a reset in mid-traffic
   * - ``drain_decerr``
     - eight rounds of a store draining while the only read in flight is
       held in memory for 1,500 cycles and then returns DECERR. The store
       must finish before the read is released in every round where the
       read was issued before the store had drained, and that must happen
       in at least half of the rounds
   * - ``cases``
     - the bare-metal programs run on QEMU (see `Reference programs`_), one
       op at a time from the memory and registers QEMU started with; seeds 3
       and 4 run the segment program alone
   * - ``perf_*``
     - the performance tests (see `Performance`_)

The shipped builds run every test, and ``make test`` also runs the
performance tests of ``dv/tests/perf.txt``. The CI extremes (``x_small``,
``x_large``, ``x_wide``, ``x_narrow``) run shorter ``us_load``,
``us_store``, ``random_faults`` and ``random_faults_contiguous`` runs and
the unit testbenches.

The reference model reads the AXI error map when an op is dispatched, and
the memory when a read or write is accepted, so tests change the map only
while no live op still has to read or write the beats concerned.

Required directed tests
-----------------------

The directed tests that the requirements name are run by these tests, in both
shipped builds, each against the reference model.

.. list-table::
   :header-rows: 1

   * - requirement
     - tests
   * - faults on the first, the last and each lane-boundary element of
       every class without segments
     - ``fault_unit``, ``fault_stride``, ``fault_index``, ``us_fault``,
       ``elem_fault``
   * - the same for every segment form with 2 to 8 fields (unit-stride,
       strided, indexed)
     - ``seg_boundary`` (every boundary, faults checked to land at k) and
       ``seg_fault`` (one boundary for each form, field count and direction)
   * - the same for whole-register and mask ops
     - ``whole_mask_boundary`` and ``whole_mask_fault``
   * - a segment that straddles a page whose second page faults, loads and
       stores
     - ``seg_straddle_second`` and ``seg_straddle``
   * - the page-straddling store segment with an AXI error on its second
       part
     - ``seg_straddle_second`` (a third of its ops) and ``seg_straddle``
   * - fault-only-first trimming on a page fault, an access fault and an AXI
       error, and vstart resume
     - ``ff_resume``, ``ff_resume_seg`` and, against QEMU, ``cases``
   * - a non-idempotent strided load whose first element misses the TLB
     - ``ni_first_miss`` and ``ni_order``
   * - a non-idempotent indexed load with repeated indices
     - ``ni_order``
   * - a non-idempotent load with SLVERR on a middle element, device order
       checked
     - ``ni_order`` (loads and stores), ``ni_store`` (stores)

``seg_fault``, ``seg_straddle``, ``whole_mask_fault`` and ``ff_resume`` compare
every result with the model but do not check that the fault they place is
the one the model expects, and ``seg_fault`` chooses one boundary element at
random where ``seg_boundary`` takes each of them. The device order of the
non-idempotent tests is checked as described under `Testbench`_.

Random runs
-----------

The generated ops of ``random_mix``, ``random_contiguous``,
``random_faults``, ``random_faults_contiguous`` and ``random_dense`` are
drawn by ``dv/tb/ref/dvl_op_gen.sv``. The eight kinds (unit-stride,
strided, unordered and ordered indexed, segment, whole-register, mask and
fault-only-first) have equal weight, and loads and stores come in the ratio
60 to 40 (a fault-only-first store becomes a unit-stride one). A segment op
has 2 to 8 fields and any form but whole-register and mask, and 15% of the
other unit-stride, strided, indexed and fault-only-first ops are segment
ops as well. Every EEW, SEW and LMUL with a legal EMUL is drawn, with
30% of the ops masked with 70% of their elements active, vta and vma at
random, vl = 0 in 3% of the ops, vl = VLMAX in 30%, vstart inside vl in 10%
and vstart past vl in 3%. The memory reorders and interleaves reads across
IDs and holds back R beats, B responses and every ready signal (the mild
backpressure of the base test), and the issue logic flushes at random about
once every 250 cycles, a quarter of the flushes followed by SFENCE.VMA.

Each run ends with a coverage summary of ``COVER`` lines, one for each group
below, and fails with ``COVER MISSING`` for every kind it promises that
never occurred.

.. list-table::
   :header-rows: 1

   * - group
     - counts
   * - ``class``
     - completed ops by class (``unit``, ``stride``, ``idxu``, ``idxo``,
       ``whole``, ``mask``, ``ff``, and ``seg_`` followed by the form for
       segment ops), loads and stores apart
   * - ``nf``
     - segment ops by form and field count, whole-register ops by register
       count
   * - ``eew``
     - ops by form and EEW (the index EEW for indexed ops)
   * - ``policy``
     - ops by vm, vta and vma
   * - ``start``
     - ops with vl = 0, with 0 < vstart < evl and with vstart >= evl
   * - ``status``, ``cause``
     - completions by status, traps by load or store and cause, and traps of
       segment ops
   * - ``mask``
     - generated masked ops with no, some or every element from vstart to
       vl active
   * - ``axi``
     - read beats and write responses with SLVERR or DECERR, reads that
       finished while an older read was still open, beats sent while
       another read was part-way through, and cycles in which a ready R beat
       or B response was held back
   * - ``issue``
     - random flushes, flushes after a trap, SFENCE.VMA, attribute table
       writes and squashed ops
   * - ``ni``
     - accesses to non-idempotent regions

Every run promises each class it generates, as a load and as a store
(fault-only-first as a load only), the eight combinations of vm, vta and
vma, and an OK completion. A run of 200 ops or more also promises vl = 0,
vstart inside and past vl, reordered reads, interleaved reads where a line
takes more than one beat (not with a 512-bit port), held R beats and B
responses, random flushes and SFENCE.VMA. A run of 1,000 ops or more
also promises every field count from 2 to 8 of each segment form, every
whole-register count and every EEW of each form. The fault tests promise a
trap, and from 200 ops load and store page faults and access faults, an
attribute table write and, except in ``random_faults_contiguous``, a
non-idempotent access. From 1,000 ops they also promise a trim, misaligned
load and store faults, an AXI error response and, except in
``random_faults_contiguous``, a segment trap.
``random_dense`` also promises SLVERR and DECERR on reads and on writes
(``axi.error`` counts all four) and each of the three kinds of mask. The
thresholds follow from the counts of 2,000-op runs of ``random_faults`` in
the edge build, in which the rarest promised kind, a trim, occurred 3 to 10
times. ``random_faults`` does not promise each error kind, because its
eight error lines, each SLVERR or DECERR at random, gave no write DECERR in
2,000 ops of seed 1005 and no read SLVERR in seed 1009, and that is why
``random_dense`` was added.

The random tests allow 500 cycles an op where that is more than the default
run limit of 400,000 cycles, because 2,000 ops of the server build need
more. Strided and indexed stores of up to 1,024 elements drain one write
transaction per element there, and flushes and traps send many ops twice. ``random_faults`` and
``random_dense`` allow 40 cycles for each byte of eight registers between
two dispatches or completions (40,960 cycles in the server build) where the
default of 20,000 is less, because a whole-register load of eight registers
from device memory reads each byte on its own and completes after the last.

Performance
-----------

The performance tests run the AXI memory in its fixed-latency mode: the
first R beat of a read comes 60 cycles after its AR handshake and the beats
follow one a cycle, the B of a write comes 60 cycles after its last W beat,
and no channel or lane port stalls. Walks take 40 cycles. Each test prints a
``PERF`` line with its figure and target, fails when the figure is below the
target of its build, and prints where the cycles went as seen at the ports
(reads issued per cycle, the mean and peak reads outstanding, walks, lane
bytes and writes). ``make test`` and ``make perf`` collect the ``PERF``
lines in ``build/perf/results.txt``.

A rate is counted over a window from the first to the last R beat of the
measured stream, both cycles included, and a stream has at least 64 ops.
Load bandwidth is the R beats in the window divided by its length. A gather
rate is the active elements of the stream divided by the same window. The
store drain counts the bytes whose strobe is high from the first to the
last W beat. A test that needs a translation before it measures first runs
a one-element load, and counting starts once that load has drained.

.. list-table::
   :header-rows: 1

   * - test
     - stream
     - target (server, edge)
   * - ``perf_stream``
     - 64 ``vle64.v`` at LMUL=8 and vl = VLMAX over consecutive lines in
       a 1 GB page, line-aligned base
     - 90% of the port
   * - ``perf_stream_misaligned``
     - the same from a base 24 bytes past a line start
     - 90% of the port
   * - ``perf_stream_4k``
     - the same over 4 KB pages, 25% longer than the TLB reach, so every
       new page misses
     - 90% of the port
   * - ``perf_gather``
     - 64 ``vluxei32.v`` (LMUL=8) or ``vluxei64.v`` (LMUL=4), chosen per
       op, at SEW = 32, unmasked with vl = VLMAX. Offsets are uniform over
       a 1 MiB window on 4-byte boundaries, and the window lies in one
       2 MB page that is walked before counting starts
     - 0.8 and 0.2 elements per cycle
   * - ``perf_gather_miss``
     - the same, with one element at a random position in every 16
       consecutive elements of the stream sent to a 4 KB page of its own.
       These pages are 16 KB apart, so no two share a TLB sector, and each
       of them walks
     - 0.6 and 0.15 elements per cycle
   * - ``perf_gather_store``
     - ``perf_gather`` with a ``vse32.v`` at LMUL=1 and vl = VLMAX to the
       other half of the 2 MB page after every eighth gather
     - none
   * - ``perf_store``
     - 64 ``vse64.v`` at LMUL=8 and vl = VLMAX over consecutive lines
     - none

The gather tests also check that exactly four lane bytes were written per
element, and the missing-element test that at least one walk was made per
element placed to miss.

Every test runs on seed 1 in both shipped builds. ``perf_gather_miss`` also
runs on seed 2 in the server build.

Reference programs
------------------

Fault-only-first trimming and vstart resume are also checked against an
independent implementation. The requirements name Spike, which is not served
as a package here, so the programs run on QEMU's riscv64 system emulator
instead (``qemu-system-riscv64`` 10.0 from the Debian package
``qemu-system-misc``, machine ``virt`` with 128 MiB of RAM, ``-cpu
rv64,v=true,vlen=N,elen=64,rvv_ta_all_1s=true,rvv_ma_all_1s=true -bios
none``). They are built with ``gcc-riscv64-unknown-elf`` from
``dv/tests/cases/start.S``, ``case.c`` and ``link.ld``. Each case is one set
of preprocessor definitions in ``dv/tests/cases/run_cases.py``, which builds
it, runs it at VLEN 1024 (server) and 256 (edge), and writes the UART dump to
``dv/tests/cases/expected/<case>.vlen<N>.txt``. ``make cases`` regenerates
the files outside CI. The files are committed, so ``make test`` needs neither
QEMU nor the cross compiler.

A program fills its memory window with bytes below 0x80 and v8 to v15 with
bytes from 0x80 to 0xfe, the same in every register, so that loaded data,
old contents and agnostic ones can be told apart. It sets vtype and vl with
``vsetvli``, loads v0, writes vstart, and runs one instruction on the group
at v8. A trap handler in M mode records mcause, mtval and vstart and steps
over the instruction. The program then dumps vl, the trap, v8 to v15 and the
window.

.. list-table::
   :header-rows: 1

   * - fault
     - in QEMU
     - in the testbench
   * - access fault (cause 5 or 7)
     - M mode, no translation, every address from 0x8800_0000 (the end of
       RAM) answers with a bus decode error
     - Bare mode at privilege M, the memory answers DECERR on every beat of
       the 4 KB from 0x8800_0000
   * - page fault (cause 13 or 15)
     - S mode, Sv39, virtual pages 0x4000_0000 and 0x4000_1000 mapped to the
       swapped physical pages 0x87f0_1000 and 0x87f0_0000 (R, W, A and D
       set), page 0x4000_2000 unmapped
     - the same mapping built in memory for the walker model, which answers
       page fault for the unmapped page

The test ``cases`` reads the list ``cases.txt`` (``+CASE_LIST`` names
another, ``+CASES`` another folder) and, for each case, writes the window
and every register of both images while the unit is idle, then sends the op
through the issue-logic model with the same vtype, vl, vstart, base, mask
and store data. A missing or malformed file fails the test. The unit's
results are compared with QEMU's, not with the reference model, although the
scoreboard checks the same run against the model as in every test.

.. list-table::
   :header-rows: 1

   * - result of the unit
     - expected value from QEMU
   * - completion status
     - TRAP when the handler ran, TRIM when a fault-only-first load left vl
       below the value set, OK otherwise
   * - cause, tval and vstart on TRAP
     - mcause, mtval and vstart read in the handler
   * - vl on TRIM
     - vl after the instruction
   * - destination group (loads)
     - the group's bytes after the instruction
   * - memory
     - the window after the instruction

.. list-table::
   :header-rows: 1

   * - case
     - instruction and condition
   * - ``ff8_trim``, ``ff64_trim_m8_ta``
     - ``vle8ff.v`` and ``vle64ff.v`` at LMUL 8 with vta = 1, running past
       the end of RAM after k > 0 elements
   * - ``ff32_sew8_last_trims``
     - ``vle32ff.v`` at SEW 8 and LMUL 1/2 (EMUL 2) with vl = 7, whose last
       element is the first past the end
   * - ``ff16_trim_masked``
     - masked ``vle16ff.v`` with vma = 1 whose element 21, the first past the
       end, is masked off, trimmed to vl = 22
   * - ``ff32_first_traps``
     - ``vle32ff.v`` whose element 0 is past the end, a trap
   * - ``ff32_vstart_at_fault``, ``ff8_vstart_trim``
     - ``vle32ff.v`` with vstart = 6 on the first element past the end
       (trimmed to vl = 6), and ``vle8ff.v`` with vstart = 3 trimmed at
       element 64, a line and server row boundary
   * - ``ff16_first_masked_off``
     - masked ``vle16ff.v`` whose element 0 lies before the end but is masked
       off, and whose element 1 is past it, trimmed to vl = 1
   * - ``le32_trap_masked``, ``le64_vstart_trap``
     - masked ``vle32.v`` with vta = vma = 1 and ``vle64.v`` with vstart = 2,
       trapping on the end of RAM
   * - ``se16_trap``
     - ``vse16.v`` trapping on the end of RAM after 11 elements
   * - ``se64_vstart_masked``, ``le8_vstart_ta_ma``, ``le16_vstart_past_vl``
     - masked ``vse64.v`` with vstart = 3, masked ``vle8.v`` with vstart = 17
       and both policies agnostic, and ``vle16.v`` with vstart above vl
   * - ``pf_ff32_trim``, ``pf_ff8_first_traps``
     - ``vle32ff.v`` trimmed and ``vle8ff.v`` trapping on the unmapped page
   * - ``pf_se32_trap_masked``, ``pf_le64_vstart_trap``
     - masked ``vse32.v`` and ``vle64.v`` with vstart = 1, trapping on the
       unmapped page
   * - ``pf_le16_cross_vstart``, ``pf_se8_cross_vstart``
     - ``vle16.v`` and ``vse8.v`` with vstart > 0 across the two mapped pages
   * - ``seg2ff32_trim`` (list ``segment_cases.txt``)
     - ``vlseg2e32ff.v`` trimmed at the segment that runs past the end of RAM

Where RVV 1.0 leaves a choice to the implementation, a result is compared
only where QEMU makes the choice that :doc:`interface` fixes:

* Agnostic elements. QEMU leaves them undisturbed by default, so the
  programs run with ``rvv_ta_all_1s`` and ``rvv_ma_all_1s``, which write all
  ones as the specification does. They are compared.
* Trimming point. RVV 1.0 lets a fault-only-first load trim vl at any
  element above 0. QEMU trims at the first active element whose access
  would fault, which is the specification's rule, so the trimmed vl is
  compared.
* Bytes past a trimmed vl with vta = 1. QEMU treats them as tail and writes
  all ones, while the specification leaves them unwritten. They are not
  compared, and the test prints how many bytes it left out (984 in the
  server build and 216 in the edge build, all in ``ff64_trim_m8_ta``). The
  other trimmed loads have vta = 0 and are compared in full.
* vl after a trap. When element 0 of a fault-only-first load lies in
  unmapped physical memory, QEMU sets vl to the next active element before
  it raises the access fault (``ff32_first_traps`` ends with vl = 1), although
  RVV 1.0 leaves vl unchanged on a trap. The unit reports no vl with TRAP, so
  vl after a trap is not compared.
* The failing store line. On DECERR the unit has put the failing line on the
  bus, which the specification allows to change memory, and the testbench
  memory leaves it unchanged. QEMU writes nothing from the end of RAM on.
  The window ends at the end of RAM, so those bytes are not compared.

``make test`` runs ``cases`` on seeds 1 (server) and 2 (edge), which pass,
and the segment program on seeds 3 and 4, which pass as well. The cases run
one at a time on an idle unit with mild backpressure, so they do not test
faults among other ops in flight. Strided and indexed programs are not in
the set.

Protocol models
---------------

The four counterexamples of the Murphi models (:doc:`protocol_models`) are
covered as follows: P1 (a request released by a walk must pass the store
signature check again) by the TLB design, where released requests pass T1
and T2 again, and by ``unit_tlb``; P2 (no-merge at a store completion) by
``store_nomerge`` and ``unit_trk``; P3 (M2 checks that its hit is still
valid) and P4 (M2 holds for a free buffer) by directed phases of
``unit_trk``.

Mutation runs
-------------

``dv/mutants/mutants.tsv`` holds 30 deliberate one-line bugs, drawn once by
``scripts/mutants.py draw`` with ``shuf`` across the seven units, half of
them in control logic. ``make mutants`` applies each row to a copy of
``rtl/`` in the build folder, builds it, and runs the row's test. A failing
test, an assertion or the testbench's cycle watchdog is a kill. A build
error or a wall-clock time-out is not, and such a row is reported as an
error. One row left the table when its line was rewritten, and one more row
was drawn to replace it.

Rows marked equivalent are proved equal to the design by eqy on their own
module (``make mutant-proofs``, outside CI). At most two rows may be waived,
each with its reason in the table.

.. list-table::
   :header-rows: 1

   * - outcome
     - rows
   * - killed
     - 27 (the TLB and tracker rows that the random test missed are killed by
       the unit testbenches, one store row by the store completion check,
       three park-queue rows by the park-entry checker, and the pass-1 fault
       segment division row by ``ff_resume_seg``)
   * - waived
     - 11 (completion order between a load and a store, which is free)
   * - equivalent, proved by eqy
     - 18 and 27

CI runs the rows of all seven units. The equivalence proofs are not rerun
there.

Not yet covered
---------------

The runs listed in ``dv/tests/known_issues.txt`` fail on the design. All but
one fail because a segment store issues write transactions that break the
joining rule of :doc:`interface` (one transaction more or fewer than the
model, next to a segment that straddles a line), which only the AW address
check sees, because the bytes written are right. The other is one seed of the
server gather-with-misses target. No run has yet taken the address monitor's
path for translations the TLB may still hold (``stale_reads`` is 0 in every
run of the list), so that path is checked only by reading.

The random tests map 4 KB pages in Sv39 under one ASID, and place their AXI
errors on data lines only, so they make no walker access fault, superpage,
Sv48 walk or ASID change (``walk_access``, ``superpage``, ``tlb_pages`` and
``asid_switch`` drive these). They send SFENCE.VMA only after a random flush,
once no op is in flight. Their masks keep 70% of the elements active, except
in ``random_dense``, and a 2,000-op run traps often but trims only 3 to 10
fault-only-first loads.

Line coverage, the cover points of the test plan and the formal proofs are
not measured yet.
