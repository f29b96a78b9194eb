Interface
=========

Degu-VLSU is the vector load-store unit of an out-of-order RV64 vector unit.
It executes every RVV 1.0 memory instruction (unit-stride, strided, indexed
ordered and unordered, segment, whole-register, mask and fault-only-first)
as a micro-op sent by the issue logic. It reads index, mask and store-data
rows from the lane register files, translates virtual addresses with its own
TLB backed by a shared page-table walker, reads and writes memory through one
AXI4 master port, and writes load data back to the lanes.

Loads run speculatively. A load may read memory before it is committed and
ahead of older stores whose bytes it does not touch, and it completes as soon
as its data is in the lanes. Stores write nothing before commit and then
drain in program order, one write transaction at a time. Loads and stores
that meet a fault stop precisely at the faulting element, except for the two
store cases listed under `Known limits`_. Memory regions marked
non-idempotent in an attribute table on the APB port are accessed only after
commit, one element at a time and in program order.

The unit has one clock (``clk``) and one synchronous, active-high reset
(``rst``). The lanes, the walker and the memory run on the same clock and are
reset by the same reset. Lines are 64 bytes and pages are 4 KB.

Parameters
----------

Every size is a top-level parameter of ``dvl_top``.

.. list-table::
   :header-rows: 1

   * - parameter
     - meaning
     - default
   * - ``VLEN``
     - vector register length in bits
     - 1024
   * - ``NLANES``
     - 64-bit lanes
     - 8
   * - ``AXI_DATA_W``
     - AXI data width in bits
     - 512
   * - ``NTRK``
     - line reads in flight, equal to the number of read IDs
     - 64
   * - ``LQ_DEPTH``
     - load micro-ops held before they start
     - 8
   * - ``SQ_DEPTH``
     - store micro-ops held until completion
     - 8
   * - ``WBQ_DEPTH``
     - load micro-ops between start and completion
     - 8
   * - ``NRP``
     - replay slots and line data buffers
     - 128
   * - ``TLB_SETS``, ``TLB_WAYS``
     - sectored TLB entries, each holding four consecutive 4 KB pages
     - 16, 4
   * - ``TLB_SP``
     - fully associative superpage entries
     - 8
   * - ``NWALK``
     - walks outstanding
     - 2
   * - ``NADDR``
     - strided and indexed element addresses per cycle
     - 4
   * - ``NPARK``
     - park queue entries per TLB port
     - 8
   * - ``PA_W``
     - physical address bits
     - 48
   * - ``AGE_W``
     - age tag bits
     - 8
   * - ``PREG_W``
     - physical vector register number bits
     - 6
   * - ``SIG_W``
     - bits of the physical-line signature kept per store
     - 32

The port widths ``VL_W`` = log2(VLEN) + 1, ``ROW_W`` = max(1,
log2(VLEN / (64 x NLANES))), ``AXI_ID_W`` = log2(NTRK) and ``WALK_ID_W`` =
max(1, log2(NWALK)) are also parameters of ``dvl_top``. They are derived from
the ones above and must not be overridden. Elsewhere in this document VLENB =
VLEN / 8, ROWS = VLEN / (64 x NLANES), BEATS = 512 / AXI_DATA_W (the beats in
one line) and PB = AXI_DATA_W / 8 (the bytes in one beat).

A build is legal when all of the following hold:

* VLEN >= 64 x NLANES.
* NRP >= 2 x NTRK.
* 64 <= AXI_DATA_W <= 512.
* PA_W <= 56.
* VLEN, NLANES, AXI_DATA_W, NTRK, NRP, the queue depths, TLB_SETS, TLB_WAYS,
  TLB_SP, NWALK, NADDR, NPARK and SIG_W are powers of two.

The supported range is bounded by the CI extremes: VLEN from 128 to 2048,
NLANES from 1 to 8, NTRK from 4 to 64 and AXI_DATA_W from 64 to 512.

Builds
~~~~~~

Two builds ship (server and edge). CI also runs four extreme builds. Each
build is a parameter file ``rtl/dvl_<build>.f`` that includes the file list
``rtl/dvl_files.f``. Parameters not listed keep their defaults.

.. list-table::
   :header-rows: 1

   * - parameter
     - server
     - edge
     - x_small
     - x_large
     - x_wide
     - x_narrow
   * - ``VLEN``
     - 1024
     - 256
     - 128
     - 2048
     - 2048
     - 128
   * - ``NLANES``
     - 8
     - 2
     - 1
     - 8
     - 1
     - 2
   * - ``AXI_DATA_W``
     - 512
     - 128
     - 64
     - 512
     - 512
     - 64
   * - ``NTRK``
     - 64
     - 16
     - 4
     - 64
     - 4
     - 64
   * - ``LQ_DEPTH``
     - 8
     - 4
     - 2
     - 8
     - 4
     - 8
   * - ``SQ_DEPTH``
     - 8
     - 4
     - 2
     - 8
     - 4
     - 8
   * - ``WBQ_DEPTH``
     - 8
     - 8
     - 2
     - 8
     - 4
     - 8
   * - ``NRP``
     - 128
     - 32
     - 8
     - 128
     - 8
     - 128
   * - ``TLB_SETS`` x ``TLB_WAYS``
     - 16 x 4
     - 4 x 4
     - 2 x 2
     - 16 x 4
     - 4 x 2
     - 16 x 4
   * - ``TLB_SP``
     - 8
     - 4
     - 2
     - 8
     - 2
     - 8
   * - ``NWALK``
     - 2
     - 1
     - 1
     - 2
     - 1
     - 2
   * - ``NADDR``
     - 4
     - 1
     - 1
     - 4
     - 2
     - 4
   * - ``NPARK``
     - 8
     - 4
     - 2
     - 8
     - 4
     - 8
   * - ``PA_W``
     - 48
     - 48
     - 40
     - 56
     - 48
     - 48

Ports
-----

Valid/ready channels follow the AXI handshake rule. A transfer happens in a
cycle where valid and ready are both high, a valid never waits for its own
ready, and the payload holds while valid is high and ready is low. The only
exceptions are the withdrawals caused by a flush, which are stated with each
port. Inputs without a ready (commit, flush, lane read responses and walker
responses) are taken in the cycle they are valid. Multi-lane buses place lane
l at bits [w x l + w - 1 : w x l] for a per-lane width w.

