Microarchitecture
=================

The seven units of Degu-VLSU are connected in ``dvl_top`` by the channels
below. Every unit takes the full build parameter set and derives its sizes
from ``rtl/dvl_params.vh``, so the widths named here (``VL_W``, ``SLOT_W``,
``LINE_W`` and so on) mean the same in every unit. Encodings are in
``rtl/dvl_defs.vh``. Age order is modulo ``2**AGE_W`` (``rtl/dvl_func.vh``).
An op is squashed by a flush of age F when its age is younger than F, and it
is committed once a commit of age C arrives with its age not younger than C.

Every unit sees ``s_flush_valid`` and ``s_flush_age`` in the same cycle and
squashes its own state in that cycle. Valid/ready channels follow the AXI
rule: a valid payload is held until ready, except that a flush may withdraw
a squashed payload.

Decoded op fields
-----------------

``dvl_opq`` decodes each micro-op once. The decoded fields travel with the
op to the other units. The load queue and its start gate are placed in
``dvl_opq_lq``, the store queue with its pass selection and pass-1 record in
``dvl_opq_sq``, and the completion arbiter in ``dvl_opq_cpl``.

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``mode``
     - ``DVL_MODE_*``: unit-stride, strided, indexed unordered or ordered,
       whole-register, mask, fault-only-first
   * - ``nf``
     - fields minus one for segment ops, 0 otherwise (also 0 for
       whole-register ops)
   * - ``eew``
     - data element width as log2 bytes (the width field, or SEW for
       indexed ops, 0 for mask ops)
   * - ``ieew``
     - index element width as log2 bytes, indexed ops only
   * - ``emul``, ``iemul``
     - log2 of the registers in one field group (data) and in the index
       group, 0 when fractional. A whole-register op has ``emul`` =
       log2(NFIELDS)
   * - ``evl``
     - effective vector length: vl, NFIELDS x VLENB / EEW for
       whole-register ops, ceil(vl / 8) for mask ops. Segment ops count
       segments
   * - ``vstart``
     - first element (segment) to access
   * - ``vm``, ``vta``, ``vma``
     - mask and policy bits. Whole-register and mask ops are unmasked, and
       mask loads are tail agnostic
   * - ``base``, ``stride``
     - rs1 and rs2
   * - ``vd`` (``vs3``), ``vs2``, ``v0``
     - physical register bases

Flat element index
------------------

Inside an op, element ``e`` of field ``f`` of segment ``s`` has the flat
index ``s x (nf + 1) + f``, which is also its position in memory order for
unit-stride ops. Requests, replay slots and store lines name elements by
flat index. For a non-segment op the flat index is the element index.

Every request, replay slot and store line also carries the segment and
field of its first flat element (``seg``, ``field``). For a non-segment op
``seg`` is the flat index and ``field`` is 0, and an END request carries
the op's evl in segments and field 0. The generators keep the pair as
counters, so the units behind them find the segment of an element from the
pair and a step of less than one line, and no unit divides a flat index by
NF.

Channels
--------

