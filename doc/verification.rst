Verification
============

The unit is verified at the top level by a class-based SystemVerilog
testbench under Verilator 5.052, by unit testbenches for the two units with
the most internal state (``dvl_tlb`` and ``dvl_trk``), by bound assertion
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
       latency, responses out of order across walk slots, injected faults
   * - AXI4 memory
     - reorders read responses across IDs, stalls every channel, returns
       SLVERR or DECERR by beat address, and has a fixed-latency mode (60
       cycles from the AR handshake to the first R beat, one beat a cycle)
       for the performance tests

Every model starts from random contents, and the RTL starts from random
flop values (``+verilator+rand+reset+2``) before its reset.

The reference model (``dv/tb/ref/dvl_ref_model.sv``) executes each op in
program order on its own copy of memory and of the register file, element by
element, with Sv39 and Sv48 translation, permission, attribute and AXI-error
rules. The scoreboard (``dv/tb/ref/dvl_scoreboard.sv``) checks:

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
   * - ``ff_resume``, ``ff_resume_seg``
     - fault-only-first loads trimmed at k > 0 and trapping at k = 0, also
       from vstart = k, and ops of every class that trap at k and then run
       again from vstart = k once the page is mapped or the error removed
       (``ff_resume_seg`` for segment, strided and indexed ops)
   * - ``ni_order``
     - non-idempotent regions: a strided load whose element 0 misses the
       TLB (or has no mapping) while the later ones hit, indexed loads and
       stores with repeated indices, an SLVERR or DECERR on a middle element,
       unit-stride and segment loads and stores, all with commits held back
   * - ``attr_table``
     - attribute table writes between unit-stride loads and stores:
       no-load and no-store regions of sizes below 12, 12 to 30 and above
       47 bits, bases off the region boundary, disabled regions, and Bare
       mode now and then. Each write must flush the TLB, so the next op
       sees the new bits
   * - ``flush_decerr``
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
   * - ``perf_stream``, ``perf_stream_misaligned``, ``perf_stream_4k``
     - LMUL=8 unit-stride load streams at a fixed 60-cycle latency, line
       aligned, off a line boundary, and over 4 KB pages past the TLB reach
       with 40-cycle walks (``make perf``)

The shipped builds run every test. The CI extremes (``x_small``,
``x_large``, ``x_wide``, ``x_narrow``) run shorter ``us_load``,
``us_store``, ``random_faults`` and ``random_faults_contiguous`` runs and
the unit testbenches.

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
     - 26 (the TLB and tracker rows that the random test missed are killed by
       the unit testbenches, one store row by the store completion check,
       and three park-queue rows by the park-entry checker)
   * - waived
     - 11 (completion order between a load and a store, which is free) and
       25 (segment store fault division, not reachable until segment stores
       exist)
   * - equivalent, proved by eqy
     - 18 and 27

CI runs the rows of all seven units. The equivalence proofs are not rerun
there.

Not yet covered
---------------

Strided, indexed and segment access and the ordering of non-idempotent
loads are not built, so ``no_access``, ``random_mix``, ``random_faults``,
``elem_fault``, ``seg_fault``, ``seg_straddle``, ``ff_resume_seg`` and
``ni_order`` fail and are listed as known issues. Line coverage, the gather targets and the formal proofs
are not measured yet.