Clock and reset
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - clock of the unit, the lanes, the walker and the AXI port
   * - ``rst``
     - in
     - 1
     - synchronous reset, active high (see `Reset`_)

Micro-op
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``s_uop_valid``
     - in
     - 1
     - a micro-op is presented
   * - ``s_uop_ready``
     - out
     - 1
     - the micro-op is accepted. It may depend on ``s_uop_store``, because
       loads and stores are queued separately
   * - ``s_uop_age``
     - in
     - AGE_W
     - age tag (see `Ages`_)
   * - ``s_uop_store``
     - in
     - 1
     - 1 for a store, 0 for a load
   * - ``s_uop_mop``
     - in
     - 2
     - mop field of the instruction
   * - ``s_uop_umop``
     - in
     - 5
     - lumop or sumop field (the rs2 field of unit-stride encodings), ignored
       when ``s_uop_mop`` is not 00
   * - ``s_uop_nf``
     - in
     - 3
     - nf field
   * - ``s_uop_width``
     - in
     - 3
     - width field
   * - ``s_uop_vm``
     - in
     - 1
     - vm bit (1 = unmasked)
   * - ``s_uop_vsew``
     - in
     - 3
     - vsew from vtype
   * - ``s_uop_vlmul``
     - in
     - 3
     - vlmul from vtype, fractional values allowed
   * - ``s_uop_vta``, ``s_uop_vma``
     - in
     - 1 each
     - tail and mask policy from vtype (1 = agnostic)
   * - ``s_uop_vl``
     - in
     - VL_W
     - vl
   * - ``s_uop_vstart``
     - in
     - VL_W
     - vstart
   * - ``s_uop_rs1``
     - in
     - 64
     - base address
   * - ``s_uop_rs2``
     - in
     - 64
     - byte stride of strided ops, ignored otherwise
   * - ``s_uop_vd``
     - in
     - PREG_W
     - base physical register of vd (vs3 for stores)
   * - ``s_uop_vs2``
     - in
     - PREG_W
     - base physical register of the index group, indexed ops only
   * - ``s_uop_v0``
     - in
     - PREG_W
     - physical register that holds v0, masked ops only

Memory micro-ops arrive in program order with respect to each other. Their
source registers (the index group, v0 and the store data group) hold their
values from acceptance until the op completes or is squashed. A micro-op is
decoded as described in `Micro-op decode`_.

Commit and flush
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``s_commit_valid``
     - in
     - 1
     - a commit age is presented
   * - ``s_commit_age``
     - in
     - AGE_W
     - every op not younger than this age is committed
   * - ``s_flush_valid``
     - in
     - 1
     - a flush age is presented
   * - ``s_flush_age``
     - in
     - AGE_W
     - every op younger than this age is squashed

Both may be valid in any cycle, including the same cycle. Their meaning is
given in `Commit, flush and completion`_.

Completion
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``m_cpl_valid``
     - out
     - 1
     - a completion is presented
   * - ``m_cpl_ready``
     - in
     - 1
     - the issue logic takes it
   * - ``m_cpl_age``
     - out
     - AGE_W
     - age of the completing op
   * - ``m_cpl_store``
     - out
     - 1
     - 1 for a store
   * - ``m_cpl_status``
     - out
     - 2
     - 0 OK, 1 TRAP, 2 TRIM
   * - ``m_cpl_cause``
     - out
     - 5
     - exception cause on TRAP, 0 otherwise
   * - ``m_cpl_vstart``
     - out
     - VL_W
     - faulting element (segment) on TRAP, 0 otherwise
   * - ``m_cpl_tval``
     - out
     - 64
     - faulting virtual address on TRAP, 0 otherwise
   * - ``m_cpl_vl``
     - out
     - VL_W
     - trimmed vl on TRIM, 0 otherwise

A completion presented in the cycle of a flush that squashes its op may be
withdrawn in that cycle or taken. If it is taken, the issue logic discards
it. From the next cycle on no completion of a squashed op is presented.

SFENCE.VMA
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``s_sfence_valid``
     - in
     - 1
     - an SFENCE.VMA is presented
   * - ``s_sfence_ready``
     - out
     - 1
     - the fence is accepted and takes effect in this cycle
   * - ``s_sfence_rs1_valid``
     - in
     - 1
     - rs1 is not x0
   * - ``s_sfence_vaddr``
     - in
     - 64
     - virtual address from rs1
   * - ``s_sfence_rs2_valid``
     - in
     - 1
     - rs2 is not x0
   * - ``s_sfence_asid``
     - in
     - 16
     - ASID from rs2

The issue logic presents an SFENCE.VMA once it has committed, which is after
every older op has completed and after every younger op has been flushed. Ops
younger than the fence are presented only after the fence has been accepted.
``s_sfence_ready`` may stay low for any number of cycles.

Translation control
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``csr_satp_mode``
     - in
     - 4
     - satp.MODE: 0 Bare, 8 Sv39, 9 Sv48
   * - ``csr_asid``
     - in
     - 16
     - satp.ASID
   * - ``csr_priv``
     - in
     - 2
     - effective privilege of data accesses: 0 U, 1 S, 3 M
   * - ``csr_sum``
     - in
     - 1
     - mstatus.SUM
   * - ``csr_mxr``
     - in
     - 1
     - mstatus.MXR
   * - ``idle``
     - out
     - 1
     - the unit holds no op, request, walk, AXI transaction or completion

``idle`` is high when nothing is held, including the leftovers of squashed ops
and translation prefetches. The ``csr_*`` inputs change only in cycles where
``idle`` is high and no micro-op is accepted, or while ``rst`` is asserted.
The value of ``idle`` while ``rst`` is asserted is not specified.

Lane read ports
~~~~~~~~~~~~~~~

Port A reads index and mask rows and port D reads store data rows. The two
ports are identical. The table shows port A (``m_lrda_*``), and port D uses
``m_lrdd_*``.

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``m_lrda_valid``
     - out
     - 1
     - a row read is requested
   * - ``m_lrda_ready``
     - in
     - 1
     - the lanes accept the request
   * - ``m_lrda_preg``
     - out
     - PREG_W
     - physical register
   * - ``m_lrda_row``
     - out
     - ROW_W
     - row (word index in every lane)
   * - ``m_lrda_rvalid``
     - in
     - 1
     - the response to the oldest request not yet answered
   * - ``m_lrda_rdata``
     - in
     - 64 x NLANES
     - the row, lane l at bits [64l + 63 : 64l]