.. list-table::
   :header-rows: 1

   * - channel
     - from, to
     - rule
   * - ``ld_op_*``, ``ld_start``
     - opq to agen and ldal
     - opq presents the oldest load that passes the start gate.
       ``ld_start`` = gate and ``agen_ld_ready`` and ``wbq_ready``. In that
       cycle agen takes the op, ldal pushes the write-back descriptor and
       opq frees the load queue entry
   * - ``st_op_*``
     - opq to agen
     - valid/ready. Pass 2 of the oldest store once its pass 1 is done and
       it is committed, else pass 1 of the oldest store whose pass 1 has not
       run, else pass 2 of the oldest store, else pass 2 of the second
       store once the oldest is committed and has started its own pass 2.
       ``st_op_limit`` is evl in pass 1 and the first faulting element k
       (evl when none) in pass 2
   * - ``slot_*``
     - agen and trk
     - ``slot_alloc_ready`` while the replay ring has a free slot,
       ``slot_tail`` is its index. On ``slot_alloc_valid`` and ready, trk
       writes the payload at the tail and advances it. The matching load
       request carries the same slot index in the same or a later cycle
   * - ``ldreq_*``
     - agen to tlb
     - valid/ready. LINE, MISALIGN and END requests carry a reserved slot
       and are sent in slot order. PREFETCH carries a page address and no
       slot, and tlb may drop it. ``ldreq_dead`` marks a request of an op
       that a flush squashed while the request was still in agen, and tlb
       fills its slot DEAD. Its age may already belong to a new op. A LINE
       request's bytes lie between ``ldreq_vaddr``, the lowest, and
       ``ldreq_vend_ofs``, the line offset of the highest. For an element
       map these are not always its first and last element, because a load
       run needs only beats in order
   * - ``ld_fault_*``
     - tlb to agen
     - pulse when a request of op A faults in T2 (not for MISALIGN, which
       agen raised itself). agen stops generating A and closes it with an
       END slot if its last slot is not yet out, so every started op still
       has exactly one last slot
   * - ``tk_*``
     - tlb to trk
     - valid/ready. Exactly one per reserved slot, in any order, each
       registered one cycle after its T2 decision. A request released from
       the park queue passes T1 and T2 again, so the store signature check
       is repeated after every walk. LIVE with
       the physical line and the non-idempotent bit, FAULT with its cause,
       DEAD for a squashed or cancelled request, END for no access
   * - ``ld_ar_*``, ``ld_r_*``
     - trk and axi
     - read request (line, or one element when ``ld_ar_single``) with ID =
       tracker index, and read beats with an error bit for SLVERR or DECERR
   * - ``slot_head``
     - trk to tlb
     - index of the write-back head slot, the oldest slot not yet consumed.
       tlb releases a non-idempotent request only when its slot equals it
       and its op is committed
   * - ``wb_*``
     - trk to ldal
     - valid/ready. The head slot as items in order. A LIVE slot gives one
       item per beat that holds an active byte, in beat order, each after
       its beat arrived. FAULT, DEAD and END slots give one item with no
       data. ``wb_beat_last`` marks the last item of a slot, after which
       trk advances the head and releases the buffer reference. An item with
       ``wb_err`` covers the line offsets from ``wb_err_ofs`` to the end of
       its beat, except that with ``wb_err_single`` it is the item of a
       failing single-element read and ``wb_err_ofs`` names that element
   * - ``cancel_*``
     - ldal to agen, tlb, trk
     - pulse, one cycle after the head takes the first faulting item of op
       A (FAULT fill, error beat or trim point). agen stops A, tlb turns the
       requests of A still in T1, T2 or the park queue into DEAD fills, and
       trk marks every tracker in flight no-merge. Requests of A already
       past the TLB are filled live and drained by the head without writes
   * - ``ld_cpl_*``
     - ldal to opq
     - valid/ready load completion, in load order
   * - ``streq_*``
     - agen to tlb
     - valid/ready store-port requests, in element order, with the same
       payload fields as a replay slot. ``streq_vend`` is the address of the
       last active byte. The last request of a pass has ``streq_last``.
       ``streq_eew`` is the element width in memory and ``streq_emap`` is
       set when the map holds ``RUN_MAX`` entries of valid bit and 6-bit
       offset instead of a byte mask. A byte map comes only from the line
       walker, which the store port relies on (see `Store translation`_).
       ``streq_seg`` and ``streq_field`` are the segment and field of
       ``streq_elem``
   * - ``p1_*``
     - tlb to opq
     - one result per pass-1 request, in order: fault and cause, first
       element and its segment (``p1_seg``), the active byte range, the
       signature bit of the physical line and the physical line itself
       (``p1_pa_line``)
   * - ``sq_sig_*``, ``sq_page*``, ``sq_many``
     - opq to tlb
     - per store queue entry: valid (pass 1 done, not completed), age,
       physical-line signature, page records and the many flag (see
       `Store pass-1 record`_)
   * - ``sp_*``
     - tlb to stb
     - valid/ready pass-2 lines in order: LIVE with the physical line,
       FAULT with its cause, END for no access, and ``sp_last``. The
       request payload passes through unchanged, ``sp_eew``, ``sp_emap``,
       ``sp_seg`` and ``sp_field`` included
   * - ``sth_*``
     - opq to stb
     - the oldest store, whether it is committed (a commit that covers it
       counts in the cycle it arrives), and the virtual address of its last
       active byte below its fault point (``sth_vhi``, from the pass-1
       record)
   * - ``st_aw_*``, ``st_w_*``, ``st_b_*``
     - stb and axi
     - one store transaction: an INCR burst of ``st_aw_len`` + 1 beats
       from ``st_aw_addr`` or one element (``st_aw_single``), its data
       beats in order, and its response with an error bit. The W beats of
       a transaction are accepted only after its AW
   * - ``st_cpl_*``
     - stb to opq
     - valid/ready completion of the oldest store, with an AXI error or
       pass-2 fault (cause, vstart and tval are zero unless it traps). opq adds a pass-1 fault.
       A completion without an AXI error is offered in the cycle it is
       found, and one with an AXI error from the cycle after its response,
       in both cases once no row request of the store is held at port A or D
   * - ``st_stop_*``
     - stb to agen
     - pulse, one cycle after a write error response or a FAULT line of
       the oldest store, with its age. agen stops generating the store
   * - ``st_read_*``
     - agen to stb
     - a store's row request held at port A, and the age of its store
   * - ``st_wdone_*``
     - stb to trk
     - pulse on every store write response handshake, with the page of
       the transaction (``st_wdone_page``) and the first and last line
       index in that page. trk marks the trackers of those lines no-merge
   * - ``idle``
     - every unit
     - the unit holds no op, request, walk or transaction

