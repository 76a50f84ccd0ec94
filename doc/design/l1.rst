L1 TLB and permission check
===========================

Each hart has two first-level TLBs, an ITLB of 32 entries and a DTLB of 48
entries, both built from the one module ``bsw_l1``. An L1 translates one
request per cycle in two pipelined stages, answers hits and Bare requests two
cycles after acceptance, keeps four misses outstanding with hits flowing
under them, installs the fills that come back, and applies every fence that
the shootdown unit broadcasts. ``bsw_chk`` holds the permission rules and the
exception-cause encoding. The L1 uses it for hits and fills, and the walk
engines use it before an A/D decision. The port behaviour is specified in the
interface document. This document describes the two units as built.

Modules
-------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``bsw_l1``
     - Context shadow, compare-port arbitration, second stage with
       ``bsw_chk``, response buffer
   * - ``bsw_l1_array``
     - Entry flops, the compare of every entry, per-entry context match,
       victim choice, invalidation
   * - ``bsw_l1_slots``
     - Four miss slots, their fill buffers and fence judgement, two replay
       entries, the miss register, the starvation guard and the aged flag
   * - ``bsw_l1_fence``
     - Fence queue, applied count, filter history, acknowledgment queue
   * - ``bsw_l1_cover``
     - Whether one fence covers one translation, used by the fill judgement
   * - ``bsw_l1_seq_place``
     - Placement of a fence number against a count, used by the fill
       judgement and the retry hold (combinational)
   * - ``bsw_chk``
     - Permission rules of both stages and the cause encoding
       (combinational)

The localparams of the L1 (operation codes, queue depths, page-size masks and
the layouts of the held request, context and response) are in
``rtl/include/bsw_l1.vh``.

.. list-table:: Parameters of bsw_l1
   :header-rows: 1
   :widths: 20 15 65

   * - Parameter
     - Full size
     - Meaning
   * - ``ENTRIES``
     - 32 or 48
     - Entries of the fully associative array, any value from 1
   * - ``L1_INDEX``
     - 0 to 15
     - Upper four bits of every miss ID (``2 * hart`` for the ITLB, ``+ 1``
       for the DTLB)
   * - ``HART_INDEX``
     - 0 to 7
     - Hart whose fences this L1 applies when the broadcast bit is clear
   * - ``NUM_SLICES``
     - 4
     - L2 slices of the cluster (1, 2, 4 or 8), which set the home fold of
       every miss
   * - ``NUM_HARTS``, ``NUM_WALK``
     - 8, 4
     - Cluster size, read only by the bound checker for its answer bound

Lookup pipeline
---------------

The compare port takes one operation per cycle. In the accept cycle (stage
0) the operation's VPN is compared with every entry under the entry's page
size and the result is registered as a match vector. In the second stage the
match vector is ANDed with the valid flops and the entry's context-match
flop, the one matching entry is selected, ``bsw_chk`` checks it against the
request, and the result is pushed into the response buffer. A request
accepted in cycle *t* is therefore presented in cycle *t* + 2.

The compare port serves, in this order of priority:

1. the head of the fence queue;
2. the lowest-numbered slot with a buffered fill;
3. a new request.

``req_ready`` is low during reset, in the cycle after a context write, while
the fence queue holds a fence, while a buffered fill waits for the compare
port (a held RETRY does not), while either replay entry is full, and while the
response buffer has no entry left to reserve. It depends only on flops, so
there is no path from ``rsp_ready`` or ``rst_n`` to ``req_ready``.

The response buffer holds three responses. An operation that can answer
(a lookup or a fill) issues only if the buffered responses plus an answering
operation in the second stage leave room for it. The second stage therefore
never stalls, and with ``rsp_ready`` held high the L1 still accepts a request
in every cycle.

Outcome of a lookup
~~~~~~~~~~~~~~~~~~~

The second stage decides in this order, from the request and the context
shadow (which cannot change between the two stages, see `Context shadow`_).

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Condition
     - Response
   * - Privilege M, or V=0 with ``satp`` Bare, or V=1 with ``vsatp`` and
       ``hgatp`` Bare
     - PA = VA[55:0], PBMT PMA, or an access fault if VA[63:56] is not zero
   * - First stage on and VA[63:38] (Sv39) or VA[63:47] (Sv48) not all equal
     - Page fault
   * - G-stage only and VA[63:41] (Sv39x4) or VA[63:50] (Sv48x4) not zero
     - Guest-page fault with GPA = VA[49:0]
   * - Hit and ``chk_s1_deny``
     - Page fault
   * - Hit and ``chk_qualify``
     - PA from the entry, PBMT from the entry
   * - Anything else (no hit, G-stage denial, A or D update needed)
     - Miss