A response comes one or more cycles after its request handshake, in request
order, and has no ready. The unit requests only what it can buffer. The unit
reads only rows of the op's own source registers, in any order and possibly
more than once, and may read them before commit and for ops that are later
squashed.

Lane write port
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``m_lwr_valid``
     - out
     - NLANES
     - lane l writes in this cycle
   * - ``m_lwr_ready``
     - in
     - 1
     - the lanes accept the write of every lane whose valid is high
   * - ``m_lwr_preg``
     - out
     - NLANES x PREG_W
     - physical register per lane
   * - ``m_lwr_row``
     - out
     - NLANES x ROW_W
     - row per lane
   * - ``m_lwr_data``
     - out
     - 64 x NLANES
     - data per lane
   * - ``m_lwr_be``
     - out
     - 8 x NLANES
     - byte enables per lane, bit b enables byte b of the lane word

The lanes whose valid is high are written in a cycle where ``m_lwr_ready`` is
high. While ready is low the valid lanes and their payload hold, except that
a flush may withdraw the write of a squashed op. Lane writes of an op that a
later flush squashes may have happened before the flush, because the
destination group belongs to that op alone and the renamer frees it. A write
presented in the flush cycle may still be taken. After the flush cycle no
lane write of a squashed op is presented.

Page-table walker port
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``m_ptw_req_valid``
     - out
     - 1
     - a walk is requested
   * - ``m_ptw_req_ready``
     - in
     - 1
     - the walker accepts it
   * - ``m_ptw_req_id``
     - out
     - WALK_ID_W
     - walk slot, from 0 to NWALK - 1
   * - ``m_ptw_req_vpn``
     - out
     - 36
     - VA[47:12]. Sv39 walks use bits 26:0
   * - ``m_ptw_rsp_valid``
     - in
     - 1
     - a walk response
   * - ``m_ptw_rsp_id``
     - in
     - WALK_ID_W
     - walk slot of the response
   * - ``m_ptw_rsp_status``
     - in
     - 2
     - 0 OK, 1 page fault, 2 access fault
   * - ``m_ptw_rsp_pte``
     - in
     - 64
     - leaf PTE when OK
   * - ``m_ptw_rsp_level``
     - in
     - 2
     - level of the leaf when OK: 0 4 KB, 1 2 MB, 2 1 GB, 3 512 GB

A slot has at most one request outstanding. The walker sends one response
per request, one or more cycles after the request handshake, and responses
of different slots may return in any order. The walker's behaviour is given
in `Translation`_.

AXI4 master
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1
     - write address handshake
   * - ``m_axi_awid``
     - out
     - AXI_ID_W
     - 0
   * - ``m_axi_awaddr``
     - out
     - PA_W
     - physical address
   * - ``m_axi_awlen``
     - out
     - 8
     - beats minus one
   * - ``m_axi_awsize``
     - out
     - 3
     - log2 of the bytes per beat
   * - ``m_axi_awburst``
     - out
     - 2
     - 01 (INCR)
   * - ``m_axi_awlock``
     - out
     - 1
     - 0
   * - ``m_axi_awcache``
     - out
     - 4
     - 0011 for line transactions, 0000 for non-idempotent elements
   * - ``m_axi_awprot``
     - out
     - 3
     - bit 0 set when ``csr_priv`` is S or M, bits 2:1 zero
   * - ``m_axi_awqos``
     - out
     - 4
     - 0
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1
     - write data handshake
   * - ``m_axi_wdata``
     - out
     - AXI_DATA_W
     - write data
   * - ``m_axi_wstrb``
     - out
     - AXI_DATA_W / 8
     - byte strobes
   * - ``m_axi_wlast``
     - out
     - 1
     - last beat of the burst
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1
     - write response handshake
   * - ``m_axi_bid``
     - in
     - AXI_ID_W
     - ignored (one write is outstanding)
   * - ``m_axi_bresp``
     - in
     - 2
     - write response
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1
     - read address handshake
   * - ``m_axi_arid``
     - out
     - AXI_ID_W
     - tracker index
   * - ``m_axi_araddr``
     - out
     - PA_W
     - physical address
   * - ``m_axi_arlen``
     - out
     - 8
     - beats minus one
   * - ``m_axi_arsize``
     - out
     - 3
     - log2 of the bytes per beat
   * - ``m_axi_arburst``
     - out
     - 2
     - 01 (INCR)
   * - ``m_axi_arlock``
     - out
     - 1
     - 0
   * - ``m_axi_arcache``
     - out
     - 4
     - 0011 for line reads, 0000 for non-idempotent elements
   * - ``m_axi_arprot``
     - out
     - 3
     - as ``m_axi_awprot``
   * - ``m_axi_arqos``
     - out
     - 4
     - 0
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1
     - read data handshake
   * - ``m_axi_rid``
     - in
     - AXI_ID_W
     - ID of the read
   * - ``m_axi_rdata``
     - in
     - AXI_DATA_W
     - read data
   * - ``m_axi_rresp``
     - in
     - 2
     - read response per beat
   * - ``m_axi_rlast``
     - in
     - 1
     - last beat of the burst

The port follows AXI4. Its transactions are given in `AXI behaviour`_.

APB
~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``s_apb_psel``
     - in
     - 1
     - select
   * - ``s_apb_penable``
     - in
     - 1
     - access phase
   * - ``s_apb_pwrite``
     - in
     - 1
     - 1 for a write
   * - ``s_apb_paddr``
     - in
     - 12
     - byte offset
   * - ``s_apb_pwdata``
     - in
     - 32
     - write data
   * - ``s_apb_prdata``
     - out
     - 32
     - read data, valid in the access phase
   * - ``s_apb_pready``
     - out
     - 1
     - high in every access phase outside reset (no wait states)
   * - ``s_apb_pslverr``
     - out
     - 1
     - always 0

A write takes effect at the end of its access phase. The registers are in
`Attribute table`_.

Register layout in the lanes
----------------------------

A vector register is split into 64-bit words. Word c of every register is
held by lane (c mod NLANES) at row (c div NLANES), so register byte b is byte
(b mod 8) of lane ((b div 8) mod NLANES) at row ((b div 8) div NLANES). A
register has ROWS rows. The layout does not depend on SEW, and a row read
returns the 8 x NLANES register bytes from row x 8 x NLANES upward with the
lowest byte at bits 7:0.

