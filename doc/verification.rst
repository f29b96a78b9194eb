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
       ``idle`` is high. A test's page-table change is applied once every
       older op has completed or, where it leaves the outcome of every
       translation unchanged, at its turn among the ops. It also writes the
       attribute table over APB while the unit is idle and reads each
       register back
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
       SLVERR or DECERR by beat address, checks every W beat against its
       own AW (see `Write checks of the memory`_), can hold AWREADY low
       until it has seen WVALID, and has a fixed-latency mode for the
       performance tests (see `Performance`_)

Every model starts from random contents, and the RTL starts from random
flop values (``+verilator+rand+reset+2``) before its reset.

The reference model (``dv/tb/ref/dvl_ref_model.sv``) executes each op in
program order on its own copy of memory and of the register file, element by
element, with Sv39 and Sv48 translation, permission, attribute and AXI-error
rules. Its walk gives an access fault where the walker's PTE read fails and
where the leaf PPN lies beyond PA_W. The scoreboard (``dv/tb/ref/dvl_scoreboard.sv``) checks:

* every completion against the model (status, cause, vstart, tval, vl), in
  program order per class, and that no squashed op completes;
* in the cycle after every load's completion, the whole destination group
  against the model;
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
* For each store, the model lists its write transactions in order, up to
  and including the one that fails, each with AWADDR, AWLEN, AWSIZE, whether
  it is a non-idempotent element, and the bytes it carries with WSTRB high
  (see `Store transactions`_). Each AW must be the next transaction of the
  oldest store that has transactions left, after that store's commit, with
  ``AWCACHE`` 0011 for bursts and lines and 0000 for elements. Once all the
  beats of a transaction have arrived, the strobe of every byte lane of
  every beat must match the listed bytes. A store must issue all of its
  transactions before it completes, and a squashed store none.

The check was shown to fail on planted faults in a copy of the testbench whose
memory model reported a wrong address to the monitor while serving the right
data. With every 40th read address moved to the neighbouring page, the edge
build's ``us_load`` (seed 2) and ``tlb_pages`` (seed 10) reported exactly the
6 and 4 planted reads, each with a clean scoreboard. The write checks were
shown to fail the same way on the store buffer that writes bursts. In the
edge build's ``us_store`` (seed 4, 77 write transactions), every fifth AW
address reported a line higher gave exactly the 15 planted address errors,
and the last strobe of every tenth transaction reported inverted gave the 7
planted strobe errors, each with a clean scoreboard. With the cut at 256
beats left out of a copy of the model, ``burst_error`` in the ``x_small``
build (seed 403) reported the 6 rounds whose error lies above a 2 KB cut as
faults at the wrong element, together with 42 address errors. With the B
of each write taken as outstanding for eight more cycles in a copy of the
memory, the server build's ``us_store`` (seed 3) with AWREADY held until
WVALID reported the one W beat that arrived inside that window.

The translation checks were also shown to fail in copies of ``random_xlate``
with a planted fault. With the fence after each moved page left out, seeds
312 and 313 of the edge build gave 14 and 15 scoreboard errors and 34 and 13
address errors. With the folded superpage pointed at the frames of another
set, they gave 58 and 86 scoreboard errors and 36 and 68 address errors.
With the fence after each copied read-only page left out, seed 313 gave 2
scoreboard errors but seed 312 passed, because a stale copy is seen only
when the TLB still holds it after the old frame has changed, so that check
is weak.

A walk requested in the cycle a fence is accepted counts as outstanding at the
fence. Attribute table writes are not tracked as TLB flushes, because the
attributes of a line are checked against the table as it stands. The monitor
takes the walker model's answers as correct.

``dv/checkers/dvl_port_checker.sv`` checks the top-level ports: handshake
stability on every channel, quiet ports during reset, write bursts that
start port-aligned and stay in their page, one write transaction
outstanding, no read of a line already outstanding, and CSR changes only
while idle. In reset it checks every ready and valid output of the unit, and
of the neighbours only RVALID and BVALID, which AXI4 requires low, because
the unit ignores its other inputs in reset. Every lane row request must name
a row of a source group of an op in flight. Port A may read the index group
and v0 (when the op is masked and not a whole-register or mask op), and port
D the store data group, with the group sizes of :doc:`interface` (Register
groups). An op's groups may be read from the cycle it is accepted through
the cycle of its completion. A squashed op's groups may be read until the
unit next raises ``idle``, because the interface (Flush) lets the reads of a
squashed op drain after the flush. Each unit has its own bound checker in
``dv/checkers`` for its internal channels and invariants. Among them, the
agen and ldal checkers assert that every load slot, store request and
write-back item names the segment and field of its first flat element
(``seg`` x (nf + 1) + ``field`` = ``elem``), the ldal checker checks the
steps of the segment deinterleave against flat positions, and the opq
checker checks that the pass-1 fault segment holds the faulting element, that
the bytes of every live pass-1 line land in a page record of its store, and
that each update widens the record of the line's page to exactly those bytes.
The agen checker asserts that the bytes of every load line request, from
``ldreq_vaddr`` to ``ldreq_vend_ofs``, run exactly from the lowest to the
highest byte of its map. A masked line of the line walker may also span
masked-off bytes, but only the op's own. The TLB checker keeps that span from
the request's acceptance and asserts that no LIVE load line leaves T2 while
an older store's signature has the line and one of its page records meets the
span, and that a line parks on a store only where both hold.

Store transactions
~~~~~~~~~~~~~~~~~~

The model performs a store in two passes, as the unit does. The first pass
translates and checks every active element (segment) from vstart up to the
first fault k, and the second forms the write transactions of the elements
below k in element order. Contiguous stores (unit-stride without fields,
whole-register and mask stores) are written as bursts, and strided, indexed
and every segment store as lines. An element in a non-idempotent region is
always a transaction of its own. PB is the bytes of one beat.

.. list-table::
   :header-rows: 1

   * - transaction
     - AWADDR
     - AWLEN
     - AWSIZE
   * - burst of a contiguous store
     - the beat, aligned to PB, that holds the lowest active byte not yet
       written
     - up to the beat that holds the lowest of the store's last active byte
       below k, the last byte of the page and the last byte of the aligned
       block of 256 x PB bytes
     - log2(PB)
   * - line of an element store
     - line address
     - BEATS - 1, or 2 x BEATS - 1 for a segment that straddles a line
       inside its page
     - log2(PB)
   * - non-idempotent element
     - element address
     - 0
     - log2(EB)

WSTRB is high exactly for the active bytes below k that the transaction
carries. Prestart, masked-off and tail bytes inside a burst have their
strobes low, a beat of a burst without an active byte is still expected,
and a page without an active byte gets no burst, so it may be unmapped. The
lines of an element store are joined under the rule of :doc:`interface`
(Writes): a transaction takes the line, or the two lines, of its first
element (segment), and each following active element (segment) joins while
all its bytes fall in those lines and none of them is taken already.

