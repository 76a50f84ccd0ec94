Walk engines, walk cache and memory port
========================================

Each slice walks its page tables with three units. ``bsw_walk`` takes walk
requests from the MSHR and runs them on ``NUM_WALK`` engines (four at full
size). ``bsw_pwc`` holds the three walk caches that let an engine skip
reads. ``bsw_mem`` checks every page-table access at the PMA/PMP port, issues
it on the AXI5 manager and returns the data to the engine that asked. The
three units are wired inside ``bsw_slice``, and the L2's fence sequencer
drives their fence events. This document describes them as built. The port
behaviour of the block is specified in the interface document.

Walk unit
---------

Dispatch
~~~~~~~~

``walk_req_ready`` is high when an engine is idle, the unit is out of reset,
and the engines are not judging a fence finish. A request is given to the
lowest idle engine. The engines judge a fence start and a fence finish in the
cycle after each (see `Fences <walk-fences_>`_), and the MSHR judges its
waiting entries in the same cycle as the engines. Holding dispatch in the cycle in which a finish
is judged means that no walk is between the MSHR and an engine then, so the
MSHR and the engines each judge their own walks. A walk dispatched in the
cycle of ``sf_start_valid`` or ``sf_finish_valid`` is in its engine when the
event is judged. A finished walk can also wait in
the output register (see `Results`_), which neither judges. Its result keeps
the stamp it was loaded with, and the L2 and the L1 judge it by that stamp
against every later fence (rules 2 and 1, see `Fences <walk-fences_>`_).

In the cycle after dispatch the engine's walk-cache key is sent to
``bsw_pwc``, and the lookup result reaches the engine one cycle later. A
G-stage-only walk has no VS-stage tables to skip, so it goes straight to its
first read. The engine stamps the walk with ``sf_seq`` at dispatch. Each
engine keeps the request in its own request register (``bsw_walk_req``),
loaded at dispatch, which also forms the walk-cache keys and the fault causes
of the original access type.

Steps of a walk
~~~~~~~~~~~~~~~

An engine is a small state machine (``bsw_walk_step``) that runs one walk at
a time. Throughput comes from the engines working in parallel and from
``bsw_mem``, which keeps up to eight reads in flight. The states are:

.. list-table:: Engine states
   :header-rows: 1
   :widths: 18 82

   * - State
     - Action
   * - ``ST_IDLE``
     - Waits for a dispatch
   * - ``ST_LOOKUP0``, ``ST_LOOKUP1``
     - Walk-cache lookup. A hit replaces the root with the cached table and
       level
   * - ``ST_ADDR``
     - Forms the next PTE address. In a nested walk it first starts the
       G-stage translation of the VS-stage PTE's guest physical address
   * - ``ST_GREQ``, ``ST_GLOOK``
     - G-stage cache lookup at the start of each G-stage translation. A
       G-stage leaf hit for a VS-stage table page gives the PTE's physical
       address at once. A G-stage non-leaf hit replaces the G-stage root
   * - ``ST_READ``
     - Presents the read to ``bsw_mem`` until it is taken
   * - ``ST_WAIT``
     - Waits for the data or an access fault
   * - ``ST_CHECK``
     - Applies the PTE rules and moves to the next level, the next stage, an
       A/D update, or the result
   * - ``ST_UPDATE``
     - Waits while ``bsw_walk_ad`` makes the AtomicCompare, then goes on with
       the updated PTE, raises an access fault, or restarts the walk after a
       lost compare
   * - ``ST_DONE``
     - Presents the result until the MSHR takes it

The engine keeps two level counters, one for the VS-stage or single stage and
one for the G-stage, and a phase bit that says which stage the next read
belongs to. A single-stage walk (V=0, or V=1 with ``hgatp`` Bare) only uses
the first counter. A G-stage-only walk (V=1 with ``vsatp`` Bare) translates
the request's address as a guest physical address with the second counter. A
nested walk alternates: for each VS-stage level it translates the guest
physical address of the VS-stage PTE through the G-stage as an implicit read,
reads the PTE at the resulting physical address, and after the VS-stage leaf
translates the final guest physical address through the G-stage with the
original access type. A nested Sv48 over Sv48x4 walk without cache hits takes
24 reads. With the VS-stage pointer to the leaf table, the G-stage leaf of that
table page and the G-stage pointer to the final G-stage table all cached, it
takes two.

The G-stage root is 16 KiB. Its index is 11 bits wide (guest physical address
bits 40:30 for Sv39x4, 49:39 for Sv48x4), and ``hgatp`` PPN bits 1:0 are
treated as zero. Before the first G-stage read of a translation, the engine
checks that the guest physical address fits the mode (41 or 50 bits) and
raises a guest-page fault if it does not.

Modules
~~~~~~~

The walk unit is built from the modules below, and each engine holds one of
each of the last five. The state machine and the registers that its steps
write are in ``bsw_walk_step``. The walk's stamp and taint bit change only at
dispatch and on fence events, so they stay with the fence judgement in
``bsw_walk_engine``, which wraps the state machine with the parts that face
the rest of the slice.

.. list-table:: Walk unit modules
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Content
   * - ``bsw_walk``
     - Dispatch, the walk-cache lookup and install arbitration, the result
       arbitration and output register, the boundary registers of the fence
       events, the lost-compare count and the aged flag
   * - ``bsw_walk_engine``
     - One engine. It connects the modules below, judges fences with the
       walk's stamp and taint bit, starts A/D updates and forms the result
       message
   * - ``bsw_walk_step``
     - The engine states, the level counters and table pointers, the G-stage
       target, the held leaves, the result fields and the walk-cache install
       request
   * - ``bsw_walk_req``
     - The request register, the walk-cache keys and the fault causes
   * - ``bsw_walk_pte``
     - The PTE rules of the ``ST_CHECK`` cycle
   * - ``bsw_walk_cover``
     - The fence cover compare
   * - ``bsw_walk_ad``
     - The AtomicCompare of an A/D update