A register group occupies consecutive physical registers from its base and
does not wrap past register 2^PREG_W - 1. Element i of a group with element
width EEW (in bytes, EB = EEW / 8) occupies group bytes i x EB to i x EB +
EB - 1, in register base + (i x EB) div VLENB at byte (i x EB) mod VLENB.
Mask bit i is bit (i mod 8) of byte (i div 8) of the register named by
``s_uop_v0``.

In the server build a register is two rows of 64 bytes, and in the edge build
two rows of 16 bytes.

Micro-op decode
---------------

Encodings
~~~~~~~~~

The width field gives the memory element width, and vtype gives SEW and
LMUL. Both use the standard encodings.

.. list-table::
   :header-rows: 1

   * - field
     - encoding
   * - ``s_uop_width``
     - 000 8 bits, 101 16 bits, 110 32 bits, 111 64 bits
   * - ``s_uop_vsew``
     - 000 8 bits, 001 16 bits, 010 32 bits, 011 64 bits
   * - ``s_uop_vlmul``
     - 000 1, 001 2, 010 4, 011 8, 101 1/8, 110 1/4, 111 1/2
   * - ``s_uop_mop``
     - 00 unit-stride, 01 indexed unordered, 10 strided, 11 indexed ordered
   * - ``s_uop_umop``
     - 00000 unit-stride, 01000 whole register, 01011 mask, 10000
       fault-only-first (loads only)

NF = nf + 1 is the number of fields. An op with NF > 1 is a segment op,
except for whole-register ops, where NF is the number of registers.

Instructions
~~~~~~~~~~~~

In the table, EEW is the data element width, EMUL the data register group
multiplier, and evl the effective vector length. For indexed ops the index
element width is the width field and the index EMUL is (width / SEW) x LMUL.
The vm bit applies where the table says "masked by vm".

.. list-table::
   :header-rows: 1

   * - instructions
     - mop
     - umop
     - nf
     - EEW
     - EMUL
     - evl
     - mask and tail
   * - ``vle<E>.v``, ``vlseg<N>e<E>.v``, ``vse<E>.v``, ``vsseg<N>e<E>.v``
     - 00
     - 00000
     - N - 1
     - width
     - (EEW / SEW) x LMUL
     - vl
     - masked by vm, tail by vta
   * - ``vle<E>ff.v``, ``vlseg<N>e<E>ff.v``
     - 00
     - 10000
     - N - 1
     - width
     - (EEW / SEW) x LMUL
     - vl, trimmed by a fault above element 0
     - masked by vm, tail by vta
   * - ``vl<N>re<E>.v``
     - 00
     - 01000
     - N - 1 (N = 1, 2, 4, 8)
     - width
     - N registers
     - N x VLENB / EEW
     - unmasked, no tail
   * - ``vs<N>r.v``
     - 00
     - 01000
     - N - 1 (N = 1, 2, 4, 8)
     - 8
     - N registers
     - N x VLENB
     - unmasked, no tail
   * - ``vlm.v``, ``vsm.v``
     - 00
     - 01011
     - 0
     - 8
     - 1
     - ceil(vl / 8)
     - unmasked, load tail agnostic
   * - ``vlse<E>.v``, ``vlsseg<N>e<E>.v``, ``vsse<E>.v``, ``vssseg<N>e<E>.v``
     - 10
     - any
     - N - 1
     - width
     - (EEW / SEW) x LMUL
     - vl
     - masked by vm, tail by vta
   * - ``vluxei<E>.v``, ``vluxseg<N>ei<E>.v``, ``vsuxei<E>.v``,
       ``vsuxseg<N>ei<E>.v``
     - 01
     - any
     - N - 1
     - SEW
     - LMUL
     - vl
     - masked by vm, tail by vta
   * - ``vloxei<E>.v``, ``vloxseg<N>ei<E>.v``, ``vsoxei<E>.v``,
       ``vsoxseg<N>ei<E>.v``
     - 11
     - any
     - N - 1
     - SEW
     - LMUL
     - vl
     - masked by vm, tail by vta

Whole-register ops ignore vl, vtype's LMUL, SEW and policy bits, and vm.
Mask ops ignore vtype and vm and count vl in bits, so evl is a byte count.
Segment ops count vl, vstart and evl in segments, and mask bit s applies to
every field of segment s. vstart counts in the same unit as evl for every
class. Ordered and unordered indexed ops behave identically in this unit.

Register groups
~~~~~~~~~~~~~~~

A field group holds max(1, EMUL) registers. Field f of a segment op starts
at ``s_uop_vd`` + f x max(1, EMUL), so an op with NF fields uses NF x
max(1, EMUL) registers. A whole-register op uses N registers from
``s_uop_vd``, and a mask op uses one. The index group of an indexed op holds
max(1, index EMUL) registers from ``s_uop_vs2``.

Element addresses
~~~~~~~~~~~~~~~~~

With EB = EEW / 8, the virtual address of element i, or of field f of
segment s, is computed modulo 2^64 as follows.

.. list-table::
   :header-rows: 1

   * - class
     - address
   * - unit-stride, fault-only-first
     - rs1 + (s x NF + f) x EB
   * - whole-register
     - rs1 + i x EB
   * - mask
     - rs1 + i
   * - strided
     - rs1 + s x rs2 + f x EB, with rs2 signed
   * - indexed
     - rs1 + index[s] + f x EB, with index element s zero-extended

Element order is the order of the flat index s x NF + f (the element index
for ops that are not segment ops). Whenever this document says "element k"
of a segment op, k is a segment index.

Legal micro-ops
~~~~~~~~~~~~~~~

The issue logic traps reserved encodings before issue, so the unit assumes
every micro-op is legal. A legal micro-op has EEW and index EEW of at most
64, EMUL and index EMUL from 1/8 to 8, NF x max(1, EMUL) <= 8, vl no larger
than VLMAX, no fault-only-first store, and ``vlm.v``/``vsm.v`` with width
000. For whole-register ops NF is 1, 2, 4 or 8. A load's destination group
overlaps neither its index group nor v0 when it is masked.

Active elements
~~~~~~~~~~~~~~~