A transaction fails when any of its beats lies on an error beat of the map,
whether or not that beat carries an active byte. The model then expects the
store to trap with cause 7, vstart at the first active element (segment) of
the failing transaction and tval at the virtual address of that element's
(field's) first byte in it, every earlier transaction written and nothing of
the failing one or after it. A failing transaction below k is reported in
place of the fault at k. A non-idempotent segment store that fails on field
f of segment s therefore traps at s after the fields below f have been
written, and its resumption writes them again.

A test can also give the model the page tables that a store's second pass
will walk (``pass2_mem`` and ``pass2_pages``), when it changes one of the
store's pages without a fence after the first pass and makes sure the TLB
no longer holds the old translation. The second pass then walks each listed
page again. A contiguous store does so at its first piece on the page and an
element store at each transaction, and a walk that now faults ends the store
there with the cause of that fault, vstart at the element of the piece and
tval at its address. Every earlier transaction is written. Only changes that
fault or keep the frame are modelled, and a listed page that moves to
another frame stops the run.

``store_repage``, ``ni_bare`` and ``noncanonical`` were shown to fail on these
deliberate test bugs, each planted in a scratch copy of the testbench and
selected there by a plusarg, in the edge build on the seeds of
``dv/tests/regress.txt``. The same copy without a plusarg passed all three.

.. list-table::
   :header-rows: 1

   * - test, seed
     - planted fault
     - result
   * - ``store_repage``, 602
     - the model puts a second-pass fault one element late
     - 12 completion mismatches, one a round, and the planned-fault check
       reported the same 12 traps off their plan
   * - ``store_repage``, 602
     - the test does not give the model the changed page
     - 12 completion mismatches, 12 store write errors, 12 address errors
   * - ``ni_bare``, 605
     - the model expects the device reads of a load with its last element
       first
     - 118 device-order errors
   * - ``ni_bare``, 605
     - the issue model records each commit 1,000 cycles late
     - all 25 held loads reported reading the device before their commit,
       and the cover point missed
   * - ``noncanonical``, 608
     - the model takes the Sv39 rule for canonical addresses in Sv48 as well
     - 27 scoreboard errors (9 completion mismatches) and 18 address errors
   * - ``noncanonical``, 608
     - the model reports a non-canonical fault one element late
     - 40 completion mismatches, and the planned-fault check reported the
       same 40 traps off their plan

Write checks of the memory
~~~~~~~~~~~~~~~~~~~~~~~~~~

The memory performs a write once its AW and all its beats have arrived, and
leaves memory unchanged when any beat of it is on the error map. It takes
AWLEN up to 255 at any port-aligned address and checks every transaction
against AXI and the write rules of :doc:`interface`:

* an AW of the port's width starts at a port-aligned address and stays in
  its 4 KB page, and a narrower one is a single beat aligned to its size;
* WLAST is high on beat AWLEN of the transaction the beat belongs to and on
  no other beat;
* a W beat may arrive before its AW, but never while the B of the previous
  transaction is still to be taken, so a transaction prepared behind a
  failing one cannot put a beat on the port;
* once the unit is idle, no beat waits for an AW and every AW has had all
  its beats.

With ``aw_wait_w`` set, AWREADY stays low until WVALID has been seen for a
transaction whose AW has not been taken, which AXI allows a slave to do.
The unit must then send W beats ahead of the AW handshake without waiting
for AWREADY. The memory counts the transactions whose first beat arrived
ahead of their AW, the cycles inside a burst in which an offered beat waited
for WREADY or no beat was offered, and the lane model counts the cycles
inside a burst in which a port D request waited for its ready.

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
   * - ``reset_ready``
     - three such resets under mild backpressure, with every neighbour ready
       driven high and every valid low while reset is held (3 to 8 cycles),
       which the unit must ignore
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
   * - ``random_xlate``
     - generated ops of every class in four sets of page tables (three
       Sv39, one Sv48), the last of which reuses the ASID of the second,
       over 4 KB pages, pages whose walk gets an access fault, 2 MB, 1 GB
       and (Sv48) 512 GB superpages, and a window whose 4 KB pages are
       folded into a 2 MB superpage of the same frames and split again
       while ops are in flight. A no-store or no-load page makes the 2 MB
       superpage of one set, the 1 GB superpage and the folded superpage of
       another set non-uniform over the attribute table. ASID and mode
       switches, and pages moved to fresh frames, are followed by fences of
       every form, and read-only pages move to a copy of their frame while
       ops are in flight (see `Random runs`_)
   * - ``stale_xlate``
     - a page is moved to a frame holding the same bytes while the TLB
       still holds its old translation. Loads before the fence may read the
       old frame, which the address monitor counts as ``stale_reads`` (the
       test fails if there are none). The fence rotates over the four forms,
       the old frame then changes, and loads and a store after the fence
       must use the new one
   * - ``sq_recycle``
     - a store queue filled by stores whose oldest and youngest meet the
       range of the load behind them, then as many younger stores, the
       first over the load's bytes, and a load that must see it. Writes
       answer after 120 to 200 cycles. The younger stores take the freed
       entries while the load still waits, and in at least half of the six
       rounds the load must have been accepted before the oldest store
       completed and the first younger store accepted more than 40 cycles
       after the load and before the load completed
   * - ``unit_tlb``
     - the TLB alone against an independent Sv39/Sv48 translation model:
       both ports, out-of-order walks, SFENCE.VMA of every form during walks,
       a superpage over resident 4 KB entries, permissions, Bare mode,
       attribute regions and split superpages, flush and cancel of parked
       requests, signature parking of load byte spans against page records
       that end on either end of the span or one byte outside it, for
       one-byte and whole-line spans and after a walk, each park checked
       against the testbench's own record model, walk-slot waiters released
       oldest first,
       fills over entries that a lookup hits in the same cycle, and pass-2
       lines of contiguous stores that take the held page of their op after
       it has left the array, with a flush of younger ages held over the
       pass. The TLB checker asserts that every later line of such a page
       takes exactly the translation of its first line, with no lookup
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
   * - ``burst_error``
     - SLVERR or DECERR, in turn, on the first, a middle and the last beat
       of a contiguous store's burst: a store inside one block, either burst
       of a store cut at a page boundary, and in the 64-bit port builds
       either burst of a store cut at a block of 256 beats inside a page.
       Unit-stride stores at LMUL 8 (some masked), whole-register and mask
       stores take turns, some from vstart > 0. The test computes the
       element each store must trap at from its geometry and checks it
       against the model, then resumes the store from there with the error
       cleared, and requires exactly one error response per store
   * - ``error_next``
     - an error response on a transaction whose store has a next one to
       prepare (the lower burst of a contiguous store across a page, one
       line of a strided store, or a line that a segment starts), with
       write responses 80 to 140 cycles late, followed by a younger store
       and load and by the resumption. No beat of the prepared transaction
       may reach the port (see `Write checks of the memory`_)
   * - ``error_rows``
     - an ordered indexed store at SEW 16 and LMUL 8 over vlmax elements
       whose write of an element a quarter to half of the way in answers
       SLVERR, with memory answering after 20 cycles, followed by two small
       loads and another indexed store, in two rounds. The test logs every
       cycle of a request on both lane read ports and requires that none
       names a register of the trapped store from the cycle of its
       completion handshake on, unless the register has passed to a later
       op that has started reading. Pass 2 must still have index rows left
       to read at the trap. With the lanes always ready, the next store's
       first index row must be requested within 12 cycles more than the
       same store takes on an idle unit. The regression also runs ten
       rounds with both ports ready in 10% of the cycles and 2-cycle memory
       (``+LANE_READY=10 +LATENCY=2 +ROUNDS=10``), where the time check is
       left out and some row request of a trapped store must still wait
       for ready after its error response
   * - ``masked_sparse``
     - masked unit-stride stores of every EEW and LMUL 1 to 8 with 3%, 10%
       or 25% of the elements active, one element, the two ends, or
       elements several beats apart, from bases off the port width and often
       vstart > 0, each followed by a load. One in five straddles an
       unmapped page whose elements are all masked off or prestart. Some
       beat of a burst must carry no strobe
   * - ``burst_stall``
     - unit-stride stores at LMUL 8 and whole-register stores among loads,
       with WREADY high in 35% of the cycles and port D ready in 30% and
       answering up to 16 cycles late. A beat must have waited for WREADY
       and a port D request for its ready while a burst was part-way
       through, and some burst must have four beats or more
   * - ``aw_after_w``
     - generated ops of every class (200 unless ``+OPS`` says otherwise),
       about two thirds of them stores, with the memory holding AWREADY
       until it sees WVALID. At least a quarter of
       the write transactions must have a beat taken ahead of their AW
   * - ``store_flush``
     - a store held uncommitted behind an older LMUL 8 store that drains
       with write responses 40 to 120 cycles late, flushed at a random time
       after its dispatch or, in every other round, 1 to 80 cycles after it
       became the oldest store. Contiguous, strided and segment stores take
       turns, and the copy sent again and a load of its bytes follow
   * - ``reset_burst``
     - reset while a write burst has taken some of its beats, then an op
       offered in the first cycle after reset, over LMUL 8 stores and loads
       with WREADY high half the time
   * - ``whole_vl0``
     - whole-register stores and loads of 1 to 8 registers at vl = 0,
       stores from vstart above vl, and stores that trap at an element
       above vl on a page without the A bit or on an error beat and resume
       from that element, each checked against the model's fault
   * - ``alias_super``
     - a store through a 4 KB page, a 2 MB or a 1 GB superpage, in turn,
       followed by loads of the same physical line through the two other
       mappings, with slow commits. In every other round an older load of
       the line through another mapping has its read held in memory and is
       flushed, and the store's burst covers the line in its middle, so the
       younger load must not join the held read. Every held read must be
       released, at least half of them by the store's write
   * - ``ni_seg_error``
     - unit-stride, strided and indexed segment loads and stores of 3 to 8
       fields in a non-idempotent region, with SLVERR or DECERR on a middle
       field of a middle segment, each resumed at that segment. The model
       must trap at the segment, and the device must see every field up to
       the failing one twice and the fields above it once
   * - ``burst_load``
     - a younger byte load of a line in the middle of an LMUL 8 store whose
       burst drains with WREADY high 60% of the time and write responses 60
       to 100 cycles late. At least half of the loads must be accepted before
       their store completes
   * - ``store_repage``
     - a store held uncommitted whose second pass walks a page changed after
       its first pass, unit-stride, strided and indexed in turn, some
       masked. An older store of 16 device elements in one line is held
       with it, so its second pass starts only after the commit. A younger strided store over 2 x (TLB_SETS x
       TLB_WAYS + TLB_SP) pages, one a sector, takes every TLB set twice
       over in its first pass. Once the walker has answered for all of
       them, the page's leaf loses V, W, D or A, gains U, or points beyond
       PA_W, the commits are released, and the store must trap at its first
       active element on the page. The page is then restored, fenced and the
       store resumed. Every round must show a new walk of the page between
       the change and the trap
   * - ``ni_bare``
     - non-idempotent unit-stride, strided, indexed and segment loads in
       Bare mode, some masked, one kind starting below the region, each held
       uncommitted for 150 to 400 cycles after acceptance behind ordinary
       loads. Every device read of an op must come after the cycle in which
       the unit saw its commit, and the device must see one element a read
       in element order
   * - ``noncanonical``
     - loads whose own line request meets a non-canonical address, in Sv39
       and then Sv48: strided loads up across the top of the lower half and
       down across the bottom of the upper half, indexed loads whose element
       k takes an index of 2^38 or 2^47, and unit-stride and
       fault-only-first loads whose first active element (element 0, or k
       reached by vstart or a mask) lies outside the range. Each must trap
       (or trim) at the planned element, and a load of an address that only
       Sv48 takes as canonical must complete
   * - ``load_ahead``
     - 30 rounds of a ``vse64.v`` at LMUL=8 and vl = VLMAX, held uncommitted
       for 700 cycles, and a ``vle64.v`` of the same size accepted in the
       next cycle, each at a random place aligned to its size in a 1 GB
       page and at least 4 KB apart, with no backpressure. The unit is
       drained between rounds. Each load must complete before the store's
       commit is presented. ``load_ahead_4k`` puts the store and the load on
       4 KB pages of their own, and ``load_ahead_mix`` takes stores and
       loads of 1, 2 and 16 lines (cut to LMUL=8), masks half of the stores
       and alternates the two mappings
   * - ``load_overlap``
     - the rounds of ``load_ahead_mix`` with unmasked stores on the 1 GB
       page and the load sharing one line with the store, whose bytes all
       differ from the memory they replace. Each load must complete after
       the store's commit and its last W beat, and the model's check of the
       load's bytes then requires the store's data
   * - ``line_share``
     - rounds of a unit-stride (EEW 8 to 64, some masked, some from
       vstart > 0), whole-register, mask or unit-stride segment store held
       uncommitted, and a younger unit-stride, strided, indexed or segment
       load placed against the store's bytes: at the start, the end or the
       middle of a line, across a 4 KB page boundary, or in the next line,
       with gaps from none (adjacent bytes) upwards on either side. The
       commit is presented when the load completes, or 500 cycles after the
       load is accepted. A load that shares no byte with the store must
       complete before the commit. In the control rounds the load shares
       one byte at either end of the store, or more, and must complete
       after the commit and the store's last W beat, and the model's check
       then requires the store's data
   * - ``scatter_error``
     - ordered scatters (``vsoxei16.v``) of SEW 16 and LMUL 8 at vl 512, cut
       to VLMAX, with random indices over 64 KB, whose write of an element a
       quarter to half of the way in meets SLVERR. Each is followed by two
       short loads and a scatter that runs clean, with every read and write
       response 20 cycles after its request and commits at once. The model
       must trap at that element with cause 7
   * - ``ni_error_line``
     - byte loads of 18 elements from offset 0x0d5 of a non-idempotent 4 KB
       page in Bare mode, so their elements span the beats of one line, with
       SLVERR or DECERR on the first of these beats, or on the second in
       every other round where they span three beats (the 64-bit port),
       each followed by a load of 9 elements at 0x1d5. The model must trap
       at the first element of the failing beat with cause 5, and the device
       must see each element up to it once and no element after it
   * - ``store_intake``
     - rounds that hold pass-2 lines of stores in front of the store
       buffer's intake, each with its own port D, W and B timing: three to
       five stores of every class back to back with loads of their lines, a
       store flushed while the committed store ahead of it writes, a store
       flushed while it is the oldest and uncommitted, and a store whose
       write meets SLVERR or DECERR one to three transactions before its
       end with a younger store behind it. Squashed ages are reused at once,
       so a line that outlived its flush would be taken as a line of the
       copy sent again. The test fails unless the planned traps, flushes,
       error responses and stalls happen
   * - ``line_crowd``
     - 1,000 ops of every class, loads and stores about equally, in a few
       clusters of two to four lines, one at the same offset in each of four
       pages and two across a page boundary. About two thirds of the ops
       begin or end on the first or last byte of a recent store, or one or
       two bytes past it, so that their ranges overlap it by one byte, touch
       it or miss it by one, and the rest lie anywhere in their cluster.
       Strides run from -3 to 3 elements, and a quarter of the strided ops
       take a stride just above or below 4 KB over three or four pages.
       Indices stay in the clusters, and 40% of the stores are held
       uncommitted for 20 to 2,500 cycles. For every
       committed load, the older stores that were not committed when it was
       accepted and share a line with its active bytes are counted, split by
       whether they share a byte, in the ``CROWD SUMMARY`` line. The test
       fails if a load completes no later than the commit of a store that
       shares a byte with it, and its own list of each load's lines must
       match the model's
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
the unit testbenches, and ``x_small`` (the smallest TLB and a store queue of
two) also runs ``random_xlate``, ``stale_xlate``, ``sq_recycle``,
``ni_bare``, ``noncanonical``, ``scatter_error``, ``ni_error_line``,
``reset_ready``, ``load_ahead``, ``load_ahead_4k``, ``load_ahead_mix``,
``load_overlap``, ``line_share``, ``store_intake`` and ``line_crowd``. ``store_repage``
holds three stores at once and fails at the start in a build with fewer store entries, so it
does not run in ``x_small``. The
builds with a 64-bit port (``x_small`` and ``x_narrow``, where a block of 256
beats is 2 KB and cuts bursts inside a page) run ``burst_error``, and the
builds whose beat and lane row differ in size (``x_wide`` with a 64-byte beat
and an 8-byte row, ``x_narrow`` with an 8-byte beat and a 16-byte row, and
``x_small``) run shorter ``masked_sparse``, ``burst_stall``, ``aw_after_w``
and ``reset_burst`` runs, each where the list names it.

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
   * - SLVERR and DECERR on the first, a middle and the last beat of a
       contiguous burst, of bursts cut at 4 KB and at 256 beats, each with
       its vstart resumption
     - ``burst_error``
   * - an error response while the next transaction is prepared, with no
       beat of it on the port
     - ``error_next``
   * - no lane row of a store requested from its trap completion on, and
       the next store's index rows not held behind the trapped store's
     - ``error_rows``
   * - W and port D stalls inside a burst, and AWREADY held until WVALID
     - ``burst_stall`` and ``aw_after_w``
   * - a flush of an uncommitted store being prepared, and a reset inside a
       burst with an access in the first cycle after it
     - ``store_flush`` and ``reset_burst``
   * - whole-register stores and loads at vl = 0, and a whole-register store
       resumed with vstart above vl
     - ``whole_vl0``
   * - a store through a 4 KB page with younger loads through a 2 MB and a
       1 GB alias of the same physical line, and the reverse
     - ``alias_super``
   * - non-idempotent segment stores and loads with an error on a middle
       field, device order and repeats checked against the model
     - ``ni_seg_error``
   * - a younger load of a line inside a burst in flight, and masked
       unit-stride stores with sparse masks, every EEW, misaligned bases and
       vstart > 0
     - ``burst_load`` and ``masked_sparse``
   * - a load that completes ahead of an older uncommitted store whose
       bytes it does not touch, also in a line the store writes, and one
       that shares a byte with the store
     - ``load_ahead``, ``load_ahead_4k``, ``load_ahead_mix``,
       ``load_overlap`` and ``line_share``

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

``random_xlate`` draws its ops with the same generator from seven windows of
16 or 24 pages: 4 KB pages, 4 KB pages of which pages 0 to 7 fail their
level-0 PTE read, read-only 4 KB pages, the 2 MB, 1 GB and 512 GB
superpages, and the window that is folded and split. The first is drawn
three times as often as each of the others. The 512 GB window is drawn only
in the Sv48 set, and the 1 GB superpage is global and maps the same frames
in every set. Every 100 ops (50 in runs of fewer than 1,000 ops) the issue
logic switches to another set while ``idle`` is high, first to the Sv48 set,
then to the second and then to the fourth, which takes over the second set's
ASID. A mode switch, and a switch to a set whose ASID another set used last,
is followed by a fence by the new ASID or, in a quarter of them, a global
one. Any other switch is followed by no fence, a fence by address, by the
old or new ASID, or by both, in turn. Every 45 ops the fold window is folded
or split in every set at once, at its turn among the ops and with older ops
in flight, which is allowed because every page keeps its frame and
permissions, so either translation gives the same result. Every 60 ops a 4
KB page of the current set moves to a fresh frame once every older op has
completed, and a fence by address, by address and ASID, by ASID or a global
one, in turn, follows before any younger op. Halfway between two such moves
a read-only page of the current set moves to a fresh frame that holds a copy
of its bytes, at its turn among the ops, so loads may use either frame until
the fence that follows ten ops later (by address, by address and the set's
ASID, by that ASID or global, in turn). Once every older op has completed
after that fence the old frame gets new bytes, so a load that still used it
would read wrong data. The random flushes and their fences are those of
``random_mix``.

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
     - random flushes, flushes after a trap, SFENCE.VMA (also by form:
       ``sfence_global``, ``sfence_addr``, ``sfence_asid`` and
       ``sfence_addr_asid``), attribute table writes, squashed ops, ASID and
       mode changes, and program actions applied with ops in flight
   * - ``walk``
     - walker answers by leaf size (``leaf_4k`` to ``leaf_512g``), page
       faults and access faults, and walks requested in Sv48
   * - ``xlate``
     - folds and splits, moved pages, copied read-only pages and ASIDs
       taken over by other tables in ``random_xlate``, and the address
       monitor's ``stale_reads``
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

``random_xlate`` also promises 4 KB, 2 MB and 1 GB leaves, a walker access
fault and load and store access faults. With 45 ops or more it promises a
fold and an action applied with ops in flight, with one switch period or
more an ASID change, a mode change, Sv48 walks and a 512 GB leaf, with three
an ASID taken over by other tables (``xlate.asid_reuse``), and with 240 ops
or more a moved page, a copied read-only page and a fence of each of the
four forms.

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
last W beat. The triad counts the bytes of its R beats and the bytes whose
strobe is high, over a window from its first R or W beat to its last one,
and also gives the window's cycles per iteration. A test that needs a translation before it measures first runs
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
   * - ``perf_triad``
     - 64 iterations of two ``vle64.v`` and one ``vse64.v``, each at LMUL=8
       and vl = VLMAX, over three arrays of consecutive lines in a 1 GB page.
       The arrays follow one another with 64 KB between them, or with
       ``+PLACEMENT=random`` lie at three distinct 64 KB-aligned places in
       the page drawn from the seed (figure ``triad_random``)
     - none

The gather tests also check that exactly four lane bytes were written per
element, and the missing-element test that at least one walk was made per
element placed to miss.

Every test runs on seed 1 in both shipped builds. ``perf_gather_miss`` also
runs on seed 2 in the server build, and ``perf_triad`` runs with random
placement on seeds 2 to 7 in both shipped builds.

The issue model places each destination group at a random register base, so
the number of LMUL=8 loads that fit in flight (six or seven in the server
build) depends on where the earlier groups fell. The draws follow the cycles
in which ops complete, so a change of one cycle anywhere in the design can
move the unit-stride stream figures by a few percent, up or down. The server
line-aligned stream fell from 98.0% to 95.8% of the port in this way when
the park queue began to release its oldest entry first. The TLB took every
request of the window in the cycle it was offered before and after the
change, and the 24 cycles were lost at op starts that waited for a dispatch
held back by the register placement.

Store drain gap
~~~~~~~~~~~~~~~

The cycles between two stores of ``perf_store`` were traced in the server
build on seed 1, with probes at the ports and at the channels between the
units (``st_op_*``, ``streq_*``, ``sp_*``, port D, ``st_aw_*``, ``st_w_*``,
``st_b_*`` and ``st_cpl_*``) bound into a scratch build of the testbench.
The probes are not part of the repository. Cycles count from the last W
beat of a store on the port. The testbench's issue model commits the next
store in the cycle after it takes the completion on ``m_cpl_*``. A store of
1 KB is 16 beats.

With the earlier store path, pass 2 of a store started once the store before
it had completed, and every store took 96 cycles.

.. list-table::
   :header-rows: 1

   * - event
     - cycle
     - cycles since the event before
     - interval owned by
   * - last W beat of a store on the port
     - 0
     -
     -
   * - B on the port
     - 60
     - 60
     - memory
   * - B taken by ``dvl_stb``
     - 61
     - 1
     - ``dvl_axi`` B register
   * - completion found
     - 62
     - 1
     - ``dvl_stb``, waiting for its transaction register to clear
   * - completion taken by ``dvl_opq``
     - 63
     - 1
     - ``dvl_stb`` completion register
   * - completion on ``m_cpl_*``, the next store is the oldest
     - 64
     - 1
     - ``dvl_opq`` completion register and queue head
   * - commit of the next store, and its pass 2 taken by ``dvl_agen``
     - 65
     - 1
     - issue model, and the ``dvl_opq`` pass selection register
   * - first pass-2 request on ``streq_*``
     - 70
     - 5
     - ``dvl_agen`` line walker
   * - first pass-2 line on ``sp_*``, taken by ``dvl_stb``
     - 73
     - 3
     - ``dvl_tlb`` store port (T1, T2 and its output register)
   * - line register, transaction slot taken
     - 74
     - 1
     - ``dvl_stb`` line register
   * - AW offered on ``st_aw_*``, first row requested
     - 75
     - 1
     - ``dvl_stb`` transaction slot
   * - first AW on the port, first port D request
     - 76
     - 1
     - ``dvl_axi`` AW register, ``dvl_stb_rows`` request register
   * - first port D response
     - 77
     - 1
     - lanes
   * - first beat on ``st_w_*``
     - 80
     - 3
     - ``dvl_stb``, with the second row of the window at 78, the window
       filled at 79 and the W register of the unit at 80
   * - first W beat on the port
     - 81
     - 1
     - ``dvl_axi`` W register
   * - last W beat of the next store
     - 96
     - 15
     - beats

In the present store path, pass 2 of the next store starts while the store
before it waits for its response (``dvl_opq`` offers it at cycle -16 and
``dvl_agen`` takes it at -11). Its first line reaches ``sp_*`` at cycle 12
and waits there until its store is the oldest. Every store takes 82 cycles.

.. list-table::
   :header-rows: 1

   * - event
     - cycle
     - cycles since the event before
     - interval owned by
   * - last W beat of a store on the port
     - 0
     -
     -
   * - B on the port
     - 60
     - 60
     - memory
   * - B taken by ``dvl_stb``, completion found and taken by ``dvl_opq``
     - 61
     - 1
     - ``dvl_axi`` B register
   * - completion on ``m_cpl_*``, the next store is the oldest and its first
       line is taken by ``dvl_stb``
     - 62
     - 1
     - ``dvl_opq`` completion register and queue head
   * - commit of the next store, line register, transaction slot taken and
       first row requested
     - 63
     - 1
     - issue model, and the ``dvl_stb`` line register
   * - AW offered on ``st_aw_*``, first port D request
     - 64
     - 1
     - ``dvl_stb`` transaction slot and ``dvl_stb_rows`` request register
   * - first AW on the port, first port D response
     - 65
     - 1
     - ``dvl_axi`` AW register, lanes
   * - first beat on ``st_w_*``
     - 66
     - 1
     - ``dvl_stb_rows`` row slot
   * - first W beat on the port
     - 67
     - 1
     - ``dvl_axi`` W register
   * - last W beat of the next store
     - 82
     - 15
     - beats

Of the 21 cycles from the B to the first W beat of the next store, 7
remain, and the commit is no longer on their path. The first line of the
next store is taken only once its store is the oldest, because the store
buffer holds one store and reads its fields from the oldest store, so the
line register, the port D request and the row slot still lie between the
completion and the first beat.

.. list-table::
   :header-rows: 1

   * - figure, ``make perf``
     - measured
   * - ``perf_store`` server, bytes per cycle
     - 12.65
   * - ``perf_store`` edge, bytes per cycle
     - 3.16
   * - ``perf_triad`` server, bytes per cycle (cycles an iteration)
     - 37.6 (81.6), 37.5 to 37.6 at six random placements
   * - ``perf_triad`` edge, bytes per cycle (cycles an iteration)
     - 9.41 (81.6), 9.38 to 9.41 at six random placements

In the triad a store is committed only after the two loads before it have
completed, and the loads no longer wait for an older store whose lines they
do not touch, so every placement of the three arrays gives the same rate.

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

``dv/mutants/mutants.tsv`` holds 33 deliberate one-line bugs, 30 drawn once by
``scripts/mutants.py draw`` with ``shuf`` across the seven units, half of
them in control logic. ``make mutants`` applies each row to a copy of
``rtl/`` in the build folder, builds it, and runs the row's test. A failing
test, an assertion or the testbench's cycle watchdog is a kill. A build
error or a wall-clock time-out is not, and such a row is reported as an
error. Three rows left the table when their lines were rewritten. One more
row was drawn to replace the first. Rows 32 and 33 replace the other two,
each with the tool's operators on a line picked at random from the
rewritten lines of the same unit. Rows 38 to 40 were written by hand for
the byte spans of load line requests: each end of the TLB load port's byte
compare moved by one byte (killed by ``line_share`` on the server and the
edge build), and a load run's highest byte taken from its top element
instead of its highest (killed by ``gather_line`` through the agen
checker).

Rows marked equivalent are proved equal to the design by eqy on their own
module with its submodules, at the ``x_small`` sizes (``make mutant-proofs``,
outside CI). At most two rows may be waived, each with its reason in the
table.

.. list-table::
   :header-rows: 1

   * - outcome
     - rows
   * - killed
     - 27 (the TLB and tracker rows that the random test missed are killed by
       the unit testbenches, one store row by the store completion check,
       three park-queue rows by the park-entry checker, the pass-1 record row
       by ``ff_resume_seg``, and the line walker's dead-request row, which
       ``random_contiguous`` misses, by ``ff_resume``. ``random_faults`` 54
       killed that row until the generators took ops on a registered ready,
       which moved its timing, and it now misses it)
   * - waived
     - 11 (completion order between a load and a store, which is free)
   * - equivalent, proved by eqy
     - 18 and 27

CI runs the rows of all seven units. The equivalence proofs are not rerun
there.

eqy matches the nets of the design and of the mutant by name and cuts both at
every matched net, which splits a unit into thousands of partitions. Each
partition is proved by induction to depth 4, first by the Yosys ``sat``
command and, where that leaves it undecided, by SymbiYosys with Bitwuzla.
``sat`` runs inside one Yosys process per partition and is used first,
because SymbiYosys takes one to three seconds for each partition, and an
earlier proof of row 18 by SymbiYosys alone, at the edge sizes, stopped
unfinished after 1,968 of 5,358 partitions. A proof runs with two jobs and
is stopped after 40 minutes (``MUTANT_PROOF_JOBS`` and
``MUTANT_PROOF_TIMEOUT``). A row whose proof fails, errs or is stopped is
reported as not proved, and ``make mutant-proofs`` fails.

.. list-table::
   :header-rows: 1

   * - row
     - module
     - partitions
     - result
     - time
   * - 18
     - ``dvl_ldal`` with its five submodules
     - 5,208
     - proved, every partition by ``sat``
     - 819 s
   * - 27
     - ``dvl_tlb_attr``
     - 305
     - proved, every partition by ``sat``
     - 74 s

The figures are from one run of ``make mutant-proofs`` on a shared machine.
Row 27 was also proved at the edge sizes with SymbiYosys alone (305
partitions in 491 s). To show that the flow can fail, row 3, which the tests
kill, was put through the same proof (``scripts/mutants.py prove --ids 3``)
and was not proved, because the partitions of four carry registers in
``dvl_ldal_lane`` were found to differ.

Formal proofs
-------------

``make formal`` runs SymbiYosys on the harnesses in ``dv/formal``, prints one
PASS or FAIL line per proof with its mode and depth, and fails if a proof fails
or does not finish within its time limit. Before ``dvl_tlb_order`` was added,
the twelve proofs took 5 minutes 58 seconds with ``FORMAL_JOBS=2`` on a shared
machine with a load average above 20, and ``dvl_stb_bytes`` alone took 5
minutes 53 seconds of that beside the others, within the 600-second limit of a
proof. After ``w_count`` and
``aw_alone`` were added, ``dvl_stb`` took 51 seconds and ``dvl_stb_bytes`` 158
seconds, each on one job beside one other proof, against 55 and 146 seconds
alone before. After the next store's pass 2 was overlapped with the last
response of the store before it, ``dvl_stb_bytes`` found no result at depth 12
within the 600-second limit on a machine at a load average of about 9, so
``make formal`` runs it to depth 10 (139 seconds on that machine) and
``make formal-deep`` runs the same harness to depth 12 as
``dvl_stb_bytes_deep``. With ``dvl_tlb_order`` the thirteen proofs took 2
minutes 11 seconds with ``FORMAL_JOBS=4`` on a shared machine with a load
average of about 12, of which ``dvl_tlb_order`` took 8 seconds. Each harness
instantiates one module at small sizes, drives its inputs freely under
assumptions that encode the neighbours' rules of :doc:`interface` and
:doc:`microarchitecture`, and
states its properties as immediate assertions, because the Yosys flow takes no
sequences. The invariants that k-induction needs to close a proof are asserted
as well, so they are proved too. The engine is ``smtbmc`` with Bitwuzla, except
for ``dvl_tlb_fill`` and ``dvl_tlb_multi``, which ``abc pdr`` proves. PDR finds
its own invariants, so these two harnesses read only the ports of ``dvl_tlb``
and of its array instance, the array registers and, to follow each pass-2 line
from the store port's T2 to ``sp_*``, the emit and result of that T2.

``dvl_tlb_order`` proves store order at the load port of ``dvl_tlb``. Its
harness keeps the first byte and the end offset of every load request by park
entry from the request's acceptance, and checks every T2 decision against
them and the store records on the ports. The signature index is the one the
port reads with its translation, because the fold of the line is not part of
this proof (the TLB checker computes the fold itself). The walker assertions
of ``dvl_tlb_fill`` are left out of this harness, since PDR proves them there.
The harness assumes that a line request ends at or above its first byte and
that a store's age holds while its signature is valid, because the port
compares the age of the cycle before. The ``dvl_opq`` harness assumes that
the low byte of a pass-1 line is not above its high byte and that both lie in
one line, whose index is that of its physical line. The simulation twins of
these assumptions are ``a_ldreq_span`` in the TLB checker and
``a_sig_age_stable``, ``a_p1_request_ordered`` and ``a_p1_request_one_line``
in the op queue checker.

The deeper store buffer proofs, named in ``dv/formal/deep.txt``, are left out
of ``make formal`` because they take longer than its budget. ``make
formal-deep`` (outside CI) runs them with the same output. Its proofs of mode
``cover`` pass only when every cover statement of the harness is reached within
the depth.

In the last run of ``make formal-deep``, with ``FORMAL_JOBS=1`` on a shared
machine with a load average of about 8, seven of the eight proofs passed:
``dvl_stb_chunk`` in 30 seconds, ``dvl_stb_elem`` in 813, ``dvl_stb_elem_bytes``
in 358, ``dvl_stb_elem_reach`` in 88, ``dvl_stb_live`` in 98, ``dvl_stb_reach``
in 94 and ``dvl_stb_wide`` in 220. ``dvl_stb_wide_bytes``, then at depth 13,
failed on the 1800-second limit while it checked step 12, after every earlier
step had passed in about 17 minutes. Its depth was then cut to 12, which still
holds the counterexample of row 21 (step 10). The proof has not been run to its
end at depth 12. ``dvl_stb_chunk`` was run again after the last
change to the contiguous assumptions and passed in 37 seconds.

.. list-table::
   :header-rows: 1

   * - proof
     - module and sizes
     - mode
   * - ``dvl_skid``
     - ``dvl_skid``, WIDTH = 8
     - proved, k-induction depth 4
   * - ``dvl_axi``
     - ``dvl_axi`` with its five skid buffers, AXI_DATA_W = 64, NTRK = 4,
       PA_W = 12
     - proved, k-induction depth 6
   * - ``dvl_trk_match``
     - ``dvl_trk_match`` with ``dvl_trk_ni``, NTRK = 4, NRP = 8,
       AXI_DATA_W = 64, PA_W = 12, AGE_W = 4
     - proved, k-induction depth 6
   * - ``dvl_trk_ni``
     - ``dvl_trk_ni``, AXI_DATA_W = 128
     - proved, k-induction depth 4
   * - ``dvl_trk_head``
     - ``dvl_trk_head``, NRP = 8, AXI_DATA_W = 128, with the slot ring, the
       line buffer state and both RAMs modelled by the harness
     - proved, k-induction depth 8
   * - ``dvl_opq``
     - ``dvl_opq``, LQ_DEPTH = SQ_DEPTH = 2, AGE_W = 4, SIG_W = 4,
       VLEN = 128
     - proved, k-induction depth 6
   * - ``dvl_tlb_array``
     - ``dvl_tlb_array``, TLB_SETS = TLB_WAYS = TLB_SP = 2, PA_W = 40
     - proved, k-induction depth 4
   * - ``dvl_tlb_fill``
     - ``dvl_tlb`` with its walk slots, load port, park queue, store port,
       array and attribute table at the x_small sizes, AGE_W = 4, SIG_W = 4,
       translation controls free in every cycle
     - proved, abc pdr
   * - ``dvl_tlb_multi``
     - the same, translation controls changing only while ``idle`` is high
     - proved, abc pdr
   * - ``dvl_tlb_flush``
     - the same as ``dvl_tlb_multi``
     - proved, k-induction depth 4
   * - ``dvl_tlb_order``
     - the same as ``dvl_tlb_fill``, with the store records free and a line
       request's end offset at or above its first byte
     - proved, k-induction depth 4
   * - ``dvl_stb``
     - ``dvl_stb`` with its row stream, burst path, element path and
       assembly at the x_small sizes, AGE_W = 4, SIG_W = 4, contiguous stores
     - bounded, depth 14
   * - ``dvl_stb_bytes``
     - the same, with port D data that names the source of the watched byte
     - bounded, depth 10
   * - ``dvl_stb_bytes_deep``
     - the same as ``dvl_stb_bytes``
     - bounded, depth 12 (``make formal-deep``)
   * - ``dvl_stb_chunk``
     - the same as ``dvl_stb``, with cover statements
     - every cover reached, depth 24
   * - ``dvl_stb_wide``
     - ``dvl_stb`` at VLEN = 512, NLANES = 8, AXI_DATA_W = 512 and
       PA_W = 16 (one beat a line, one row a register), the other sizes as
       ``dvl_stb``, contiguous stores
     - bounded, depth 22
   * - ``dvl_stb_reach``
     - the same as ``dvl_stb_wide``, with cover statements
     - every cover reached, depth 22
   * - ``dvl_stb_live``
     - the same as ``dvl_stb_wide``, with lines back to back, port D
       answering every read in the next cycle and WREADY high
     - bounded, depth 18
   * - ``dvl_stb_wide_bytes``
     - the same as ``dvl_stb_wide``, with the watched byte
     - bounded, depth 12
   * - ``dvl_stb_elem``
     - the sizes of ``dvl_stb_wide``, strided and indexed stores without
       fields and unmasked unit-stride segment stores
     - bounded, depth 22
   * - ``dvl_stb_elem_reach``
     - the same as ``dvl_stb_elem``, with cover statements
     - every cover reached, depth 30
   * - ``dvl_stb_elem_bytes``
     - the same as ``dvl_stb_elem``, with the watched byte
     - bounded, depth 14

Each property also runs in every simulation as concurrent SVA in the bound
checker named in the table. The skid buffer checker ``dvl_skid_checker`` is
kept in ``dv/checkers/dvl_axi_checker.sv`` and bound to every ``dvl_skid``.

.. list-table::
   :header-rows: 1

   * - property
     - proof
     - kind
     - SVA twin
   * - every accepted entry leaves once and in order, and the output holds
       valid and payload until it is taken
     - ``dvl_skid``, ``dvl_axi``
     - nothing lost, ordering
     - ``dvl_skid_checker``: ``skid_in_order``, ``skid_out_held``,
       ``skid_no_overflow``, ``skid_stable``
   * - a sender waits at most one cycle after the sink takes an entry
     - ``dvl_skid``
     - progress
     - ``dvl_skid_checker``: ``skid_ready_after_take``
   * - every accepted read or write request leaves as exactly one AR or AW
       beat, in order, with the fields of the interface's AXI behaviour
       section
     - ``dvl_axi``
     - nothing lost, ordering
     - ``dvl_axi_checker``: ``ar_in_order``, ``aw_in_order``
   * - every W beat follows its accepted AW, and WLAST ends the burst on beat
       AWLEN
     - ``dvl_axi``
     - ordering
     - ``dvl_axi_checker``: ``w_burst_len``
   * - ``idle`` is high only when no request, beat or response is held
     - ``dvl_axi``
     - nothing lost
     - ``dvl_axi_checker``: ``idle_empty``
   * - no two valid trackers hold one line, and a tracker is taken only when
       free
     - ``dvl_trk_match``
     - ownership
     - ``dvl_trk_match_checker``: ``one_tracker_per_line``,
       ``alloc_free_tracker``
   * - an AR is issued only for a valid tracker with no read in flight, and a
       tracker stays valid while its read is in flight
     - ``dvl_trk_match``
     - ownership
     - ``dvl_trk_match_checker``: ``read_id_free``, ``pending_valid``
   * - the element reads of a non-idempotent slot go out one at a time, in
       map order, with the slot's line and element size
     - ``dvl_trk_ni``
     - ordering
     - ``dvl_trk_checker``: ``one_single``, ``dvl_trk_match_checker``:
       ``ni_read_order``
   * - a non-idempotent slot stops at its first error response or after its
       last element, and every beat has then arrived
     - ``dvl_trk_ni``
     - ordering, nothing lost
     - ``dvl_trk_match_checker``: ``ni_stop_rule``
   * - no line buffer beat is written after it has arrived
     - ``dvl_trk_ni``
     - ordering
     - ``dvl_trk_checker``: ``beat_final_on_arrival``
   * - every write-back item belongs to the oldest slot, which is filled, and
       carries that slot's fill kind, cause and payload
     - ``dvl_trk_head``
     - ordering
     - ``dvl_trk_checker``: ``wb_from_head``, ``wb_slot``
   * - a live slot gives each of its beats once, lowest first, after the beat
       has arrived, from its own buffer word and with that beat's error, and
       its last item is marked. A beat not written since its buffer was
       taken passes only with its error set
     - ``dvl_trk_head``
     - nothing lost, ordering
     - ``dvl_trk_checker``: ``wb_beat_order``, ``wb_last``, ``wb_not_live``
   * - while the oldest slot is filled, its beats have all arrived and
       ``wb_ready`` is high, no more than three cycles pass without a
       write-back item
     - ``dvl_trk_head``
     - progress
     - ``dvl_trk_checker``: ``wb_progress``
   * - queued ops are contiguous from the head and in age order, and the
       tail is the first free entry
     - ``dvl_opq``
     - ordering, nothing lost
     - ``dvl_opq_checker``: ``a_lq_contiguous``, ``a_lq_order``,
       ``a_sq_contiguous``, ``a_sq_order``, ``a_lq_tail``, ``a_sq_tail``
   * - a flush leaves no younger op queued
     - ``dvl_opq``
     - ordering
     - ``dvl_opq_checker``: ``a_lq_flushed``, ``a_sq_flushed``
   * - pass 1 runs once per store and in queue order, and pass 2 runs once,
       after its pass 1, for the oldest store or for the second once the
       oldest has started its own
     - ``dvl_opq``
     - ordering
     - ``dvl_opq_checker``: ``a_p1_in_order``, ``a_pass1_fresh``,
       ``a_done_started``, ``a_st_op_entry``, ``a_p2_oldest_two``,
       ``a_pass2_head``, ``a_p2_after_p1``, ``a_pass2_fresh``
   * - a load starts only once every older store has finished pass 1
     - ``dvl_opq``
     - ordering
     - ``dvl_opq_checker``: ``a_start_after_pass1``
   * - the bytes of every live pass-1 line land in a page record of its
       store, or the store is marked many, and the record of the line's page
       widens to exactly those bytes while the other records stay
     - ``dvl_opq``
     - ordering
     - ``dvl_opq_checker``: ``a_p1_line_recorded``,
       ``a_record_update_exact``, ``a_records_sound``
   * - a lookup hits a translation only if it was filled after the last
       fence or flush that had to remove it, and after a fence no entry it
       names is valid (by address the 4 KB entries of the page, every
       superpage that holds the address and every 4 KB entry split from a
       superpage, by ASID the non-global entries of the ASID, by both the
       entries that both select, and everything for a global fence)
     - ``dvl_tlb_array``
     - invalidation
     - ``dvl_tlb_checker``: ``a_small_hit_held``, ``a_super_hit_held``,
       ``a_fence_removes``
   * - a global entry stays valid through a fence with rs2 valid, and a
       flush leaves no entry valid
     - ``dvl_tlb_array``
     - invalidation
     - ``dvl_tlb_checker``: ``a_fence_keeps_global``, ``a_flush_empties``
   * - a fill installs the answer taken in the previous cycle, for the page
       of its walk, never the answer of a walk that was outstanding when a
       fence was accepted or a translation control changed, and never in the
       cycle of a fence
     - ``dvl_tlb_fill`` (fences, mode and ASID), ``dvl_tlb_multi`` (fences
       and all five controls)
     - invalidation
     - ``dvl_tlb_checker``: ``a_fill_answered``, ``a_fill_fresh``,
       ``a_fence_fill_apart``
   * - a walk request names a slot with no walk outstanding and holds until
       the walker takes it
     - ``dvl_tlb_fill``, ``dvl_tlb_multi``
     - ownership
     - ``dvl_tlb_checker``: ``a_walk_single``, ``a_ptw_hold``
   * - in a translated mode, a LIVE load line, a LIVE store line and a
       pass-1 result without fault of a line request come only from a T2
       read of exactly one entry
     - ``dvl_tlb_multi``
     - invalidation
     - ``dvl_tlb_checker``: ``a_load_single``, ``a_store_single``,
       ``a_pass1_single``, ``a_store_owned``
   * - every pass-2 line that the store port's T2 emits is offered on
       ``sp_*`` in order, with the age, fill and line that T2 gave it,
       until it is taken or a flush removes it, and the output queue never
       takes a line when it is full
     - ``dvl_tlb_multi``
     - ordering, nothing lost
     - ``dvl_tlb_checker``: ``a_sp_order``
   * - no walk starts for a page that two resident translations match, so a
       lookup that matched two entries flushes the arrays before its page is
       walked again
     - ``dvl_tlb_flush``
     - invalidation
     - ``dvl_tlb_checker``: ``a_walk_after_flush``
   * - a LIVE load line leaves T2 only when no older, valid store has its
       signature bit and is marked many or has a page record of the line's
       page that meets the line's bytes, and a line parks only on stores that
       do
     - ``dvl_tlb_order``
     - ordering
     - ``dvl_tlb_checker``: ``a_live_past_store``, ``a_park_in_records``,
       ``a_t2_line_offset``
   * - no AW and no W beat is accepted before the oldest store is committed
     - ``dvl_stb``, ``dvl_stb_wide``, ``dvl_stb_elem``
     - ordering
     - ``dvl_stb_checker``: ``aw_committed``, ``w_committed``
   * - an AW is accepted only while no transaction is outstanding and no
       error response has come since the store's last completion, every W
       beat follows the AW of its own transaction, and no transaction has
       more than AWLEN + 1 beats
     - ``dvl_stb``, ``dvl_stb_wide``, ``dvl_stb_elem``
     - ordering
     - ``dvl_stb_checker``: ``aw_one_open``, ``w_after_own_aw``
   * - the W register takes exactly AWLEN + 1 beats of each transaction, and
       the path's own last-beat flag (``w_end`` of ``u_burst`` or
       ``u_elem``) is set on beat AWLEN and on no other
     - ``dvl_stb``, ``dvl_stb_wide``, ``dvl_stb_elem``
     - nothing lost, ordering
     - ``dvl_stb_checker``: ``w_count``
   * - neither path presents an AW while a transaction is outstanding
     - ``dvl_stb``, ``dvl_stb_wide``, ``dvl_stb_elem``
     - ordering
     - ``dvl_stb_checker``: ``aw_alone``
   * - with the lines of the store back to back, port D answering every read
       in the next cycle and WREADY high, the last W beat of a transaction is
       accepted at most AWLEN + 5 cycles after its AW handshake
       (``w_in_time``)
     - ``dvl_stb_live``
     - progress
     - ``dvl_stb_checker``: ``w_progress``, a form for any environment that
       no proof covers: while a beat is owed, WREADY is high, no port D read
       is open or waiting and the store has sent its last line, a beat is
       accepted within four cycles, and one more for each further port D
       row that a beat spans (eleven in the x_wide build, whose beats span
       eight rows and waited up to seven cycles)
   * - a burst is aligned to the port width, has AWSIZE = log2(PB) and stays
       inside its 4 KB page
     - ``dvl_stb``, ``dvl_stb_wide``, ``dvl_stb_elem``
     - ordering
     - ``dvl_stb_checker``: ``aw_shape``
   * - every byte of a contiguous store is written at most once, only after a
       line of the store made it active, with its own byte of the register
       group, and before the store completes OK
     - ``dvl_stb_bytes``, ``dvl_stb_wide_bytes``
     - nothing lost, ordering
     - ``dvl_stb_checker``: ``contiguous_in_order``, and the scoreboard for
       the data
   * - the burst beat that covers an active byte of a contiguous store strobes
       it (``watch_strobed``). It doubled the time of ``dvl_stb_bytes`` and is
       therefore checked only outside CI
     - ``dvl_stb_wide_bytes``
     - nothing lost
     - the scoreboard
   * - the same for an element store, with field f of segment s at group
       byte f x FGB + s x EEW
     - ``dvl_stb_elem_bytes``
     - nothing lost, ordering
     - ``dvl_stb_checker``: ``join_disjoint``, and the scoreboard for the
       data

