Bandsaw-TLB interface
=====================

Bandsaw-TLB translates virtual addresses for a cluster of RV64 harts with the
hypervisor extension. Each hart has two translation ports, one for its
instruction TLB and one for its data TLB, a context port that shadows its
address-translation CSRs, and a fence port for SFENCE.VMA, HFENCE and the
Svinval instructions. Misses are walked in four slices, each with its own AXI5
manager and PMA/PMP check port. An APB4 port holds the broadcast enables, the
address-space register and the performance counters.

This document specifies everything you can see at those ports and registers.
The translation rules follow "The RISC-V Instruction Set Manual, Volume II:
Privileged Architecture", cited below by section title. Where that manual
leaves a choice to the implementation, the choice made here is stated.

The block has one clock (``clk``) and one active-low reset (``rst_n``). Every
port is synchronous to ``clk``. Signals are sampled on the rising edge, and a
transfer takes place in a cycle in which both valid and ready are high.

Parameters
----------

Every size is a parameter of ``bsw_top``. The full configuration is the one
the targets refer to. The formal configuration, built as ``bsw_top_formal``
with the same ports, is used by the proofs, and the tests mostly run a reduced
one.

.. list-table::
   :header-rows: 1
   :widths: 20 12 12 56

   * - Parameter
     - Full
     - Formal
     - Meaning
   * - ``NUM_HARTS``
     - 8
     - 1
     - Harts, at most 8. The block has ``NUM_L1 = 2 * NUM_HARTS``
       translation ports.
   * - ``NUM_SLICES``
     - 4
     - 2
     - L2 slices (a power of two, at most 8), each with one AXI5 manager and
       one PMA/PMP check port
   * - ``NUM_WALK``
     - 4
     - 1
     - Walk engines per slice
   * - ``ITLB_ENTRIES``, ``DTLB_ENTRIES``
     - 32, 48
     - 4, 4
     - Entries of each instruction and data L1
   * - ``L2_ROWS``, ``L2_WAYS``, ``L2_CAM``
     - 64, 8, 64
     - 16, 2, 2
     - Rows per bank (two banks, a power of two of at least 16), ways (a
       power of two of at least 2), and the superpage array of each slice
   * - ``MSHR_ENTRIES``
     - 16
     - 2
     - Misses in flight per slice, at most 16
   * - ``PWC_ENTRIES``
     - 32
     - 2
     - Entries of each walk cache

Elaboration stops for a ``NUM_HARTS`` outside 1 to 8, a ``NUM_SLICES`` other
than 1, 2, 4 or 8, or an ``MSHR_ENTRIES`` outside 1 to 16. The tool then
reports a missing module whose name states the rule, for example
``bsw_top_num_slices_must_be_1_2_4_or_8``.

Conventions
-----------

A port group that is repeated is a set of flattened vectors. Element ``i`` of
a signal of width ``W`` is bits ``[i*W +: W]``. Translation port ``i`` belongs
to hart ``i / 2``. Even ports (``2h``) are the instruction TLBs and odd ports
(``2h + 1``) the data TLBs. Both are the same design and accept every access
type, so you can send any request to either.

Every valid/ready interface follows the AXI rules. Once valid is asserted, the
sender holds valid and every payload signal stable until the transfer. A
sender never waits for ready before it asserts valid. A receiver may assert
ready before valid and may lower it again without a transfer. The block obeys
these rules on every output interface and relies on them on every input
interface.

Translation port
----------------

A request carries a virtual address and the state of the hart that decides how
it is translated. The response carries the physical address or the exception
that the hart must take.

.. list-table:: Translation request (per port)
   :header-rows: 1
   :widths: 22 8 8 62

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``treq_valid``, ``treq_ready``
     - in, out
     - 1
     - Handshake
   * - ``treq_id``
     - in
     - 4
     - Request ID, returned with the response
   * - ``treq_va``
     - in
     - 64
     - Virtual address. For a G-stage-only translation it is the guest
       physical address.
   * - ``treq_priv``
     - in
     - 2
     - Effective privilege: U 0, S 1, M 3. For HLV, HLVX and HSV it is
       ``hstatus.SPVP``. Value 2 must not be used.
   * - ``treq_acc``
     - in
     - 2
     - Access type: read 0, write 1 (store and AMO), execute 2. Value 3 must
       not be used.
   * - ``treq_virt``
     - in
     - 1
     - Effective V. It is 1 for HLV, HLVX and HSV.
   * - ``treq_sum``, ``treq_mxr``
     - in
     - 1 each
     - ``mstatus.SUM`` and ``mstatus.MXR``
   * - ``treq_vsum``, ``treq_vmxr``
     - in
     - 1 each
     - ``vsstatus.SUM`` and ``vsstatus.MXR``
   * - ``treq_hlv``
     - in
     - 1
     - The access is an HLV or HSV instruction
   * - ``treq_hlvx``
     - in
     - 1
     - The access is an HLVX instruction. ``treq_hlv`` is also set and
       ``treq_acc`` is read.

.. list-table:: Translation response (per port)
   :header-rows: 1
   :widths: 22 8 8 62

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``trsp_valid``, ``trsp_ready``
     - out, in
     - 1
     - Handshake
   * - ``trsp_id``
     - out
     - 4
     - ID of the request answered
   * - ``trsp_pa``
     - out
     - 56
     - Physical address, page offset included. Valid when ``trsp_fault`` is 0.
   * - ``trsp_pbmt``
     - out
     - 2
     - Page-based memory type: PMA 0, NC 1, IO 2. Valid when ``trsp_fault``
       is 0.
   * - ``trsp_fault``
     - out
     - 1
     - The request raises the exception in ``trsp_cause``
   * - ``trsp_cause``
     - out
     - 5
     - Exception code as written to ``mcause`` (see `Faults`_). Valid when
       ``trsp_fault`` is 1.
   * - ``trsp_gpa``
     - out
     - 50
     - Faulting guest physical address, a byte address. Valid for the
       guest-page-fault causes only.
   * - ``trsp_implicit``
     - out
     - 1
     - The guest-page fault was raised by the G-stage translation of an
       implicit VS-stage page-table access. Valid for the guest-page-fault
       causes only.
   * - ``trsp_implicit_write``
     - out
     - 1
     - That implicit access was a write (an A/D update). Valid when
       ``trsp_implicit`` is valid and set.

The fields marked valid under a condition are undefined otherwise, and your
checker must ignore them.

Request IDs and ordering
~~~~~~~~~~~~~~~~~~~~~~~~

You must not reuse a request ID on a port until its response has been taken,
so a port has at most 16 requests outstanding. Every accepted request is
answered exactly once on the same port. Responses of one port can come back
in any order, because a hit can pass a miss and misses complete out of order.
There is no ordering between ports.

Throughput and latency
~~~~~~~~~~~~~~~~~~~~~~

A port accepts one request per cycle. A request accepted in cycle *t* that hits
in its L1, or that needs no table walk (Bare translation and the address checks
of `Address checks without a walk`_), is presented with ``trsp_valid`` high in
cycle *t* + 2 if the port's earlier responses have been taken. Hits keep
flowing while up to four misses of the port are outstanding.

``treq_ready`` can be low in these cases only:

* during reset and in the first cycle after it;
* in the cycle after a context write to the port's hart;
* while a fifth miss waits for one of the four miss slots;
* while a fill or a fence waits for or uses the L1's compare port;
* while the response path is full because ``trsp_ready`` is held low.

``trsp_valid`` and the response fields are held until ``trsp_ready`` is high.
You can hold ``trsp_ready`` low for any number of cycles without losing a
response, but the fence latency targets assume that no presented response
waits more than 16 cycles (see `Answer bound and targets`_). You must not make
``trsp_ready`` depend on ``fence_done``, because a fence's done can wait for a
presented response to be taken.

Each slice starts at most one lookup per cycle. A walk result installed in
the 4 KiB and NAPOT banks takes one cycle of its slice and leaves the cycle
two later idle, a superpage result takes one cycle, and so does the probe of
a by-address fence. After two walk results in a row, a waiting miss gets the
next free cycle.

Every translation that a walk returns is kept in the slice. Take a request R
whose translation was walked and answered with a ``trsp`` transfer in cycle
*a*. A later request to the same 4 KiB page, or for a 64 KiB NAPOT page to
any page of its range, under the same context and SPACE, that is accepted at
any L1 port in cycle *a* + 24 or later and misses in its L1, is answered
without a page-table read. The exceptions are these:

* A fence that covers the translation is accepted after R's acceptance and
  before the later request, or was accepted before R and was not yet done.