Element i is active when vstart <= i < evl and the op is unmasked or mask
bit i is 1. Elements below vstart are prestart, elements from vstart to evl
whose mask bit is 0 are masked off, and elements from evl to the end of the
destination group are the tail. Only active elements are accessed. An op with
vstart >= evl accesses and writes nothing, tail included, and completes OK.
This holds for whole-register and mask ops with their own evl, so a
``vs1r.v`` with vl = 0 stores a whole register, and a ``vl8re8.v`` with
vstart = 64 loads bytes 64 to 8 x VLENB - 1 of its group whatever vl is.

Destination contents
--------------------

The destination group of a load already holds the old value of vd wherever
the op leaves bytes unchanged. The issue logic guarantees this (its renamer
copies the old value into the new physical group or keeps the old one),
because the unit writes only the bytes it changes. A load writes these bytes:

* the bytes of every active element below the fault point k (below evl when
  there is no fault), with the data read from its own address,
* with vma = 1, all ones into every masked-off element below k,
* with vta = 1 and no fault, all ones into every tail element, up to the end
  of the last register of each field group, also when EMUL is fractional.

Every other byte of the group keeps its old value. The fault point is defined
in `Faults`_. A mask load is tail agnostic whatever vta is, so ``vlm.v``
writes all ones into bytes evl to VLENB - 1 of its register when it does not
fault. Each destination byte is written at most once per op, and the order of
lane writes within one op is free.

Apart from the cases under `Known limits`_, a store writes the bytes of its
active elements below the fault point and no others. Its inactive bytes are
never on the write channel with their strobe high.

Commit, flush and completion
----------------------------

Ages
~~~~

Ages are AGE_W bits and compared modulo 2^AGE_W. Age a is younger than age b
when (a - b) mod 2^AGE_W is from 1 to 2^(AGE_W-1) - 1. Ages increase in
program order and are shared with instructions that are not sent to the
unit, so they can have gaps. Every age in use (the ages of the ops the unit
holds, the micro-op presented, and the latest commit age) lies in a window
of fewer than 2^(AGE_W-1) consecutive ages. A flush age is used only in the
cycle it is presented, and lies in that window then. The ages of squashed
ops may be given to new ops from the cycle after the flush.

Commit
~~~~~~

A commit of age C commits every op not younger than C. The issue logic
presents C only when every op older than C has completed without a trap, and
it may commit an op before that op completes. Commit ages never move
backwards, and a commit may repeat an earlier age. The issue logic never
commits past a memory op it has not yet sent, so every op is uncommitted when
it is accepted. After reset no op is committed until a commit covers it.

A store is performed only after it is committed. A load to idempotent memory
may complete before commit. A load that touches a non-idempotent region
reads that region only after it is committed.

Flush
~~~~~

A flush of age F squashes every op younger than F. A flush never reaches a
committed op, so a commit and a flush presented in one cycle satisfy C not
younger than F. A squashed op never completes (apart from the flush cycle
case under `Completion`_), writes no lane register after the flush cycle
and never puts a store byte on the write channel. A pending micro-op younger than F is
withdrawn by the issue logic in the flush cycle and is not presented again.
After an op completes with TRAP, the issue logic flushes every op younger
than it, because a younger store could otherwise never be committed and the
unit would wait for it without end.
The unit may go on reading memory, lane rows and page tables for a squashed
op for a while after the flush, and ``idle`` stays low until that has ended.

Completion rules
~~~~~~~~~~~~~~~~

Every op that is not squashed completes exactly once. Loads complete in
program order among loads, and stores in program order among stores. The
order between a load completion and a store completion is free.

A load completes after every lane write of the op has been accepted. A store
completes after the B response of its last transaction. A store with no
transaction (no active element, vstart >= evl, or a fault on its first active
element) completes once it is committed and every older store has completed.

.. list-table::
   :header-rows: 1

   * - status
     - when
     - fields
   * - OK (0)
     - no fault
     - cause, vstart, tval and vl are 0
   * - TRAP (1)
     - a fault at element k, or a fault-only-first fault at element 0
     - cause, vstart = k and tval, with vl 0
   * - TRIM (2)
     - fault-only-first load with a fault at element k > 0
     - vl = k, with cause, vstart and tval 0

Mask and tail policy
--------------------

Undisturbed (vma = 0 or vta = 0) leaves the bytes of masked-off or tail
elements unwritten, and agnostic (vma = 1 or vta = 1) writes them with all
ones. Masked-off elements are never accessed and cannot fault. Prestart
elements are never accessed or written. Whole-register ops have no masked-off
or tail elements, and mask loads treat their tail as agnostic. Stores never
write inactive bytes whatever vma and vta are.

Faults
------

Causes
~~~~~~

.. list-table::
   :header-rows: 1

   * - class
     - condition
     - load cause
     - store cause
   * - misaligned
     - element address is not a multiple of EB
     - 4 load address misaligned
     - 6 store/AMO address misaligned
   * - translation page fault
     - non-canonical address, walker page fault, failed permission check,
       A clear, or D clear on a store
     - 13 load page fault
     - 15 store/AMO page fault
   * - translation access fault
     - walker access fault, PPN beyond PA_W, Bare or M-mode address beyond
       PA_W
     - 5 load access fault
     - 7 store/AMO access fault
   * - attribute access fault
     - the page is in a no-load (loads) or no-store (stores) region
     - 5 load access fault
     - 7 store/AMO access fault
   * - AXI error
     - SLVERR or DECERR on a read beat or a write response
     - 5 load access fault
     - 7 store/AMO access fault

The checks of one element are made in the order of the table. A prefetched
translation that faults is discarded and raises nothing (see `Translation`_).

Fault point
~~~~~~~~~~~

The fault point k of an op is the first active element in element order
that faults. For a segment op k is the segment index, and the faulting field
is the first faulting field of segment k in field order. Every active
element below k is accessed even when a fault at a higher element is seen
first, so the reported fault is always the one at the lowest element.

On a fault at k the op writes every active element below k (and the
masked-off ones with vma = 1), no element at or above k and no tail element,
then completes with TRAP, ``m_cpl_vstart`` = k, ``m_cpl_cause`` from the table
and ``m_cpl_tval`` = the virtual address of the first byte of the faulting
element (for a segment op, of the faulting field). The fields of segment k
are not written, also when some of them lie on a page that did not fault.

A fault-only-first load with k > 0 completes with TRIM and ``m_cpl_vl`` = k,
and writes the same bytes as a trap at k. With k = 0 it traps. k is the
element index itself, so a resumed fault-only-first load with vstart > 0
that faults on its first active element is trimmed to vl = k.