Every harness resets the module in its first cycle and leaves reset free after
that. The AXI harness assumes that the privilege input changes only while
``idle`` is high. The tracker harness assumes that the memory returns beats only
for reads in flight, a line read with BEATS beats and an element read with one.
The sequencer harness starts the sequencer only while it is idle, answers only
the read in flight, and gives each request at least one element, with run
entries at distinct offsets in non-decreasing beat order, as the generator
builds them (see :doc:`microarchitecture`, non-idempotent requests).
The head harness allocates slots into free ring entries with at least one beat
each, fills an allocated slot once, and keeps a line buffer's arrived beats and
their errors fixed until the buffer is taken again, which happens only while no
filled live slot names it. Its RAM models return the address they were read at,
so every output names the slot and the buffer word it came from. The queue
harness numbers micro-ops in program order and keeps every queued age and the
last commit age within half the age space. Its flushes and commits name issued
ages no older than the last commit, and after a flush dispatch may go on from
the next age. Pass-1 results name a store whose pass 1 is running, and a store
completes only as the oldest store after its pass 2 has started.

The TLB harnesses leave every input of ``dvl_tlb`` free, so requests, flushes,
commits, cancellations, fences and attribute table writes come in any order and
combination, including ones the neighbours never send. The walker answers each
request once, one or more cycles after it, with a slot number below NWALK. In
``dvl_tlb_multi`` and ``dvl_tlb_flush`` the translation controls change only while
``idle`` is high and no request is offered (see :doc:`interface`, Translation
control). The array harness applies no fill in a fence cycle, which
``dvl_tlb_fill`` proves of ``dvl_tlb``. It follows one page and one ASID, both
free constants, and records by level and G bit which translations of that page
may still be held. The pass-1 check tells a line request from an end marker by
following the store requests in order from acceptance to result, because a
pass-1 result carries no request kind.