Faults are never installed. A G-stage denial on a hit goes to the walk,
because the entry holds no GPA for the guest-page fault.

Entries
-------

Every entry is held in flops. Only the valid flops are reset.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Contents
   * - VPN
     - VA[49:12] of the request that missed (guest VA for V=1)
   * - Size
     - Page size as a four-bit ignore mask over VPN[3:0], [8:4], [17:9] and
       [26:18] (4 KiB, 64 KiB, 2 MiB, 1 GiB, 512 GiB)
   * - VS size
     - For V=1, the larger of the VS-stage leaf size and the entry size
   * - V, VMID, ASID, G
     - Context tags. G is also set for a V=1 entry made with ``vsatp`` Bare.
   * - Mode tag
     - First-stage and G-stage modes of the context that made the entry
   * - PPN, PBMT
     - Physical page of the combined translation
   * - Permissions
     - R, W, X, U, A, D of the first stage, R, W, X, D of the G-stage

An entry matches a lookup when the VPNs agree above its page size, V and the
mode tag equal the shadow's, the VMID equals ``hgatp.VMID`` for V=1, and G is
set or the ASID equals that of ``satp`` (V=0) or ``vsatp`` (V=1). The context
part is computed for every entry in every cycle into two flops (one for V=0
lookups, one for V=1), so the port path holds only the VPN compare.

A new entry replaces the lowest invalid entry, or else the entry under a
rotating pointer that advances on every install.

Context shadow
--------------

A context write accepted in cycle *t* is held in a staging register in cycle
*t* + 1 and written to the shadow at the end of that cycle. A request
accepted in cycle *t* finishes its second stage in *t* + 1 under the old
shadow and the old context-match flops. No request is accepted in *t* + 1,
and a request accepted from *t* + 2 on sees the new shadow and the new
context-match flops. ``ctx_ready`` is the reset flop described in `Reset <l1-reset_>`_.

.. list-table:: Shadow registers (reset value zero, every mode Bare)
   :header-rows: 1
   :widths: 25 75

   * - CSR
     - Fields kept
   * - ``satp``, ``vsatp``
     - MODE (8 Sv39, 9 Sv48, any other value Bare), ASID, PPN
   * - ``hgatp``
     - MODE, VMID, PPN with bits 1:0 cleared
   * - ``menvcfg``, ``henvcfg``
     - ADUE and PBMTE. The VS-stage enables are the AND of the two CSRs.

Misses
------

A miss takes the lowest free slot, but only while both replay entries are
empty. Otherwise it goes to the replay entries, and ``req_ready`` drops. The
replay entries hold the fifth miss and the request accepted in the same cycle
(which can also miss), so two are needed. A replay entry moves into a slot as
soon as one is free, with the context and count that it took at acceptance,
and is not looked up again. Fills and fences never wait for the replay
entries.

The miss register sends one miss at a time on ``miss_valid``. It loads the
lowest slot that waits to send, or, if none waits, the new miss directly from
the second stage, so ``miss_valid`` rises two cycles after acceptance. The
message carries the request's VPN, access type, privilege, V, SUM, MXR, their
VS copies, HLVX, the hart's SPACE, the L1's applied count at acceptance
(``BSW_MISS_SEQ``) and the home slice (``BSW_MISS_HOME``). The ID is
``{L1_INDEX, slot}``.

The home slice is folded from ``req_va`` in the accept cycle, in parallel
with the VPN compare, and is registered with the request in the second-stage
register as the ``HOME`` field of the held request. The slots and replay
entries keep it with the rest of the request, so a resend carries the same
value, and the miss register copies it into the message. The fold is the one
of the interface specification (AXI5 manager): bits 49 to 21 of the VA, in
groups of log2(``NUM_SLICES``) bits from bit 21 up, in a 3-bit field
(``BSW_HOME_W``) whose upper bits are zero. Folding at acceptance keeps the
XOR tree off every path from the miss register, and costs no cycle. In the
48-entry L1 synthesized alone and timed at the slow corner (``make synth
SYN_TOP=bsw_l1 SYN_PARAMS="ENTRIES 48"``, then ``make sta SYN_TOP=bsw_l1``),
the path from ``req_va`` through the fold into the home bits of the
second-stage register has +910.2 ps of setup slack in 4 levels. The unit has
58,818 cells and +254.2 ps of slack in 19 levels, on a path from
``fill_msg`` into a fill judgement flop that the change does not touch.