* More than 8 fences are accepted between R's acceptance and cycle *a* + 24,
  counting those accepted earlier and not yet done, and one of them that is
  not among the last 8 has the translation's V, for V=1 its VMID or all
  VMIDs, and no ASID or, unless the translation is global, an ASID, where
  the VMID and the ASID are compared by their 4-bit hashes. Any fence form
  counts here, by-address forms included. More than 128 such fences are an
  exception whatever their forms. R can also join a miss whose walk ended
  before R was accepted, and the fences are then counted from the end of that
  walk.
* A fence accepted after R's acceptance removed the entry without covering
  it. Every rs1 = x0 form and every HFENCE.GVMA clears the 4 KiB and NAPOT
  entries of its V whose VMID for V=1 (unless the fence is for all VMIDs)
  and ASID (when the fence names one and the entry is not global) have the
  same 4-bit hashes as the fence's. A by-address fence with V 1 also clears,
  by the same hashes, every entry that is smaller than its VS-stage leaf,
  whatever its address.
* A later walk result of the slice replaced the entry, as the victim of its
  row or as an overlapping translation, or a NAPOT install removed it (see
  below).
* The access needs an A/D update, or a G-stage permission, that the
  translation does not grant.

A NAPOT install removes every 4 KiB translation of its range that a lookup
could match together with it. It can also remove 4 KiB translations that do
not overlap it: those of its own V, and for V=1 of its 4-bit VMID hash,
held in the same 16 rows, whose 6-bit hash of tag, SPACE, mode and VMID
equals its own and whose 4-bit ASID hash matches, or either of them is
global. The hashes are given under Arrays in "L2 TLB, MSHR and slice fence
sequencing". A reference model must accept the page-table reads and the L2
miss counts that follow such a removal.

Context port
------------

Each hart has one context port. It writes the shadow copies of ``satp``,
``vsatp``, ``hgatp`` and the A/D and PBMT enables of ``menvcfg`` and
``henvcfg`` into both L1s of the hart. The core writes the value that the CSR
holds after its own WARL rules have been applied.

.. list-table:: Context port (per hart)
   :header-rows: 1
   :widths: 22 8 8 62

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``ctx_valid``, ``ctx_ready``
     - in, out
     - 1
     - Handshake
   * - ``ctx_sel``
     - in
     - 3
     - CSR written: ``satp`` 0, ``vsatp`` 1, ``hgatp`` 2, ``menvcfg`` 3,
       ``henvcfg`` 4. Values 5 to 7 must not be used.
   * - ``ctx_data``
     - in
     - 64
     - The CSR value in its architectural layout

The fields used are MODE (bits 63:60), ASID (59:44) and PPN (43:0) of ``satp``
and ``vsatp``, MODE (63:60), VMID (57:44) and PPN (43:0) of ``hgatp``, and
ADUE (bit 61) and PBMTE (bit 62) of ``menvcfg`` and ``henvcfg``. Every other
bit is ignored. MODE is Bare 0, Sv39 or Sv39x4 8, and Sv48 or Sv48x4 9. Other
MODE values must not be written. The two low bits of the ``hgatp`` PPN are
treated as zero, because the G-stage root table is 16 KiB aligned.

The VS-stage enables are the AND of the ``henvcfg`` bit and the ``menvcfg``
bit, as the architecture makes the ``henvcfg`` bit read as zero while the
``menvcfg`` bit is clear.

``ctx_ready`` is high in every cycle from the second cycle after reset (see
`Reset`_). A write accepted in cycle *t* takes effect for requests accepted
from cycle *t* + 2. A request accepted in cycle *t* itself is translated under
the old context, and neither L1 of the hart accepts a request in cycle
*t* + 1.

Every request keeps the context of its acceptance cycle, except a request that
a fence makes the block retry (see `Where requests meet`_). Entries made under
one context never serve a request under another one. They are tagged with the
stage modes, ASID and VMID, so a change of mode, ASID or VMID needs no fence.
A change of the page-table root under the same ASID or VMID does need one, as
the architecture requires.

The ADUE bits are read from the shadow when a hit is checked and from the
request when a walk runs. A change of PBMTE applies to translations made after
the change. An entry made before it can still be used until a fence covers it.

Fence port
----------

Each hart presents every address-translation fence that it executes on its
fence port. The block places the fences of all harts in one global order,
applies each to every TLB, walk cache and walk in its scope, and pulses
``fence_done`` on the issuing hart's port when that is complete.

.. list-table:: Fence port (per hart)
   :header-rows: 1
   :widths: 22 8 8 62

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``fence_valid``, ``fence_ready``
     - in, out
     - 1
     - Handshake
   * - ``fence_type``
     - in
     - 3
     - Instruction (table below)
   * - ``fence_rs1``, ``fence_rs2``
     - in
     - 64 each
     - Values of the rs1 and rs2 registers
   * - ``fence_rs1_x0``, ``fence_rs2_x0``
     - in
     - 1 each
     - The operand register is ``x0``. The value is then ignored.
   * - ``fence_virt``
     - in
     - 1
     - V of the issuing hart. Used only by SFENCE.VMA and SINVAL.VMA.
   * - ``fence_vmid``
     - in
     - 14
     - ``hgatp.VMID`` of the issuing hart. Used by the forms that act on the
       current virtual machine.
   * - ``fence_done``
     - out
     - 1
     - One-cycle pulse for each accepted fence, at most one per cycle

.. list-table:: Fence types
   :header-rows: 1
   :widths: 10 30 60

   * - Code
     - Instruction
     - Operands
   * - 0
     - SFENCE.VMA
     - rs1 virtual address, rs2 ASID (bits 15:0)
   * - 1
     - HFENCE.VVMA
     - rs1 guest virtual address, rs2 guest ASID (bits 15:0)
   * - 2
     - HFENCE.GVMA
     - rs1 guest physical address shifted right by 2, rs2 VMID (bits 13:0)
   * - 3
     - SINVAL.VMA
     - as SFENCE.VMA
   * - 4
     - HINVAL.VVMA
     - as HFENCE.VVMA
   * - 5
     - HINVAL.GVMA
     - as HFENCE.GVMA
   * - 6
     - SFENCE.W.INVAL
     - none
   * - 7
     - SFENCE.INVAL.IR
     - none

Each hart's fences wait in a queue of four until they enter the broadcast
pipeline, which holds up to four fences of all harts that have not been
acknowledged everywhere. ``fence_done`` pulses once for every accepted fence,
in acceptance order for each hart. The order of done pulses of different harts
is free.

``fence_ready`` comes from a flop, so it reflects conditions of the previous
cycle. It is low in reset and in the first cycle after it, and otherwise is
low while any of the following holds:

* the hart's queue is full,
* the starvation guard is closed (see `Starvation guard`_), from the cycle
  after it closes,
* an A/D update waits for its turn (unless a fence presented when the last
  turn ended is still owed its acceptance) or is being issued, or an
  AtomicCompare was outstanding in the previous cycle (see `A/D updates and
  fences`_),
* the aged hold is raised (see `Sequence-number limit`_).

Before you present a fence, every store that the hart made to a page table
must be visible at the AXI ports. This is the memory-ordering part of the
fence, which the core performs. The block does not order the hart's own
memory accesses. Requests that must observe the fence must not be presented
until its done.

The scope and coverage of each form, and what done guarantees, are given in
`Fences`_.

Sequence-number limit
~~~~~~~~~~~~~~~~~~~~~

Every miss carries the number of fences its L1 had applied when the request
was accepted, or when the L1 last sent it again, and every fill and walk
result carries the count at which its data is known to be current. These
numbers are ``BSW_SEQ_W`` (25) bits wide and are compared modulo 2\ :sup:`25`,
which is exact only while fewer than 2\ :sup:`24` (16,777,216) fences separate
the two. The block keeps every compared distance at most
``BSW_AGE_LIMIT + 13`` (8,388,621).

The width is chosen so that normal traffic never ages an entry. A slice
starts at most one fence in three cycles, so a number falls ``BSW_AGE_LIMIT``
(2\ :sup:`23`) fences behind no sooner than 25,165,824 cycles after it was
taken. The answer bound of the full configuration (see `Answer bound`_) is
11,538,148 cycles with ``Lr`` = ``La`` = 120, ``Lp`` = 6 (the slowest PMA/PMP
answer of the top-level testbench), ``D`` = 128, ``S`` = 16 and ``C`` = 0.
Aging therefore takes more than twice the answer bound, which leaves room for
a larger attempt constant. With 24 bits the limit would be reached after
12,582,912 cycles, less than 10% above the bound. Every figure of this section
is derived from ``BSW_AGE_LIMIT``, and the bound checkers derive theirs in the
same way.

Every place where a miss, a fill or a walk result can wait for a time that
depends on other traffic compares the number it holds with its own unit's
fence count. An entry whose number is ``BSW_AGE_LIMIT`` (8,388,608) or more
fences behind that count is aged. The aged report and the aged hold remain as
the backstop for memory that stalls far longer than the targets allow. While
any entry anywhere is aged, the block raises its aged hold, one register in
the shootdown unit, and neither broadcasts nor accepts fences.