PTE rules
~~~~~~~~~

``bsw_walk_pte`` checks the PTE of the ``ST_CHECK`` cycle. A PTE faults when
any of these holds:

* V is 0, or W is 1 while R is 0;
* a bit of 60:54 is set;
* PBMT is 3, or PBMT is not 0 while the stage's PBMTE bit of the miss is clear;
* the PTE is a pointer with D, A, U, N or PBMT set, or a pointer at level 0;
* N is set on a leaf above level 0, or on a level 0 leaf whose PPN bits 3:0
  are not ``4'b1000``;
* the PTE is a leaf above level 0 whose PPN is not aligned to its page size;
* ``bsw_chk`` denies the access, or A must be set, or D must be set for a
  write.

A fault is a page fault at the VS-stage or single stage, and a guest-page
fault at the G-stage. The permission check is made by ``bsw_chk`` before A and
D are looked at. A leaf that needs A, or D for a write, faults when the
stage's ADUE bit of the miss is clear and asks for an update when it is set.
The VS-stage uses ``S1_ADUE`` of the miss (``henvcfg.ADUE`` AND
``menvcfg.ADUE``), and the single stage and the G-stage use ``menvcfg.ADUE``.
An implicit G-stage read of a VS-stage PTE is checked as a U-mode read with
MXR and HLVX taken as clear, so it needs U and R whatever ``mstatus.MXR`` is.
The implicit write of a VS-stage A/D update is checked as a U-mode write, so
it needs U and W, and A and D.
G bits of G-stage PTEs are ignored.

A/D updates
~~~~~~~~~~~

An update is one AtomicCompare of the leaf. ``mem_req_pte`` carries the PTE
as the walk read it, and ``mem_req_set_d`` is high when the checked access is
a write, so the swap value has A set and, for a write, D set as well. A
non-leaf PTE, a PTE that fails any rule, and an abandoned walk never ask for
an update. The AtomicCompare itself is sequenced by ``bsw_walk_ad``, one in
each engine, which the engine starts from ``ST_CHECK`` with the D request and
cancels when a fence abandons the walk. It presents the AtomicCompare until
``bsw_mem`` takes it (``AD_REQ``), compares the returned value with the
compare value in the cycle it arrives and registers the result, which keeps
the 64-bit compare off the state decode (``AD_WAIT``), and reports the
outcome for one cycle (``AD_CHECK``). The engine waits in ``ST_UPDATE`` and
acts on the outcome in that cycle:

* equal, so the update landed: A (and D) are set in the engine's copy of the
  PTE and the engine goes back to ``ST_CHECK``, which now passes the leaf and
  goes on as if the PTE had been read that way;
* ``mem_rsp_fault`` set: the walk ends with an access fault of the original
  access type;
* different, so the compare lost: ``walk_ac_lost`` pulses and the walk starts
  again at its root.

A walk updates its leaves in the order it reaches them. For each VS-stage
level of a nested walk, the G-stage leaf of the table page gets A first, then
the VS-stage PTE is read. For the VS-stage leaf the engine then checks the
same G-stage leaf for the implicit write and sets its A and D, then updates
the VS-stage leaf, and only then translates the final guest physical address,
whose G-stage leaf gets A, and D for a write. A guest-page fault of the write
check reports the PTE's guest physical address with ``IMPL`` and
``IMPL_WRITE`` set.

The engine keeps the G-stage leaf of the last implicit read, with its address
and value, when that leaf was read from memory in the current attempt. The
write check of the VS-stage leaf uses that copy and costs no read. When the
leaf came from the leaf cache, the engine walks the G-stage again for the PTE's
guest physical address, with the G-stage non-leaf cache but never the leaf
cache. The VS-stage leaf is held in the engine meanwhile. Either way a walk
makes no more reads than one without updates, because the extra translation
only happens where the leaf cache saved one.

A restarted walk goes back to the roots of ``satp`` or ``vsatp`` and
``hgatp`` and does not look up any walk cache until it ends. The lost PTE may
have been reached through a cached entry, and a restart is rare, so the engine
does not try to tell which entries are still safe to use. The restart clears
the G-stage leaf records and the G bit of the walk, and keeps its stamp, its
taint and its walk-cache flag, so a fence judges it at least as widely as
before. A walk with ``n1`` VS-stage levels makes at most ``n1 + 3``
AtomicCompares per attempt: ``n1`` table-page leaves, the G-stage leaf for the
implicit write, the VS-stage leaf and the final G-stage leaf.

The compare of a lost walk is counted even when a fence abandons the walk in
the ``AD_CHECK`` cycle. An AtomicCompare whose walk is abandoned earlier
is dropped or completed by ``bsw_mem`` and never judged, so it is not
counted.

Results
~~~~~~~

The result goes to the MSHR on ``walk_rsp_msg``, which holds the MSHR index
and a fill message. An engine in ``ST_DONE`` offers its result, and a
round-robin arbiter picks one engine per cycle and loads its result into the
output register (``rsp_valid_q`` and ``rsp_msg_q``), which drives
``walk_rsp_valid`` and ``walk_rsp_msg``. The register is loaded (``rsp_load``)
whenever it is empty or the MSHR takes its result in that cycle, so results
leave at one per cycle without a bubble. The engine goes idle in the cycle
after the load and can take a new walk while the register waits, so the unit
holds up to ``NUM_WALK`` + 1 walks. A result that finds the register free is
shown to the MSHR in the cycle after its engine first offers it, one cycle
later than when the engines drove the port.