.. list-table:: Context fields of a miss
   :header-rows: 1
   :widths: 30 35 35

   * - Field
     - V=0
     - V=1
   * - S1 mode, PPN, ASID
     - ``satp``
     - ``vsatp``
   * - S2 mode, PPN, VMID
     - Bare, 0, 0
     - ``hgatp``
   * - S1 ADUE, PBMTE
     - ``menvcfg``
     - ``henvcfg`` AND ``menvcfg``
   * - S2 ADUE, PBMTE
     - 0
     - ``menvcfg``

Fills
-----

A fill is accepted in any cycle and held in its slot's buffer until it wins
the compare port. It is judged against the fences on arrival and again
whenever a fence is applied while it waits, using the filter history of the
last eight applied fences and a per-slot age (fences applied since the
request was accepted or resent, saturating at nine). Counts are compared
modulo 2\ :sup:`25` as described in `Number placement`_. The response counts that time the fence
acknowledgments are a separate 8-bit pair (``BSW_L1_RSP_COUNT_W``), because
at most three responses are buffered.

.. list-table:: Fill judgement
   :header-rows: 1
   :widths: 30 70

   * - Condition
     - Action
   * - Kind RETRY
     - Resend, once the L1's applied count has reached the fill's count
   * - Fill count older than the L1 count and either more than eight fences
       behind or covered by an applied fence between the two (rule 1)
     - Drop the fill and resend
   * - Kind FAULT
     - Answer with the fault, install nothing
   * - Kind ENTRY, covered by a fence applied since acceptance, or more than
       eight fences since acceptance, or NOCACHE (rule 2)
     - Answer only
   * - Kind ENTRY otherwise
     - Install and answer

A RETRY carries the sequence number of the fence that caused it, which can
be ahead of the L1 when the slice applies a fence first. The buffer then holds
it, without taking the compare port or blocking requests, until the L1 has
applied that fence, so the resend cannot meet the same fence again at the
slice. A fault fill is judged as if its page were 512 GiB. A resend sends the slot's
request again with the hart's current shadow context and count, clears its
age and counts one retry. If the new context makes the request Bare, or puts
its address out of range (as in `Outcome of a lookup`_), the slot sends
nothing and answers itself through its fill buffer: a Bare request with
PA = VA, which is not installed, or an access fault if VA[63:56] is not
zero, and otherwise the page fault or guest-page fault of the address check.
A miss therefore never carries a context under which its VPN needs no walk
or cannot be walked.

Number placement
~~~~~~~~~~~~~~~~

The judgement needs the distance from a fill's number to the L1's count only
up to ``BSW_FENCE_HIST`` (8) fences, and beyond that only its direction.
``bsw_l1_seq_place`` therefore splits both numbers into a low part of
``BSW_L1_SEQ_LOW_W`` (4) bits and a high part of the remaining 21 bits. The
low parts are subtracted, and the fill's high part is compared for equality
with the count's high part and with that high part minus one and plus one.
``bsw_l1_fence`` keeps the two neighbours in flops beside the count and loads
them whenever it loads the count, so the path from ``fill_msg`` holds no carry
chain longer than four bits.

.. list-table:: Placement of a number against the count
   :header-rows: 1
   :widths: 35 25 40

   * - High part of the number
     - Borrow of the low parts
     - Result
   * - Equal to the count's
     - No
     - Behind by the low difference (0 to 15)
   * - Equal to the count's
     - Yes
     - Ahead
   * - The count's minus one
     - Yes
     - Behind by the low difference (1 to 15)
   * - The count's minus one
     - No
     - 16 or more behind
   * - The count's plus one
     - Either
     - Ahead
   * - None of the three
     - Either
     - 17 or more behind

A number that matches none of the three high parts is taken to be behind,
because a fill is never more than eight fences ahead of the count it meets.
The result agrees with a subtract of the whole numbers for every number from
16 fences ahead of the count to 2\ :sup:`24` - 1 behind it, which holds the
window of the interface specification (Sequence-number limit). The
``l1_seq place`` proof shows this for the retry hold, for the older flag and
for every distance compare up to ``BSW_FENCE_HIST``. Outside that range a
number more than 16 fences ahead is judged as far behind, and a number
2\ :sup:`24` or more behind is judged as behind. The subtract took both to be
ahead.