Load AXI errors
~~~~~~~~~~~~~~~

A read beat with RRESP SLVERR or DECERR faults every active element that has
a byte in that beat and was served by that read, and the first of them in
element order is the op's candidate for k. Beats of the same read without an
error are used normally. Whether two loads (or two requests of one load)
share one line read is free, so an error that the memory ties to an address
gives a defined outcome, while an error tied to one particular read faults
every load served by that read. RRESP EXOKAY is treated as OKAY.

Store faults
~~~~~~~~~~~~

Translation and attribute faults of a store are found before commit. A store
with a fault at k writes the elements below k, in order, and then traps.

A write response with BRESP SLVERR or DECERR stops the store. It completes
with TRAP, cause 7, ``m_cpl_vstart`` = the first active element (segment) of
the failing transaction, and ``m_cpl_tval`` = the virtual address of the first
byte that element (field) has in that transaction. For a contiguous burst
that is the element of its first active byte. Every earlier transaction has
been written and no later one is issued. The failing transaction may or
may not have changed memory (the testbench memory leaves it unchanged). Store
faults are therefore precise to the transaction, as listed under
`Known limits`_. An AXI error below k is reported instead of the fault at k.

If the page tables change without an SFENCE.VMA while a store is outstanding,
the store may fault at an element that translated before, and it then stops
there with that fault. A unit-stride, whole-register or mask store is
translated again once per page, so such a fault is taken at the first active
element of a page, before that page's burst.

Translation
-----------

Modes
~~~~~

With ``csr_priv`` = M or ``csr_satp_mode`` = Bare there is no translation.
The physical address is the virtual address, and an address at or above
2^PA_W gives an access fault. Otherwise the mode is Sv39 or Sv48 and every
active element is translated.

A virtual address is canonical in Sv39 when bits 63:39 equal bit 38, and in
Sv48 when bits 63:48 equal bit 47. A non-canonical address gives a page fault
without a walk.

Walker
~~~~~~

The unit sends the walker the VPN (VA[47:12]) and a walk slot. The walker
takes the root from satp itself and returns the leaf PTE and its level. It
reports a page fault for an invalid PTE (V = 0, or W = 1 with R = 0), a
non-leaf PTE at level 0 and a misaligned superpage, and an access fault when
a PTE read fails. The walker does not check R, W, X, U, A or D and never sets
A or D. Sv39 leaves are at levels 0 to 2 and Sv48 leaves at levels 0 to 3.

The physical page number of an access is the leaf's PPN (PTE bits 53:10)
with its low 9 x level bits replaced by the matching VPN bits. A PPN at or
above 2^(PA_W-12) gives an access fault. PTE bits 63:54 are ignored.

Permission checks
~~~~~~~~~~~~~~~~~

The unit checks each translated access against the leaf PTE. A failed check
is a page fault.

.. list-table::
   :header-rows: 1

   * - access
     - required
   * - load
     - R = 1, or X = 1 with MXR = 1
   * - store
     - W = 1 and D = 1
   * - any
     - A = 1
   * - from U mode
     - U = 1
   * - from S mode
     - U = 0, or U = 1 with SUM = 1

Speculative and prefetch walks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Walks may be requested for squashed ops and for elements above a fault.
When a contiguous op (unit-stride, fault-only-first, whole-register or mask)
first accesses a page, the unit may request a walk for the following page,
whether or not the op reaches it. A fault returned for such a prefetch is
discarded. An access that later needs that page faults only if its own
lookup faults. A miss to a page whose walk is outstanding waits for that walk
instead of requesting another.

TLB maintenance
~~~~~~~~~~~~~~~

Translations are tagged with the ASID and the G bit. An SFENCE.VMA takes
effect in the cycle it is accepted.

.. list-table::
   :header-rows: 1

   * - rs1 valid
     - rs2 valid
     - translations invalidated
   * - no
     - no
     - all
   * - yes
     - no
     - those of the page of ``s_sfence_vaddr``, in every address space
   * - no
     - yes
     - the non-global ones of ``s_sfence_asid``
   * - yes
     - yes
     - the non-global ones of ``s_sfence_asid`` for the page of
       ``s_sfence_vaddr``

A fence by address invalidates a superpage translation when the address lies
anywhere in the superpage. Every walk whose slot the unit has taken by the
cycle a fence is accepted is discarded on return, whether or not the walker
has taken its request yet, and the requests waiting on it walk again. Such a
request is presented before the fence, in the cycle after it at the latest,
or directly behind another such request. Its page may be walked again while
it is outstanding. As a result, every access of an op accepted after the
fence uses a translation from a walk requested after the fence, or one the
fence did not match.

A superpage that is not uniform over the attribute regions is kept as 4 KB
translations of the pages accessed. These are invalidated by every fence with
rs1 valid (subject to the ASID and G rules), whatever its address, because
they are not indexed by their superpage. This costs only walks.

A lookup that matches two translations (a superpage mapped over resident
4 KB translations) flushes the whole TLB and walks again. Until software
fences, an access to such a page may use the old or the new translation.
A write to the attribute table also flushes the TLB.

Translations are not flushed when the CSR inputs change. Software sends an
SFENCE.VMA after changing the mode or reusing an ASID for other page tables,
as the privileged architecture requires. The CSR inputs change only while
``idle`` is high, so no walk is outstanding across a change.

Attribute table
---------------

The attribute table holds NATTR = 8 regions of physical memory. A region
matches a physical address when it is enabled and (PA >> SIZE) = (BASE >>
SIZE), so a region is naturally aligned to its size. The bits of all matching
regions are ORed. Non-idempotent marks device memory (see `Non-idempotent
access`_). No-load and no-store give access faults for loads and stores.

Attributes are looked up when a translation is filled and kept with it, and
Bare and M-mode addresses are checked directly. A write to any register
flushes the TLB, so ops accepted after the write see the new attributes. Ops
outstanding during a write may see the old or the new attributes for each
access, so software changes the table while ``idle`` is high.

Register map
~~~~~~~~~~~~

Region n (0 to 7) occupies offsets 0x10 x n to 0x10 x n + 0xF. Accesses are
32-bit. Offsets that are not listed, including offsets that are not a
multiple of 4, read 0 and ignore writes. Every register resets to 0.