.. list-table:: Output register
   :header-rows: 1
   :widths: 26 74

   * - Signal
     - Meaning
   * - ``rsp_load``
     - An engine's result enters the register at the end of this cycle.
       ``eng_rsp_ready`` of the granted engine is high in the same cycle
   * - ``rsp_valid_q``
     - The register holds a result, shown as ``walk_rsp_valid``. It stays
       high until ``walk_rsp_ready`` is high
   * - ``rsp_msg_q``
     - The result exactly as loaded, shown as ``walk_rsp_msg``

.. list-table:: Fill fields of a walk result
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - ``KIND``
     - ENTRY, FAULT, or RETRY for a walk abandoned by a fence
   * - ``SIZE``
     - Page size of the entry: the leaf size of a single-stage or
       G-stage-only walk, the smaller of the two leaves of a nested walk
   * - ``VS_SIZE``
     - Size of the VS-stage leaf. Equal to ``SIZE`` for a G-stage-only walk
   * - ``PPN``
     - Physical page number of the base of the ``SIZE`` page that contains
       the requested address. The low bits below ``SIZE`` are zero, so a
       64 KiB NAPOT entry has PPN bits 3:0 clear
   * - ``PBMT``
     - PBMT of the leaf, or for a nested walk the VS-stage leaf's PBMT if it
       is not 0 and the G-stage leaf's otherwise
   * - ``S1_R`` to ``S1_D``
     - R, W, X, U, A, D of the VS-stage or single-stage leaf, and G set if
       any VS-stage PTE of the walk (or the walk-cache entry it started
       from) had G set. All ones with G clear for a G-stage-only walk
   * - ``S2_R`` to ``S2_D``
     - R, W, X, D of the final G-stage leaf. All ones without a G-stage
   * - ``CAUSE``
     - Exception code by the original access type (HLVX is a read)
   * - ``GPA``, ``IMPL``, ``IMPL_WRITE``
     - For a guest-page fault of the final translation, the guest physical
       page address with bits 11:0 zero (the L1 adds the page offset) and
       ``IMPL`` clear. For a fault of an implicit VS-stage PTE access, the
       byte address of that PTE and ``IMPL`` set. ``IMPL_WRITE`` is set when
       that access was the write of an A/D update
   * - ``NOCACHE``
     - Set when a fence that covers the walk started while the walk held data
       that it later used
   * - ``SEQ``
     - The walk's stamp (see the fence section below)

An access fault (cause 1, 5 or 7) is raised when the PMA/PMP check denies a
PTE access or an AtomicCompare, or the AXI port returns SLVERR or DECERR for
either, at either stage.

.. _walk-fences:

Fences
~~~~~~

Every engine judges the fence with ``bsw_walk_cover`` in the cycle after each
``sf_start_valid`` and each ``sf_finish_valid`` cycle. The judgement uses the
walk's context and how far it has come.

.. list-table:: Fence coverage of a walk
   :header-rows: 1
   :widths: 34 66

   * - Fence
     - Walks covered
   * - Any form with rs1 x0
     - Walks of the same V, the same VMID when V is 1 (every VMID for
       HFENCE.GVMA with rs2 x0), and the same ASID when rs2 is given, unless
       the walk has seen a G bit. HFENCE.GVMA ignores the ASID
   * - SFENCE.VMA or HFENCE.VVMA by address
     - Walks of that context with a VS-stage or single-stage stage whose
       current region contains the address. Before the leaf, the region is
       the page size of the level being read (64 KiB at level 0). After the
       leaf it is the leaf's size. A faulted walk keeps the region of the
       level where it stopped
   * - HFENCE.GVMA by address
     - V=1 walks of the VMID that started from a walk-cache entry, or that
       used a G-stage leaf whose page contains the guest physical address, or
       whose current G-stage read could return such a leaf, or that stopped
       with a fault at a G-stage PTE of such a region

The engine records up to six G-stage leaves (four implicit reads, the write
check of an A/D update and the final one), whether read or taken from the
leaf cache, with their sizes for the last rule. A G-stage leaf being updated
counts as the current G-stage read.

The unit registers the fence events at its boundary: ``sf_start_q``,
``sf_finish_q`` and ``sf_msg_q`` are ``sf_start_valid``, ``sf_finish_valid``
and ``sf_msg`` of the cycle before. The engines judge a fence only from these
flops, with one cover compare each (``u_cover`` on ``sf_msg_q``), so no input
port reaches an engine's compare, taint flop or ``mem_req_abandon``. The
judgement is exact because ``sf_msg`` holds one fence from its start through
its finish, so the copy is that fence in the cycle after either event, and
because a start and a finish never share a cycle, so the two judgements never
do either. The judgement cycle of a finish is the cycle in which the slice's
finished count takes the fence's number.

In the judgement cycle of a finish (``sf_finish_q``) a covered walk is
abandoned. It pulses ``mem_req_abandon``, makes no further memory access, and
offers a RETRY result. Every walk in an engine, covered or not, takes the
fence's sequence number from ``sf_msg_q`` as its new stamp, so a RETRY names
the fence that caused it and the L1 can hold the resend until it has applied
that fence. An engine judges its walk at every finish until the result is
loaded into the output register, the load cycle included, so a result loaded
in a judgement cycle already carries that fence's judgement. A finished walk
waiting in ``ST_DONE`` is judged with its compare of the cycle before, which
is never narrower than the current one and compares the same fence, because
``sf_msg_q`` holds the fence from the cycle after its start. The stamp of a
walk therefore always equals the slice's finished count, and a loaded result
carries the count of its load cycle.