.. list-table:: Places that report aged entries
   :header-rows: 1
   :widths: 44 28 28

   * - Place
     - Number
     - Compared with
   * - L1 miss slots from acceptance until the answer, replay entries and
       the miss register
     - The miss's number
     - The L1's applied count
   * - L1 fill buffers
     - The fill's number
     - The L1's applied count
   * - Network: misses presented by an L1, skid registers, slice buffers
     - The miss's number
     - The last number broadcast
   * - Network fill buffers
     - The fill's number
     - The last number broadcast
   * - Slice intake buffer and park buffer
     - The miss's number
     - The slice's finished count
   * - Head of the L2 response queue, and its output register
     - The result's number
     - The slice's finished count
   * - MSHR result being answered and its answer register
     - The result's number
     - The slice's finished count
   * - Walk engines
     - The walk's number
     - The slice's finished count
   * - Walk unit output register
     - The result's number
     - The slice's finished count

A number ahead of the count (a miss stamped with a fence its slice has not
finished, or a RETRY naming a fence its L1 has not applied) is never aged.
Because a slot reports until its request is answered, no request stays
outstanding across more than ``BSW_AGE_LIMIT + 6`` (8,388,614) fences, wherever
its miss waits.
A walk engine takes the number of every fence that finishes without covering
its walk, up to and including the cycle in which its result is loaded into
the walk unit's output register. The register shows the result to the MSHR
from the next cycle and holds it unchanged until the MSHR takes it, so only a
result in that register can fall behind. The places that do not report are
pipeline registers that hold a number for at most four cycles after a
reporting place, and the L2 fill queue. The MSHR's fill register is such a
pipeline register, because it holds a walk result only in the cycle after
the MSHR takes it. A walk result keeps the number it had when it was first
presented to the slice's MSHR through the fill register and the fill queue,
and reaches the L2 pipeline at most 18 cycles after the MSHR takes it.

The worst case follows from three facts. A unit's count is never more than
four fences behind the last number broadcast, because at most four fences
are broadcast and not done. The aged flag of a place reaches the hold two
cycles after the entry becomes aged, so at most two more fences are
broadcast. An entry that waits in a reporting place is therefore at most
``BSW_AGE_LIMIT + 4 + 2`` (8,388,614) fences behind the last number broadcast.
The network's flag takes four cycles, but the network compares with the
number broadcast rather than with a count that trails it, so its entries stay
within ``BSW_AGE_LIMIT + 4`` of the last number broadcast.
At most one fence is broadcast per cycle, so an entry that leaves a reporting
place not yet aged and crosses up to four cycles of pipeline registers is at
most ``BSW_AGE_LIMIT - 1 + 4 + 4`` (8,388,615) behind when it is compared. A
walk result waits in its walk engine and then in the output register, both
reporting places, until the MSHR takes it, so it is then at most
``BSW_AGE_LIMIT + 6`` behind the slice's finished count.
One more fence can have started when it is taken, and a slice starts at most
one fence in three cycles, so at most six more start in the 18 cycles to the
L2 pipeline. A fill is therefore at most ``BSW_AGE_LIMIT + 6 + 1 + 6``
(8,388,621) behind the slice's started count when it is compared.

The bound checkers assert at the arrival of every fill at an L1, on every
valid entry of every reporting place, and on the answers behind the head of
the L2 response queue, that a number is less than
``BSW_AGE_LIMIT + BSW_AGE_LIMIT / 2`` (12,582,912) fences behind the count it
meets and at most eight fences ahead of it. Since a count moves by one
fence at a time, a number that wrapped would have to pass through that window
first.

While the hold is raised, ``fence_ready`` is low on every hart and the fences
already broadcast complete normally. The hold drops once no entry is aged.
No aged entry needs a new fence to leave its place: a miss waits only for a
slot, a lookup slot of its slice, an MSHR entry, a park slot, a walk, its
answer or the network, a fill
in the network waits only for other fills, a RETRY
and a miss ahead of its slice wait only for fences already broadcast, an L1 fill buffer
waits only for the L1's fence queue to empty and the core to take a
response, and A/D update turns start while the hold is raised (see `A/D
updates and fences`_). The starvation guard closes the fence ports only, so
it cannot keep an aged entry in place either.

Accepted fences wait in their queues while the hold is raised, so the fence
latency targets of `Answer bound and targets`_ do not hold while it is
raised. The done of a fence accepted before or during the hold comes later
by up to the time the hold stays raised, and if an A/D update turn started
under the hold, by the time until that turn has ended and its
AtomicCompares have completed, each within ``La`` of its ``awvalid`` (see
`A/D updates and fences`_). The time the hold stays raised is bounded by the
answer bound of the aged request, because the hold drops when the request
leaves its place. The hold is raised only when an entry waits for the time of
``BSW_AGE_LIMIT`` fences, for example a request whose walk waits for memory, or that waits in
the replay register behind four long walks, while another hart issues a
stream of fences. The fence-latency check of the top-level checker does not
count the cycles in which the hold is raised or an AtomicCompare is
outstanding at any AXI port, nor those in which a core has held a presented
response for more than 16 cycles (see `Targets`_). The wait
of a fence and of a request after the hold are given in `Fence wait and
recovery`_.

AXI5 manager
------------

Each slice has one AXI5 manager with a 64-bit data bus and 56-bit addresses.
It reads page-table entries and, when hardware A/D update is on, updates them
with AtomicCompare. It never issues any other write.

Every miss is walked by its home slice, so the PTE reads, AtomicCompares and
PMA/PMP checks of its walk appear on that slice's ports, and the miss counts
in that slice's L2_HITS or L2_MISSES. The home slice is the XOR fold of bits
49 to 21 of ``treq_va``, taken in groups of log2(``NUM_SLICES``) bits from bit
21 up, with the top group padded with zeros. With one slice every miss goes
to slice 0.

.. list-table:: AXI5 manager signals (per slice)
   :header-rows: 1
   :widths: 14 86

   * - Channel
     - Signals (width)
   * - AR
     - ``m_axi_arvalid``, ``m_axi_arready``, ``m_axi_arid`` (3),
       ``m_axi_araddr`` (56), ``m_axi_arlen`` (8), ``m_axi_arsize`` (3),
       ``m_axi_arburst`` (2), ``m_axi_arlock``, ``m_axi_arcache`` (4),
       ``m_axi_arprot`` (3)
   * - R
     - ``m_axi_rvalid``, ``m_axi_rready``, ``m_axi_rid`` (3), ``m_axi_rdata``
       (64), ``m_axi_rresp`` (2), ``m_axi_rlast``
   * - AW
     - ``m_axi_awvalid``, ``m_axi_awready``, ``m_axi_awid`` (3),
       ``m_axi_awaddr`` (56), ``m_axi_awlen`` (8), ``m_axi_awsize`` (3),
       ``m_axi_awburst`` (2), ``m_axi_awlock``, ``m_axi_awcache`` (4),
       ``m_axi_awprot`` (3), ``m_axi_awatop`` (6)
   * - W
     - ``m_axi_wvalid``, ``m_axi_wready``, ``m_axi_wdata`` (64),
       ``m_axi_wstrb`` (8), ``m_axi_wlast``
   * - B
     - ``m_axi_bvalid``, ``m_axi_bready``, ``m_axi_bid`` (3), ``m_axi_bresp``
       (2)

IDs and outstanding transactions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The manager holds up to eight transactions outstanding, one for each ID. An ID
is used again only after every response of its transaction has returned: the
R beat of a read, and both the B response and the R beat of an
AtomicCompare. No two outstanding transactions share an ID, which also meets
the AXI rule that an atomic transaction's ID is unique among the outstanding
reads and writes. Responses of different IDs can return in any order. The
manager can issue a read on every cycle while IDs are free, except while the
result of a finished AtomicCompare whose B response came last waits to be
passed to its walk.

``m_axi_rready`` and ``m_axi_bready`` are low in reset and in the first cycle
after it, and high in every later cycle. R and B are never backpressured.

When a fence abandons a walk, its accesses that have not been issued are
dropped, and its issued accesses are orphaned. An orphaned read or
AtomicCompare completes normally on the bus. Its responses are taken and
dropped, and its ID stays in use until the last of them has returned. An
access counts as issued from the cycle in which its ``arvalid`` or
``awvalid`` is first high.

Page-table reads
~~~~~~~~~~~~~~~~

Every PTE read is one 8-byte beat at the PTE's physical address.