The store buffer harness drives ``dvl_stb`` from its ports alone. For
``w_count`` and ``aw_alone`` it also reads the load of the W register
(``w_load``), the last-beat flags of both paths, the outstanding-transaction
register and the AW candidate of the paths (``aw_cand``), so a change to these
signals must update the harness. The oldest store stays until it completes or,
while uncommitted, is flushed, its commit is never taken back, and no flush
reaches a committed store. Port D answers each request once, in order, one or
more cycles after it, and the slave answers a transaction only after its last
beat. Pass-2 lines are those of a contiguous store (unit-stride without fields,
whole-register or mask) as agen and the TLB send them: in address order, each
from its first active byte, with active bytes in whole elements up to
``sth_vhi``, one offset between memory and register group for the whole store,
one physical page and one non-idempotent attribute for each virtual page
(attribute regions are at least 4 KB and aligned to their size), and no line
after the last line, the end marker or a fault. Lines of other ages, DEAD
lines, flushes, stalls on every channel and AXI errors are free.
``dvl_stb_bytes`` follows one physical byte, a free constant: only the register
byte that the store's offset puts there holds a known value, so a byte taken
from any other place can differ from it.

The element harnesses (``dvl_stb_elem*``) send the lines that agen sends for
strided and indexed stores without fields and for unmasked unit-stride segment
stores, as :doc:`microarchitecture` describes them under Address generation and
Runs, and as the agen checker asserts them (``a_store_run``,
``a_streq_seg_field``). The assumptions are these:

