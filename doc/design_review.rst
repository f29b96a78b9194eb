Design review
=============

The architecture was worked through with concrete cases before its RTL was
written: ops meeting on one line or page, full queues, errors, flushes and
resets in mid-operation, and the budgets recomputed. Rows R1 to R13 are the
faults found in the first plan and rows S1 to S6 those found in its revision.
Every row was confirmed on the plan and fixed in it. The status column shows
whether the covering test or run has passed.

.. list-table::
   :header-rows: 1
   :widths: 4 36 7 33 14 6

   * - id
     - failing case
     - severity
     - fix
     - test or run
     - status
   * - R1
     - ``vle8.v`` from 3 bytes below a line end, vl = 128, next page
       unmapped. The partial lane word carried into the faulting slot is
       dropped, so elements 120 to 124 stay unwritten while vstart = 125.
     - high
     - A carried word is written on its own when the next slot of the op is
       a fault, an error, a trim point, a dead fill or the end of the op.
     - ``line_fault`` (server, edge)
     - passes
   * - R2
     - A squashed load's read of line X stalls, a store to X completes, and a
       younger load of X merges onto the old read and returns data from
       before the store. A load merging onto a read that awaits DECERR takes
       a fault it did not cause.
     - high
     - Reads in flight at a flush or a fault cancellation become no-merge. A
       request that matches one waits for it to end and then reads again.
     - ``store_nomerge`` (flushed read, then a store and a load of its line); ``flush_decerr`` (flush while the oldest read awaits DECERR, then a load of the line); ``unit_trk`` (no-merge after a flush and a cancellation)
     - passes (server, edge)
   * - R3
     - Non-idempotent strided load whose element 0 misses the TLB and
       element 1 hits. Element 1 is read first, and past the fault if
       element 0 faults. A non-idempotent indexed load with repeated indices
       shares one read between two elements.
     - high
     - Non-idempotent requests wait until their slot is the write-back head
       and the op is committed, never merge, and stop at the first error.
     - ``ni_order`` (strided load with element 0 missing the TLB, indexed
       load with repeated indices, SLVERR on a middle element, device order
       and commit checked at the AXI port); ``ni_error_beat`` and
       ``falling_beat`` (an error beat holding several elements of a
       non-idempotent load); ``ni_store`` for stores; ``random_faults``
     - passes (server, edge)
   * - R4
     - A walk outstanding across a change of ASID or mode returns afterwards
       and is installed under the new address space.
     - high
     - The CSR inputs change only while the ``idle`` output is high, and a
       change moves outstanding walks to invalidate-during-refill.
     - ``asid_switch`` (flush with a walk outstanding, then an ASID switch and a mode switch while idle, then the same pages); ``tlb_pages`` changes mode and ASID only while idle; the port checker asserts it
     - passes (server, edge)
   * - R5
     - A load with no active element (v0 = 0, vl = 0, or vstart >= vl) makes
       no request and never completes. A store with no transaction never
       completes.
     - high
     - The last slot of every load op carries its element count, and an op
       with no line request gets a slot of its own for it (see S6). A store
       without a transaction completes once it is committed and oldest.
     - ``no_access`` (every class), ``whole_mask``, ``random_contiguous``
     - passes (server, edge)
   * - R6
     - ``vle8ff.v`` across two missing pages where the second page's walk
       faults first. Cancellation kills the first page's request, so
       elements 0 to 63 are never written while vl is trimmed to 64.
     - high
     - Cancellation starts when the write-back head reaches the faulting
       slot and covers only later slots of the op.
     - ``walk_order`` (plain and fault-only-first loads and stores over two missing pages, the later one faulting and answered first); ``unit_tlb`` (walks answered out of order)
     - passes (server, edge)
   * - R7
     - Under renaming the destination physical group holds a dead value, so
       the bytes the unit leaves unwritten come out wrong.
     - high
     - The interface requires the destination group to hold the old vd
       wherever the op leaves bytes unchanged. The unit writes only the
       bytes it changes.
     - every top-level test (the scoreboard compares the whole destination group after every load)
     - passes
   * - R8
     - An LMUL=8 store written as one 16-beat burst with an error on element
       255 reports vstart = 0, and a 64-bit port would have to split the
       burst.
     - medium
     - A store transaction is one line, two lines for a segment straddling a
       line boundary, or one non-idempotent element. vstart is the first
       active element of the failing transaction, stated as a known limit.
       Revised with the store path: a unit-stride, whole-register or mask
       store goes out as bursts of up to 4 KB or 256 beats, cut by the store
       buffer at every page and 256-beat boundary, so the port never splits
       a burst, and vstart is the first active element of the failing burst.
       Up to 4 KB of the store at or above vstart may have changed when it
       traps, stated as a known limit.
     - ``burst_error`` (SLVERR and DECERR on the first, a middle and the last beat of bursts, cut at a page and at 256 beats, each resumed); ``fault_unit`` (SLVERR and DECERR on the first, last and lane-boundary elements of unit-stride stores); ``fault_stride`` and ``fault_index`` (the same for strided and indexed stores); ``seg_straddle_second`` (an AXI error on the second part of a store segment that straddles a page); ``random_faults`` (AXI errors on two-line segment transactions); the address monitor, which compares every AW with the model's transactions; the stb checker's one-transaction rule
     - passes (server, edge)
   * - R9
     - An LMUL=8 stream larger than the TLB reach with 4 KB pages misses on
       every new page and stalls for a 40-cycle walk, about 60% of the port
       in the server build.
     - high
     - Contiguous ops prefetch the next page's translation (revised by S5).
     - ``perf_stream_4k`` (``make perf``)
     - passes (98.3% server, 95.5% edge)
   * - R10
     - The server TLB (about 14.8 Kb) would map to a 1R1W macro, but needs
       two lookup ports, a fill and a parallel fence match.
     - high
     - The TLB, the tracker table and the queues are flop arrays. Only the
       line data buffers and replay payloads are RAMs.
     - ``make elab`` finds no memory outside the RAM wrapper
     - passes
   * - R11
     - The slack was computed at 85%. At 90% it is 7 cycles (server) and 4
       (edge), and a misaligned stream adds a line per op, so one bubble per
       op falls below 90%.
     - medium
     - Budget corrected. Ops follow each other without a bubble, and the
       write-back head visits only beats with active bytes.
     - ``perf_stream_misaligned`` (``make perf``)
     - passes (92.8% server, 95.5% edge)
   * - R12
     - T2 with PTE select, line hash, signature lookup and park decision is
       about 22 logic levels, too long for 2.5 ns.
     - medium
     - A PPN hash is stored with each PTE slot at fill and T1 hashes the page
       offset. If T2 still fails, the check moves to M1.
     - ``make synth``: the worst path starting at a T2 register of the load port (``u_tlb.l2_*``) has +861.5 ps of slack at 2.5 ns before placement; ``alias`` checks the store-to-load ordering that the stored hash serves, with stores and loads meeting through two virtual pages on one physical page
     - passes before placement
   * - R13
     - The walker is not reset with the unit, so a response from before reset
       lands on the first walk after it.
     - medium
     - The walker, lanes and memory share the unit's reset. A response for an
       idle walk slot is ignored and flagged by an assertion.
     - ``reset_mid``
     - passes
   * - S1
     - Edge build. Load L1 needs only beat 0 of line X and completes while
       beats 1 to 3 stall. Store S to bytes 48 to 63 of X commits, writes and
       gets its B. Younger load L2 of bytes 48 to 63 merges onto the old read
       and takes beat 3 from before the write.
     - high
     - When a store completes, every read in flight becomes no-merge.
     - ``store_nomerge``, ``unit_trk``
     - passes
   * - S2
     - A 2 MB page that contains a 4 KB non-idempotent region is installed as
       4 KB translations in two sectored entries. Software changes the PTE
       and fences address 0x200000. Only the entry of 0x200000 is dropped,
       and 0x205000 still hits its old translation.
     - high
     - 4 KB translations split from a superpage are invalidated by every
       fence with rs1 valid, subject to the ASID and global rules.
     - ``unit_tlb`` (split superpage slots dropped by an address fence)
     - passes
   * - S3
     - Edge build, 64-bit strided load with stride -16. Elements 0 to 3 at
       line offsets 48, 32, 16 and 0 form one request, and beat 1 returns
       SLVERR. The head writes element 3 from beat 0 and reports vstart = 2,
       so elements 0 and 1 are never written and element 3, above the fault,
       is.
     - high
     - The elements of one request never go back to an earlier beat. An
       element in an earlier beat than its predecessor starts a new request,
       which may merge onto the same read.
     - ``falling_beat`` (strided loads and stores falling through one line
       with an error on one beat, ordinary and non-idempotent memory)
     - passes (server, edge)
   * - S4
     - Whole-register ops ignore vl, so ``vs1r.v`` with vl = 0 and a resumed
       ``vl8re8.v`` with vstart = 64 and vl = 4 must still run in full.
     - high
     - The effective vl is NF x VLENB / EEW for whole-register ops and
       ceil(vl / 8) for mask ops, and vstart is counted against it.
     - ``whole_mask``
     - passes
   * - S5
     - A server LMUL=8 op is 1 KB, so four ops fill a page and none crosses
       one. A prefetch sent only when the op continues into the next page is
       never sent, and every new page misses (about 59% of the port with a
       40-cycle walk).
     - high
     - When a contiguous op first enters a page, the translation of the
       following page is prefetched whether or not the op reaches it. A
       fault from the prefetch is discarded.
     - ``perf_stream_4k`` (``make perf``)
     - passes
   * - S6
     - A separate end slot makes a misaligned 16-line op take 18 slots, which
       gives 88.9% of the port.
     - medium
     - The op's end rides on the replay slot of its last line. A separate end
       slot is used only when the op has no line request.
     - ``perf_stream_misaligned`` (``make perf``)
     - passes, 17 slots per misaligned 16-line op