The output register holds its result exactly as loaded until the MSHR takes
it. Fences judged while it waits, in the cycle it is first shown and in the
cycle it is taken included, do not abandon, restamp or taint it. Its ``SEQ``
is the slice's finished count in the cycle in which it was loaded, and the L2
and the L1 judge it against every fence that finished since, by their rules 1
and 2. For a load in cycle *t* and a covering fence whose finish is judged in
cycle *f* (one cycle after its ``sf_finish_valid``), the outcome is as
follows.

.. list-table:: Covering fence and the output register
   :header-rows: 1
   :widths: 30 70

   * - Finish
     - Outcome
   * - *f* < *t*
     - The engine abandoned the walk at that finish and loads a RETRY,
       stamped with the last fence that finished before the load
   * - *f* = *t*
     - The engine abandons the walk in the load cycle, and the register
       loads the RETRY with the fence's number. This includes a load in the
       cycle after ``sf_finish_valid``
   * - *f* > *t*, while the result waits or in the cycle it is taken
     - The result is shown unchanged with ``SEQ`` older than the fence. The
       L2 does not install it, because the fence started after its stamp
       (rule 2), and the L1 drops it and resends the miss if it has applied
       the fence (rule 1). This includes a load in the cycle of
       ``sf_finish_valid``

In the cycle after ``sf_start_valid`` (``sf_start_q``) a covered walk in an
engine is marked as tainted. The mark takes effect in that cycle, before it
reaches the ``eng_taint`` flop, so the walk is tainted from the edge after the
start, as rule 2 of the fence protocol asks. A tainted walk sets ``NOCACHE``
in its result and installs nothing more in the walk cache. A walk that is
still running when the finish is judged is covered again and abandoned, so
``NOCACHE`` matters for walks that finish between the start and the finish of
a fence. A result loaded into the output register in the start cycle or
earlier does not get ``NOCACHE``, and the L2 and L1 keep it out of their
arrays by their own check of fences started since the result's stamp.

The start is judged on the walk as it stands one cycle after the start. In
that cycle a walk loses coverage only when it learns that the fence does not
cover it by the table above: it has read a pointer or a leaf smaller than its
level, so the fence's address lies outside the leaf it will return, its
walk-cache lookup has missed, or it has read a PTE or taken a walk-cache entry
with G set while the fence names an ASID. Such a walk gets no ``NOCACHE`` and
can still install global walk-cache entries, which the coverage table allows,
because a fence with an ASID does not cover global translations. A walk that
restarts after a lost compare in that cycle reads every level again after the
start. A walk dispatched in the start cycle is in its engine and is judged.
Installs that a walk requested in the start cycle are dropped in ``bsw_walk``
and in the walk cache, because the walk cache invalidates in that cycle.

Walk caches
-----------

``bsw_pwc`` holds three arrays of ``PWC_ENTRIES`` (32) entries in flops. Two
are instances of ``bsw_pwc_node``: the VS-stage or single-stage non-leaf cache
and the G-stage non-leaf cache. Each entry is a pointer to a page table of
level 0, 1 or 2. The third, ``bsw_pwc_leaf``, holds G-stage leaves of guest
page-table pages.

.. list-table:: Non-leaf entry
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Meaning
   * - Level
     - Level of the table the entry points to
   * - Prefix
     - Bits of the VPN (or of the guest physical page number in the G-stage
       cache) above that table's index: 37:9, 37:18 or 37:27
   * - V, VMID
     - V of the walk, and its VMID when V is 1
   * - ASID, G
     - ASID of the walk. With G set the entry matches any ASID. Every G-stage
       entry has G set
   * - Modes
     - The VS-stage or single-stage mode (Bare in the G-stage cache), and the
       G-stage mode when V is 1
   * - SPACE
     - The hart's address space
   * - PPN
     - Table page, a guest physical page in a nested VS-stage entry

.. list-table:: G-stage leaf entry
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Meaning
   * - Page, size
     - Guest physical page number of the guest table page and the G-stage
       leaf size. The entry covers the whole leaf
   * - VMID, mode, SPACE
     - As in the non-leaf entry
   * - PPN
     - Base of the host page