The hold of a RETRY places the buffered number against the count. Rule 1 also
asks whether an arriving fill is older than a fence applied in the same
cycle. That fill's number is placed against the fence's number in the same
way, with the neighbours computed from the head of the fence queue, which
comes from flops.

In the 48-entry L1 synthesized alone and timed at the slow corner (``make
synth SYN_TOP=bsw_l1 SYN_PARAMS="ENTRIES 48"``, then ``make sta
SYN_TOP=bsw_l1``), the unit has 61,924 cells and a worst setup slack of
+237.4 ps in 21 levels. That path runs from the slot bits of ``fill_msg``
through the slot's request and the fence cover compare into ``fb_r2_cover``.
No bit of the fill's number starts any of the 20 worst paths that the target
lists.

An installing fill writes its victim at the end of its compare cycle, so the
next operation already compares against it. The compare of the fill uses the
larger of the two page sizes and the fill's own context, with the ASID
ignored when either entry is global. Every overlapping entry is invalidated in
the second stage, except the victim, whose match bit describes the entry it
replaced. Since the fill of the previous cycle was already written, it is
compared too, and no lookup can ever match two entries.

The answer is checked by ``bsw_chk`` with the fill's permissions and the
ADUE bits of the miss. A first-stage denial answers a page fault, a G-stage
denial a guest-page fault with the fill's GPA, and an A or D update still
needed resends the miss. For a guest-page fault that is not implicit, the L1
puts the request's page offset into GPA bits 11:0, because the slice knows
only the VPN. A fill takes three cycles from ``fill_valid`` to ``rsp_valid``
when it wins the compare port at once.

Fences
------

Fence messages are queued four deep. Every fence takes the compare port for
one cycle, in order, and sets the applied count to its sequence number. A
fence outside this L1's scope (``HART`` is another hart and ``BCAST`` is
clear) or a NOP only advances the count and is acknowledged. The others
compare every entry, and the matching entries are invalidated in the second
stage.

.. list-table:: Entries covered by a fence
   :header-rows: 1
   :widths: 30 70

   * - Fence
     - Entries invalidated
   * - VIRT=0
     - V=0 entries, by VPN under the entry size if USE_ADDR, with that ASID
       and G clear if USE_ASID
   * - VIRT=1, GSTAGE=0
     - V=1 entries of VMID, by VPN under the VS size if USE_ADDR, ASID
       filter as above
   * - VIRT=1, GSTAGE=1
     - Every V=1 entry of VMID, or of every VMID if ALL_VMID

The acknowledgment waits for the responses computed before the fence. When a
fence takes the port, the number of responses pushed so far (including the
one the second stage pushes in that cycle) is queued as its target, and
``fence_ack`` pulses once the same number has been taken on the response
port, at the earliest two cycles after the fence took the port. If the core
holds ``rsp_ready`` low, the acknowledgment waits with it.

Starvation guard
~~~~~~~~~~~~~~~~

Each slot counts its resends since it was allocated. ``starve`` is high
while any busy slot has been resent ``BSW_RETRY_LIMIT`` (4) times, and falls
when that slot is answered.

Stamp age
~~~~~~~~~

``aged`` is a flop that is set in the cycle after a busy slot, a replay
entry, the miss register or a fill buffer holds a sequence number
``BSW_AGE_LIMIT`` or more fences behind the applied count. A busy slot
reports until its answer, so no request stays outstanding long enough for
its number to wrap. The shootdown unit holds new fences while the flag is
high (see the cluster units).

.. _l1-reset:

Reset
-----

All control flops reset asynchronously: entries invalid, slots, buffers,
replay entries and queues empty, count and history zero, shadow Bare.

A flop (``l1_up_q``) is cleared by ``rst_n`` and set at every clock edge.
``ctx_ready`` is this flop, and ``req_ready`` is its AND with other flops, so
both fall with ``rst_n``, stay low in the first cycle after reset and rise at
the first clock edge after the release. A context write presented in the
first cycle is not taken. A request presented then is accepted in the second
cycle and gets the Bare translation two cycles later. OpenSTA finds no
timing path from ``rst_n`` to any output of the synthesized 48-entry L1.

Permission check (bsw_chk)
--------------------------

``bsw_chk`` is combinational. Stage 1
is checked only when ``chk_s1_on`` is set and the G-stage only when
``chk_s2_on`` is set.