* The store has one map kind. Strided and indexed stores without fields send
  element-map runs, and a segment store sends the byte maps of the line
  walker. EEW is that of the store, and the fields of a segment store fit in
  the eight registers of a group, (NF + 1) x max(1, EMUL) <= 8.
* A run holds one to ``RUN_MAX`` flat elements, its first and last entries
  are active, no entry lies past its count, and its active entries are aligned,
  rise strictly and do not overlap. The line's address is that of its first
  entry. Runs follow in element order, each from a flat element after the
  last of the run before, and every element lies below VLMAX.
* A walker line covers ``sp_count`` whole elements from ``sp_ofs`` inside its
  line, and ``sp_seg`` and ``sp_field`` name its first element (segment x
  (NF + 1) + field). Every line after the first starts at offset 0 of the
  next virtual line, with the element after the last one of the line before,
  and the line before it ends at the line end.
* One physical page backs each virtual page of consecutive lines, and no line
  follows the last line, the end marker or a fault of its store.

Strided segment stores (element maps with fields) and masked unit-stride
segment stores are left out, because their runs add the rule that the fields
of a segment lie at consecutive addresses across runs and lines, which the
harness does not model. In ``dvl_stb_elem_bytes`` the watched byte is made
active by at most one line of a store, so the repeated addresses of an indexed
store, which are written in element order, are left to the scoreboard. The
register byte that the line names for the watched byte is a free constant,
field x FGB + segment x EEW, with FGB = VLENB x max(1, EMUL), and port D holds
its known value there.

``dvl_stb_live`` adds three assumptions to the harness of ``dvl_stb_wide``:
from commit to the store's end a line of the store (LIVE, FAULT or END) is
offered in every cycle, port D takes every request and answers it in the next
cycle, and WREADY is high. A counter of the cycles since the AW handshake must
not pass AWLEN + 4 while a beat of the transaction is owed. With AWLEN + 3 the
proof fails at step 9.