One sizing decision was recorded with the first review. The edge build's
4-entry load queue cannot cover 90% of the port if an op holds its entry
until completion (4 x 256 B in about 82 cycles is near 80%). The load queue
keeps the required depth and an op leaves it when generation starts. Ops in
write-back are bounded by WBQ_DEPTH = 8, sized by Little's law.

Store path revision
-------------------

The store path was revised after the store buffer reached half of the
x_small design while draining 1.5% of the server port. Unit-stride,
whole-register and mask stores now go out as multi-line bursts, element
stores are assembled at the generator's element rate, and agen carries the
segment and field of every run. One reviewer who had no part in the
revision read the requirements and the revised plan.

.. list-table::
   :header-rows: 1
   :widths: 4 36 7 33 14 6

   * - id
     - failing case
     - severity
     - fix
     - test or run
     - status
   * - W1
     - ``vs8r.v`` with vl = 32 traps at byte 600 and is resumed with vstart
       = 600 > vl. A rule of "vstart >= vl writes nothing" skips bytes 600 to
       1023, and a spill ``vs1r.v`` at vl = 0 writes nothing.
     - high
     - The plan tests evl (NREG x VLEN / EEW for whole-register ops,
       ceil(vl / 8) for mask ops) wherever it tested vl, as the
       specification and the RTL already did.
     - ``whole_vl0`` (whole-register stores and loads at vl = 0, and stores
       resumed with vstart above vl)
     - passes (server, edge)
   * - W2
     - A store through a 4 KB page and a younger load through a 2 MB
       superpage alias of the same physical line. A signature built from
       the superpage base without VA bits 12 to 20 differs, so the load
       does not wait and reads stale data.
     - high
     - The signature is a fold of PA[PA_W-1:6]. The TLB folds the VA bits up
       to each page size, which the RTL already did.
     - ``alias_super`` (a store and younger loads through a 4 KB page, a 2 MB
       and a 1 GB alias of one line, and the reverse)
     - passes (server, edge)
   * - W3
     - Transaction N waits for its B while N+1 is ready. If the beats of N+1
       go out before its AW and B(N) is SLVERR, the port holds W beats with
       no AW, and every later write pairs with the wrong data.
     - high
     - The W beats of a transaction enter the port only after its own AW
       was taken into the port's AW register, and that AW waits for the
       OKAY B of the one before.
     - ``error_next`` (SLVERR while the next transaction is prepared, with
       the memory checking every W beat against its own AW); the stb
       checker's W-after-own-AW assertion
     - passes (server, edge)
   * - W4
     - Non-idempotent ``vsseg4e32.v`` with SLVERR on field 2 of segment 0
       reports vstart = 0 after fields 0 and 1 reached the device, and the
       resume writes them again (a load reads them again).
     - medium
     - RVV leaves the accesses inside a faulting segment to the
       implementation. The specification states the limit and the
       reference model predicts the repeats.
     - ``ni_seg_error`` (segment stores and loads with an error on a middle
       field, device order and repeats checked)
     - passes (server, edge)

The reviewer recomputed the drain budget (about 12 bytes per cycle in the
server build and 3 in the edge build for LMUL = 8 unit-stride stores, about
19% of each port) and the load tables, and found them as stated. The
line-range no-merge on a write response duplicates the flush and
cancellation rule in every case tried, and is kept as a cheap guard.