.. list-table:: Rules
   :header-rows: 1
   :widths: 30 70

   * - Rule
     - Stage 1 (VS or single stage)
   * - Privilege
     - U mode needs U=1. S mode is denied on a U=1 page for execute, and for
       read or write unless SUM is set. SUM is ``vsstatus.SUM`` when V=1,
       else ``mstatus.SUM``.
   * - Read
     - R, or X with MXR, where MXR is ``mstatus.MXR`` OR (V and
       ``vsstatus.MXR``). HLVX needs X and ignores R and MXR.
   * - Write, execute
     - W, X
   * - A/D
     - A clear, or D clear for a write: an update with ADUE set, a denial
       with ADUE clear, and never when the permission check failed

The G-stage rules are the same with U required for every access, read
permission from R or (X and ``mstatus.MXR``), and HLVX needing X. ``chk_qualify``
is set when there is no denial and no update.

Every user of a cached translation answers only when ``chk_qualify`` is set:
the L1 second stage for hits and fills, the L2 in P3 and the MSHR for joined
misses. An entry whose A bit, or whose D bit for a store, would need an update
under the ADUE bits in force is therefore a miss (or a page fault for a
stage-1 A/D bit with ADUE clear), at either stage. An entry with stage-1 or
G-stage D clear is installed and serves loads, but never serves a store. The three cause outputs give
the page, guest-page and access-fault codes of the access type.

.. list-table:: Cause outputs
   :header-rows: 1
   :widths: 25 25 25 25

   * - Access
     - ``chk_cause_page``
     - ``chk_cause_guest``
     - ``chk_cause_access``
   * - Execute
     - 12
     - 20
     - 1
   * - Read
     - 13
     - 21
     - 5
   * - Write
     - 15
     - 23
     - 7

Checkers
--------

``bsw_l1_sva`` is bound to every ``bsw_l1`` by ``rtl/sva/bsw_bind_l1.sv``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Checks
   * - ``a_reset_quiet``
     - No ready, valid or acknowledgment during reset
   * - ``a_hold_req``, ``a_hold_rsp``, ``a_hold_miss``
     - Valid and fields held until accepted
   * - ``a_fence_queue_*``, ``a_ack_queue_*``, ``a_rsp_over``,
       ``a_replay_over``
     - No queue overflow or underflow
   * - ``a_count_neighbours``
     - The flops beside the count hold its high part minus one and plus one.
       The formal harness asserts the same in every ``l1`` task.
   * - ``a_single_match``
     - At every lookup at most one valid entry matches the VPN and context,
       computed independently of the design's compare
   * - ``a_id_unique``, ``a_answer_once``, ``a_answer_bound``
     - Each accepted ID answered once, within the answer bound of the
       interface specification for the cluster size, plus one core stall,
       with the limits that the checker measures at the L1's ports (see the
       test plan)
   * - ``a_fence_clears``
     - At an acknowledgment no entry that a fence in scope covered when it
       took the compare port is still valid, unless it was rewritten since.
       The scope is decided from the message and ``HART_INDEX``.
   * - ``a_no_stale_response``
     - No response computed before a fence in scope took the compare port is
       presented after its acknowledgment

Unit test
---------