The store buffer proofs are bounded. At the sizes of ``dvl_stb`` a line is
eight beats. At depth 14 a store reaches a second transaction after an OKAY
response (step 10), and at depth 12 a store completes OK with the watched byte
written (step 11), but a full line of eight beats with its response takes 19
cycles, so these two proofs reach no second transaction after a full line.
``dvl_stb_chunk`` reaches a burst cut at a 256-beat boundary below the store's
last byte, followed by the next transaction of the store, at step 12.

The ``dvl_stb_wide`` sizes make a line one beat and a register one row, so
whole lines fit in a short trace. ``dvl_stb_reach`` reaches a burst cut at its
page end below the store's last byte and the next transaction of the store on
the following page at step 12, two multi-line transactions of one store each
answered OKAY at step 17, and the OKAY completion of that store at step 18.
``dvl_stb_wide`` checks its properties to depth 22, through these traces.
``dvl_stb_elem_reach`` reaches an OKAY completion of a segment store after a
two-line transaction at step 17, and OKAY completions of a strided, an ordered
indexed and a segment store after two transactions each at step 20.
``dvl_stb_elem`` checks to depth 22. The byte proofs are shorter, because port
D data makes each step slower. ``dvl_stb_wide_bytes`` reaches the second beat
of a two-line burst at step 10, which row 21 of the fault table shows, and
``dvl_stb_elem_bytes`` reaches element beats of a segment store with EMUL above
1 within depth 14 (row 26). No cover statement was run for the byte proofs, so
it is not known whether they reach an OKAY completion with the watched byte
written, and an element store completes at step 17 at the earliest, so
``watch_written`` is not checked for element stores.

A dropped W beat stalls its transaction, because the slave waits for the last
beat. ``w_count`` catches it in the unit's own counters, and ``w_in_time`` as a
transaction whose last beat does not come.

``dvl_tlb_flush`` reads the T2 ports of ``dvl_tlb_ld`` and ``dvl_tlb_st`` and
their stale, hit and multiple-hit registers for its strengthening invariants. A
change to those stages must update the harness.

A change of ``csr_priv``, ``csr_sum`` or ``csr_mxr`` does not discard a walk
outstanding at the change, so ``dvl_tlb_fill``, whose controls change in any
cycle, counts only the mode and the ASID. This is safe, because the permission
bits are checked against the current controls at every lookup, and the
interface allows these changes only while ``idle`` is high, when no walk is
outstanding. ``dvl_tlb_multi`` counts all five controls under that rule. A
multiple hit on a permission, no-store or PA_W fault is not checked apart, since
the lookup takes the miss path before it reaches those checks.

Each proof was shown to fail, with a counterexample trace, on one-line faults
applied to a copy of its module. These deliberate test bugs are the rows of
``dv/formal/faults.tsv``. ``make formal-faults`` (outside CI) applies each row
to a copy of ``rtl/`` in ``build/formal-faults`` and runs its proof. A row
counts as caught only when the proof gives a counterexample from reset. Where
the k-induction step fails first, the same harness must then fail a bounded
check of depth 16 from reset. Rows 13 and 14 need the bounded check, whose
counterexamples reach step 15, and rows 1 to 14 took 18 minutes with
``FORMAL_JOBS=2`` on a shared machine, before the store buffer rows were added.
All 26 rows were run with ``FORMAL_JOBS=1`` on a shared machine, by the
script of ``make formal-faults`` called in parts while the store buffer
harnesses changed, and every row whose proof changed was run again on the final
harness. 25 rows are caught and row 20 is missed. The first 24 rows took 21
minutes, and rows 15 to 19 and 21 on the final harnesses took 8 minutes. Rows
12 and 14 were moved to the lines that their statements now occupy in
``rtl/dvl_tlb_st.v``, because the table had not followed the RTL.
These runs were made on the design before the next store's pass 2 was
overlapped with the last response of the store before it. On the design
after that change, with ``dvl_stb_bytes`` at depth 10, rows 15 to 19 were run
again and are caught. Rows 20 to 26 were not run again.

Rows 27 to 31 break the pass-2 output queue of the TLB store port. After the
queue was added, rows 11 to 14 and 27 to 31 were run with ``FORMAL_JOBS=1`` on
a shared machine and all nine are caught. Rows 11 and 13 were moved to the
lines that their statements now occupy in ``rtl/dvl_tlb_ld.v``. The store
buffer takes a flushed line in the cycle of the flush, so no simulation flushes
a head entry that ``sp_ready`` holds, and row 28 is caught by the proof alone
(``store_flush`` on seed 419 and ``unit_tlb`` on seed 1 pass with it applied).

Rows 32 to 39 break the byte compare of the store page records. Rows 32 and
33 move either end of the overlap test by one byte, row 34 takes a load's
first byte as the start of its line, row 35 takes its last byte from its
address instead of its end offset, rows 36 and 37 release every parked request
with an end offset of 0 or 63, and rows 38 and 39 move a record's low or high
end to the edge of the line instead of the line's own byte. All eight were run with ``FORMAL_JOBS=2`` on
a shared machine and are caught, each by the bounded check of depth 16 after
the k-induction step failed, in under a minute each. Rows 36 and 37 fail
``t1_span``, the strengthening assertion on the end offset in T1, which the
released request reaches one cycle before T2 decides on it. Rows 38 and 39
leave every record sound, so only the exact-update assertion catches them. In
simulation, ``unit_tlb`` on seed 1 fails with each of rows 32 to 37 applied,
in both the TLB checker and the testbench's own record model, and
``us_store`` on seed 32 in the x_small build fails with rows 38 and 39 on
``a_record_update_exact``.

Rows 9, 11 and 13 were moved to the lines that their statements occupy after
the end-offset port was added to the load port, rows 24 and 25 to theirs in
``rtl/dvl_stb_elem.v``, and row 26 to the statement that now shifts by the
register group size captured with the line (``emul_reg``). All six were run
again with ``FORMAL_JOBS=3`` on a shared machine and are caught on the
properties of the table, row 13 by the bounded check in 8 minutes and the
others within 2 minutes 15 seconds each.

Row 20 removes the outstanding-transaction term of ``st_aw_valid``. Both paths
present the AW of a transaction only until its handshake, and the next one only
after the response of the one before, in the cycle in which the term clears.
No trace of the interface rules can then tell the fault from the design, and
``aw_alone``, which ``dvl_stb_wide`` and ``dvl_stb_elem`` prove to depth 22,
shows that the term is redundant today. The row stays in the table as a miss.
It matters once a path presents the next AW before the response, and
``aw_one`` is there for that case.

.. list-table::
   :header-rows: 1

   * - row
     - fault
     - proof
     - failing properties
   * - 1
     - an ASID fence also removes global 4 KB entries
     - ``dvl_tlb_array``
     - ``small_global_kept``
   * - 2
     - a fence by address compares the wrong set
     - ``dvl_tlb_array``
     - ``small_fenced``
   * - 3
     - an ASID fence also removes global superpages
     - ``dvl_tlb_array``
     - ``super_global_kept``
   * - 4
     - a flush clears the superpages only in a 4 KB fill cycle
     - ``dvl_tlb_array``
     - ``super_flushed``
   * - 5
     - fences leave the 4 KB entries valid
     - ``dvl_tlb_array``
     - ``small_fenced``
   * - 6
     - a mode or ASID change does not mark the walks outstanding
     - ``dvl_tlb_fill``
     - ``fill_not_discarded``
   * - 7
     - a mode or ASID change does not discard the answer in F1
     - ``dvl_tlb_fill``
     - ``fill_not_discarded``
   * - 8
     - a fence in the cycle of an answer does not mark it
     - ``dvl_tlb_fill``
     - ``fill_not_discarded``
   * - 9
     - a fence is accepted while F1 holds an answer
     - ``dvl_tlb_fill``
     - ``fence_fill_apart``, ``fill_not_discarded``
   * - 10
     - a fence does not mark the walks outstanding
     - ``dvl_tlb_fill``
     - ``fill_not_discarded``
   * - 11
     - a load lookup with a multiple hit counts as a hit
     - ``dvl_tlb_multi``
     - ``load_single``
   * - 12
     - a store lookup with a multiple hit counts as a hit
     - ``dvl_tlb_multi``
     - ``store_single`` (``pass1_single`` in an earlier run)
   * - 13
     - a load lookup with a multiple hit walks without a flush
     - ``dvl_tlb_flush``
     - ``walk_after_flush``
   * - 14
     - a store lookup with a multiple hit and no walk to join walks without
       a flush
     - ``dvl_tlb_flush``
     - ``walk_after_flush``
   * - 15
     - the store buffer issues the AW of a store that is not committed
     - ``dvl_stb``
     - ``aw_committed``
   * - 16
     - a burst sends one beat more than AWLEN + 1
     - ``dvl_stb``
     - ``w_count`` (``w_after_aw`` before ``w_count`` was added)
   * - 17
     - a burst sends beats before its own AW
     - ``dvl_stb``
     - ``w_count`` (``w_after_aw`` and ``w_committed`` before)
   * - 18
     - the rows of a burst are rotated one byte too far
     - ``dvl_stb_bytes``
     - ``watch_own_byte``
   * - 19
     - a beat takes the strobes of the next beat of its line
     - ``dvl_stb_bytes``
     - ``watch_own_byte``
   * - 20
     - an AW is offered while a transaction is outstanding
     - ``dvl_stb_wide``
     - missed, no property fails (see above)
   * - 21
     - a line map stays in the queue past the last beat of its line
     - ``dvl_stb_wide_bytes``
     - ``watch_strobed``
   * - 22
     - a burst sends one beat fewer than AWLEN + 1
     - ``dvl_stb_wide``
     - ``w_count``
   * - 23
     - the same as row 22
     - ``dvl_stb_live``
     - ``w_in_time``
   * - 24
     - an element transaction sends beats before its own AW
     - ``dvl_stb_elem``
     - ``w_count``
   * - 25
     - a two-line element transaction ends after its first line
     - ``dvl_stb_elem``
     - ``w_count``
   * - 26
     - the element path takes field f from register f of the group whatever
       EMUL is
     - ``dvl_stb_elem_bytes``
     - ``watch_own_byte``
   * - 27
     - T2 pushes a pass-2 line while the output queue is full
     - ``dvl_tlb_multi``
     - ``sp_order``
   * - 28
     - a flush leaves a held head entry on ``sp_*``
     - ``dvl_tlb_multi``
     - ``sp_order``
   * - 29
     - a flush leaves the second entry in the queue
     - ``dvl_tlb_multi``
     - ``sp_order``
   * - 30
     - the head takes the new line ahead of the waiting second entry
     - ``dvl_tlb_multi``
     - ``sp_order``
   * - 31
     - the second entry is dropped while the head is held
     - ``dvl_tlb_multi``
     - ``sp_room``
   * - 32
     - a record misses a load whose last byte is the record's lowest byte
     - ``dvl_tlb_order``
     - ``live_past_none``
   * - 33
     - a record misses a load whose first byte is the record's highest byte
     - ``dvl_tlb_order``
     - ``live_past_none``
   * - 34
     - a load's first byte is taken as the start of its line
     - ``dvl_tlb_order``
     - ``park_on_holder``
   * - 35
     - a load's last byte is taken from its address, not its end offset
     - ``dvl_tlb_order``
     - ``live_past_none``
   * - 36
     - the park queue releases every request with end offset 0
     - ``dvl_tlb_order``
     - ``t1_span``
   * - 37
     - the park queue releases every request with end offset 63
     - ``dvl_tlb_order``
     - ``t1_span``
   * - 38
     - a record takes the start of the line as its lowest byte
     - ``dvl_opq``
     - ``record_exact``
   * - 39
     - a record takes the end of the line as its highest byte
     - ``dvl_opq``
     - ``record_exact``

The head proof takes an arrived beat as final, which the sequencer proof shows
for non-idempotent slots. That proof needs the generator's beat order: a bounded
model check of the sequencer alone, run outside ``make formal`` without that
assumption, writes a beat after its arrival when an element map returns to an
earlier beat (offsets 50, 16 and 48 with 16-byte beats).

Coverage
--------