.. list-table::
   :header-rows: 1

   * - offset
     - register
     - bits
     - field
     - meaning
   * - 0x10 x n + 0x0
     - CTRL
     - 0
     - EN
     - region enabled
   * -
     -
     - 1
     - NI
     - non-idempotent
   * -
     -
     - 2
     - NOLOAD
     - loads fault with cause 5
   * -
     -
     - 3
     - NOSTORE
     - stores fault with cause 7
   * -
     -
     - 13:8
     - SIZE
     - log2 of the region size in bytes, 12 to 47
   * - 0x10 x n + 0x4
     - BASE_LO
     - 31:12
     - BASE[31:12]
     - physical base bits 31:12, bits 11:0 read 0
   * - 0x10 x n + 0x8
     - BASE_HI
     - 15:0
     - BASE[47:32]
     - physical base bits 47:32, bits 31:16 read 0
   * - 0x10 x n + 0xC
     - reserved
     -
     -
     - reads 0

Bits not named read 0 and ignore writes. SIZE reads back as written. A SIZE
below 12 acts as 12 and a SIZE above 47 acts as 47. BASE has no bits above
47, so an address at or above 2^48 matches no region.

AXI behaviour
-------------

Reads
~~~~~

A line read is one INCR burst of a whole line: ARADDR is the line address,
ARLEN = BEATS - 1 and ARSIZE = log2(PB). A non-idempotent element read is one
beat: ARADDR is the element's address, ARLEN = 0 and ARSIZE = log2(EB), and
the data is taken from the byte lanes of that address. ARID is the index of
the tracker that holds the read, from 0 to NTRK - 1, so up to NTRK reads are
outstanding and no two outstanding reads share an ID. A read is outstanding
from its AR handshake to its last R beat. No two outstanding reads are to the
same line.

Read data may return in any order across IDs and may interleave beats of
different IDs. Beats of one read arrive in address order. RREADY can be low
in any cycle, and the memory follows the handshake.

Reads of idempotent memory may be speculative. They may be issued before
commit, ahead of an earlier fault of the same op, for elements above a fault
or a trim point, and for a squashed op until its requests drain. Every line
read holds an active element of a load that was accepted. A read is never
issued for a page that faulted, for a non-idempotent region before commit,
or for a line that holds only prestart, masked-off or tail elements.

Writes
~~~~~~

A store transaction is one of four shapes.

.. list-table::
   :header-rows: 1

   * - shape
     - AWADDR
     - AWLEN
     - AWSIZE
   * - contiguous burst (unit-stride, whole-register and mask stores)
     - address of its first beat
     - beats - 1, at most 255
     - log2(PB)
   * - one line (strided, indexed and segment stores)
     - line address
     - BEATS - 1
     - log2(PB)
   * - two consecutive lines, for a segment that straddles a line boundary
     - first line address
     - 2 x BEATS - 1
     - log2(PB)
   * - one non-idempotent element
     - element address
     - 0
     - log2(EB)

AWID is 0 and AWBURST is INCR. AWCACHE is 0011, or 0000 for a non-idempotent
element. WSTRB is high exactly for the active bytes that the transaction
writes, so masked-off, prestart and tail bytes inside a burst have WSTRB low,
and a beat with no active byte inside a burst is still sent. No transaction
crosses a 4 KB boundary.

The active bytes of a unit-stride (NF = 1), whole-register or mask store go
out as contiguous bursts. A burst starts at the beat that holds the lowest
active byte not yet written and ends at the beat that holds the lowest of
these bytes:

* the last active byte of the store below its fault point,
* the last byte of the 4 KB page,
* the last byte below the next multiple of 256 x PB.

A page with no active byte gets no burst. The last limit cuts a page only
on a 64-bit port, where a page is 512 beats.

The elements of a strided, indexed or segment store are taken in element
order. A transaction starts at the next active element (segment) and takes
the line, or the two lines of a straddling segment, that hold it. Each
following active element (segment) joins the transaction when all its bytes
fall in those lines and none of them is already in the transaction. Otherwise
it starts the next transaction. Masked-off elements do not end a transaction.
A segment that straddles a page puts its bytes on the first page into the
open transaction when they fall in its lines and none of them is already in
it, and otherwise starts the next transaction with them. Its bytes on the
second page always start the next transaction. An indexed store with repeated
addresses (ordered or unordered) therefore writes every element, in element
order, and the last one wins. A non-idempotent element is always a
transaction of its own, also in a contiguous store.

One write transaction is outstanding at a time. The AW of the next
transaction is issued only after the B of the previous one has been taken
with OKAY. No W beat of a transaction is sent before the B of the previous
one. The W beats of a transaction do not wait for its AW handshake, so the
order between AW and the first W beat of one transaction is free, as AXI4
allows, and a slave may hold AWREADY low until it sees WVALID.

Response mapping
~~~~~~~~~~~~~~~~

OKAY and EXOKAY are success. SLVERR and DECERR are errors and give the faults
described under `Load AXI errors`_ and `Store faults`_. The remaining beats
of a read with an error beat are still taken.

Non-idempotent access
---------------------

An access to a region with NI set is non-idempotent. A non-idempotent load
element is read only after the op is committed and every earlier element of
the op has been written, one element per read, in element order. It never
shares a read with another element or op, and the op stops at the first
error. A non-idempotent store element is written as a transaction of its
own. Masked-off and prestart elements are never accessed. Because commit
requires every older op to have completed, non-idempotent accesses reach the
port in program order.

The device sees the following order for a load op with non-idempotent
elements:

* No element read of the op is issued before the op is committed and every
  element before it has been read (or translated, for an element that
  faults) and passed to the lane write stage. An element after a fault is
  never read.
* At most one non-idempotent element read is outstanding in the unit. The
  next one is issued after the last R beat of the previous one, in element
  order (for an indexed op, the order of the index register, also when two
  indices name one address).
* After a read returns SLVERR or DECERR, no further element of the op is
  read. The op traps at that element (or is trimmed there, for
  fault-only-first with k > 0), and the elements before it are written.
* Idempotent elements of the same op may still be read early, as a line,
  but never a line that holds a non-idempotent element.

Two elements of one indexed op that name the same address are read twice,
and each is written with the data of its own read.

Ordering
--------