Only a G-stage leaf found for an implicit VS-stage PTE read is installed.
That read needs U and R whatever the privilege and MXR of the request are, so
every entry has both set and a hit needs no further permission check. It is
installed after it has passed the check, so with A set in memory (read that
way or set by the walk's own update), and an implicit read that hits needs no
update.
The entry keeps neither W nor D. The write check of a VS-stage A/D update and
the final G-stage translation never take a leaf-cache hit, because they may
need W, or need D set, which the entry cannot vouch for. They walk the G-stage
with the non-leaf cache instead. The non-leaf caches hold pointers, which
carry no A or D bits, so no cached entry can let a walk skip an update.

A lookup compares all entries of an array in its first cycle and registers the
hit vector. In the second cycle the vector is ANDed with the valid flags, and
the non-leaf arrays keep the deepest level among the hits. An entry written in
the compare cycle is removed from the hit vector, so a replaced slot never
returns another entry's data. The VS-stage array is looked up once per walk,
after dispatch. The two G-stage arrays are looked up together with one key at
the start of each G-stage translation, one engine per cycle through a
round-robin arbiter.

An engine asks to install an entry when it reads a valid pointer PTE, or a
G-stage leaf for an implicit read. The request is registered in the engine and
again in ``bsw_walk``, which keeps the lowest-numbered engine's request when
several arrive in one cycle and steers it to its array. ``bsw_pwc`` then takes two cycles. The first compares the
install against every entry and registers the entries that one lookup could
match together with it (the same level, prefix and context, ignoring the ASID
when either entry is global, or for a leaf any overlapping page of the same
context). The second removes those entries and writes the
new one into the first of them, else the lowest free slot, else the slot named
by a round-robin pointer that advances on each such replacement. The first
matching and the lowest free slot are found by ``bsw_pwc_pick`` with a
prefix OR of log2(32) steps, and the entry is written through one-hot enables. An install
that overlaps the one in its second cycle is dropped, because its compare
could not see that entry.

An install is dropped when any fence starts in any of its cycles, and when
its walk is tainted.

.. list-table:: Walk-cache invalidation on ``sf_start_valid``
   :header-rows: 1
   :widths: 31 23 23 23

   * - Fence
     - VS-stage non-leaf
     - G-stage non-leaf
     - G-stage leaf
   * - SFENCE.VMA with V 0 and rs1 x0
     - V=0 entries, only non-global entries of the ASID when rs2 is given
     - None
     - None
   * - HFENCE.VVMA, or SFENCE.VMA with V 1, rs1 x0
     - V=1 entries of the VMID, filtered by ASID as above
     - None
     - None
   * - HFENCE.GVMA, rs1 x0
     - V=1 entries of the VMID, or of every VMID when rs2 is x0
     - Entries of the VMID, or every entry
     - Entries of the VMID, or every entry
   * - HFENCE.GVMA by address
     - As with rs1 x0
     - None
     - Entries of the VMID (or every VMID) whose page contains the address
   * - By-address SFENCE.VMA and HFENCE.VVMA, SFENCE.W.INVAL, SFENCE.INVAL.IR
     - None
     - None
     - None

SPACE is not part of any fence filter, so a fence clears the entries of every
address space.

Memory port
-----------

Pipeline
~~~~~~~~

``bsw_mem`` takes one request per cycle from the engines through a round-robin
arbiter into an eight-entry ring. A request is a PTE read, or an AtomicCompare
when ``mem_req_atomic`` is high. Four pointers walk the ring, so every stage
moves one entry per cycle:

#. The alloc pointer writes the accepted request (PTE address, engine and
   kind).
#. The send pointer presents the oldest unsent entry on ``pmp_req_*``, with
   ``pmp_req_write`` set for an AtomicCompare.
#. The check pointer records each ``pmp_rsp_deny`` in order.
#. The issue pointer takes the oldest checked entry. A denied entry is
   answered with an access fault when its check returns and is dropped here.
   An orphaned entry is dropped. A read is loaded into the AR register with
   the lowest free AXI ID. An AtomicCompare is parked in its engine's wait
   flag.

``pmp_req_valid`` is a flop loaded from the pointers of the next cycle. The AR
register holds ``m_axi_ar*`` stable until ``m_axi_arready``, and reloads in
the cycle of the handshake. ``cnt_walk_read`` pulses on each AR handshake,
orphaned reads included.

.. list-table:: AR fields of a PTE read
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Value
   * - ``arlen``, ``arsize``, ``arburst``
     - 0, 3, INCR
   * - ``arlock``, ``arcache``, ``arprot``
     - 0, ``4'b0010``, ``3'b011``

AtomicCompare sequencing
~~~~~~~~~~~~~~~~~~~~~~~~

When an engine's AtomicCompare is accepted, its address, compare value
(``mem_req_pte``) and ``mem_req_set_d`` are stored in that engine's own
registers. An engine has one live request at a time, so these registers are
never needed by two AtomicCompares at once. Parking the checked AtomicCompare
in a per-engine wait flag takes it out of the ring, so a held AtomicCompare
never blocks the reads behind it.

A second round-robin arbiter picks one waiting engine. The launch decision is
made in a cycle in which:

* ``ac_hold`` is low;
* the AW and W registers are both empty;
* an AXI ID is free (the highest free one is used);
* the engine does not abandon its walk in that cycle.

At the decision the AW register and the W register are loaded in the same
edge, so ``m_axi_awvalid`` and the first W beat rise together. Beat 0 carries
the compare value. When beat 0 is taken, the W register ORs in A, and D if
``mem_req_set_d`` was high, so beat 1 carries the swap value straight from the
flops with ``wlast`` set. ``awburst`` is INCR when address bit 3 is 0 and WRAP
when it is 1. AW and W are released independently by their own handshakes,
and the next AtomicCompare waits until both are empty. ``cnt_ac_issue`` pulses
on each AW handshake.

If an AtomicCompare and a read want the last free ID in the same cycle, the
AtomicCompare takes it and the read waits a cycle. AtomicCompares are rare,
and this keeps a launch window that a fence opened from being lost.

Fence hold
~~~~~~~~~~

The three signals below implement the slice side of the rule in "A/D updates
and fences" of the interface specification. ``bsw_shoot`` drives ``ac_hold``
to every slice.

.. list-table:: Fence hold signals of ``bsw_mem`` and ``bsw_slice``
   :header-rows: 1
   :widths: 18 8 74

   * - Signal
     - Dir
     - Meaning
   * - ``ac_hold``
     - in
     - No launch decision is made in a cycle in which it is high
   * - ``ac_issued``
     - out
     - High in every cycle in which an AtomicCompare has ``awvalid`` high
       or a response outstanding, from the cycle after its launch decision
       to the cycle of its last response. It is a flop loaded from the
       tracker state of the next cycle, so it has no path from ``ac_hold``
   * - ``ac_waiting``
     - out
     - The OR of the wait flags. An AtomicCompare has passed its check and
       waits for ``ac_hold`` to drop (or, briefly, for AW and W to empty)
   * - ``cnt_ac_issue``, ``cnt_ac_lost``
     - out
     - Pulses on each AW handshake, and on each ``walk_ac_lost`` pulse of
       ``bsw_walk``. They feed AC_ISSUED and AC_LOST