.. list-table:: AR fields of a PTE read
   :header-rows: 1
   :widths: 20 20 60

   * - Field
     - Value
     - Note
   * - ``arid``
     - 0 to 7
     - A free ID
   * - ``araddr``
     - PTE address
     - 8-byte aligned
   * - ``arlen``, ``arsize``, ``arburst``
     - 0, 3, INCR (1)
     - One 8-byte beat
   * - ``arlock``
     - 0
     - Normal access
   * - ``arcache``
     - ``4'b0010``
     - Normal, non-cacheable, non-bufferable
   * - ``arprot``
     - ``3'b011``
     - Privileged, non-secure, data

The R beat has ``rlast`` set. ``rresp`` OKAY returns the PTE in ``rdata``.
SLVERR or DECERR makes the walk raise an access fault.

AtomicCompare
~~~~~~~~~~~~~

A hardware A/D update writes the whole PTE with one AtomicCompare whose
compare value is the PTE as the walk read it and whose swap value is the same
PTE with A set, and D set for a write. Bits that are already set stay set.
The compare value and the swap value together form 16 bytes of outbound data,
and "AMBA AXI Protocol Specification", section "Atomic transactions", places
them in the 16-byte aligned window that contains the PTE. The compare value
occupies the half that ``awaddr`` addresses and the swap value occupies the
other half. On a 64-bit bus this is a burst of two beats, and the compare
value is always sent in the first beat.

.. list-table:: AW and W of an AtomicCompare of the PTE at address *A*
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Value
   * - ``awid``
     - A free ID
   * - ``awaddr``
     - *A*, 8-byte aligned
   * - ``awlen``, ``awsize``
     - 1, 3 (two 8-byte beats, 16 bytes of outbound data)
   * - ``awburst``
     - INCR (1) when *A* bit 3 is 0, so beat 0 is at *A* and beat 1 at
       *A* + 8. WRAP (2) when *A* bit 3 is 1, so beat 0 is at *A* and beat 1
       wraps to *A* - 8.
   * - ``awlock``, ``awcache``, ``awprot``
     - 0, ``4'b0010``, ``3'b011``
   * - ``awatop``
     - ``6'b110001`` (AtomicCompare)
   * - W beat 0
     - ``wdata`` compare value, ``wstrb`` ``8'hFF``, ``wlast`` 0
   * - W beat 1
     - ``wdata`` swap value, ``wstrb`` ``8'hFF``, ``wlast`` 1

The first W beat is presented in the cycle in which ``awvalid`` is first high,
never earlier. AW and W each hold their valid and payload until taken, and
your subordinate can take them in either order. The manager presents one
AtomicCompare at a time, so the next ``awvalid`` comes only after both W beats
of the previous one have been taken.

The subordinate returns one B response and one R beat (``rlast`` set), both
with the AtomicCompare's ID, in either order or in the same cycle. The R beat
carries the original value of the PTE. The update succeeded if every response
is OKAY and the returned value equals the compare value. A SLVERR or DECERR on
either response makes the walk raise an access fault. A returned value that
differs from the compare value means the PTE changed after the walk read it.
The walk then starts again from its root and the swap is not retried.

A read and an AtomicCompare of one PTE, made by different walks, can be
outstanding together. Their order at the subordinate is free, and the read
returns the value from before or after the update.

An AtomicCompare is held back while a fence waits (see `A/D updates and
fences`_). A held AtomicCompare does not delay the reads of other walks.

PMA/PMP check port
------------------

Each slice checks every implicit memory access of its walks against the PMAs
and PMPs before it issues the access on AXI. The checker peer belongs to the
system. It applies the rules for a supervisor-mode access of 8 bytes, as
"Physical Memory Protection" and "Physical Memory Attributes" describe for
implicit page-table accesses.

.. list-table:: PMA/PMP check port (per slice)
   :header-rows: 1
   :widths: 22 8 8 62

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``pmp_req_valid``, ``pmp_req_ready``
     - out, in
     - 1
     - Request handshake
   * - ``pmp_req_pa``
     - out
     - 56
     - Physical address of the PTE
   * - ``pmp_req_write``
     - out
     - 1
     - 0 for a PTE read, 1 for an AtomicCompare, which needs read and write
       permission and atomic support
   * - ``pmp_rsp_valid``
     - in
     - 1
     - Response, one per request, in request order. There is no ready, and
       the block takes a response in every cycle.
   * - ``pmp_rsp_deny``
     - in
     - 1
     - The access is denied and raises an access fault

Requests are sent in the order in which the walks made their accesses, one per
cycle at most. A response comes at the earliest in the cycle after its
request's transfer and can take any number of cycles after that. The block
issues the AXI access only after an allowed response. A denied access is never
issued. An access whose walk is abandoned can still be checked and then not
be issued, so an allowed check need not be followed by an access. The block
does not check the final physical address of a translation, which the core
checks with its own PMP.

APB4 registers
--------------

The registers sit on one APB4 completer port with a 12-bit byte address and
32-bit data.

.. list-table:: APB4 port
   :header-rows: 1
   :widths: 30 8 8 54

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``s_apb_paddr``
     - in
     - 12
     - Byte address
   * - ``s_apb_pwdata``, ``s_apb_pstrb``
     - in
     - 32, 4
     - Write data and byte strobes
   * - ``s_apb_pprot``
     - in
     - 3
     - Ignored. Every register is open to every access.
   * - ``s_apb_prdata``, ``s_apb_pready``, ``s_apb_pslverr``
     - out
     - 32, 1, 1
     - Read data, ready and error

Every access completes without wait states. The one exception is an access
phase that starts in the first cycle after reset without a setup phase seen by
the block, which gets one wait state. A write updates only the bytes whose
strobe is set, except a write to an event counter or SHOOT_MAX (see below). An
address that is not in the map, or is not a multiple of 4, reads as 0 and
completes with ``pslverr`` high, and a write to it has no effect. A write to a
read-only register is ignored without an error.

.. list-table:: Register map
   :header-rows: 1
   :widths: 16 18 8 16 42

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - ``0x000``
     - ID
     - RO
     - ``0x42530100``
     - Identification value
   * - ``0x004``
     - CONFIG
     - RO
     - per build
     - Bits 7:0 harts, 15:8 slices, 23:16 walk engines per slice, 31:24 zero
   * - ``0x008``
     - BCAST_EN
     - RW
     - 0
     - Bit *h* set makes every fence of hart *h* broadcast to all L1s. Bits
       above the hart count read as 0.
   * - ``0x00C``
     - SPACE
     - RW
     - *h* in field *h*
     - Address space of hart *h* in bits 3\ *h* + 2 to 3\ *h*. Bits above the
       last field read as 0.
   * - ``0x100 + 0x20*s + 0x00``
     - L2_HITS
     - RW
     - 0
     - Misses of slice *s* answered from its L2
   * - ``0x100 + 0x20*s + 0x04``
     - L2_MISSES
     - RW
     - 0
     - Misses of slice *s* that missed its L2
   * - ``0x100 + 0x20*s + 0x08``
     - WALK_READS
     - RW
     - 0
     - PTE reads issued on the AXI port of slice *s*, orphaned ones included
   * - ``0x100 + 0x20*s + 0x0C``
     - SHOOT_LAST
     - RO
     - 0
     - Cycles from acceptance to acknowledgment of the last fence that
       slice *s* acknowledged (bits 15:0)
   * - ``0x100 + 0x20*s + 0x10``
     - SHOOT_MAX
     - RW
     - 0
     - Largest value SHOOT_LAST has taken since reset or the last write
       (bits 15:0)
   * - ``0x100 + 0x20*s + 0x14``
     - AC_ISSUED
     - RW
     - 0
     - AtomicCompares issued on the AXI port of slice *s*
   * - ``0x100 + 0x20*s + 0x18``
     - AC_LOST
     - RW
     - 0
     - AtomicCompares of slice *s* whose returned value differed from the
       compare value, so that the walk started again

Offset ``0x1C`` of a slice, and the pages of slices that the build does not
have, are not in the map. The C register header is
``sw/bsw_regs.h``.

The five event counters are 32 bits and wrap. A write of any value clears a
counter whatever its strobes, ``pstrb`` 0 included. A counter sees each event
one cycle after it happens (for WALK_READS and AC_ISSUED, one cycle after the
AR or AW transfer), so a clearing write drops the events up to two cycles
before its access phase and keeps every later one. An event in the cycle
before the access phase leaves the counter at 1, and an event in the cycle of
the access phase is added in the cycle after it. Each miss
message that a slice accepts from an L1 counts once, in L2_HITS or in
L2_MISSES, including a resent miss. A write to SHOOT_MAX clears it in the same
way, and a latency sampled in the same cycle becomes its new value. The
latency fields hold the low 16 bits of the cycle count.

A write to BCAST_EN or SPACE takes effect in the cycle after its access phase.
A fence accepted in the cycle of the access phase uses the old broadcast
enable. An L1 takes the SPACE value one cycle before it presents a miss to
the network, so a miss that it first presents in the cycle after the access
phase still carries the old space.

Translation rules
-----------------