``dv/unit/l1/test_l1.py`` drives one L1 from cocotb against its own model
(``dv/unit/l1/l1_model.py``), which holds versioned page tables for three
V=0 address spaces, two VS-stage spaces and two G-stage spaces, a model slice
and the scoreboard. The model slice answers misses after random delays with
entries, faults and retries, sets D in its tables as an A/D update would,
applies fences at random times, and sends fills that a fence has overtaken
either as RETRY or with their old count. The scoreboard accepts a response
only if it matches a table version that was current between the broadcast of
the last covering fence acknowledged before the response and the response,
under a context in force between acceptance and response. Run it with
``pytest dv/unit/l1/test_l1.py``. The testbench top ``dv/unit/l1/bsw_l1_tb.sv``
holds an 8-entry L1, a 48-entry L1 and ``bsw_chk`` in one Verilator build,
with the checkers bound, and every test drives both L1s at once from its own
bench and seed.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and measured result
   * - ``first_cycle_and_hit_latency``
     - Request in the first cycle after reset (Bare, 2 cycles), a miss
       (miss presented 2 cycles after acceptance, response 3 cycles after
       the fill) and a hit (2 cycles)
   * - ``four_slots_busy``
     - Long walks with fences arriving, all slots and both replay entries
       busy, hits answered in 2 cycles while four misses are out
   * - ``overlapping_and_global_fills``
     - Back-to-back fills of one large page, and one page global under one
       ASID and not global under another
   * - ``split_entry_fence``
     - A 2 MiB guest page over 4 KiB G-stage pages, fenced by its base
       address, is not used afterwards
   * - ``gstage_fence``
     - A cached guest page whose G-stage leaf moves is not used after
       HFENCE.GVMA of its VMID
   * - ``stale_fill_dropped``
     - A fill read before a remap and stamped with the old count is dropped
       and resent
   * - ``covered_fill_not_installed``
     - A fill whose request a later fence covers answers but is not
       installed; without the fence it is
   * - ``retry_waits_for_fence``
     - A RETRY naming a fence that the L1 has not applied is resent once,
       with that fence's count, after the fence arrives
   * - ``starvation_guard``
     - Four retries raise ``starve`` until the answer
   * - ``late_fill_dropped``
     - Fills more than eight fences behind the L1 count, after fences of
       other contexts, are dropped and resent with the current count, a
       fill exactly eight behind is answered, and four such retries raise
       ``starve`` until the answer
   * - ``random_traffic``
     - 4,000 cycles of random requests, context writes, remaps of first-stage
       and G-stage leaves with their fences, other fences, retries and
       backpressure of up to 16 cycles
   * - ``reset_mid_traffic``
     - Reset with misses, fills and fences in flight, a request in the
       first cycle after reset, then traffic again
   * - ``clean_entry_store``
     - A store to an installed entry with D clear walks under ADUE and then
       hits with D set, faults from the entry in 2 cycles with ADUE clear,
       and walks for a G-stage D bit that is clear under V=1

The two reset tests check ``req_ready`` and ``ctx_ready`` low in the first
cycle after reset and high in the second, when the request is taken. All
thirteen tests pass at both sizes. From a clean build directory the run of
the first twelve took 78 seconds on a machine with a load of 12 on 8 cores, of which about 20
seconds are simulation and the rest the Verilator build. Three fence faults
in the RTL were checked to make the test fail: entries not invalidated by a fence, a V=1 entry matched under its
own size instead of its VS size, and HFENCE.GVMA applied only with ALL_VMID.
Removing rule 1 or rule 2 from the fill judgement also makes it fail. Each of
these was run with the checkers unbound, so the failure came from the
scoreboard or the directed check. With the checkers bound, a fill that
invalidates no overlapping entry, or an overlap check that keeps the ASID
when one entry is global, makes ``a_single_match`` fire, and an
acknowledgment that does not wait for earlier responses makes
``a_no_stale_response`` fire. With ``L1_STRESS=1`` the random test runs
with higher fence, remap and context-write rates, and ``L1_SEED_OFFSET`` moves
every seed. On the final RTL, 6,000 cycles of stressed random traffic passed
on 20 seed offsets at 8 entries and 6 at 48 entries, and unstressed traffic
on 10 offsets at 8 entries. On one offset ``four_slots_busy`` saw no hit under
four misses, so that measurement holds for the fixed seed only.

``dv/unit/l1/test_chk.py`` runs in the same build and compares ``bsw_chk``
with the rules of the model on 20,000 random input vectors, a quarter of them
with every permission set so that both stages reach the A/D decision. It
passes with no mismatch.

Known limitations
-----------------

* The test has no implicit-access guest-page faults from the model slice. The
  L1 passes their GPA and flags through unchanged.
* Only synthesis timing has been run to the end. Layout at ``ENTRIES 16``
  reached +1.4 ps of setup slack after global route, and its detailed route
  has not finished. These are
  post-synthesis figures from OpenSTA (``syn/sta.tcl``) with an ideal clock
  and no wire delay, at the slow corner and 600 MHz. ``make synth SYN_TOP=bsw_l1 SYN_PARAMS="ENTRIES 48"``
  gives 59,065 cells and a worst setup slack of 325 ps, on the 17-level path
  from ``fill_msg`` (after the 30 % input delay) through the fill judgement
  into ``fb_r1_cover``. At 32 entries (``SYN_PARAMS="ENTRIES 32"``) it gives
  47,284 cells and 274 ps on the 18-level path into ``fb_r2_cover``. The
  flop that drives ``req_ready`` and ``ctx_ready`` after reset adds no level
  to either path. The figures were taken on the RTL of commit 9e0abcb, before
  the aged flag and the aging of busy slots were added. The figures of the
  current L1 RTL (commit 85bb98c) are given in "Timing at the unit
  boundaries", and the README gives those of the L1 netlists in the
  full-size top.