Tracker and responses
~~~~~~~~~~~~~~~~~~~~~

Each AXI ID has a tracker entry with two flags, one for the R beat still due
and one for the B response still due, and the engine, an AtomicCompare flag,
an orphan flag and an error flag. A read sets only the R flag and an
AtomicCompare sets both. The entry is taken when the read is loaded into the
AR register or the AtomicCompare is launched, and freed only when both flags
are clear, so an ID is never reused early. A read waits in the ring while all
eight IDs are busy.

The engine's answer goes out one cycle after its last response, on
``mem_rsp_valid``, with ``mem_rsp_fault`` set for SLVERR or DECERR on either
response. The data is always the R beat. When the R beat of an AtomicCompare
comes first, its data is kept in the engine's compare-value register, which
is free once the value is in the W register, and its error in the tracker
entry.

``mem_rsp_data`` is one bus shared by the engines. An R beat that ends a
transaction always uses it in the next cycle. An AtomicCompare whose B came
last sets the engine's done flag instead, and the lowest done engine is
answered in the first cycle without an R answer. While any done flag is set,
no new read is loaded into the AR register, so at most eight R beats can come
before the flag is served.

Orphans
~~~~~~~

When an engine pulses ``mem_req_abandon``, every ring entry, wait flag, done
flag, tracker entry and request accepted in that cycle that belongs to it is
orphaned or cleared.

* An orphaned entry that has not reached the AR register is never issued, and
  a parked AtomicCompare is dropped with its wait flag.
* An orphaned read already in the AR register, and an AtomicCompare already
  launched, are still issued to keep the AXI handshake. Their responses are
  taken and dropped, and the ID stays busy until the last one.
* The compare-value register of an engine is written only by its live
  AtomicCompare, so a late R beat of an orphan cannot corrupt a newer
  request of the same engine.

An engine has at most one live request, so the three answer sources (a
denied check, an R beat and a done flag) never answer the same engine in one
cycle.

Reset
~~~~~

Every valid and ready that leaves ``bsw_mem`` is a flop with an asynchronous
reset: ``m_axi_arvalid``, ``m_axi_awvalid``, ``m_axi_wvalid`` and
``pmp_req_valid`` are cleared, and ``m_axi_rready`` and ``m_axi_bready`` come
from a flop that rises at the first clock edge after reset. The same flop
gates ``mem_req_ready``, so no request is accepted in reset or in the first
cycle after it. Reset empties the ring, the wait and done flags and the
tracker. The ring addresses, engine registers and tracker owners have no
reset, because the pointers and flags qualify them.

Limits
~~~~~~

Only one AtomicCompare is presented on AW and W at a time, and the next one is
decided only after both W beats of the last have been taken. Several can be
outstanding on R and B. A finished AtomicCompare that waits for the response
data bus holds new reads for a cycle or more. Both cost latency only in the
rare cycles in which updates meet.

Checker
~~~~~~~

``bsw_mem_sva`` checks that nothing is presented or accepted in reset, that
R and B are ready from the second cycle after reset, that AR, AW, W and the
PMA/PMP request hold until taken, and the AR fields. For the write channels it
checks that every AW is an AtomicCompare of one aligned PTE with the burst
type of its address, that W never runs ahead of its AW, that a burst is two
full beats with ``wlast`` on the second, and that the swap value is the
compare value with A set and only D added. It shadows the IDs outstanding on
R and B and checks that no AR or AW reuses one, that R and B only come for
outstanding IDs, and that the tracker never frees an ID still outstanding.
For the fence hold it checks that no launch is decided while ``ac_hold`` is
high, that no ``awvalid`` rises the cycle after ``ac_hold`` was high, that
``ac_issued`` equals ``awvalid`` or any AtomicCompare outstanding, and that
``ac_waiting`` follows the wait flags. It also checks the counters, the ring
bound, and that each engine gets at most one answer per request and none
after an abandon.

Unit test
~~~~~~~~~

``dv/unit/mem/test_mem.py`` drives ``bsw_mem`` with eight engines against its
own model of the AXI and PMA/PMP rules, written from the interface
specification: a subordinate with random ready on AR, AW and W, random R and
B order and latency, SLVERR and DECERR, a checker with random latency and
denials, random ``ac_hold`` and random abandons. The model checks the AXI
handshake and ordering rules, ID reuse, every answer and the memory effect of
every AtomicCompare.

.. list-table:: Unit test cases
   :header-rows: 1
   :widths: 30 70

   * - Case
     - What it checks
   * - ``test_random_traffic``
     - 8,000 cycles of mixed reads and AtomicCompares. The case fails unless
       every kind of event that the cases below aim at occurred at least once
   * - ``test_atomic_orders``
     - INCR and WRAP, R first, B first and both in one cycle, AW and W
       backpressure each alone, W taken before AW, and a lost compare
   * - ``test_errors_and_denial``
     - A write denial with the read allowed, SLVERR on R and DECERR on B
   * - ``test_fence_hold_and_abandon``
     - A held AtomicCompare raises ``ac_waiting`` and issues only after
       ``ac_hold`` falls, a read passes it, one abandoned while held is not
       issued, and one abandoned after issue completes without an answer
   * - ``test_ids_and_throughput``
     - Eight reads on eight cycles in a row, eight IDs outstanding, and an
       AtomicCompare ID reused only after both responses
   * - ``test_reset_mid_traffic``
     - Reset with traffic in flight, every valid and ready low in reset,
       readies low in the first cycle after it, and a request of that cycle
       accepted in the second

Ports
-----