``make coverage`` measures the line and branch coverage of ``rtl/`` with
Verilator's own coverage and checks the cover points of the random tests. It
builds the server, edge, ``x_small`` and ``x_wide`` testbenches again in
``build/coverage`` with ``--coverage-line`` and the configuration file
``dv/coverage/coverage.vlt``, which switches coverage off in the testbench and
the checkers, so only the files of ``rtl/`` carry points. Each run of
``dv/coverage/runs.txt`` writes its own data file, and ``verilator_coverage``
merges the files of the runs that passed into ``build/coverage/merged.dat``.
The same tool writes ``merged.info`` for lcov tools and an annotated copy of
each source file in ``build/coverage/annotated``.

Verilator places a point on every statement block and on each arm of every
``if``, ``case`` and conditional operator. A line is a source line that holds
a point, and it is covered when one of its points was reached. A branch is an
``if``, ``else if`` or ``else`` arm, an arm of a conditional operator or a case
item. The counts of one source position are added over every instance and
every build, so a point is reached when any instance in any build reached it.
Continuous assignments without a conditional operator and module instances
hold no point, which is why ``dvl_top`` has none.

The runs are lines of ``dv/tests/regress.txt`` and ``dv/tests/perf.txt`` with
their seeds: the 2,000-op ``random_faults``, ``random_dense`` and
``random_mix`` runs of the edge build, its two ``random_xlate`` runs and its
``stale_xlate`` run, its directed tests, the 1,000-op ``random_xlate`` run of the server build, and 41
of the shorter directed runs of the server build. The server's
``random_faults`` run (seed 53) is cut to 500 of its 2,000 ops, because the
whole run takes four times as long. The server's other
random runs and its longer directed runs (such as ``seg_boundary``,
``fault_stride`` and ``seg_straddle_second``) are left out to save time. The
short ``us_load``, ``us_store``, ``random_faults`` and
``random_faults_contiguous`` runs of the CI extremes with one lane
(``x_small`` with a 64-bit port, ``x_wide`` with a 512-bit port and two
addresses a cycle) reach code that depends on those sizes, and the 300-op
``random_xlate`` run of ``x_small`` is the only run that moves a superpage
victim in ``dvl_tlb_array``.

The target fails when

* the lines or the branches reached are below 90% of those in ``rtl/``, after
  the exclusions,
* a build or a run fails, a run leaves no data file, or a data file or a
  ``COVER`` line cannot be parsed,
* an exclusion removes no point, or
* a cover point of ``dv/coverage/cover_points.txt`` is counted in no run.

It writes the figures of each unit, the ten files with the most lines missed,
the exclusions, the failed runs and the count of each cover point to
``build/coverage/report.txt``. ``build/coverage/tally.txt`` holds three checks
(lines, branches and cover points) and a failure for each run that failed,
and ``.ci/run`` adds them to its totals.

``dv/coverage/exclusions.txt`` takes one exclusion a line: an RTL file, a line,
a line range or a pattern on the source text, and the reason. Code is
excluded only where no input can reach it in any build, never because no run
reaches it. It holds one exclusion, the default arm of the element-read state
machine in ``dvl_trk_ni``, whose state register is reset and only ever written
with its five state codes.

``dv/coverage/cover_points.txt`` lists the kinds of the ``COVER`` groups under
`Random runs`_ that the runs must reach, as group and kind: every class as a
load and as a store (fault-only-first as a load only), every segment field count and whole-register count,
every EEW of each form, the eight policies, the start points, each completion
status and trap cause, the three kinds of mask, the AXI errors on reads and
writes with reordered, interleaved and held responses, random and trap
flushes, SFENCE.VMA and each of its four forms, attribute table writes,
squashed ops, ASID and mode changes, actions applied with ops in flight and
non-idempotent accesses, the walker's answers by leaf size, its page and
access faults and Sv48 walks, and the folds, moved pages, copied pages,
ASID takeovers and stale reads of ``random_xlate``, and the ``precise`` group
of ``store_repage``, ``ni_bare`` and ``noncanonical`` (second-pass faults of
contiguous and element stores, held Bare-mode device loads, and
non-canonical faults in Sv39 and Sv48). A point is reached when the counts
of all runs add up to at least one.

A stale read is counted when a load reads a page through a translation the
TLB still holds after the page tables changed. ``stale_xlate`` promises it and
prints it as a ``COVER`` line, and its edge run (seed 302, 88 stale reads) is
one of the coverage runs. Of the ``random_xlate`` runs, edge seed 312 gives
four and x_small seed 314 two.

``make coverage`` gives these figures over 99 runs of the four builds, with the
one exclusion of ``dv/coverage/exclusions.txt``, and reaches all 142 cover
points. The run was made on the design with the revised store path, the
segment and field counters, the split TLB and the held page of the store
port.

.. list-table::
   :header-rows: 1

   * - unit
     - lines reached
     - branches reached
   * - ``dvl_opq``
     - 218 of 218 (100%)
     - 130 of 130 (100%)
   * - ``dvl_agen*``
     - 828 of 828 (100%)
     - 448 of 448 (100%)
   * - ``dvl_tlb*``
     - 848 of 855 (99.2%)
     - 262 of 265 (98.9%)
   * - ``dvl_trk*``
     - 336 of 336 (100%)
     - 137 of 137 (100%)
   * - ``dvl_ldal*``
     - 358 of 358 (100%)
     - 240 of 240 (100%)
   * - ``dvl_stb*``
     - 506 of 509 (99.4%)
     - 322 of 328 (98.2%)
   * - ``dvl_axi``
     - 31 of 31 (100%)
     - 30 of 30 (100%)
   * - shared (``dvl_ram_1r1w``, ``dvl_skid``, ``dvl_func.vh``)
     - 67 of 67 (100%)
     - 17 of 17 (100%)
   * - total
     - 3,192 of 3,202 (99.7%)
     - 1,586 of 1,595 (99.4%)

No run of that measurement reaches these points, which were gaps of the
tests:

* in ``dvl_stb``, the fault record of a pass-2 line that faults where pass 1
  did not, which needs page tables changed without SFENCE.VMA under a store
  (three lines),
* in ``dvl_tlb_ld``, a Bare-mode load of a non-idempotent region that parks
  until its op may read device memory, and a non-canonical address met by a
  line request rather than a prefetch (seven lines).

``store_repage``, ``ni_bare`` and ``noncanonical`` were written for them, and
their server and edge runs were added to ``dv/coverage/runs.txt`` after the
measurement above. ``scripts/coverage.py`` run over the 53 edge lines of
``dv/coverage/runs.txt`` alone reaches every line and branch of
``dvl_stb.v`` and ``dvl_tlb_ld.v`` and all 147 cover points. Merged without
the three new runs, the same data leaves the three lines of ``dvl_stb`` and
the seven of ``dvl_tlb_ld`` unreached. ``make coverage`` has not been run
over all four builds since.

A full run of ``make coverage`` from an empty build folder with the default
``JOBS`` of 8, on an eight-core machine shared with other work at a load
average of 12 to 23, took 1,469 s and 2,399 s of processor time. Most of it
went to the four instrumented builds, and the server build alone took
1,411 s. The runs that follow it took about a minute, the longest being the
server ``random_xlate`` (54 s) and ``random_faults`` (39 s). Spread over two
idle cores, the same processor time comes to about 20 minutes. Before the
server ``random_faults`` and the ``random_xlate`` runs were added, two runs
of an earlier design at ``JOBS=3`` and a load average of 17 to 20 took 803 s
and 1,287 s, each with about 1,570 s of processor time.

Layout and gate-level runs
--------------------------

``make pnr`` (outside CI) takes the x_small build through the stock
OpenROAD flow for ASAP7, from ``syn/pnr/config.mk`` and
``syn/pnr/constraints.sdc``, and runs two checks on the synthesized netlist
of its whole top. ``FLOW_HOME`` must name the flow, and a missing tool, file
or report fails the target.

The whole x_small top synthesizes to 175,317 cells in the flow, and the
machine routes about 30,000 cells in an hour, so the layout is done unit by
unit at the x_small sizes. ``PNR_UNITS`` lists the units laid out (all
seven by default), and ``PNR_UNIT`` selects one (``make pnr-unit
PNR_UNIT=axi``). Every unit gets the same configuration and constraints.
The layouts run one after another, and a failed unit fails the target once
all have run.

.. list-table::
   :header-rows: 1

   * - setting
     - value
   * - synthesis
     - slang front end, ``-noabc`` in the coarse pass, no adder map
   * - clock
     - 2,500 ps on ``clk``, propagated after clock tree synthesis
   * - inputs other than ``clk``, ``rst`` included
     - the arrival of the port's net (below) as maximum and 50 ps as minimum
       input delay, driven by ``BUFx2_ASAP7_75t_R``
   * - outputs
     - the cycle less the arrival of the port's net as maximum and -50 ps
       as minimum output delay, 3.898 fF load
   * - corners
     - synthesis maps to the WC libraries (SS, 0.63 V, 100 C), and WC and
       BC (FF, 0.77 V, 25 C) are both timed
   * - floorplan
     - 45% core utilization, square core, 2 um margin, placement density 0.6

Port delays are taken from the clock arrival at one register of the unit
(``-reference_pin``, the first register clock pin by name), which the timer
propagates at each corner, so launch and capture of a port path come from the
same tree at the same corner.

Each net between two units has one arrival time, listed for every unit port
in ``syn/pnr/budgets.tcl``. The receiving unit takes it as the input delay and
the driving unit is given the rest of the cycle as output delay, so the two
budgets of a path between units add up to 2,500 ps. The minimum delays match
in the same way: a receiver assumes that its inputs hold for 50 ps after the
clock, and an output delay of -50 ps holds every driver to it. ``make
pnr-budgets`` writes the table with ``syn/pnr/budgets.py`` from the units as
the flow synthesizes them. ``syn/pnr/measure.tcl`` times each unit at the slow
corner with its ports at the clock edge and records the worst delay from a
register to each output (E), from each input to a register (L), and from each
input to each output. The script follows the named connections of
``dvl_top`` through these input-to-output paths, so a net behind a
combinational path of another unit carries that delay in its E or L. The
arrival is E plus a share of the time left, 2,500 - E - L, in the ratio of E +
250 ps to L + 250 ps, and each side keeps at least 300 ps more than its own
delay where the time left allows it, so that a registered output keeps room
for the clock tree, the wire and the buffers that placement adds. A
combinational path through a unit is given its own delay and 150 ps for its
input and output buffers, taken from the two nets around it where they have
time to spare. A port of the top keeps the top's own budget
of ``syn/constraints.sdc`` (500 ps outside the unit). The script prints every
path through a unit that is given less time than it took after synthesis.

The constraints carry no false path or multicycle path. After the flow,
``syn/pnr/check.tcl`` reads the routed design with its extracted
parasitics and ``syn/pnr/report.py`` fails the unit unless every signal net
with two or more pins has a routed wire, the detailed router's final
violation count is zero, the worst setup and hold slack are not negative at
either corner, and ``check_setup`` reports nothing. Each unit's figures go
to ``report.txt`` in its run folder, with the run time and peak memory of
the flow's steps.

The gate-level checks use the flow's synthesized netlist of the whole top
(``make pnr-netlist``). ``syn/pnr/gate_wrap.py`` renames it ``dvl_top_gate``
and puts a ``dvl_top`` with the RTL's ports around it, so both testbenches
instantiate it unchanged.

* ``make pnr-gate-reset`` runs ``dv/gate/dvl_gate_reset_tb.v`` in Icarus
  Verilog on the netlist with the platform's RVT cell models, whose flops
  start unknown. Every input is held idle and known, ``rst`` is held for 8
  cycles, and the control outputs (every valid and ready, ``idle``,
  ``s_apb_pready`` and ``s_apb_pslverr``) must be unknown before the first
  clock, known at the end of reset and in each of the 32 idle cycles after
  it, with ``idle`` high. The number of unknown bits left on the data
  outputs is printed.
* ``make pnr-gate-test`` builds the top-level testbench under Verilator on
  the flattened netlist described below and runs ``us_store`` on seed 32
  with ``+OPS=40`` (``PNR_TEST``, ``PNR_SEED`` and ``PNR_ARGS`` change it).
  The run gets the same seed and random initial state plusargs as the
  regression runs, so every flop of the netlist starts from a random value.
  The bound checkers of the units name RTL signals, so only the port
  checker is bound. The model's C++ is compiled without optimisation
  (``PNR_GATE_TB_FLAGS``), because the test is short.