Replay slot payload
-------------------

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``last``
     - the last slot of the op
   * - ``kind``
     - LINE, MISALIGN or END
   * - ``elem``
     - flat index of the first element covered. For END, the op's evl in
       flat elements
   * - ``ofs``
     - line offset of the first byte of ``elem`` (for MISALIGN, the
       misaligned offset itself, so the trap value is ``vline`` and ``ofs``)
   * - ``map``
     - contiguous modes: active byte mask of the line. Strided and indexed
       modes: ``RUN_MAX`` entries of 7 bits, entry i at bits 7i+6 to 7i, each
       a valid bit over a line offset, for flat element ``elem`` + i
   * - ``count``
     - flat elements covered from ``elem``, inactive ones included
   * - ``vline``
     - virtual address of the line, bits 63 to 6
   * - ``eew``
     - data element width of the op, log2 bytes
   * - ``emap``
     - 1 when ``map`` holds element entries, 0 when it is a byte mask
   * - ``seg``, ``field``
     - segment and field of ``elem`` (``elem`` and 0 for other ops, the
       op's evl in segments and 0 for END)
   * - ``beats``
     - the beats of the line that hold an active byte, beat 0 when none.
       trk keeps it in a flop array beside the slot state, because the head
       needs it a cycle before the payload RAM can be read

A run never spans a page, and the elements of one slot lie in
non-decreasing beat order, so a beat error always falls after every element
written from earlier beats.

Address generation
------------------

``dvl_agen`` holds a load side and a store side, each with two generators.
The line walker (``dvl_agen_gen``) takes the contiguous modes: unit-stride,
fault-only-first, whole-register and mask ops, and unmasked unit-stride
segment ops. It walks the op's byte range one line per cycle and sends a
byte mask. The element generator (``dvl_agen_elem``) takes strided and
indexed ops of every field count and masked unit-stride segment ops, which
it treats as strided with a stride of NF x EB. Only one of the two
generators of a side holds ops at a time, so an op of the other kind waits
until the busy one has drained.

A generator takes an op while its first stage is empty, or while the op held
there moves on in that cycle because the next stage (the walker's line
stage, the element generator's SEQ) is empty. The ready is formed from
registers and the op fields that choose the generator, so ``ldreq_ready``,
``slot_alloc_ready`` and ``streq_ready`` do not reach ``agen_ld_ready`` or
``st_op_ready``. Behind a busy next stage an op is taken in the cycle after
the op ahead of it has left the first stage. Ops of the same kind therefore
follow each other without a gap when each spends at least two cycles in the
walker's line stage (three when the next op is a segment op) or three
cycles in SEQ (more when the next op steps through its vstart in S0).

The walker reads the mask rows of the op in its line stage and keeps at
most four rows buffered or in flight. When v0 spans two rows or fewer, as in
the server, edge and x_small builds, it keeps two, which are all the rows an
op can use.

Each generator forms the flat start and end of an op, vstart x NF and evl
x NF, with one shift-add used in two consecutive cycles. The walker needs
them for its byte range, which runs from rs1 + vstart x NF x EB to rs1 +
evl x NF x EB, and both generators need them for ``elem``. A segment op
therefore stays one cycle longer in the walker's first stage, while other
ops take evl as their flat end at once.

Segment and field counters
~~~~~~~~~~~~~~~~~~~~~~~~~~

The walker keeps the segment and field of the first element of the current
line, starting at (vstart, 0). Every line moves the pair on by its elements
from that element to the line end, (64 - offset) / EB. That count is split
into whole segments and a remainder of fields by one compare and subtract
per quotient bit (``split_fields`` in ``rtl/dvl_func.vh``), and a field
sum that reaches NF wraps into the next segment. A segment op is unmasked
in the walker, so the first element of a line request is the first element
of its line. Other ops send ``elem`` and 0.

In the element generator SEQ already counts segments and fields
(``seq_pos``, ``seq_field``) to form its groups. A group carries the pair
of its first element through A1, A2 and the queue, together with the op's
evl for the END request. All elements of a segment op's group lie in one
segment, so the run builder gives a run the group's segment and the group's
field plus the position of the run's first element in the group, and keeps
the pair of an open run.

Element generator pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - S0
     - takes the op and forms the flat end, and in its second cycle the
       flat index of the first element. For a strided op with vstart > 0
       it forms rs1 + vstart x rs2 by shift and add, one bit of vstart per
       cycle
   * - SEQ
     - issues one group per cycle: NADDR consecutive flat elements, or up
       to NADDR fields of one segment. Strided groups add multiples of the
       stride (stride, 2 x stride, 3 x stride) to an accumulator that
       advances by NADDR x stride. Indexed groups take their indices from
       the head index row, zero-extended, and the accumulator holds rs1
       for them. A group waits for its mask row and index row
   * - A1
     - one 64-bit add per element: accumulator and multiple, or base and
       index. For indexed segment ops SEQ adds the field offset f x EB to
       rs1, so A1 adds the index to that
   * - A2
     - misalignment check, and the link of each element to the previous
       active element of the op (same line, and for loads a beat not below
       its beat and an offset not yet in the run, for stores an offset at
       or above its last byte + 1)
   * - queue
     - two groups, so the ready path into A2 is a registered count
   * - run builder
     - closes at most one run per cycle and opens the next, see below
   * - request
     - one request register in front of the TLB port and the slot ring

Stages A1 and A2 with the element links are placed in
``dvl_agen_elem_addr``, which also contains the group queue, the run builder
and the request register (``dvl_agen_runs``). An indexed op whose index row is
narrower than NADDR indices (one lane with 64-bit indices) uses groups of as
many elements as one row holds.

Mask and index rows are read on lane port A through a small row stream per
kind (two mask rows and four index rows in flight or buffered). A stream
reads the rows of the op in SEQ and then those of the op in S0, so the next
op's first rows are present when it reaches SEQ. Rows that an op leaves
unused, because it ended early or was stopped, are dropped by count ahead
of the next op's first row.

Runs
~~~~

A run is a set of consecutive flat elements that becomes one line request.
It starts at an active element and ends at its last active element, so
``count`` covers the masked-off elements between them. A run ends before
the next active element when:

* the element lies in another line,
* on a load, its beat is lower than the previous active element's beat,
* on a load, its line offset is that of an active element already in the
  run,
* on a store, its first byte is not above the last byte of the previous
  active element (repeated, overlapping or descending addresses),
* the run already spans RUN_MAX flat elements, or
* the element is misaligned.

A misaligned active element closes the open run and is sent as a MISALIGN
request with the last flag, after every active element below it has been
requested. The first group of the next op waits in the group queue until the
MISALIGN request is out. Elements are aligned or trap, so no element crosses
a line. The rules for the store side make each store run rise strictly in
address, so ``vaddr`` is its lowest byte and ``vend`` its highest. A store
with descending addresses is therefore sent one element per request. A load
run needs only its beats in order, so a later element can lie below the
first within its beat. The run builder therefore keeps the lowest and the
highest element offset of the open run. A load line request gives its lowest
byte in ``ldreq_vaddr`` and the line offset of its highest in
``ldreq_vend_ofs``, while its slot keeps the offset of the first element.

The trackers read the elements of a non-idempotent load one at a time but
keep one copy of the data per line offset. A repeated offset therefore
starts a new load run, so each read fills its own slot. A2 keeps a 64-bit
map of the offsets in the open run for this check. The map is cleared at
every break A2 makes, and a break made later by the run builder
only leaves it holding extra offsets, which can split a run but never joins
two elements at one offset.

The run builder keeps the open run and a position in the head group. In
one cycle it finds the first break at or after that position, sends the
open run together with the elements before the break, and opens the next
run from the break up to the second break. A group in which every active
element lies in its own line is thus taken at one element per cycle. When
the open run is empty (at the start of an op), the first active element
starts a run without sending anything, and the first break closes it in the
same cycle, so consecutive ops leave no gap. The lowest and highest offsets
of the run closed and of the run opened are formed for every position of the
first break alongside the search, which only selects among them.

Every op ends with exactly one last slot. The last run of the op carries the
last flag. An op with no active element sends an END slot with ``elem``
equal to its evl in flat elements. A load stopped by a translation fault, a
fault cancellation or a flush sends an END slot (dead after a flush) if its
last slot is not yet out. A store stopped by ``st_stop_*`` ends the same way
with an END request, which stb drops, and from the pulse on neither
generator requests a mask or index row of it. Translation prefetch is used
only by the line walker.

The tlb forgets a fault or cancellation once its pulse has passed, so agen
applies the pulse to every request of the load it still holds. Groups of
the load in A1, A2 and the group queue are marked stopped, and its requests
in the request register of either generator and in stages 2 to 4 of the
line walker are sent dead. No request of a stopped load can then read
memory after the pulse, which matters for non-idempotent regions.

Gather rate
~~~~~~~~~~~

For a random 32-bit gather every element is its own run, and the run builder
sends one line request per cycle. The address side runs ahead of it at
NADDR elements per cycle in the server build, an index row holds 16
indices, and the index stream keeps up to four rows, so a row read is needed
every 16 cycles. The generator therefore supplies 1 element per cycle in the
server build, above the required 0.8, with the tracker budget (64 trackers
held about 64 cycles) as the bound downstream. The edge build supplies 1
element per cycle against a port limit of 0.25 lines per cycle (four beats a
line). The gather performance test (seed 1) measures 1.00 elements per
cycle in the server build and 0.24 in the edge build.

Translation misses
------------------

The TLB has a load port and a store port, each with a lookup stage T1 and a
read stage T2, over shared arrays and walk slots. The load port and its park
queue are placed in ``dvl_tlb_ld``, the store port in ``dvl_tlb_st``, and the
walk slots with the fill stage F1 in ``dvl_tlb_walk``.

Every load request takes a park queue entry when it enters T1 and gives
it back when T2 lets it go. A request that misses in T2 keeps its entry
and parks in one of three ways:

* it joins a walk slot that already holds its page, and waits for that
  walk;
* it takes a free walk slot, and waits for that walk (a store request in T2
  of the same cycle takes the first free slot, and shares it when the page
  is the same);
* it finds no free slot, and waits for one.

A walk slot presents its request to the walker in the cycle after T2. The
response is taken into the fill stage (F1), which writes the TLB array at
the end of its cycle and frees the slot.

The requests waiting on a walk, and every request waiting for a free slot,
are woken by the walk response in the cycle it arrives, one cycle ahead of
F1. F1 wakes them again, which catches a request that parked in the
response cycle. A woken request leaves in the next cycle at the earliest,
so its T1 lookup comes after the array write. When it leaves while F1
still holds its walk and that walk faulted, the fault is passed to it with
the release, so it takes the fault in T2 without a second walk. Requests
that wait for a free slot leave ahead of every other ready request, which
lets a slot freed by F1 be taken again by the T2 two cycles later.

Among ready requests of one kind the oldest leaves first, so a freed slot
goes to the oldest waiter. The park queue keeps the order of its entries as
a matrix of older-than bits, written when an entry is taken from the
compare of the new age with the age of every other entry. Requests of one
op share an age and arrive in element order, so between equal ages the
entry taken first counts as older. The release then needs no age compare. Every waiter for
a slot is still woken by each response, and the waiters that find the slot
taken pass T1 and T2 again and park once more.

Under a steady stream of misses a slot starts a walk every L + 4 cycles,
where L is the walker's latency from request to response. With one
element in 16 missing behind a 40-cycle walk, the gather test
(``perf_gather_miss``, ``make perf``) measures 0.726 elements per cycle
on seeds 1 and 2 in the server build and 0.234 (seed 1) in the edge build.

A request whose T1 lookup misses in a cycle in which the array is written
(a fill, an sfence.vma or a flush) is parked ready in T2 and goes through
T1 again, because the fill may be of its own page. A request that hits
goes through again only after an sfence.vma, a flush, a superpage fill or
a 4 KB fill to its own set and page. T2 reads a hit through the payload of
one set, way and page or of one superpage entry, and a 4 KB fill writes
the payload of its own set and page only. A fill elsewhere can clear the
valid bits of the hit entry but leaves the payload that T2 reads, which
held a valid translation at the lookup.

While a request is held in T2 by the load output, the set of store queue
entries older than it is compared again every cycle. A store entry can
complete and be taken by a younger store during the hold. A mark kept from
T1 would then park the load behind a store that cannot complete before it.

Store translation
-----------------

The store port holds one request in T1 and one in T2. A request that misses
in T2 waits there for its walk or for a free walk slot, and one whose lookup
met an array write repeats its lookup from T2. Pass-1 requests send their
result on ``p1_*`` and pass-2 requests on ``sp_*``.

Pass-2 lines leave T2 through a queue of two entries. The head entry drives
``sp_*`` from its register, and a line that T2 emits while the head is held
waits in the second entry. T2 holds a pass-2 line only while both entries
are full, so a line per cycle flows while the store buffer takes one per
cycle, and ``sp_ready`` does no more than move the queue. A flush removes
every entry younger than its age, and an entry left behind a removed head
moves up.

T1 moves into T2 when T2 is empty or can emit, whether or not a flush kills
T2 in that cycle, so ``streq_ready`` depends only on registers of the store
port and on ``rst``. A killed request that could not emit, such as one
waiting for a walk, leaves T2 in the flush cycle and lets T1 in one cycle
later.

Pass 2 of a contiguous store is translated once per 4 KB page. The port
takes a pass-2 LINE request with a byte map (``streq_emap`` = 0) as
contiguous, because only the line walker sends byte maps and it sends the
lines of an op in address order. The first contiguous request of an op in a
page is looked up as usual. When it translates without a fault, its age,
its virtual page (address bits 63 to 12), its physical page and its
non-idempotent bit become the held page. Every later contiguous request of
the same age in the same virtual page takes the held page in T2. It makes no
use of its lookup, requests no walk and does not repeat its lookup after an
array write. The permission and attribute checks depend on the page alone,
so the held page passed them already, and a pass-2 fault can only be
reported on a request that was looked up.

The choice is made as a request enters T2, against the held page as the
request leaving T2 in the same cycle sets it, so the lines of one page
follow each other without a gap. The last request of the pass, a flush of
the held age, an SFENCE.VMA and an attribute table write drop the held
page. A request whose held page is dropped while it waits in T2 for the
store output falls back on the lookup it took in T1.

Pass-1 requests, requests with an element map (strided, indexed and masked
unit-stride segment stores) and MISALIGN and END requests are looked up
every time. The line walker also sends unmasked unit-stride segment stores
with a byte map, and their pass 2 uses held pages in the same way.

Tracker match
-------------

M1 registers the compare of the request's physical line against every
tracker and against the request in M2. M2 then acts on that result:

* a squashed request, or one that is not LIVE, fills its slot with no
  tracker;
* a hit on a tracker that is still valid and mergeable merges, and the
  slot takes a reference on the tracker's buffer;
* a hit on a tracker that is still valid but no-merge holds M2 until that
  tracker frees;
* a hit on a tracker that has freed since M1 is treated as a miss;
* a miss allocates a free tracker and a free buffer and issues the read,
  and holds M2 while either is missing.

M2 checks that its registered hit is still valid because the tracker can
free between M1 and M2, and its buffer can already belong to another read.
M2 also holds for a buffer, not only for a tracker, because a slot can
release its reference before the read of its buffer completes, so every
buffer can be busy while a tracker is free. Both holds end without help,
because trackers free when their last beat arrives. The Murphi models in
:doc:`protocol_models` show each of these rules failing when it is removed.

A flush or a fault cancellation makes every tracker in flight no-merge. A
store write response makes no-merge only the trackers of the lines it wrote
(the page and line range of ``st_wdone_*``), so a read of any
other line can still be joined. A tracker allocated in the cycle of either
event is marked as if it had been in flight, and M2 compares its own line
with the written lines in that cycle, so a hit is refused in the cycle of the
event as well as after it.

The marking is not registered, so no timing margin against younger
loads is needed. For reference, a load younger than the store to a written
line is held by the start gate or parked on the store signature until the
store completes. stb presents the completion (``st_cpl_valid``) at the
earliest one cycle after the last write response, and the load then needs
the T1, T2 and M1 stages before M2, so it reaches M2 at least four cycles
after its line was marked.

Load write-back
---------------

``dvl_ldal`` holds the write-back descriptors of up to ``WBQ_DEPTH`` started
loads and consumes the ``wb_*`` items of the head slot in order, one item per
cycle when the lanes are ready. Positions inside the destination group are
group byte offsets, so element i of a non-segment op lies at i x EB. For the
op at the head ldal keeps the frontier, the first group byte not yet covered,
which starts at vstart x EB.

Stage 1 decodes an item into a region of the group and a 64-byte source. The
region runs from the item's first data byte to its last, and starts at the
frontier instead when masked-off elements are filled (vma = 1 on a masked
op). The item that ends the op extends its region to evl x EB, or to the end
of the group when the tail is filled. The data is rotated so that source
byte q holds group byte g with g mod 64 = q. Stage 2 writes the region in
windows of NLANES consecutive lane words, one window per cycle, with data
bytes from the source and all ones in the fill bytes. A partial lane word at
the end of a region is carried into the next item of the op and merged with
it, so a misaligned unit-stride line costs no extra cycle. The carried word
is written on its own when the next item does not start in it. The
descriptor queue and the load completion are placed in ``dvl_ldal_wbq``, and
stage 2 with the carried word and the lane write registers in
``dvl_ldal_lane``.

.. list-table::
   :header-rows: 1

   * - slot format
     - modes
     - data bytes of an item
   * - byte map
     - unit-stride, fault-only-first, whole-register and mask ops, except
       masked segment ops
     - the active bytes of the beat, at group byte elem x EB - ``ofs`` plus
       their line offset
   * - element map
     - strided and indexed ops, and masked unit-stride and fault-only-first
       segment ops
     - EEW bytes from the offset of every valid entry that lies in the beat,
       entry i at group byte (elem + i) x EB

ldal takes the format of an op's slots from its descriptor, by the rule in
the table. For an element map, ``dvl_ldal_gather`` takes each entry of the beat from
its 64-bit word of the beat, packs entry i at source byte i x EB and rotates
the packed bytes by elem x EB. A run of eight entries spans at most 64 group
bytes, so the entries never overlap in the source. A byte-map beat is
repeated to 64 bytes before the same rotator. Entries with the valid bit
clear and elements between the slots of an op are masked-off elements. They
lie between data bytes or below the first one, and are filled like the gaps
of the byte-map path. In the server build a whole run fits one window, so a
gather slot of one element and a dense strided run each take one cycle.

The fault point of an op is taken from the first item that faults:

.. list-table::
   :header-rows: 1

   * - item
     - fault point k
     - tval offset
   * - FAULT fill, byte map
     - ``elem``
     - ``ofs``
   * - FAULT fill, element map
     - ``elem`` plus the first valid entry (``elem`` for MISALIGN)
     - offset of that entry (``ofs`` for MISALIGN)
   * - error beat, byte map
     - first active element with a byte at or above ``wb_err_ofs``
     - its first byte
   * - error beat, element map, ``wb_err_single`` = 0
     - ``elem`` plus the first entry of the beat
     - offset of that entry
   * - error beat, element map, ``wb_err_single`` = 1
     - ``elem`` plus the entry of the beat whose offset equals ``wb_err_ofs``
     - ``wb_err_ofs``

An error item still writes the elements of its beat that come before the
fault element. For a line read ``wb_err_ofs`` is the beat start, so there are
none. For a single-element read they are the elements read before the failing
one. A byte map is read in ascending offset, so they lie below
``wb_err_ofs``. An element map is read in entry order, and with a negative
stride or an index they can lie anywhere in the beat, so the fault entry is
found by an exact offset match. The match is unique because a non-idempotent
slot never holds two entries at one offset.

Once an op has faulted, its later items are drained without writes, the
masked-off elements below k are filled when vma = 1, and the tail is left
alone.

Segment deinterleave
~~~~~~~~~~~~~~~~~~~~

Field f of segment s of a segment op is placed at group byte f x FGB + s x
EB, where FGB = VLENB x max(1, EMUL) is the size of a field group. Items of
segment ops pass through ``dvl_ldal_seg``, which holds the item at the
``wb_*`` interface and hands stage 2 one sub-item a cycle. A sub-item covers
one field of up to eight consecutive segments, so it is a contiguous region
of one field group and stage 2 writes it like any other region, without a
carried word.

.. list-table::
   :header-rows: 1

   * - cycle
     - work
   * - capture
     - the slot's segment (``wb_pl_seg``), and the steps from the slot's
       first element to the first and past the last data element of the
       item and to the faulting element, each added to the slot's field
       (``wb_pl_field``), and the fault offset
   * - decode
     - each sum split by NF into whole segments and a field, by one compare
       and subtract per quotient bit. The first and last segment of the
       item and the fault segment are the slot's segment plus the whole
       segments, and the step to field 0 of the first and of the partial
       segment is the step less its field
   * - setup
     - step of the first entry, and whether the item ends inside a
       segment
   * - steps
     - for every field, one sub-item per eight complete segments, then one
       step that copies the fields of a trailing incomplete segment into the
       hold buffer. E1 selects the entries of a step, E2 gathers, packs and
       rotates them through the shared gather

A step is at most 64 elements for a byte map and below eight for an element
map, and a field is below NF, so a sum is at most 71 and its quotient has
at most six bits. Entry i of a step lies i x NF elements past the step to
field f of its first segment, which is the step to field 0 plus f, and the
next eight segments of the field start eight times NF elements later.

The hold buffer keeps at most NF - 1 fields (56 bytes). Its fields are
written together with the rest of their segment when the item that completes
the segment arrives, so a segment whose later line faults writes nothing.
The segment frontier replaces the byte frontier, and masked-off segments and
the tail of each field group are filled per field under the same rules as
other ops. The fault point is the segment of the faulting element, and the
trap value is the address of that element. An item takes three cycles plus
one per step, for example 11 cycles for a 64-byte line of two fields at EEW
= 8 in the server build.

Store pass-1 record
-------------------

``dvl_opq`` keeps, per store queue entry, what pass 1 found. Results arrive on
``p1_*`` in element order, one per request, so the first fault seen is the
first in element order, also for strided ops with a negative or zero stride
and for indexed ops.

.. list-table::
   :header-rows: 1

   * - field
     - update
   * - ``sq_lo``, ``sq_hi``
     - minimum of ``p1_va_lo`` and maximum of ``p1_va_hi`` over the live
       requests before the first fault. A request gives the lowest and the
       highest active byte it covers, which for an element map are not its
       first and last element
   * - ``sq_sig``
     - the signature bit of every live request before the first fault
   * - ``sq_page_valid``, ``sq_page``
     - the physical page of the first live request in record 0, and of the
       first live request on another page in record 1
   * - ``sq_page_lo``, ``sq_page_hi``
     - per record, the page offsets (address bits 11 to 0) of the lowest
       ``p1_va_lo`` and the highest ``p1_va_hi`` of the live requests on its
       page. The offsets are the same in the virtual and the physical page
   * - ``sq_many``
     - set by a live request on a page that neither record holds while
       both are in use
   * - ``sq_fault``, ``sq_cause``, ``sq_tval``
     - the first FAULT result. Later results of the op are ignored
   * - ``sq_kseg``
     - ``p1_seg`` of the first FAULT result, the segment of the request's
       first element. That element is the faulting one, because a request
       starts at its faulting element and a run never spans a page. For a
       non-segment op it is the element

A result whose ``p1_seg`` is not below evl is the END of a pass and carries
no line. Pass 2 of a store that faulted in pass 1 runs up to ``sq_kseg``.
A new store clears the page records and ``sq_many`` of its entry, and like
the signature they are used only while the entry is valid with its pass 1
done.

Every load line is checked in T2 of the TLB load port against each store
that is older, valid and done with pass 1. The line waits for the store,
parked until the store completes, when both of these hold:

* the store's signature has the bit of the line, the line number folded by
  XOR into ``SIG_IDX_W`` bits;
* the store is marked many, or one of its page records has the line's
  physical page and a byte range that meets the request's bytes, from
  ``ldreq_vaddr`` to ``ldreq_vend_ofs``.

A unit-stride, whole-register, mask or unit-stride segment store spans at
most 2 KB in every build, and therefore at most two 4 KB pages. Its records
hold exactly its range of bytes, so a load line waits on it only when its
bytes meet that range, whether or not they share a line. A strided or indexed store within two pages
is checked by its signature inside its byte ranges, and one that meets a
third page by its signature alone. In Bare mode the physical page is the
virtual page.

The load port compares the PPN it selects for the line with every record in
parallel with the signature lookup, and the request's first and last page
offset with every byte range from registers. Only an AND with the signature
bit and an OR over the records of a store follow, ahead of the park
decision. The park queue keeps ``ldreq_vend_ofs`` with the address, so a
released request is compared again with the same bytes.

The load start gate compares virtual ranges only for unit-stride,
fault-only-first, whole-register and mask loads (``lq_known``). Their range
runs from rs1 + vstart x NF x EB to rs1 + evl x NF x EB, formed once at
decode by a shift-add. Strided and indexed loads take no range and rely on
the store check in the TLB, which every load request passes.

Store buffer
------------

``dvl_stb`` writes the oldest store after commit. It takes the pass-2 lines
of the store on ``sp_*``, reads the store data over port D and issues one
write transaction at a time on ``st_aw_*`` and ``st_w_*``. A contiguous
store (unit-stride without fields, whole-register or mask) goes through the
burst path, which writes each page of the store as INCR bursts of port-wide
beats. Strided, indexed and segment stores go through the element path,
which assembles one or two lines per transaction from their elements. A
store uses one path only, so the two paths share the port D row stream and
the write channel.

.. list-table::
   :header-rows: 1

   * - module
     - instance
     - content
   * - ``dvl_stb``
     -
     - intake, the store in the unit, the write awaiting its response and
       the completion
   * - ``dvl_stb_rows``
     - ``u_rows``
     - port D requests and the row buffer
   * - ``dvl_stb_burst``
     - ``u_burst``
     - burst path
   * - ``dvl_stb_elem``
     - ``u_elem``
     - element path: runs, their placement in transactions, the
       transaction buffers' state and their AW and W
   * - ``dvl_stb_asm``
     - ``u_elem.u_asm``
     - element assembly into the transaction buffers

A line is taken when its age is that of the oldest store, it is not DEAD,
and the store has neither completed nor ended. A line of a younger store
that is not DEAD is not taken and waits on ``sp_*`` until its store is the
oldest.
This is the first line of the second store, whose pass 2 opq starts while
the oldest store waits for its last response, so that the line is at hand
when the oldest store completes. Other lines that are not taken are dropped.
A LIVE line goes to the burst path when it carries a byte map and the store
has no fields, and to the element path otherwise. A FAULT or END line, or a
LIVE line with ``sp_last``, ends the store. The store completes once it has
ended, every transaction has its response, and it is committed and oldest,
in the cycle of its last response when it has transactions. It completes
with the fault of its FAULT line if it had one. A write response with an
error completes the store at once with cause 7 and the vstart and tval of
the failing transaction, and everything of the store still in the unit is
dropped, as it is when a flush squashes the store. The intake ready does not
follow the completion, because that comes from the commit age through the op
queue, so a line of the store that arrives in the cycle of its completion is
dropped in the next cycle, by the store's stop, if the path cannot take it
then. A write error or a FAULT
line also stops agen from the next cycle on, which is no later than the
first cycle the completion can be offered in. Because the issue logic may
reuse the registers of a completed store, the completion then waits while a
row request of the store is still held at port A or D, so no row of the
store is requested in or after the cycle of its completion handshake. Port D
responses still due for a dropped store are dropped by count. A row is
requested only while the responses still due and those being dropped fit
their count, because lane latency has no bound and repeated purges could
otherwise wrap it.

``st_aw_valid`` needs the store committed and oldest and no transaction
outstanding. Beats go from the row window or the transaction buffer to the
port's W register without a register of the unit's own. A path offers the
beats of the outstanding transaction only after its AW handshake, so no
beat of a transaction reaches the port before its AW, and a transaction
prepared behind an outstanding one sends nothing.

Row stream
~~~~~~~~~~

``dvl_stb_rows`` keeps a buffer of rows in request order. A path pushes the
group rows it needs in the order it uses them, and a row outside the store's
active bytes takes a slot with no read. Responses fill the slots of their
requests in order. Every row is rotated on arrival by the store's constant
offset between memory and register group, modulo ``ROW_BYTES``. A beat then
reads each of its bytes at its own byte lane from one of two consecutive rows
of a window at the head of the buffer, so no beat needs a rotation of its
own. The element path uses no rotation, and the head of the window is then
the head row. With no rotation the last row of a window holds no byte of the
beat, so only the last beat of a transaction, which pops that row, waits for
it.

.. list-table::
   :header-rows: 1

   * - size
     - value
     - server, edge, x_small, x_large, x_narrow
     - x_wide
   * - ``WIN_ROWS``, rows of a beat window
     - PB / ``ROW_BYTES`` + 1, or 2 when PB < ``ROW_BYTES``
     - 2
     - 9
   * - ``DEPTH``, rows buffered or in flight
     - the power of two not below ``WIN_ROWS`` + 2
     - 4
     - 16

Burst path
~~~~~~~~~~

Memory byte a of a contiguous store is group byte a + d, with one offset d
for the whole store, taken from its first line (``sp_elem`` x EEW less the
address of the line's first active byte). The first line of a store in a
page starts a burst, and so does a line past the end of the open burst. The
burst's AWADDR is the beat of the line's first active byte on the line's
physical page. Its last beat is the lowest of the beat that holds
``sth_vhi`` (when it lies on this page), the last beat of the page and the
last beat before the next multiple of 256 x PB bytes. The later lines of the
page up to that beat add their byte maps to a queue of four lines. A page
line with no active byte has no pass-2 request, so a beat whose line has no
entry in the queue is sent with WSTRB low once a later line of the store, or
its end, has arrived, and waits before that.

The rows of a burst run from the window of its first beat to that of its
last beat. A beat pops PB / ``ROW_BYTES`` rows, or one row after the last
beat in a row when PB < ``ROW_BYTES``, and the last beat pops its whole
window. Two transaction slots hold the burst being written and the next
one, which forms its AW and requests its rows as soon as its first line
arrives. The first row is requested in the cycle the line takes the slot.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - line register
     - the line joins the open burst, or takes a transaction slot for the
       next one, and its byte map goes to the queue
   * - transaction slot
     - the AW of the burst, and its rows requested in order
   * - row buffer
     - each row rotated as it arrives
   * - beat
     - the beat taken from the window at the head of the row buffer, with
       its strobes from the queued byte map, into the port's W register

A line of a non-idempotent page is written one active element per
transaction in address order: AWADDR is the element's address, AWLEN is 0
and AWSIZE is EEW, and the single beat comes from the window of the beat
that holds the element, with only the element's strobes.

.. list-table::
   :header-rows: 1

   * - register
     - content
   * - ``shift_reg``, ``rotate_reg``, ``lo_row_reg``, ``span_reg``,
       ``eew_reg``
     - the offset d in rows and in bytes within a row, the first row of the
       store's active bytes and the rows up to its last, and EEW
   * - ``lr_*``
     - the line being placed, and the element cursor of a non-idempotent
       line
   * - ``d_*``
     - two transactions: physical page, page offset of the first byte,
       AWLEN, last line, virtual page, vstart, strobes of a single element,
       first and last row, and whether the AW is taken, the beats are sent,
       the rows are requested and no later line can join
   * - ``mq_*``
     - four line maps: transaction, line in the page and byte map
   * - ``rq_*``
     - the next row to request
   * - ``w_beat_reg``, ``w_left_reg``
     - the next beat of the head transaction and the beats after it

Element path
~~~~~~~~~~~~

A line of a strided or indexed store holds up to ``RUN_MAX`` element
entries. The intake register cuts a byte-map line of a segment store into
runs of eight elements. Every entry of a run gets its field and segment,
stepped from ``sp_field`` and ``sp_seg`` (after field nf comes field 0 of the
next segment), and its group byte, field x FGB + segment x EEW with FGB =
VLENB x max(1, EMUL). Nothing is multiplied or divided by NF. The element
width, field count and EMUL of the store are registered with each line the
intake takes, because a line is taken only while its store is the oldest and
the path is empty before the next store's first line, and this keeps the op
queue's head select off the decide path.

A run is loaded into the decide register only when that register is
empty, so a run takes at least two cycles, which still gives eight elements
every two cycles against the generator's NADDR. The intake takes a line
while it is empty or hands its last run on, so its ready depends on
registers only. Whether the run in decide lies in the line of the open
transaction or in the line after it is found as the run is loaded and set
again when a decide opens or closes a transaction, so no line compare lies on
the decide path.

The decide register places the entries of one run in a cycle. They join the
open transaction up to the first segment that cannot join, and the rest
start the next transaction, which the run's last segment cuts once more when
it starts into the next line of the page. A run that needs a new transaction
while both transaction buffers are in use places what it can and keeps the
rest. The placement rules are given under `Segment stores`_, since for a
store without fields every element is a segment of its own. A transaction
keeps as claims the first byte of every element it writes. The elements of a
store share one width and alignment, so an element meets a transaction
exactly when its first byte is claimed, and each entry is checked with one
bit. The claims of a transaction, spread over the element width, are its
WSTRB.

Two transaction buffers of two lines each hold the transaction being
written and the one being assembled. A transaction is issued once it is
closed (a later run does not join it, or the store has ended) and every one
of its entries is written. A run of a non-idempotent page takes a buffer of
its own and is written one entry per transaction in entry order, each AW
after the response to the one before.

``dvl_stb_asm`` writes the placed entries into the buffers at up to NADDR
elements per cycle.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - visit queue
     - two visits. A visit holds the entries of one run placed in one
       cycle, with their line offsets, fields, group bytes and the buffer
       and line of their transaction
   * - row requests
     - for every field of a visit in turn, the rows from that of its first
       entry to that of its last, visit after visit
   * - row register
     - the next row of the stream
   * - lanes
     - up to NADDR entries of the field in that row, all for one buffer
       line. Each picks its element from the row by its group byte and
       replicates it over 64 bits
   * - write
     - each lane writes its element under an EEW-byte enable at its line
       offset

A visit takes one cycle per row of each of its fields, more when a row holds
more than NADDR of its entries, and one cycle more when it reaches the head of
an empty queue, because the first pass of a visit is set up in a cycle of its
own unless the visit before it is still being written.

.. list-table::
   :header-rows: 1

   * - register
     - content
   * - ``ir_*``
     - the line at the intake and the part of it that forms the next run
   * - ``dr_*``
     - the run being placed: entries left, line offsets, fields, segment
       steps and group bytes
   * - ``t_*``
     - two transactions: physical line, two-line flag, claims of each line,
       virtual line, first segment, entry offsets and segment steps, the
       entries that report a fault (the first one, or every entry left of a
       non-idempotent run), and whether the AW is taken and the beats are
       sent
   * - ``u_asm.q_*``
     - the visit queue
   * - ``u_asm.row_reg``, ``u_asm.lane_*``
     - the row register and the lanes
   * - ``u_asm.data_reg``
     - the two transaction buffers, 256 bytes

The unit keeps the store and its write in these registers.

.. list-table::
   :header-rows: 1

   * - register
     - content
   * - ``op_*``, ``fault_*``
     - the store in the unit: age, path, ended, and the cause, vstart and
       tval of its FAULT line
   * - ``txn_*``
     - the write awaiting its response: vstart, tval, page and its first and
       last line (``st_wdone_*``)
   * - ``cpl_*``
     - a completion waiting on ``st_cpl_*``
   * - ``stop_*``
     - the completed store whose later lines are dropped
   * - ``gen_stop_*``
     - the stop pulse to agen

A failing transaction reports the element of its first active byte for a
burst, the segment (element) of the entry that started it for an element
transaction, and its own element for a non-idempotent write, each with the
virtual address of that first byte. ``perf_store`` (``make perf``) measures
the server drain of unit-stride stores at LMUL=8 at 12.6 bytes a cycle. The
cycles between two such stores are traced in :doc:`verification`,
Performance.

Segment stores
~~~~~~~~~~~~~~

Field f of segment s is element s of the register group at ``vs3`` + f x
max(1, EMUL), so the entries of one run lie in up to NF field groups. The
assembler writes a visit one field at a time, and a field's entries lie in
consecutive segments, so each field pass reads the few rows behind them. A
run of eight elements reads about one row for each field it holds, so a line
of 64 one-byte elements of NF fields reads about 8 x NF rows.

A segment joins a transaction whole or not at all, and the transaction's
lines are fixed when it starts:

.. list-table::
   :header-rows: 1

   * - run and segment
     - placement
   * - run on the transaction's first line
     - a segment joins when none of its elements is claimed there
   * - run on the second line of a two-line transaction
     - the same against the second line's claims. A segment that starts
       into the next line does not join
   * - the run's last segment continues past the run
     - its later fields, which come in the next run after a cut at
       ``RUN_MAX`` entries, must be unclaimed too. They are checked as a
       byte range, from the end of its last entry to the end of the
       segment
   * - the run's last segment starts into the next line of its page
     - it joins only a two-line transaction on this line whose second line
       leaves its bytes there unclaimed, and otherwise starts a two-line
       transaction (AWLEN = 2 x BEATS - 1)
   * - a segment that starts into the next page
     - its bytes on this page go with this line, and its fields on the next
       page start the next transaction
   * - run on any other line
     - the run starts a new transaction

A new transaction starts at the first entry of a segment, except for the
part of a segment on a new page, and the store buffer checker asserts this
(``split_whole``). A segment whose last fields come in the next run joins
with its first fields, because the check of those fields covers the rest of
the segment, and no later segment can be placed in between.

A non-idempotent segment store is written one field per transaction, so an
error on field f reports its segment after the fields below f have been
written, and the resume writes them again.

Non-idempotent requests
-----------------------

tlb parks a LIVE request whose page is non-idempotent until its slot is the
write-back head (``slot_head``) and its op is committed. Both conditions are
taken in T1, because neither can change back before the slot is filled. A
parked entry wakes when both hold, passes T1 and T2 again and leaves with
``tk_ni``. The head cannot pass an unfilled slot, so at most one
non-idempotent request is between tlb and the head at a time, and every
earlier slot of the op has been written back (or the op cancelled, in which
case the cancellation reaches the park queue no later than the head moves).

In trk a non-idempotent request never merges. A hit on any tracker holds M2
until that tracker frees. A miss allocates a tracker, which is marked
no-merge, and a buffer, and starts the element sequencer (``dvl_trk_ni``)
instead of a line read. The sequencer reads the slot's ``map``, ``eew`` and
``emap`` through the payload port, which the head does not use while its
slot is unfilled. It issues one single-element read at a time (``ld_ar_single``,
ARSIZE = ``eew``, ARID = the tracker), waits for its response and merges the
element's bytes into a beat register, which it writes to the buffer on
every response. A beat is marked arrived once an element of a later beat
has been read, and every beat once the slot stops. The slot stops after its
last element or at the first error response. The error bit is then set on
the beat of the failing element and every later beat, and ``wb_err_ofs`` of
the failing beat's item names the failing element's line offset, with
``wb_err_single`` set on that item only. Line reads
wait while the sequencer has a request for the shared AR skid.

Elements are taken in map order: element starts of the byte mask in
ascending offset for ``emap`` = 0, and valid run entries in entry order for
``emap`` = 1. The buffer keeps one copy of each line offset, so a slot must
never hold two entries at one offset. The generator guarantees this by
starting a new load run at a repeated offset, and the agen checker asserts
it. The arrival rule also relies on the entries of a load run being in
non-decreasing beat order, which the generator keeps for every load run
(an element whose beat is below the previous one's starts a new run), so a
beat is never written again after a later beat has been read.