.. list-table:: bsw_walk ports (besides ``clk`` and ``rst_n``)
   :header-rows: 1
   :widths: 30 10 22 38

   * - Port
     - Dir
     - Width
     - Connects to
   * - ``walk_req_valid``, ``walk_req_ready``, ``walk_req_msg``
     - in, out, in
     - 1, 1, ``BSW_WREQ_W``
     - ``bsw_mshr``
   * - ``walk_rsp_valid``, ``walk_rsp_ready``, ``walk_rsp_msg``
     - out, in, out
     - 1, 1, ``BSW_WRSP_W``
     - ``bsw_mshr``
   * - ``sf_start_valid``, ``sf_finish_valid``, ``sf_msg``, ``sf_seq``
     - in
     - 1, 1, ``BSW_FMSG_W``, ``BSW_SEQ_W``
     - Fence sequencer in ``bsw_l2``
   * - ``pwc_lookup_valid``, ``pwc_lookup_key``
     - out
     - 1, ``BSW_PWC_KEY_W``
     - ``bsw_pwc``
   * - ``pwc_lookup_hit``, ``pwc_lookup_level``, ``pwc_lookup_ppn``,
       ``pwc_lookup_global``
     - in
     - 1, 2, ``BSW_PPN_W``, 1
     - ``bsw_pwc``
   * - ``pwc_install_valid``, ``pwc_install_key``, ``pwc_install_level``,
       ``pwc_install_ppn``, ``pwc_install_global``
     - out
     - 1, ``BSW_PWC_KEY_W``, 2, ``BSW_PPN_W``, 1
     - ``bsw_pwc``
   * - ``mem_req_valid``, ``mem_req_ready``, ``mem_req_abandon``
     - out, in, out
     - ``NUM_WALK`` each
     - ``bsw_mem``
   * - ``mem_req_addr``
     - out
     - ``NUM_WALK * BSW_PA_W``
     - ``bsw_mem``
   * - ``mem_req_atomic``, ``mem_req_set_d``
     - out
     - ``NUM_WALK`` each
     - ``bsw_mem``. The request is an AtomicCompare, and its swap value sets D
   * - ``mem_req_pte``
     - out
     - ``NUM_WALK * 64``
     - ``bsw_mem``. Compare value, valid with an AtomicCompare request
   * - ``mem_rsp_valid``, ``mem_rsp_fault``, ``mem_rsp_data``
     - in
     - ``NUM_WALK``, ``NUM_WALK``, 64
     - ``bsw_mem``
   * - ``walk_ac_lost``
     - out
     - 1
     - ``bsw_slice``. Pulses once for each lost compare
   * - ``walk_aged``
     - out
     - 1
     - ``bsw_slice``. A flop, set in the cycle after the stamp of a busy
       engine or of the result in the output register is ``BSW_AGE_LIMIT``
       or more fences behind ``sf_seq``

``bsw_walk`` also has the G-stage cache ports ``pwc_glookup_valid`` and
``pwc_glookup_key`` (out), ``pwc_gleaf_hit``, ``pwc_gleaf_size``,
``pwc_gleaf_ppn``, ``pwc_gnode_hit``, ``pwc_gnode_level`` and
``pwc_gnode_ppn`` (in), and the install ports ``pwc_gleaf_install_*`` (valid,
key, size, ppn) and ``pwc_gnode_install_*`` (valid, key, level, ppn).
``bsw_pwc`` has all ``pwc_*`` ports in the other direction, and
``sf_start_valid`` and ``sf_msg``. ``bsw_mem`` has the ``mem_*`` ports above in
the other direction, the slice's PMA/PMP port and AXI5 manager with the names
and widths of the interface document, the fence hold signals of `Fence
hold`_, ``cnt_walk_read`` and ``cnt_ac_issue``. The walk-cache key layout and
the PTE field positions are in ``rtl/include/bsw_walk.vh``.

Checkers
--------

``bsw_walk_sva`` and ``bsw_mem_sva`` are bound to ``bsw_walk`` and
``bsw_mem`` by ``rtl/sva/bsw_bind_walk.sv``. They check that nothing is
accepted or presented in reset, that fence start and finish never share a
cycle, that ``sf_msg`` holds one fence from its start through its finish
(``a_fence_msg_held``), that no walk is dispatched in the cycle after a finish,
that no more walks are
held than there are engines plus the output register, that a waiting walk
result is held unchanged until it is taken, that engine reads hold until taken or abandoned and are
8-byte aligned, that AR and PMA/PMP requests hold until accepted, that AR
carries one aligned 8-byte beat, that no AXI ID is reused while outstanding
and no R beat arrives for an ID not outstanding, that the tracker never frees
an ID still outstanding, that the ring never holds more than eight entries,
that ``cnt_walk_read`` follows the AR handshake, and that each engine gets at
most one answer per read.
For the output register ``bsw_walk_sva`` checks that it is loaded only when
empty or being taken, that a loaded result is shown in the next cycle with
``SEQ`` equal to the ``sf_seq`` of its load cycle, and as a RETRY if its
engine was abandoned in the load cycle, and that an aged result in it raises
``walk_aged``. ``u_age_output_sva`` checks the age window of the waiting result, as for the
other places that report aged entries. The cover properties
``c_rsp_load_finish``, ``c_rsp_load_abandon``, ``c_rsp_held_finish``,
``c_rsp_taken_finish`` and ``c_rsp_back_to_back`` mark a finish judged in
the load cycle, an abandon in the load cycle, a finish judged while a result
waits, a finish judged in the cycle a result is taken, and a load in the
cycle a result is taken.
``bsw_pwc_sva``, bound to every walk-cache array, checks that a lookup never
uses two entries and that an install writes one entry.