The table gives the outcome wherever two requests meet on one address or one
resource. Where it says "free", the testbench accepts either order.

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - younger load, older store, common bytes
     - the load returns the store's data
   * - older load, younger store, common bytes
     - the load returns the data from before the store
   * - two stores, common bytes
     - program order, and element order within one op, so the last
       element wins
   * - two stores, any addresses
     - transactions reach the port in program order, one at a time
   * - two loads, common line
     - they may share one read or use two, and their lane writes are in
       program order
   * - younger load, and a read of the same line issued before an older
       store's write
     - the load takes no data from that read, but waits for the read to end
       and reads the line again
   * - read and write to one line outstanding together
     - possible only for a read of a squashed op, of a load that has
       already taken its bytes of that line, or of a load that shares no
       byte with the write. The memory may order them either way with the
       same outcome
   * - two reads of one line
     - never outstanding together. A second read is issued after the last
       beat of the first
   * - non-idempotent accesses
     - program order, loads only after commit, one element per access, none
       past a fault
   * - completions of a load and a store
     - free
   * - lane writes within one op
     - free, each byte at most once
   * - lane row reads
     - free
   * - walk requests
     - free. A miss joins an outstanding walk of the same page, and a page
       may be walked again while a walk discarded by a fence is outstanding
   * - SFENCE.VMA and a walk of a matching page
     - the walk's result is discarded and the page walked again
   * - attribute table write and outstanding ops
     - old or new attributes for each access, and ops accepted after the
       write see the new ones
   * - completion and flush in one cycle
     - the completion of a squashed op may be taken and is discarded

Because only one write transaction is outstanding and the next AW waits for
the B of the one before, a store op costs at least one write round trip. A
unit-stride, whole-register or mask store within one page is one burst, so
an LMUL = 8 unit-stride store of the server build (1 KB, 16 beats) takes
about 16 beats plus the round trip. Strided, indexed and segment stores
drain at one transaction (one line, or two for a segment that straddles a
line) per write round trip, whatever the port width. The rule is what makes
a store fault precise to the transaction, and no store throughput is
specified.

A load does not start until every older store has been translated once
(pass 1). Two checks then decide whether it waits for an older store that has
not completed. A unit-stride, fault-only-first, whole-register or mask load
waits while its virtual byte range overlaps the store's range, which spans
the lowest to the highest active byte below the store's fault point. Strided
and indexed loads have no range and skip this check. Every line request of
every load is also compared with each such store's record of its physical
bytes: for each of the first two 4 KB pages the store touches, the range from
its lowest to its highest byte there, narrowed by a hashed set of all its
lines. A line request whose bytes meet that range on a line of the set is
held until the store completes. A store within two pages, which every
unit-stride, whole-register, mask and unit-stride segment store is,
therefore holds no load line request whose bytes lie outside its range, even
in a line it writes. A strided or indexed store can hold a request that meets its
range between the bytes it writes, and one that touches three or more pages
can hold any line that hits its hashed set. Such a hold costs time and does
not change the outcome in the table.

Reset
-----

``rst`` is synchronous and active high and may last any number of cycles from
one. Because it acts at the clock edge, the outputs in the cycle before the
first edge that samples it high are those the unit had before, except that
``s_uop_ready``, ``s_sfence_ready`` and ``s_apb_pready`` are low in every
cycle in which ``rst`` is high. From the cycle after that edge until the edge
that samples it low, every ready output is low, every valid output is low,
and inputs are ignored. Reset clears every queue, tracker, buffer, walk slot
and TLB entry, and the attribute table.

There is one clock domain and one reset. The walker, the lanes and the memory
are reset with the unit, so any walk, lane read or AXI transaction
outstanding at reset is abandoned by both sides and no response to it
arrives afterwards. A walk response for a slot with no request outstanding
is ignored (and flagged by an assertion in simulation).

In the first cycle in which ``rst`` is low, before an edge has sampled it,
``s_uop_ready`` and ``s_sfence_ready`` are high and an APB transfer completes
without wait states, so a micro-op, fence or APB transfer presented then is
taken. Every other ready and valid output stays low in that cycle.

Performance
-----------

The targets below are measured with the AXI memory at a fixed latency of 60
cycles from the AR handshake to the first R beat, with no backpressure on any
channel or lane port.

.. list-table::
   :header-rows: 1

   * - case
     - target
   * - unit-stride loads, LMUL = 8, aligned or misaligned base, including a
       TLB miss on every new 4 KB page with a 40-cycle walk
     - at least 90% of the port (R beats per cycle) in the server and edge
       builds
   * - ``vluxei32.v`` gathers, SEW = 32, random indices over 1 MiB, all TLB
       hits
     - 0.8 elements per cycle (server), 0.2 (edge)
   * - the same gathers with one element in 16 missing the TLB behind a
       40-cycle walk
     - at least 75% of the all-hit target

Rates are taken between the first and the last R beat of a stream of at
least 64 ops.

Segment loads have no target. Their write-back places one field of up to
eight segments per cycle and spends a few cycles more on every read beat, so
a unit-stride segment load runs below the port rate.

Known limits
------------

Store faults from AXI errors are precise to the transaction. The reported
vstart is the first active element of the failing transaction, the elements
of that transaction may or may not have been written, and no later
transaction is issued. The largest transaction of each class of store is:

.. list-table::
   :header-rows: 1

   * - store
     - largest transaction
   * - unit-stride, whole-register, mask
     - the op's bytes in one 4 KB page, at most 256 beats (at most eight
       registers, so 1 KB in the server build and 256 bytes in the edge
       build)
   * - strided, indexed, segment
     - one line, or two lines for a segment that straddles a line boundary
   * - non-idempotent
     - one element

So up to a whole contiguous store's bytes at or above vstart may have
changed when it traps, and the resume writes them again. Only a
non-idempotent store meets the rule that an AXI error on element k leaves
every element above k unwritten.

A store segment that straddles a 4 KB page is written as two transactions.
An AXI error on the second part is reported with vstart at that segment after
its first part has been written, so bytes of segment vstart can be in memory
when the trap is taken. Translation faults on either page are found before
commit and are precise.

vstart counts segments, so an AXI error on field f of a non-idempotent
segment store, whose fields are written one element per transaction, is
reported with vstart at that segment after its fields below f have reached
the device, and the resume writes them again. A non-idempotent segment load
that stops at field f reads its fields below f again when it is resumed.
RVV leaves the accesses performed inside a faulting segment to the
implementation.
