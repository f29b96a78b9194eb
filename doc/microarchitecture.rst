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
op to the other units.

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
     - valid/ready. Pass 1 of the oldest store whose pass 1 has not run, or
       pass 2 of the oldest store once its pass 1 is done.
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
       fills its slot DEAD. Its age may already belong to a new op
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
   * - ``wb_*``
     - trk to ldal
     - valid/ready. The head slot as items in order. A LIVE slot gives one
       item per beat that holds an active byte, in beat order, each after
       its beat arrived. FAULT, DEAD and END slots give one item with no
       data. ``wb_beat_last`` marks the last item of a slot, after which
       trk advances the head and releases the buffer reference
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
       last active byte. The last request of a pass has ``streq_last``
   * - ``p1_*``
     - tlb to opq
     - one result per pass-1 request, in order: fault and cause, first
       element, the active byte range and the signature bit of the
       physical line
   * - ``sq_sig_*``
     - opq to tlb
     - per store queue entry: valid (pass 1 done, not completed), age and
       physical-line signature
   * - ``sp_*``
     - tlb to stb
     - valid/ready pass-2 lines in order: LIVE with the physical line,
       FAULT with its cause, END for no access, and ``sp_last``
   * - ``sth_*``
     - opq to stb
     - the oldest store and whether it is committed
   * - ``st_aw_*``, ``st_w_*``, ``st_b_*``
     - stb and axi
     - one store transaction: a line, two consecutive lines
       (``st_aw_two``) or one element (``st_aw_single``), its data beats in
       order, and its response with an error bit
   * - ``st_cpl_*``
     - stb to opq
     - valid/ready completion of the oldest store, with an AXI error or
       pass-2 fault (cause, vstart and tval are zero unless it traps). opq adds a pass-1 fault. The handshake is also
       ``st_done`` to trk, which marks every tracker in flight no-merge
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

A run never spans a page, and the elements of one slot lie in
non-decreasing beat order, so a beat error always falls after every element
written from earlier beats.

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

A tracker becomes no-merge when a flush, a fault cancellation or a store
completion is seen while it is in flight. A tracker allocated in the cycle
of such an event is also made no-merge.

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
is written on its own when the next item does not start in it.

.. list-table::
   :header-rows: 1

   * - slot format
     - modes
     - data bytes of an item
   * - byte map
     - unit-stride, fault-only-first, whole-register, mask
     - the active bytes of the beat, at group byte elem x EB - ``ofs`` plus
       their line offset
   * - element map
     - strided, indexed
     - EEW bytes from the offset of every valid entry that lies in the beat,
       entry i at group byte (elem + i) x EB

For an element map, ``dvl_ldal_gather`` takes each entry of the beat from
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
     - first active element with a byte in the beat
     - its first byte
   * - error beat, element map
     - ``elem`` plus the first entry of the beat whose offset is at or above
       ``wb_err_ofs``
     - offset of that entry

An element-map error item still writes the entries of its beat that come
before the fault entry. For a line read ``wb_err_ofs`` is the beat start, so
there are none, and for a single-element read they are elements that were
read before the failing one. Once an op has faulted, its later items are
drained without writes, the masked-off elements below k are filled when vma
= 1, and the tail is left alone.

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
   * - decode
     - segment of the first and last data element and of the faulting
       element. The segment of flat index i is i x R >> (VL_W + 3), with R
       = ceil(2^(VL_W + 3) / NF) from a constant table, which is exact for
       every i below 2^VL_W
   * - setup
     - flat offset of the first step, and whether the item ends inside a
       segment
   * - steps
     - for every field, one sub-item per eight complete segments, then one
       step that copies the fields of a trailing incomplete segment into the
       hold buffer. E1 selects the entries of a step, E2 gathers, packs and
       rotates them through the shared gather

The hold buffer keeps at most NF - 1 fields (56 bytes). Its fields are
written together with the rest of their segment when the item that completes
the segment arrives, so a segment whose later line faults writes nothing.
The segment frontier replaces the byte frontier, and masked-off segments and
the tail of each field group are filled per field under the same rules as
other ops. The fault point is the segment of the faulting element, and the
trap value is the address of that element. An item takes two cycles plus
one per step, for example 10 cycles for a 64-byte line of two fields at EEW
= 8 in the server build.