For A/D updates, ``bsw_walk_sva`` also checks that every AtomicCompare
request is for a valid leaf that needs the update (A clear, or D clear with
``mem_req_set_d``) and holds its compare value until taken, that an abandoned
engine makes no memory request until its next walk, that the first request
after a lost compare is a read at the root PTE address computed from the walk
request, and that ``walk_ac_lost`` follows exactly one engine's loss.
``bsw_walk_engine_sva``, bound to every engine, recomputes the permission of
each compared PTE from the walk request and checks that the access is
allowed, that ``mem_req_set_d`` matches a write, and that the stage's ADUE bit
is set.
``bsw_walk_ad_sva``, bound to every A/D sequencer, checks that an update
starts only when none is in progress, that the AtomicCompare stays presented
until it is taken or the walk is abandoned, and that the outcome is shown for
one cycle, after a response. The stamp age checks of the engines are
described in the test plan.

.. _walk-timing:

Timing
------

The walk unit and the memory port are synthesized alone at four engines and
timed with OpenSTA at 600 MHz, slow corner for setup and fast corner for hold.
You get the figures below with these commands (the same with ``bsw_mem``):

.. code-block:: sh

   make synth SYN_TOP=bsw_walk SYN_PARAMS="NUM_WALK 4"
   make sta SYN_TOP=bsw_walk
   make sta SYN_TOP=bsw_walk STA_CORNER=FF

These are post-synthesis figures with an ideal clock and no wire delay. The
``bsw_walk`` figures were taken on the RTL of commit 4915058, with the output
register and the boundary registers of the fence events of `Fences
<walk-fences_>`_. The walk unit has changed since, for the 25-bit fence
numbers, whose synthesis figures are in the microarchitecture document
(Synthesis and layout), and for the permission check of the implicit read of
a VS-stage PTE, after which it has not been synthesized. The ``bsw_mem``
figures were taken on the RTL of commit e167261, and the memory port has not
changed since. The port budgets of ``syn/constraint.sdc`` leave a path from
an input to an output 40 % of the period, less the clock uncertainty.

.. list-table:: Walk unit and memory port timing after synthesis
   :header-rows: 1
   :widths: 16 12 22 50

   * - Unit
     - Cells
     - Worst setup slack
     - Worst path
   * - ``bsw_walk``
     - 28,789
     - +450 ps, 13 levels
     - ``sf_msg_q`` through an engine's cover compare and abandon to
       ``mem_req_abandon``
   * - ``bsw_mem``
     - 8,381
     - +359 ps, 7 levels
     - ``mem_req_valid`` through the request arbiter to ``mem_req_ready``

Before the output register, the worst ``bsw_walk`` path ran from ``sf_msg``
through an engine's cover compare and the result selection to
``walk_rsp_msg`` with +8.5 ps after synthesis (28,910 cells), and it failed
setup after global route. With the output register and a second cover
compare per engine on the live ``sf_msg`` for the start judgement, the unit
had 31,245 cells, and its layout missed setup on the path from ``sf_msg``
through that compare into ``eng_taint`` (-6.8 ps) and on the path from
``sf_finish_valid`` to ``mem_req_abandon`` (-0.9 ps). The boundary registers
remove both paths and the second compare. The worst slacks of ``bsw_walk``
by kind of path are below, at the slow corner.

.. list-table:: Walk unit slack by kind of path
   :header-rows: 1
   :widths: 24 16 60

   * - Path
     - Slack
     - Worst path
   * - Input to output
     - None
     - ``make sta`` finds no path from an input to an output
   * - Input to flop
     - +559 ps
     - ``walk_req_valid`` through dispatch into an engine's G-stage records
   * - Flop to output
     - +450 ps
     - ``sf_msg_q`` through an engine's cover compare to
       ``mem_req_abandon``
   * - Flop to flop
     - +859 ps
     - From an engine's request register into its result PPN

No output is reached from an input through logic. ``walk_req_ready`` and
``mem_req_abandon`` come from the boundary registers of the fence events, so
``bsw_mem`` still drops an abandoned engine's read in the cycle of the abandon,
the cycle in which the engine stops presenting it.

The worst hold slack at the fast corner is -19 ps, on a flop-to-flop path in
the walk-cache lookup pipeline, smaller than the 50 ps clock uncertainty. In
the slice, ``sf_msg`` is the fence queue head of the L2 while no fence runs.
It used to continue through the cover compare and ``mem_req_abandon`` into
``bsw_mem`` on the slice's worst flop-to-flop path (see "L2 TLB, MSHR and
slice fence sequencing", Timing). That path now ends at ``sf_msg_q``. The
slice has not been synthesized again.

Limitations
-----------

* A restarted walk reads every level from memory, up to 24 reads, even where
  the walk caches still hold valid entries.
* A walk that faulted at level 0 is covered over the 64 KiB region of that
  level rather than its 4 KiB page, so some by-address fences abandon a
  faulted walk they need not.
* HFENCE.GVMA by address abandons every walk of its VMID that started from
  the walk cache, whatever the address.
* The walk cache was synthesized and timed alone at full size on the RTL of
  commit 85bb98c (see "Timing at the unit boundaries"). Its layout at
  ``PWC_ENTRIES 16`` reached +1.4 ps of setup slack after global route and
  was not routed in detail. The walk unit and the memory port have been laid
  out and meet setup and hold at both corners. The walk unit with its
  boundary registers has 41,027 cells after layout, every net routed, no DRC
  violation, +14.9 ps of setup slack at the slow corner and +6.1 ps of hold
  slack at the fast corner (``make pnr``, ``make pnr-report``). Its earlier
  layouts failed: before the output register after global route, and with
  the output register by 6.8 ps at the slow corner after detailed route, on
  a path from ``sf_msg`` through an engine's cover compare into its taint
  flop.