The block implements the address translation of "Supervisor-Level ISA"
(sections "Sv39: Page-Based 39-bit Virtual-Memory System", "Sv48: Page-Based
48-bit Virtual-Memory System" and "Virtual Address Translation Process"), of
"Hypervisor Extension" (section "Two-Stage Address Translation"), and of the
extensions Svnapot, Svpbmt, Svadu and Svinval, each in its own chapter. Svade
behaviour applies whenever the ADUE bit of a stage is clear. This section
gives the choices the block makes and the rules a checker needs most often.

Choice of translation
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Request
     - Translation
   * - ``treq_priv`` M
     - Bare, whatever ``treq_virt`` is
   * - V 0, ``satp`` Bare
     - Bare
   * - V 0, ``satp`` Sv39 or Sv48
     - Single stage under ``satp`` and ``menvcfg``
   * - V 1, ``vsatp`` and ``hgatp`` Bare
     - Bare
   * - V 1, ``vsatp`` Sv39 or Sv48, ``hgatp`` Bare
     - VS-stage only. The guest physical address is the physical address.
   * - V 1, ``vsatp`` Bare, ``hgatp`` Sv39x4 or Sv48x4
     - G-stage only. ``treq_va`` is the guest physical address.
   * - V 1, both stages on
     - Nested two-stage translation

HLV, HLVX and HSV arrive with ``treq_virt`` 1 and the privilege of
``hstatus.SPVP``, so they follow the V 1 rows under the hart's ``vsatp`` and
``hgatp``, with the VS-stage ADUE and PBMTE enables, although the hart runs
with V 0. The core resolves ``mstatus.MPRV`` before it presents a request.

Address checks without a walk
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These checks are made at the L1 and are answered with the hit latency.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Translation
     - Check and result
   * - Bare
     - ``trsp_pa`` is ``treq_va[55:0]`` with PBMT PMA. If ``treq_va[63:56]``
       is not zero, the response is an access fault.
   * - Sv39, Sv48 (single or VS stage)
     - Bits 63 to 39 (Sv39) or 63 to 48 (Sv48) of ``treq_va`` must all equal
       the highest translated bit, or the response is a page fault.
   * - G-stage only, Sv39x4 or Sv48x4
     - Bits 63 to 41 (Sv39x4) or 63 to 50 (Sv48x4) of the guest physical
       address must be zero, or the response is a guest-page fault with
       ``trsp_gpa`` = ``treq_va[49:0]`` and ``trsp_implicit`` 0.

Page sizes
~~~~~~~~~~

The block supports every leaf level of Sv39 and Sv48 and their x4 forms:
4 KiB, 2 MiB, 1 GiB and, for Sv48 and Sv48x4, 512 GiB. A leaf at level 0 with
N set is a 64 KiB NAPOT page as described in "Svnapot Extension for NAPOT
Translation Contiguity". It is the only NAPOT size supported. A translation
through both stages has the page size of the smaller of its two leaves.

PTE rules
~~~~~~~~~

A walk raises a page fault (a guest-page fault for a G-stage PTE) at the first
PTE that breaks one of these rules:

* V is 0, or W is 1 while R is 0;
* a reserved bit (bits 60 to 54) is set;
* PBMT is 3, or PBMT is not 0 while the stage's PBMTE is clear;
* N is set on a leaf above level 0, or on a level 0 leaf whose PPN bits 3:0
  are not ``4'b1000``;
* a non-leaf PTE has N, PBMT, D, A or U set (these are reserved for future
  standard use in a non-leaf PTE);
* a leaf above level 0 has a PPN that is not aligned to its page size
  (a misaligned superpage);
* a non-leaf PTE at level 0;
* for a nested translation, a VS-stage PTE gives a guest physical address
  (of the next table or of the final page) wider than the G-stage mode
  allows, 41 bits for Sv39x4 and 50 bits for Sv48x4. This is a guest-page
  fault, reported as an implicit access with the PTE's address for a table
  address and as the final access for a leaf. For a leaf the width is
  checked when the G-stage translates the final address, which comes after
  the leaf's A/D update;
* the permission check below fails;
* A is 0, or D is 0 for a write, and the stage's ADUE is clear (Svade).

The G bit of a G-stage PTE is ignored. Only a single-stage or VS-stage G bit
makes a translation global.

When the stage's ADUE is set, a leaf that passes the permission check but has
A clear, or D clear for a write, is updated with an AtomicCompare (see
`AtomicCompare`_). A VS-stage leaf follows ``henvcfg.ADUE``, and a
single-stage or G-stage leaf follows ``menvcfg.ADUE``. The permission check
always comes first, so a failing access never updates the PTE. A write access
sets A and D together. A non-leaf PTE is never updated, and a walk that a
fence abandons makes no further update.

In a nested walk the G-stage leaves of the implicit accesses follow the same
rule. The G-stage leaf that maps a VS-stage table page needs A for the read of
the PTE and gets it before the read. When the VS-stage leaf needs an update,
its guest physical address is translated again as a U-mode write, so the
G-stage leaf of its page must have W set and gets A and D before the VS-stage
leaf is updated. The G-stage leaf of one table page can therefore be updated
twice in one walk, once for A and once for D. The VS-stage leaf's update, with
the G-stage write check of its PTE address, comes before the G-stage
translation of the final guest physical address, so if both would fault, the
fault of the update is reported. The final G-stage leaf needs A, and D for a
write.

A compare that loses makes the walk start again at the roots of ``satp`` or
``vsatp`` and ``hgatp``. The restarted walk reads every level from memory,
without the walk caches, and judges every PTE again.

Permissions
~~~~~~~~~~~

The rules of "Memory Privilege in sstatus Register" apply at the single stage
and at the VS-stage:

* a U-mode access needs U set;
* an S-mode access to a page with U set is allowed only for reads and writes,
  and only when SUM is set (``mstatus.SUM`` at the single stage,
  ``vsstatus.SUM`` at the VS-stage);
* a read needs R, or X with MXR set. At the single stage MXR is
  ``mstatus.MXR``. At the VS-stage it is ``vsstatus.MXR`` OR ``mstatus.MXR``;
* a write needs W, and an execute access needs X.

At the G-stage every access, including the implicit accesses to VS-stage page
tables, is checked as a U-mode access, so a G-stage leaf needs U set. An
explicit read needs R, or X with ``mstatus.MXR`` set. The implicit read of a
VS-stage PTE needs R, and MXR does not apply to it, because MXR makes
execute-only pages readable by explicit loads only ("Hypervisor Extension",
section "Two-Stage Address Translation"). The implicit write of a VS-stage
A/D update needs W. HLVX needs X instead of R at both stages, and MXR has no
effect on it. In every other respect HLVX is a read, so SUM applies to it and
its faults use the read codes.

Memory type
~~~~~~~~~~~

``trsp_pbmt`` is the PBMT of the leaf for a translation through one stage. For
a nested translation it is the VS-stage leaf's PBMT if that is not 0, and the
G-stage leaf's PBMT otherwise, as "Svpbmt Extension for Page-Based Memory
Types" describes for two-stage translation. Bare translation gives PMA.

Faults
~~~~~~

The exception code depends on the original access type of the request. HLVX
is a read, and a store or AMO is a write.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Exception
     - Execute
     - Read
     - Write
   * - Access fault
     - 1
     - 5
     - 7
   * - Page fault
     - 12
     - 13
     - 15
   * - Guest-page fault
     - 20
     - 21
     - 23

A page fault comes from the single stage or the VS-stage. A guest-page fault
comes from the G-stage, including the G-stage translation of an implicit
VS-stage PTE access. An access fault comes from a denied PMA/PMP check or an
AXI error response on any PTE access or AtomicCompare, at either stage, and
from a Bare address above 56 bits. A lost compare raises no exception. Faults are never cached, so a request that faulted is walked
again the next time.

For a guest-page fault ``trsp_gpa`` holds the guest physical address whose
G-stage translation failed:

* for the final translation, the guest physical address of the access, page
  offset included;
* for an implicit VS-stage PTE access, the guest physical address of that PTE,
  with ``trsp_implicit`` set and ``trsp_implicit_write`` set if the access was
  the write of a VS-stage A/D update.

``trsp_gpa`` holds bits 49 to 0 of the address. A wider address, which only a
VS-stage PTE can produce, is reported with its upper bits dropped. The core
writes ``htval`` or ``mtval2`` with ``trsp_gpa`` shifted right by 2,
and chooses the ``htinst`` pseudoinstruction from the two implicit flags as
"Transformed Instruction or Pseudoinstruction for mtinst or htinst" describes.

Fences
------

Forms and coverage
~~~~~~~~~~~~~~~~~~

A fence covers a translation if the architecture requires the fence to remove
it. Every Svinval form has the coverage of the matching fence. SFENCE.VMA and
SINVAL.VMA with ``fence_virt`` 1 act as HFENCE.VVMA and HINVAL.VVMA for the
VMID in ``fence_vmid``, as "Hypervisor Memory-Management Fence Instructions"
requires.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Form
     - Translations covered
   * - SFENCE.VMA, V 0, rs1 x0, rs2 x0
     - Every V 0 translation
   * - SFENCE.VMA, V 0, rs1 x0, rs2 ASID
     - V 0 translations of that ASID, except global ones
   * - SFENCE.VMA, V 0, rs1 VA, rs2 x0
     - V 0 translations of every ASID whose page contains VA, global ones
       included
   * - SFENCE.VMA, V 0, rs1 VA, rs2 ASID
     - V 0 translations of that ASID whose page contains VA, except global ones
   * - HFENCE.VVMA, or SFENCE.VMA with V 1
     - The same four forms applied to the V 1 translations of the VMID in
       ``fence_vmid``, with guest virtual addresses and guest ASIDs
   * - HFENCE.GVMA, rs1 x0, rs2 x0
     - Every V 1 translation of every VMID
   * - HFENCE.GVMA, rs1 x0, rs2 VMID
     - Every V 1 translation of that VMID
   * - HFENCE.GVMA, rs1 GPA, rs2 x0 or VMID
     - V 1 translations of every VMID, or of that VMID, that use a G-stage
       leaf whose page contains the GPA, including the G-stage leaves of
       implicit VS-stage PTE accesses
   * - SFENCE.W.INVAL, SFENCE.INVAL.IR
     - Nothing

A translation "whose page contains VA" is judged with the page size of the
single-stage or VS-stage leaf, so a fence of any address in a superpage or in
a 64 KiB NAPOT range covers the whole page. HFENCE.VVMA, and SFENCE.VMA with V
1, cover no G-stage-only translation, because such a translation reads no
VS-stage PTE. Only HFENCE.GVMA covers it, although the block may also remove
it on the other forms. A by-address fence covers a change of the leaf PTE of
that address only. A change of a non-leaf PTE needs a fence with rs1 x0, as
the architecture states. For a response that faults, the PTE at which the walk
stopped counts as its leaf.

The block can remove more than a fence covers. HFENCE.GVMA with an address
removes every V 1 TLB entry of its VMID, because a combined two-stage entry
does not keep its guest physical address. It also removes the G-stage
walk-cache entries of that address and every VS-stage walk-cache entry of its
VMID, and it abandons, with a retry, every walk of its VMID that started from
a VS-stage walk-cache entry, because such a walk may hold a table pointer read
through the old guest physical mapping. A global
translation matches every ASID but only its own VMID, so a guest's global
entry never serves another virtual machine.

The block compares ``fence_rs1`` bits 49 to 12 for a virtual address and the
guest physical address bits 49 to 12 for HFENCE.GVMA. A by-address
SFENCE.VMA or HFENCE.VVMA whose rs1 is not a valid virtual address under the
current mode can leave every entry in place, as the architecture allows.

Scope
~~~~~

Every slice applies every fence to its L2, walk caches and walks. The L1s
apply it as follows.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - BCAST_EN bit of the issuing hart at acceptance
     - L1s that apply the fence
   * - 0
     - The issuing hart's two L1s
   * - 1
     - Every L1 of the cluster

An L1 outside the scope keeps its entries, as another hart's TLB does when
software has not sent it an IPI. SFENCE.W.INVAL and SFENCE.INVAL.IR remove
nothing, and their done pulses in order behind every earlier fence of the
same hart. You can therefore present a run of SINVAL forms without waiting and
wait only for the done of the SFENCE.INVAL.IR that ends it.

What done guarantees
~~~~~~~~~~~~~~~~~~~~

Take a fence *F* accepted in cycle *a* with its done in cycle *d*, and an L1
in its scope. For every translation that *F* covers, every response that the
L1 transfers after cycle *d* (``trsp_valid`` and ``trsp_ready`` both high) is
computed from PTE values that were current in memory at some time at or after
cycle *a*. Because every store made before *F* was visible by cycle *a*, no
response after done uses a PTE value that such a store replaced. This holds
for requests accepted before *d* as well as after. A response transferred
before *d* can use any value that was current after the previous covering
fence.

A reference model checks this by versioning every PTE write. A response of an
L1 is legal if each PTE it depends on matches a version that was current at
some time between the acceptance of the last covering fence in that L1's
scope whose done came before the response's transfer, and that transfer.

Done also guarantees that every fence with an earlier place in the global
order has been applied by every L1 and slice. It does not order the done
pulses of different harts.

Where requests meet
-------------------

This section gives the outcome wherever two operations meet on one address or
resource, or states that the order is free.

Context write and request
   A request accepted in the cycle of a context write uses the old context.
   Neither L1 of the hart accepts a request in the next cycle, and requests
   from the cycle after that use the new context. Requests accepted earlier
   keep their own context, except after a retry.

Fence and a miss, walk or fill of a covered translation
   The block may answer the request from before or after the fence until
   done, and only from after the fence once done has pulsed (see `What done
   guarantees`_). Internally, a walk that a fence covers is abandoned, makes
   no further memory access, and its requests are retried. A fill that might
   predate the fence only answers its request and is not installed, or is
   dropped and retried if done may already have pulsed. A walk result that
   waits in the walk unit's output register to be taken by the MSHR counts
   as such a fill. A fence that finishes while it waits neither abandons nor
   restamps it, and the result keeps the number it had when it was loaded
   (see `Sequence-number limit`_). A fence of its context stops later misses
   from joining it (see Two misses to one page). None of this is visible at
   the ports except in the latency and in the context used.

Request retried by a fence
   A retried miss is sent again with the hart's context current at the retry,
   because the old root may already have been freed. Its privilege, access
   type, SUM, MXR and HLV bits stay those of the request. The response
   therefore reflects a context that was in force for the hart at some time
   between the request's acceptance and its response. If you change the
   context while misses are outstanding, a checker must accept any of those
   contexts. One fence makes the block retry a request at most once. A
   request is therefore retried at most ``BSW_RETRY_LIMIT`` (4) times before
   the starvation guard closes the fence ports, plus once for each fence
   accepted and not yet done at that moment (see `Answer bound and
   targets`_).

Fences from several harts
   Fences presented on several ports in one cycle are all accepted if each
   port has room. Their place in the global order is chosen by round-robin
   arbitration and is free. Every L1 and slice applies fences in the global
   order. Each hart's done pulses follow its own acceptance order, and the
   relative order of different harts' done pulses is free.

Fence and a presented response
   No L1 acknowledges a fence while a response computed before the fence's
   invalidation at that L1 is presented or in its pipeline. This holds for
   every L1, in the fence's scope or not, so the done of a local fence also
   waits until the other harts' cores take such responses.

Two misses to one page
   Misses from any L1s to the same 4 KiB page under the same context and
   address space are joined and walked once. Each request is checked against
   its own access type and privilege. A request whose access the result does
   not satisfy, such as a write that needs D set, starts its own walk. Which
   request is answered first is free. A walk whose result waits to be taken
   in its slice stops taking misses once a fence of its V, for V=1 its VMID,
   and its ASID when the fence names one finishes at that slice, in any form
   and whatever its address. A miss whose number includes that fence walks
   again and gets a translation read after the fence.

AtomicCompare against a concurrent store
   The AXI subordinate makes the compare and swap atomic. If another agent
   stored to the PTE after the walk read it, the compare fails, nothing is
   written, and the walk starts again from its root and reads the new value.
   If the store comes after the AtomicCompare, it simply overwrites the
   updated PTE. Two walks that update one PTE at the same time behave the
   same way. One wins and the other walks again.

Global and non-global translations of one address
   If software maps one virtual address as global under one ASID and as
   non-global under another, without a fence between, a request can get
   either mapping, never a mix of the two. A fill removes every overlapping
   entry that could match the same lookup, ignoring the ASID when either entry
   is global.

Out-of-order responses
   Responses of one port return in any order. AXI responses of different IDs
   and PMA/PMP responses relative to AXI responses return in any order. A hit
   accepted after a miss can be answered before it.

Counter write and event
   See `APB4 registers`_. The events from the cycle before the access phase
   of the clearing write on are counted.

Broadcast enable or space write and traffic
   See `APB4 registers`_. The write applies from the next cycle.

A/D updates and fences
----------------------

A hardware A/D update must not land after the done of a fence that took away
the permission it relies on or ended the use of its page table. The block
therefore keeps AtomicCompares and fences apart, and you can check the
following at the ports. An AtomicCompare is outstanding from the cycle in
which its ``awvalid`` rises until the cycle in which the later of its B
response and its R beat is transferred.

* In a cycle in which a fence is accepted, no AtomicCompare is outstanding on
  any AXI port, and none completes in that cycle.
* Between the acceptance of a fence and its done, ``awvalid`` of an
  AtomicCompare rises only while fences are held back under the
  `Sequence-number limit`_, and an AtomicCompare that rises then completes
  before that done.

AtomicCompares that have passed their PMA/PMP check are issued in turns. When
one is waiting, the block stops accepting fences. Once every accepted fence
has its done, the block lets every waiting AtomicCompare issue, and it accepts
no further fence until they have all completed. A fence that is presented when
a turn ends is accepted before the next turn starts. Neither fences nor A/D
updates can therefore be held back for ever. An AtomicCompare waits at most
for the AtomicCompares already outstanding, the acceptance of the fences
presented when the last turn ended, the done of every accepted fence, and four
cycles.

While the aged hold is raised, a turn starts once the fences already
broadcast are done, without waiting for those in the queues, which cannot be
broadcast until the hold drops (see `Sequence-number limit`_). The queued
fences are then held back until the turn has ended and its AtomicCompares
have completed, even if the hold drops first, and ``fence_ready`` stays low
on every hart until then.

While the starvation guard is closed, no fence is accepted, so the
AtomicCompares of the protected request wait only for the fences already
accepted.

The fence latency targets count from acceptance, so this wait does not count
against them.

Starvation guard
----------------

A stream of fences could otherwise abandon the walk of one request again and
again. Each L1 counts the retries of each of its miss slots. A retry is any
resend of the slot's miss for one of the reasons under `Answer bound`_, so a
fill that needs an A/D update counts as well. The guard closes in the cycle
after the retry that brings a slot's count to ``BSW_RETRY_LIMIT`` (4), and
``fence_ready`` is low on every hart from the cycle after that. Fences already
accepted still complete. The guard opens again when that request has been
answered.

Address spaces
--------------

The L2, the miss coalescing and the walk caches of a slice are shared by all
harts, but the architecture makes an ASID or VMID local to a hart. The SPACE
register keeps harts apart. Each miss carries its hart's SPACE value, and a
shared entry serves only misses with the same value. At reset every hart has
its own value, so no entry is shared. You give two harts the same value only
when they use one ASID and VMID numbering, for example under one operating
system or hypervisor that allocates ASIDs for the whole cluster. The L1s are
private to their hart and are not affected.

You can change SPACE at any time. A miss carries the value in force one cycle
before its L1 presents it to the network. Since SPACE only limits sharing, a
change never makes a translation wrong as long as harts with equal values
really share one numbering while the values are equal. Fences ignore SPACE,
and every slice applies every fence to the entries of every space.

Reset
-----

The block has one clock domain and one reset. ``rst_n`` is asserted
asynchronously and released synchronously to ``clk``. The release must
already be synchronized, because the block has no reset synchronizer.

While ``rst_n`` is low, every ready and valid output of the block is low,
including ``treq_ready``, ``trsp_valid``, ``ctx_ready``, ``fence_ready``,
``fence_done``, every AXI valid and ready, ``pmp_req_valid`` and
``s_apb_pready``. No port accepts a transfer during reset. The outputs go low
when ``rst_n`` falls, without waiting for a clock edge.

Reset clears every TLB entry, walk-cache entry, miss and walk (including the
misses that wait in the network and in a slice's intake and park buffers),
every fence
queue and count, every AXI and PMA/PMP transaction in flight, the context
shadows (every mode Bare, ASID, VMID and PPN zero, ADUE and PBMTE clear), the
registers to the values in the map, and every counter. RAM contents are not
cleared. Data that has not been written is read but never used, because the
valid flops, which reset clears, gate it.

Requests and fences accepted before reset get no response and no done. The
cores must drop them. The AXI subordinates and the PMA/PMP checkers are reset
with the block: they drop every transaction in flight and send no response to
a request made before reset.

Every ready and valid output, and ``s_apb_pslverr``, is driven from flops with
an asynchronous reset, and ``rst_n`` reaches no output through logic. The readies therefore rise at
the first clock edge after ``rst_n`` is released. In the first cycle after
reset they are still low, and from the second cycle ``treq_ready``,
``ctx_ready`` and ``fence_ready`` are high. A request presented in the first
cycle after reset is accepted in the second and is translated under the reset
context, so it gets the Bare translation (``trsp_pa`` = ``treq_va[55:0]``,
PBMT PMA, or an access fault if ``treq_va[63:56]`` is not zero) with
``trsp_valid`` high two cycles after its acceptance. A context write accepted
in that cycle applies from the second cycle after it, as usual. A fence
accepted in that cycle completes normally.

Answer bound and targets
------------------------

Answer bound
~~~~~~~~~~~~

Every accepted request is answered exactly once. The bound below is what the
answer-bound checkers use. It is far above what the block normally takes.

.. list-table:: Symbols
   :header-rows: 1
   :widths: 15 85

   * - Symbol
     - Meaning
   * - ``Lr``
     - Largest number of cycles from ``arvalid`` of a PTE read to its R beat
   * - ``La``
     - Largest number of cycles from ``awvalid`` of an AtomicCompare to its
       last response
   * - ``Lp``
     - Largest number of cycles from ``pmp_req_valid`` to its response
   * - ``S``
     - Largest number of cycles that the core holds a presented response
   * - ``D``
     - Largest number of cycles from acceptance to done of a fence, not
       counting cycles with the aged hold raised (at most 128 under the
       conditions of the targets)
   * - ``n1``, ``n2``
     - Levels of the VS or single stage and of the G-stage (3 for Sv39 and
       Sv39x4, 4 for Sv48 and Sv48x4, 0 for Bare)
   * - ``L``
     - L1 TLBs in the cluster, ``NUM_L1``
   * - ``E``
     - Walk engines per slice, ``NUM_WALK``
   * - ``Q``
     - MSHR entries per slice, ``MSHR_ENTRIES``
   * - ``F``
     - Fences that can be accepted and not done, ``4 * NUM_HARTS + 4``
   * - ``C``
     - AtomicCompares of the request's slice that lost to a concurrent store
       between the request's acceptance and its response. The system sets
       this, not the block.

One attempt of a walk makes at most ``R = (n1 + 1) * n2 + n1`` reads (24 for
Sv48 over Sv48x4) and, with hardware A/D update on, at most ``U = n1 + 3``
AtomicCompares (7 for Sv48 over Sv48x4): one for the G-stage leaf of each
VS-stage table page, one for the G-stage write check and one for the VS-stage
leaf of a VS-stage update, and one for the final G-stage leaf. A read can wait
up to ``Lr`` for an ID held by an orphaned read. One attempt therefore takes
at most::

   Twalk = R * (Lp + 2 * Lr + 8) + U * (Lp + 2 * La + D + 8)

Misses do not take MSHR entries or walks in arrival order. The network
grants held misses round-robin over the L1s, so up to ``L - 1`` misses
presented later can enter a slice first. The MSHR issues walks round-robin
over the index of its HOLD entries, so an entry allocated later can walk
first, and an L1 slot freed by such a walk can send a new miss that also
walks first. The walks ahead of a miss are therefore bounded by the slice's
capacity. A miss gets an MSHR entry once at most ``L + 8`` entries have been
freed (four parked or in P1 to P3, two in the L2's miss intake, two in the
network buffer, ``L - 1`` granted first, and its own), which takes at most
``ceil((L + 8) / E)`` walk times. It is issued after at most ``Q - 1`` other entries, within
``ceil(Q / E)`` walk times. A miss that joined a walk whose result does not
satisfy its access goes back to HOLD and waits as long again. A miss that its
slice parked because it was ahead of the slice's fences takes its place only
when it is looked up again, after the slice has finished those fences.

In the network itself, a miss that an L1 hands over is taken by its home
slice at most ``L + 1`` cycles later, provided that the slice's
``miss_ready`` is high from the handover until the slice takes it. The miss
may find both buffer entries full and lose the round robin once to each of
the other ``L - 1`` L1s. A fill that a slice hands over enters a two-entry
buffer of its slice and competes from the head of that buffer. The L1 takes a
fill in every cycle, so a head loses the L1's round robin at most once to each
other slice and leaves within ``NUM_SLICES`` cycles. A fill that finds another
fill in the buffer waits for that head first, whichever L1 the head is
addressed to. The fill is therefore presented to its L1 at most
``2 * NUM_SLICES`` cycles after the handover. It is presented two cycles
after the handover when the buffer is empty, or its head leaves in the cycle
of the handover, and no head of another slice is addressed to the same L1
in the cycle after the handover. With two L1s and two slices these bounds
are 3 and 4 cycles.

Every answer of a slice leaves it through one path. The MSHR's answer engine
writes one waiter of a walk result per cycle into the MSHR's output register.
The slice's response output register takes these MSHR answers and the
pipeline answers of P3, and it alternates between the two when both wait.
It hands every answer to its fill buffer in the network, whose head leaves
within ``NUM_SLICES`` cycles. When fills of other slices collide at the L1s,
that head sets the pace of the whole path.

Take a request whose walk result is shown at the walk unit's output in cycle
*w*. At most these answers are ahead of its fill at the head of the fill
buffer:

* 3 that are in the response output register and the fill buffer in cycle
  *w*.
* ``2 * Q`` MSHR steps. A step is an answer, or a waiter that the result does
  not serve and that goes back to HOLD. Up to ``Q - 1`` steps belong to the
  pass that the answer engine is running in cycle *w*, and up to ``Q - 1`` to
  the other waiters of the request's own walk, because misses keep joining the
  walk in the entries that the first pass frees until the engine takes the
  result. One more is the answer held in the MSHR's output register, and one
  the RETRY of an abandoned entry that is answered in the cycle in which the
  engine takes the result.
* ``2 * Q + 5`` pipeline answers. The output register takes one ahead of each
  MSHR step and ahead of the request's own answer, and up to two more at the
  start of each of the two passes, while the MSHR's output register is still
  empty.

Each of these and the request's own fill holds the head for at most
``NUM_SLICES`` cycles, so the answer part of an attempt takes at most
``(4 * Q + 9) * NUM_SLICES`` cycles. The path row below counts the request's
own cycles from the walk to its fill without waiting.

The table gives what one attempt can spend outside page-table walks.

.. list-table:: Cycles of one attempt outside walks
   :header-rows: 1
   :widths: 52 24 12 12

   * - Part
     - Bound
     - Full
     - Reduced
   * - Path without waiting: L1 lookup to miss 2, network 1, slice P1 to P3
       3, MSHR entry to walk request 2, walk end to answer 4 (one of them in
       the walk unit's output register), answer to L1 fill 2 (one of them in
       the network's fill buffer), fill to ``trsp_valid`` 3
     - 17
     - 17
     - 17
   * - Slice intake: the misses that the network's round robin grants first,
       the two in its buffer and the two in the slice's skid buffer take one
       lookup slot each, walk results take two slots each and fence probes
       one
     - ``L + 2 * E + 7``
     - 31
     - 15
   * - Behind a head parked ahead of its slice: the slice finishes the at
       most four fences broadcast and not acknowledged, a flash clear in 3
       cycles and a probe in at most 9, and the parked misses ahead are
       looked up again
     - 39
     - 39
     - 39
   * - Walk dispatch held in the cycle in which a fence finish is judged
     - 1
     - 1
     - 1
   * - Answer: the answers counted above pass the head of the fill buffer
       one at a time
     - ``(4 * Q + 9) * NUM_SLICES``
     - 292
     - 82
   * - Total
     - ``64 + L + 2 * E + (4 * Q + 9) * NUM_SLICES``
     - 380
     - 154

The last part of the path is the L1's own. Take a fill that arrives at an
L1 in cycle *f* while the L1's fence queue is empty, and suppose that no
fence arrives and ``trsp_ready`` is high from cycle *f* on. The response of
its request is then presented with ``trsp_valid`` high by cycle *f* + 3 +
*c*, where *c* is the number of fills of lower-numbered miss slots of the
same L1 that take the L1's compare port before it. A RETRY, a fill that
the L1 drops because a fence applied after its count may cover it, and a fill
that needs an A/D update are not answered, and the miss is sent again
instead.

*c* is at most 6. Each of the three lower-numbered slots can take the compare
port twice before the fill: once for its own fill, and once more when that
fill is dropped or needs an A/D update and the slot answers itself because
the address is out of range under the current context. A further fill of that
slot needs a new miss, and the network and the slice take at least 7 cycles
from the handover of a miss to the fill at its L1. The table counts this part
with *c* = 0, and the constant of one attempt below adds 6 cycles for it.

A head parked ahead of its slice makes every later miss that needs the MSHR
park behind it, and once the park buffer is full ``miss_ready`` stays low and
L2 hits wait as well. The total is at most 380 cycles at every size up to the
full configuration. One attempt therefore takes at most::

   Ttry = (ceil((L + 8) / E) + 2 * ceil(Q / E) + 2) * Twalk + 386

That is ``16 * Twalk + 386`` for the full configuration and
``16 * Twalk + 386`` for the reduced build of the top-level tests (``L`` 4,
``E`` 2, ``Q`` 8).

A lost compare starts its walk again in the same engine. That adds at most
``Twalk`` to the walk and to every walk queued behind it in the slice, so each
of the ``C`` lost compares adds at most ``Twalk`` to the request's wait. A
request is tried at most ``N = BSW_RETRY_LIMIT + F + 1`` times, and its
response can wait behind the 15 other responses of its port. A request that
finds all four miss slots of its L1 busy first waits until the oldest of
their misses is answered, which takes no longer than its own tries. A request
accepted in cycle ``t`` is therefore answered, with ``trsp_valid`` high, by
cycle::

   t + 2 * (N * Ttry + C * Twalk) + 16 * S

A hit or a request without a walk is answered by cycle ``t + 2 + 16 * S``.

The answer-bound checkers measure from the acceptance cycle ``t``, with
``treq_valid`` and ``treq_ready`` both high, to the first cycle in which
``trsp_valid`` is high with the request's ID. Inside the block, the L1
checker counts on to the cycle in which the core takes the response and adds
``S``. The slice checker counts a miss from its acceptance at the slice to the
acceptance of its answer, which comes before the request's response, so the
same bound holds for it.

A miss is retried for a fence that abandons its walk, or for an rs1 = x0
fence that may cover its V, VMID and ASID and that started at its slice after
the miss's count. It is also retried when its answer was computed before a
covering fence that its L1 applies first, because the L1 drops such a fill.
Only a miss whose number is older than that fence can get such an answer.

Fences of other contexts can retry a request in two cases only. The first is
a miss judged at its slice. A slice judges its last eight fences in
full and older ones by 4-bit hashes of the ASID and VMID. A miss that waited
across more than eight and at most 128 fences is retried for an older
rs1 = x0 fence of its V whose ASID hash, and for V=1 VMID hash, equal its
own. A miss more than 128 fences behind is judged by the hashed contexts of
all the rs1 = x0 fences of its V since its number. At V=0 it is retried when
one of them has its ASID hash or no ASID filter. At V=1 it is retried when
one of them has its VMID hash or covers every VMID and one has its ASID hash
or no ASID filter, and these can be two different fences. By-address fences
never retry a miss this way. A walk result more than 128 fences behind the
started count is answered but not installed in the L2. The second case is a
fill at its L1. An L1 keeps
the filters of its last eight fences, so a fill that reaches it more than
eight fences after the fill's count is dropped and its miss sent again. A
miss that waits for walks, MSHR entries or the network is otherwise never
retried, however many fences pass.

Fence wait and recovery
~~~~~~~~~~~~~~~~~~~~~~~

A fence is done within ``2 * D + 2`` cycles of its presentation, not counting
cycles with the aged hold raised. The four older fences in its hart's queue
are each done within ``D`` of their acceptance, and the port accepts again
in the cycle after the oldest of them leaves the queue for the broadcast
pipeline, which comes before its done. The figure does not count cycles in
which the starvation guard is closed or an A/D turn is running or due, which
keep the port closed as well.

``Ttry`` assumes that every read is answered within ``Lr``. When the reads of
a slice have been held longer, as by a stalled R channel, count from the
cycle *r* from which they are answered within ``Lr`` again. A request that is
outstanding at *r* is answered by cycle ``r + 2 * Ttry + 16 * S`` if no fence
retries it after *r*: one try for the misses that hold the slots of its L1,
and one for its own. Each retry after *r* adds one ``Ttry``. An aged hold that
the request raised drops when the request leaves its place, so by the same
cycle.

Targets
~~~~~~~

The targets are measured by ``make test`` on the full configuration.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Target
     - Conditions
   * - L1 hit: response in cycle *t* + 2
     - Request accepted in cycle *t*, earlier responses taken
   * - L1 miss that hits in L2: response by cycle *t* + 12
     - Idle cluster, response taken at once
   * - Broadcast by-address fence: done by 96 cycles after acceptance
     - All 16 ports issue random traffic, memory latency 60 to 120 cycles,
       core holds each presented response at most 16 cycles
   * - Full flush (rs1 and rs2 x0): done by 128 cycles after acceptance
     - As above
   * - Warm walk caches, Sv48 over Sv48x4, random 4 KiB pages in a 64 MiB
       guest footprint mapped by the host with 4 KiB pages: at most 2.5
       memory reads per miss on average
     - Walk caches warmed by one pass over the footprint

The fence targets rest on the core taking every presented response within 16
cycles (``S`` at most 16). A longer stall delays done by the excess, because an
L1 must see its presented responses taken before it acknowledges.