Verilator cannot read the platform's flop models, which are built on UDP
tables, and its front end was still running after 29 minutes on the
combinational cell models of the earlier 288,312-cell netlist.
``make pnr-gate-flat`` therefore re-expresses the netlist for it.
``syn/pnr/gate_flat.tcl`` reads the Liberty files the flow synthesized
against (the flow's ``LIB_FILES``) with their cell functions, reads the
flow's netlist, and flattens every cell into the AND, OR and NOT gates and
the flops of its Liberty function, which Yosys writes out as plain
assignments and clocked blocks in ``dvl_top_flat.v``. Nothing is optimised
or remapped, so every cell and connection of the netlist is kept. A Liberty
``ff`` group gives one flop for each of its two state variables, and the
one that no pin of the cell reads is removed inside the cell model before
flattening. The script fails if a cell of the netlist has no Liberty
function, if any library cell is left after flattening, or if removing the
unused names loses a cell of the flattened top, and it writes the cell
counts before and after to ``flat_stat.txt``. The flop model is therefore the
Liberty function of the cell itself, with no hand-written model.

``make pnr-sizes`` counts the generic gates and flops of every module with
the hierarchy kept, and decides what can be laid out here. The x_small counts
are 1,045 (``dvl_axi``), 12,210 (``dvl_opq``), 22,794 (``dvl_tlb``), 21,027
(``dvl_trk``, both RAMs as flops), 19,717 (``dvl_ldal``), 28,521
(``dvl_agen``) and 27,369 (``dvl_stb``).

Results of the runs with the committed constraints, each from ``make
pnr-unit`` and timed again by ``make pnr-recheck`` with the committed
``syn/pnr/budgets.tcl`` where the run had an earlier table:

.. list-table::
   :header-rows: 1

   * - unit
     - cells after synthesis
     - cells after routing
     - DRC, unrouted nets
     - WC setup, hold (ps)
     - BC setup, hold (ps)
     - run time, peak memory
   * - ``dvl_trk``
     - 36,003
     - 35,035
     - 0, 0
     - +108.1, +88.4
     - +324.2, +16.5
     - 76 min, 11.6 GB
   * - ``dvl_ldal``
     - 28,865
     - 27,267
     - 0, 0
     - +235.2, +85.4
     - +327.8, +15.8
     - 45 min, 8.9 GB
   * - ``dvl_axi``
     - 2,417
     - 3,024
     - 0, 0
     - +249.0, +87.0
     - +325.6, +16.6
     - 6 min, 2.4 GB
   * - ``dvl_opq``
     - 13,732
     - 14,926
     - 0, 0
     - +38.2, +39.9
     - +201.7, +19.3
     - 31 min, 5.1 GB
   * - ``dvl_tlb``
     - 23,858
     - 24,128
     - 0, 0
     - +195.7, +48.0
     - +314.2, +21.6
     - 43 min, 8.4 GB
   * - ``dvl_agen``
     - 40,263
     - 38,884
     - 0, 0
     - +73.5, +60.6
     - +158.0, +20.5
     - 57 min, 12.2 GB
   * - ``dvl_stb``
     - 34,261
     - 33,061
     - 0, 0
     - +58.8, +88.1
     - +292.4, +23.2
     - 50 min, 10.6 GB

``dvl_trk`` ran on four threads, ``dvl_ldal`` and ``dvl_axi`` on five and
the others on four, with a hold repair margin of 20 ps
(``HOLD_SLACK_MARGIN``). The run time is the sum of the flow's steps. The
cells after routing are the core cells of the routed design, fill and tap
cells excluded. ``dvl_trk`` and ``dvl_ldal`` were placed and routed with the
budgets of the first measurement, which left out the slower inputs of paths
through a unit, and ``dvl_axi`` with a table made before the last RTL changes
of other units. Their rows give the timing of each routed design with the
table before the committed one, whose arrivals on every net of ``dvl_trk``,
``dvl_ldal``, ``dvl_stb`` and ``dvl_axi`` the committed table keeps, so their
constraints are the same. The own runs of ``dvl_trk`` and ``dvl_ldal`` had
+122.3 and +164.2 ps of setup slack at WC. ``dvl_opq``, ``dvl_tlb`` and
``dvl_agen`` were laid out again with the committed table after the
byte-level store records and the byte span of load line requests, which
``make pnr-budgets`` made from new measurements of those three units with
``PNR_BUDGET_KEEP`` naming the other four.

Earlier runs shaped the budgets and the RTL. The first run of ``dvl_axi``
gave its registered output ``st_b_valid`` an arrival of 127 ps and missed
setup by 13.3 ps behind the clock tree and output buffer, which is why each
side of a net keeps 300 ps beyond its own delay. A run of ``dvl_opq`` missed
setup at WC by 31.3 ps on the path from ``agen_ld_ready`` straight through to
``ld_start``, which is why a path through a unit gets 150 ps for its buffers.
A run of ``dvl_tlb`` missed by 10.4 ps at its registered output ``sp_age``
and a run of ``dvl_stb`` by 127.7 ps from ``s_flush_age`` to ``sp_ready``,
both on a chain of combinational readies from the TLB's ``sp_age`` through
the store buffer's intake ready, the TLB store port's ready and the store
generator, about 2,300 ps of the cycle before placement. The TLB store port
now keeps two pass-2 lines in front of the store buffer, so ``sp_ready``
moves only that queue, and the generators take an op only while their first
stage is free or surely moves on, so ``agen_ld_ready`` and ``st_op_ready``
depend on registers and the op's fields alone. With the regenerated budgets
the first ``dvl_stb`` run gave ``sth_nf`` to the assembler 1,920 ps, against
about 2,000 ps after placement, and the element path now registers the
store's field count and EMUL with each line it takes (1,534 ps before
placement before the change, 749 ps after it). The table before the committed
one gave every path through a unit at least its delay and 150 ps. The
committed table gives one path less: ``agen_ld_ready`` to ``ld_start``
through ``dvl_opq`` needs 218 ps and gets 339 ps, because ``ld_start`` also
reaches ``dvl_ldal`` and keeps the arrival that unit was laid out with. The
routed ``dvl_opq`` meets it.

The flow synthesized the x_small top of the current RTL to 175,317 cells,
25,827 of them flops (``DFFHQx4_ASAP7_75t_R``, the only flop cell used), in
11 minutes with a peak of 1.5 GB (``make pnr-netlist``), and the flattened
netlist has 358,824 gates and flops (181,129 AND, 100,937 OR, 50,931 NOT). ``make
pnr-gate-reset`` passes, with 342 data output bits still unknown 32 cycles
after reset. ``make pnr-gate-test`` passes ``us_store`` on seed 32 with
``+OPS=40``, 40 ops in 992 cycles with a clean scoreboard and address check,
and the whole target took about 4 minutes. An earlier netlist, in which the
store buffer's path select (``op_elem_reg``) had no reset, failed ``make
pnr-gate-reset``: ``idle`` and ``m_lrdd_valid`` stayed unknown after reset
through the select's multiplexers. The select is now reset. The table below
and the runs after it are from the earlier netlist of 287,797 cells, before
the store path revision.

.. list-table::
   :header-rows: 1

   * - check
     - what ran
     - time, peak memory
     - result
   * - ``make pnr-gate-reset``
     - Icarus Verilog 13.0, platform cell models, 8 reset and 32 idle cycles
     - 2.0 min, 2.8 GB
     - passes. Every control output is unknown before the first clock and
       known from the end of reset on, and 342 data output bits are still
       unknown 32 cycles after reset, which is allowed because their valids
       are low
   * - ``make pnr-gate-flat``, run by ``make pnr-gate-test``
     - Yosys 0.69, 287,797 cells flattened into 616,314 gates and flops
       (317,303 AND, 185,919 OR, 88,096 NOT, 24,996 flops)
     - 2.7 and 3.0 min in two runs, 2.9 GB
     - every cell has a Liberty function, and no cell is lost. Both runs
       wrote the same netlist
   * - ``make pnr-gate-test``
     - Verilator 5.052 build of the flattened netlist with the testbench,
       two compile jobs, then ``us_store``, seed 32, ``+OPS=40``
     - build 11.6 and 14.2 min in two runs (front end 5.1 min, C++ 5.9 and
       8.4 min), run 5.6 and 4.9 s, 3.3 GB for the whole target
     - passes in both runs, 40 ops in 1,116 cycles with a clean scoreboard
       and address check

The RTL run of the same test and seed takes 1,004 cycles and makes one read
and one write fewer, because its stimulus is different. The issue, lane,
walker and memory models draw from one shared random generator in their
own clocked blocks, whose order within a cycle the language leaves open.
Verilator runs them as memory, lanes, walker, issue in the RTL build and as
walker, memory, lanes, issue in the gate-level build, and the first draw
that differs is the latency of the first walk (5 cycles in the RTL run and
28 in the gate-level run). A seed therefore names the same stimulus only
within one build. The gate-level run is checked by its own scoreboard, and
no cycle-by-cycle comparison with the RTL is made.

The same Verilator model, run by hand with the plusargs of the regression
runner, also passed the other six top-level runs of ``dv/tests/regress.txt``
for the x_small build, each with a stimulus of its own for the reason above.

.. list-table::
   :header-rows: 1

   * - test, seed, plusargs
     - cycles
     - run time
   * - ``us_load``, 31, ``+OPS=40``
     - 6,855
     - 70 s
   * - ``random_faults_contiguous``, 75, ``+OPS=300``
     - 12,652
     - 111 s
   * - ``random_faults``, 55, ``+OPS=300``
     - 27,347
     - 208 s
   * - ``random_xlate``, 314, ``+OPS=300``
     - 29,550
     - 221 s
   * - ``stale_xlate``, 305
     - 7,923
     - 87 s
   * - ``sq_recycle``, 306
     - 4,976
     - 61 s

The Verilator model is two-state, so unknown values are checked only by the
Icarus reset run.

Not yet covered
---------------

The runs listed in ``dv/tests/known_issues.txt`` fail on the design, each
with its reason there.

No op is long enough for a burst of 256 beats. The longest contiguous store,
eight registers, is 2 KB in ``x_large`` (32 beats of 64 bytes), so the cut
at 256 beats is met only where it falls inside a page, at a 2 KB boundary in
the builds with a 64-bit port, and no AWLEN above 32 is ever seen. A page
table changes under a store that has finished pass 1 only in
``store_repage``, and there the change always faults. A change that keeps
the page valid, or one to a page the store has already reached in its second
pass, is not tried, so the rule that a contiguous store translates each page
once in pass 2 is checked only by the TLB checker.

The unit starts the second pass of a store as soon as no older store is in
its second pass, before the commit, so a page change made while a lone store
waits for its commit is not seen, as :doc:`interface` (Store faults) allows.
``store_repage`` therefore holds an older device store ahead of the store
under test. Younger loads are not used to evict the translations, because a
load may wait for an older store that has not completed, as the interface
allows, and in the edge build (seed 1) a younger strided load stopped after
its first walk and waited for the held stores, which in turn waited for the
eviction.

The address monitor's path for translations the TLB may still hold is taken
by ``stale_xlate`` (``stale_reads`` was 91 in the server build, seed 301,
and 88 in the edge build, seed 302), and by the read-only copies of
``random_xlate`` in some runs (9 in server seed 311, 4 and 0 in edge seeds
312 and 313, and 2 in ``x_small`` seed 314).

Only ``random_xlate`` makes walker access faults, superpage leaves, Sv48
walks and ASID changes at random. The other random tests map 4 KB Sv39 pages
under one ASID and place their AXI errors on data lines only. A fence may be
presented only once every older op has completed, so the random fences meet
squashed ops, next-page walks and reads still draining, never an op that can
still complete. Page tables change while such an op is in flight only in
``random_xlate``, in folds and splits, which keep every page on its frame,
and in moves of read-only pages to a copy of their frame. No test moves a
writable page, or a page to a frame with other bytes, while an op that uses
it can still complete, because the reference model translates at dispatch
and cannot tell which translation the op will take. The random masks keep
70% of the elements active, except in ``random_dense``, and a 2,000-op run
traps often but trims only 3 to 10 fault-only-first loads.
